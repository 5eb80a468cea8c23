// Summing lane memories, one macro per lane and bank

module bul_search_sum_store
  import bul_pkg::*;
#(
    localparam int unsigned NumUnits = 2,
    localparam int unsigned NumBanks = 2,
    localparam int unsigned SumAddrW = 10,
    localparam int unsigned MemW = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [NumUnits-1:0]                         unit_active_i,
    input  logic [NumUnits-1:0]                         unit_bank_i,
    input  logic [NumUnits-1:0]                         unit_req_i,
    input  logic [NumUnits-1:0]                         unit_we_i,
    input  logic [NumUnits-1:0][SumAddrW-1:0]           unit_addr_i,
    input  logic [NumUnits-1:0][NumLanes-1:0][MemW-1:0] unit_wdata_i,
    output logic [NumUnits-1:0][NumLanes-1:0][MemW-1:0] unit_rdata_o,

    input  logic                feed_req_i,
    input  logic                feed_lane_i,
    input  logic                feed_bank_i,
    input  logic [SumAddrW-1:0] feed_addr_i,
    output logic [    MemW-1:0] feed_rdata_o
);

  `include "bul_assert.svh"

  logic [NumLanes-1:0][NumBanks-1:0] macro_req;
  logic [NumLanes-1:0][NumBanks-1:0] macro_we;
  logic [NumLanes-1:0][NumBanks-1:0][SumAddrW-1:0] macro_addr;
  logic [NumLanes-1:0][NumBanks-1:0][MemW-1:0] macro_wdata;
  logic [NumLanes-1:0][NumBanks-1:0][MemW-1:0] macro_rdata;
  logic [NumLanes-1:0][NumBanks-1:0][MemW-1:0] rdata_q;
  logic [NumLanes-1:0][NumBanks-1:0] unit_owned;
  logic [1:0] feed_lane_q;
  logic [1:0] feed_bank_q;

  // Give each macro to the unit that sums into its bank, else to the feed
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      for (int b = 0; b < NumBanks; b++) begin
        macro_req[l][b] = 1'b0;
        macro_we[l][b] = 1'b0;
        macro_addr[l][b] = feed_addr_i;
        macro_wdata[l][b] = '0;
        unit_owned[l][b] = 1'b0;
        for (int u = 0; u < NumUnits; u++) begin
          if (unit_active_i[u] && unit_bank_i[u] == b[0]) begin
            unit_owned[l][b] = 1'b1;
            macro_req[l][b] = unit_req_i[u];
            macro_we[l][b] = unit_we_i[u];
            macro_addr[l][b] = unit_addr_i[u];
            macro_wdata[l][b] = unit_wdata_i[u][l];
          end
        end
        if (!unit_owned[l][b] && feed_req_i && feed_lane_i == l[0] && feed_bank_i == b[0]) begin
          macro_req[l][b] = 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
      bul_sram_1p #(
          .Depth(1024),
          .Width(MemW)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (macro_req[l][b]),
          .we_i   (macro_we[l][b]),
          .addr_i (macro_addr[l][b]),
          .wdata_i(macro_wdata[l][b]),
          .rdata_o(macro_rdata[l][b])
      );
    end
  end

  // Register every macro output
  always_ff @(posedge clk_i) begin
    rdata_q <= macro_rdata;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_lane_q <= '0;
      feed_bank_q <= '0;
    end else begin
      feed_lane_q <= {feed_lane_q[0], feed_lane_i};
      feed_bank_q <= {feed_bank_q[0], feed_bank_i};
    end
  end

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      for (int l = 0; l < NumLanes; l++) begin
        unit_rdata_o[u][l] = rdata_q[l][unit_bank_i[u]];
      end
    end
  end

  assign feed_rdata_o = rdata_q[feed_lane_q[1]][feed_bank_q[1]];

  `BUL_ASSERT(UnitsOnDifferentBanks,
              !(unit_active_i[0] && unit_active_i[1] && unit_bank_i[0] == unit_bank_i[1]), clk_i,
              rst_ni)
  `BUL_ASSERT(FeedNotOnSummedBank, !(feed_req_i && unit_owned[feed_lane_i][feed_bank_i]), clk_i,
              rst_ni)

endmodule
