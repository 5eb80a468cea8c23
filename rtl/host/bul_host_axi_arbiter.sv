// Host AXI4 manager arbiter

`include "bul_assert.svh"

module bul_host_axi_arbiter
  import bul_pkg::*;
#(
    parameter int unsigned NumWriters = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [NumWriters-1:0]               wr_aw_valid_i,
    output logic [NumWriters-1:0]               wr_aw_ready_o,
    input  logic [NumWriters-1:0][AxiAddrW-1:0] wr_aw_addr_i,
    input  logic [NumWriters-1:0][         7:0] wr_aw_len_i,
    input  logic [NumWriters-1:0]               wr_w_valid_i,
    output logic [NumWriters-1:0]               wr_w_ready_o,
    input  logic [NumWriters-1:0][AxiDataW-1:0] wr_w_data_i,
    input  logic [NumWriters-1:0]               wr_w_last_i,
    output logic [NumWriters-1:0]               wr_b_valid_o,
    output logic [           1:0]               b_resp_o,

    input  logic                rd_ar_valid_i,
    output logic                rd_ar_ready_o,
    input  logic [AxiAddrW-1:0] rd_ar_addr_i,
    output logic                rd_r_valid_o,
    output logic [AxiDataW-1:0] r_data_o,
    output logic [         1:0] r_resp_o,
    output logic                r_last_o,

    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [         7:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o
);

  localparam int unsigned GrantW = $clog2(NumWriters);
  localparam logic [AxiIdW-1:0] ReadId = '0;
  localparam logic [2:0] Size8Bytes = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;

  logic              ready_enable_q;
  logic              locked_q;
  logic [GrantW-1:0] grant_q;
  logic [GrantW-1:0] last_grant_q;
  logic              aw_done_q;
  logic              w_done_q;
  logic              pick_valid;
  logic [GrantW-1:0] pick;
  logic              aw_fire;
  logic              w_take;
  logic              w_last_fire;

  // Pick the next writer after the last one granted
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int unsigned k = NumWriters; k >= 1; k--) begin
      logic [GrantW-1:0] candidate;
      candidate = last_grant_q + GrantW'(k);
      if (wr_aw_valid_i[candidate]) begin
        pick_valid = 1'b1;
        pick = candidate;
      end
    end
  end

  // A burst's last beat ends its grant when it enters the write buffer
  assign aw_fire     = m_axi_awvalid_o && m_axi_awready_i;
  assign w_last_fire = w_take && wr_w_last_i[grant_q];

  // Hold the grant for the address and every beat of one burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_enable_q <= 1'b0;
      locked_q       <= 1'b0;
      grant_q        <= '0;
      last_grant_q   <= GrantW'(NumWriters - 1);
      aw_done_q      <= 1'b0;
      w_done_q       <= 1'b0;
    end else begin
      ready_enable_q <= 1'b1;
      if (!locked_q) begin
        if (pick_valid) begin
          locked_q     <= 1'b1;
          grant_q      <= pick;
          last_grant_q <= pick;
          aw_done_q    <= 1'b0;
          w_done_q     <= 1'b0;
        end
      end else begin
        if (aw_fire) begin
          aw_done_q <= 1'b1;
        end
        if (w_last_fire) begin
          w_done_q <= 1'b1;
        end
        if ((aw_done_q || aw_fire) && (w_done_q || w_last_fire)) begin
          locked_q <= 1'b0;
        end
      end
    end
  end

  // Write address and data of the granted writer
  assign m_axi_awid_o    = AxiIdW'(grant_q) + AxiIdW'(1'b1);
  assign m_axi_awaddr_o  = wr_aw_addr_i[grant_q];
  assign m_axi_awlen_o   = wr_aw_len_i[grant_q];
  assign m_axi_awsize_o  = Size8Bytes;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = CacheBufferable;
  assign m_axi_awprot_o  = '0;
  assign m_axi_awvalid_o = locked_q && !aw_done_q && wr_aw_valid_i[grant_q];
  assign m_axi_wstrb_o   = '1;

  // Write buffer of two beats. The granted writer's beat is registered here,
  // so the beat select and the grant multiplexer end in flops and not at the
  // port. Two entries keep one beat per clock without passing WREADY back to
  // the writers in the same clock.
  localparam int unsigned WBufDepth = 2;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic                last;
  } w_entry_t;

  w_entry_t [WBufDepth-1:0] w_buf_q;
  logic                     w_head_q;
  logic     [          1:0] w_count_q;
  logic                     w_room;
  logic                     w_pop;
  logic                     w_tail;

  assign w_room = w_count_q != 2'(WBufDepth);
  assign w_take = locked_q && !w_done_q && wr_w_valid_i[grant_q] && w_room;
  assign w_pop  = m_axi_wvalid_o && m_axi_wready_i;
  assign w_tail = w_head_q + 1'(w_count_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_head_q  <= 1'b0;
      w_count_q <= '0;
    end else begin
      w_head_q  <= w_head_q ^ w_pop;
      w_count_q <= w_count_q + 2'(w_take) - 2'(w_pop);
    end
  end

  // Store beats, contents need no reset
  always_ff @(posedge clk_i) begin
    if (w_take) begin
      w_buf_q[w_tail] <= '{data: wr_w_data_i[grant_q], last: wr_w_last_i[grant_q]};
    end
  end

  assign m_axi_wvalid_o = w_count_q != '0;
  assign m_axi_wdata_o  = w_buf_q[w_head_q].data;
  assign m_axi_wlast_o  = w_buf_q[w_head_q].last;

  always_comb begin
    wr_aw_ready_o = '0;
    wr_w_ready_o = '0;
    wr_aw_ready_o[grant_q] = locked_q && !aw_done_q && m_axi_awready_i;
    wr_w_ready_o[grant_q] = locked_q && !w_done_q && w_room;
  end

  // Route write responses by ID from a register, responses to other IDs are
  // discarded. The writers take every response, so BREADY needs no feedback
  // and the response decode starts from flops.
  logic [NumWriters-1:0] b_valid_q;
  logic [           1:0] b_resp_q;

  assign m_axi_bready_o = ready_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= '0;
      b_resp_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < NumWriters; i++) begin
        b_valid_q[i] <= m_axi_bvalid_i && m_axi_bready_o && m_axi_bid_i == AxiIdW'(i + 1);
      end
      b_resp_q <= m_axi_bresp_i;
    end
  end

  assign wr_b_valid_o    = b_valid_q;
  assign b_resp_o        = b_resp_q;

  // Command reads
  assign m_axi_arid_o    = ReadId;
  assign m_axi_araddr_o  = rd_ar_addr_i;
  assign m_axi_arlen_o   = 8'(RecordBeats - 1);
  assign m_axi_arsize_o  = Size8Bytes;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arcache_o = CacheBufferable;
  assign m_axi_arprot_o  = '0;
  assign m_axi_arvalid_o = rd_ar_valid_i;
  assign rd_ar_ready_o   = m_axi_arready_i;
  assign m_axi_rready_o  = ready_enable_q;
  assign rd_r_valid_o    = m_axi_rvalid_i && m_axi_rready_o && m_axi_rid_i == ReadId;
  assign r_data_o        = m_axi_rdata_i;
  assign r_resp_o        = m_axi_rresp_i;
  assign r_last_o        = m_axi_rlast_i;

  `BUL_ASSERT(AwValidHeld, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                           (m_axi_awaddr_o) && $stable(m_axi_awid_o), clk_i, rst_ni)
  `BUL_ASSERT(WValidHeld, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                          (m_axi_wdata_o), clk_i, rst_ni)
  `BUL_ASSERT(ArValidHeld, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                           (m_axi_araddr_o), clk_i, rst_ni)
  `BUL_ASSERT(WBufInRange, w_count_q <= 2'(WBufDepth), clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(AwValidKnown, m_axi_awvalid_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(WValidKnown, m_axi_wvalid_o, clk_i, rst_ni)

endmodule
