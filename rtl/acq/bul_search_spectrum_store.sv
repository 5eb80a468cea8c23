// Double-buffered spectrum store

module bul_search_spectrum_store
  import bul_pkg::*;
#(
    localparam int unsigned NumBanks = 2,
    localparam int unsigned NumHalves = 2,
    localparam int unsigned HalfAddrW = FftIndexW - 1,
    localparam int unsigned MemW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      write_i,
    input logic                      write_bank_i,
    input logic      [FftIndexW-1:0] write_index_i,
    input fft_cplx_t                 write_data_i,

    input  logic                      read_i,
    input  logic                      read_bank_i,
    input  logic      [FftIndexW-1:0] read_index_i,
    output fft_cplx_t                 read_data_o
);

  `include "bul_assert.svh"

  logic [NumBanks-1:0][NumHalves-1:0] macro_req;
  logic [NumBanks-1:0][NumHalves-1:0] macro_we;
  logic [NumBanks-1:0][NumHalves-1:0][HalfAddrW-1:0] macro_addr;
  logic [NumBanks-1:0][NumHalves-1:0][MemW-1:0] macro_rdata;
  logic [NumBanks-1:0][NumHalves-1:0][MemW-1:0] rdata_q;
  logic [1:0] read_bank_q;
  logic [1:0] read_half_q;
  logic [MemW-1:0] selected;

  // Index bit 10 selects the macro of a bank
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int h = 0; h < NumHalves; h++) begin
        if (write_i && write_bank_i == b[0] && write_index_i[HalfAddrW] == h[0]) begin
          macro_req[b][h]  = 1'b1;
          macro_we[b][h]   = 1'b1;
          macro_addr[b][h] = write_index_i[HalfAddrW-1:0];
        end else begin
          macro_req[b][h]  = read_i && read_bank_i == b[0] && read_index_i[HalfAddrW] == h[0];
          macro_we[b][h]   = 1'b0;
          macro_addr[b][h] = read_index_i[HalfAddrW-1:0];
        end
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    for (genvar h = 0; h < NumHalves; h++) begin : gen_half
      bul_sram_1p #(
          .Depth(1024),
          .Width(MemW)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (macro_req[b][h]),
          .we_i   (macro_we[b][h]),
          .addr_i (macro_addr[b][h]),
          .wdata_i({write_data_i.im, write_data_i.re}),
          .rdata_o(macro_rdata[b][h])
      );
    end
  end

  // Register every macro output
  always_ff @(posedge clk_i) begin
    rdata_q <= macro_rdata;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= '0;
      read_half_q <= '0;
    end else begin
      read_bank_q <= {read_bank_q[0], read_bank_i};
      read_half_q <= {read_half_q[0], read_index_i[HalfAddrW]};
    end
  end

  assign selected = rdata_q[read_bank_q[1]][read_half_q[1]];
  assign read_data_o.re = selected[FftW-1:0];
  assign read_data_o.im = selected[MemW-1:FftW];

  `BUL_ASSERT(
      NoReadWriteClash,
      !(write_i && read_i && write_bank_i == read_bank_i && write_index_i[HalfAddrW] == read_index_i[HalfAddrW]),
      clk_i, rst_ni)

endmodule
