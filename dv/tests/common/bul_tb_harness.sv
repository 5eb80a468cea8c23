// Top-level testbench harness

module bul_tb_harness #(
    parameter longint MaxCycles = 64'd20_000_000
);
  timeunit 1ns; timeprecision 1ps;

  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;
  longint watchdog_limit = MaxCycles;

  bul_fe_if fe_if (.clk(clk));
  bul_axil_if axil_if (.clk(clk));
  bul_axi_if axi_if (.clk(clk));

  assign fe_if.rst_n   = rst_n;
  assign axil_if.rst_n = rst_n;
  assign axi_if.rst_n  = rst_n;

  // Generate the 98.208 MHz clock
  always #5.09 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) begin
      $display("harness: watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Apply reset for a number of clocks, released after a rising edge
  task automatic reset(int clocks = 8);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Assert reset asynchronously between edges
  task automatic reset_async(int clocks = 5);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    repeat (clocks) @(posedge clk);
    #3;
    rst_n = 1'b1;
  endtask

  // Start high and fall at once, so the asynchronous reset sees an edge
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end
  initial fe_if.time_mark = 1'b0;

  bul_baseband u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fe_valid_i      (fe_if.fe_valid),
      .fe_sample_i     (fe_if.fe_sample),
      .fe_gain_o       (fe_if.fe_gain),
      .time_mark_i     (fe_if.time_mark),
      .pps_o           (fe_if.pps),
      .s_axil_awaddr_i (axil_if.awaddr),
      .s_axil_awprot_i (axil_if.awprot),
      .s_axil_awvalid_i(axil_if.awvalid),
      .s_axil_awready_o(axil_if.awready),
      .s_axil_wdata_i  (axil_if.wdata),
      .s_axil_wstrb_i  (axil_if.wstrb),
      .s_axil_wvalid_i (axil_if.wvalid),
      .s_axil_wready_o (axil_if.wready),
      .s_axil_bresp_o  (axil_if.bresp),
      .s_axil_bvalid_o (axil_if.bvalid),
      .s_axil_bready_i (axil_if.bready),
      .s_axil_araddr_i (axil_if.araddr),
      .s_axil_arprot_i (axil_if.arprot),
      .s_axil_arvalid_i(axil_if.arvalid),
      .s_axil_arready_o(axil_if.arready),
      .s_axil_rdata_o  (axil_if.rdata),
      .s_axil_rresp_o  (axil_if.rresp),
      .s_axil_rvalid_o (axil_if.rvalid),
      .s_axil_rready_i (axil_if.rready),
      .m_axi_awid_o    (axi_if.awid),
      .m_axi_awaddr_o  (axi_if.awaddr),
      .m_axi_awlen_o   (axi_if.awlen),
      .m_axi_awsize_o  (axi_if.awsize),
      .m_axi_awburst_o (axi_if.awburst),
      .m_axi_awcache_o (axi_if.awcache),
      .m_axi_awprot_o  (axi_if.awprot),
      .m_axi_awvalid_o (axi_if.awvalid),
      .m_axi_awready_i (axi_if.awready),
      .m_axi_wdata_o   (axi_if.wdata),
      .m_axi_wstrb_o   (axi_if.wstrb),
      .m_axi_wlast_o   (axi_if.wlast),
      .m_axi_wvalid_o  (axi_if.wvalid),
      .m_axi_wready_i  (axi_if.wready),
      .m_axi_bid_i     (axi_if.bid),
      .m_axi_bresp_i   (axi_if.bresp),
      .m_axi_bvalid_i  (axi_if.bvalid),
      .m_axi_bready_o  (axi_if.bready),
      .m_axi_arid_o    (axi_if.arid),
      .m_axi_araddr_o  (axi_if.araddr),
      .m_axi_arlen_o   (axi_if.arlen),
      .m_axi_arsize_o  (axi_if.arsize),
      .m_axi_arburst_o (axi_if.arburst),
      .m_axi_arcache_o (axi_if.arcache),
      .m_axi_arprot_o  (axi_if.arprot),
      .m_axi_arvalid_o (axi_if.arvalid),
      .m_axi_arready_i (axi_if.arready),
      .m_axi_rid_i     (axi_if.rid),
      .m_axi_rdata_i   (axi_if.rdata),
      .m_axi_rresp_i   (axi_if.rresp),
      .m_axi_rlast_i   (axi_if.rlast),
      .m_axi_rvalid_i  (axi_if.rvalid),
      .m_axi_rready_o  (axi_if.rready),
      .irq_o           (fe_if.irq)
  );

  // Port invariants, checked on the pin reset
  bul_port_checks u_port_checks (
      .clk    (clk),
      .rst_n  (rst_n),
      .axil_if(axil_if),
      .axi_if (axi_if),
      .fe_if  (fe_if)
  );
endmodule
