// Host AXI4-Lite slave

`include "bul_assert.svh"

module bul_host_axil_slave
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

    output logic                 reg_wr_o,
    output logic                 reg_wr_waiting_o,
    output logic [AxilAddrW-1:0] reg_wr_held_addr_o,
    input  logic                 reg_wr_hold_i,
    output logic [AxilAddrW-1:0] reg_wr_addr_o,
    output logic [AxilDataW-1:0] reg_wr_data_o,
    output logic [          3:0] reg_wr_strb_o,
    input  logic                 reg_wr_error_i,
    output logic                 reg_rd_o,
    output logic [AxilAddrW-1:0] reg_rd_addr_o,
    input  logic                 reg_rd_done_i,
    input  logic [AxilDataW-1:0] reg_rd_data_i,
    input  logic                 reg_rd_error_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  logic                 ready_enable_q;
  logic                 aw_held_q;
  logic [AxilAddrW-1:0] aw_addr_q;
  logic                 w_held_q;
  logic [AxilDataW-1:0] w_data_q;
  logic [          3:0] w_strb_q;
  logic                 bvalid_q;
  logic [          1:0] bresp_q;
  logic                 rd_held_q;
  logic                 rd_busy_q;
  logic [AxilAddrW-1:0] ar_addr_q;
  logic                 rvalid_q;
  logic [AxilDataW-1:0] rdata_q;
  logic [          1:0] rresp_q;

  // Keep every ready low in reset and in the first clock after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_enable_q <= 1'b0;
    end else begin
      ready_enable_q <= 1'b1;
    end
  end

  assign s_axil_awready_o = ready_enable_q && !aw_held_q && !bvalid_q;
  assign s_axil_wready_o  = ready_enable_q && !w_held_q && !bvalid_q;
  assign s_axil_arready_o = ready_enable_q && !rd_busy_q;

  // Perform the write once address and data are both held and the part that
  // owns the address lets it through. The write fields
  // are gated by the write so that they leave through logic that synthesis
  // can buffer, because they fan out to every shadow bank.
  assign reg_wr_o         = aw_held_q && w_held_q && !bvalid_q && !reg_wr_hold_i;
  assign reg_wr_addr_o    = reg_wr_o ? aw_addr_q : '0;
  assign reg_wr_data_o    = reg_wr_o ? w_data_q : '0;
  assign reg_wr_strb_o    = reg_wr_o ? w_strb_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RespOkay;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
      if (reg_wr_o) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        bvalid_q  <= 1'b1;
        bresp_q   <= reg_wr_error_i ? RespSlverr : RespOkay;
      end else if (bvalid_q && s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign reg_wr_waiting_o   = aw_held_q && w_held_q && !bvalid_q;
  assign reg_wr_held_addr_o = aw_addr_q;

  // Hold the read address one clock, then wait for the read pipeline
  assign reg_rd_o           = rd_held_q;
  assign reg_rd_addr_o      = ar_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_held_q <= 1'b0;
      rd_busy_q <= 1'b0;
      ar_addr_q <= '0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= RespOkay;
    end else begin
      rd_held_q <= s_axil_arvalid_i && s_axil_arready_o;
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        rd_busy_q <= 1'b1;
        ar_addr_q <= s_axil_araddr_i;
      end
      if (reg_rd_done_i) begin
        rvalid_q <= 1'b1;
        rdata_q  <= reg_rd_error_i ? '0 : reg_rd_data_i;
        rresp_q  <= reg_rd_error_i ? RespSlverr : RespOkay;
      end else if (rvalid_q && s_axil_rready_i) begin
        rvalid_q  <= 1'b0;
        rd_busy_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o  = bresp_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o  = rdata_q;
  assign s_axil_rresp_o  = rresp_q;

  // Protocol checks
  `BUL_ASSERT(BValidHeld, bvalid_q && !s_axil_bready_i |=> bvalid_q, clk_i, rst_ni)
  `BUL_ASSERT(RValidHeld, rvalid_q && !s_axil_rready_i |=> rvalid_q && $stable(rdata_q), clk_i,
              rst_ni)
  `BUL_ASSERT(OneReadAtATime, !(rd_held_q && rvalid_q), clk_i, rst_ni)
  `BUL_ASSERT(DoneOnlyWhileBusy, reg_rd_done_i |-> rd_busy_q && !rvalid_q, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(BValidKnown, bvalid_q, clk_i, rst_ni)

endmodule
