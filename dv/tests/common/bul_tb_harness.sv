// Top-level testbench harness

// Count of harnesses that the run selected
package bul_tb_harness_pkg;
  int selected_count = 0;
endpackage

module bul_tb_harness #(
    parameter longint MaxCycles = 64'd20_000_000,
    parameter bit     Device    = 1'b0
);
  timeunit 1ns; timeprecision 1ps;

  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;
  longint watchdog_limit = MaxCycles;
  bit     selected = 1'b0;
  string  test_name;

  // The combined build holds one device, in the harness that bul_tb_top names u_device
`ifdef BUL_TB_COMBINED
  localparam bit HasDevice = Device;
`else
  localparam bit HasDevice = 1'b1;
`endif

  bul_fe_if fe_if (.clk(clk));
  bul_axil_if axil_if (.clk(clk));
  bul_axi_if axi_if (.clk(clk));

  assign fe_if.rst_n   = rst_n;
  assign axil_if.rst_n = rst_n;
  assign axi_if.rst_n  = rst_n;

  // Name the module that holds this harness as u_harness, or return an empty string
  function automatic string enclosing_module(string path);
    string parts[$];
    int start;
    start = 0;
    for (int k = 0; k <= path.len(); k++) begin
      if (k == path.len() || path[k] == ".") begin
        parts.push_back(path.substr(start, k - 1));
        start = k + 1;
      end
    end
    for (int k = 1; k < parts.size(); k++) if (parts[k] == "u_harness") return parts[k-1];
    return "";
  endfunction

  // Select this copy when +test names the enclosing module without its tb_ prefix
  initial begin
    string wanted;
    test_name = enclosing_module($sformatf("%m"));
    if ($value$plusargs("test=%s", wanted) && {"tb_", wanted} == test_name) begin
      selected = 1'b1;
      bul_tb_harness_pkg::selected_count++;
      if ($value$plusargs("max_cycles=%d", watchdog_limit)) begin
        $display("harness: watchdog limit %0d clocks", watchdog_limit);
      end
    end
  end

  // Run the 98.208 MHz clock of the selected copy only, so the others cost nothing
  initial begin
    #0;
    if (selected) begin
      forever begin
        #5.09 clk = ~clk;
`ifdef BUL_TB_COMBINED
        bul_tb_top.u_device.clk = clk;
`endif
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (selected && cycle >= watchdog_limit) begin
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
    #0;
    if (selected) begin
      rst_n = 1'b1;
      #1 rst_n = 1'b0;
    end
  end
  initial fe_if.time_mark = 1'b0;

  if (HasDevice) begin : g_device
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
  end

`ifdef BUL_TB_COMBINED
  if (!HasDevice) begin : g_link
    // Drive the shared device from the selected copy
    always @* begin
      if (selected) begin
        bul_tb_top.u_device.rst_n = rst_n;
        bul_tb_top.u_device.fe_if.fe_valid = fe_if.fe_valid;
        bul_tb_top.u_device.fe_if.fe_sample = fe_if.fe_sample;
        bul_tb_top.u_device.fe_if.time_mark = fe_if.time_mark;
        bul_tb_top.u_device.axil_if.awaddr = axil_if.awaddr;
        bul_tb_top.u_device.axil_if.awprot = axil_if.awprot;
        bul_tb_top.u_device.axil_if.awvalid = axil_if.awvalid;
        bul_tb_top.u_device.axil_if.wdata = axil_if.wdata;
        bul_tb_top.u_device.axil_if.wstrb = axil_if.wstrb;
        bul_tb_top.u_device.axil_if.wvalid = axil_if.wvalid;
        bul_tb_top.u_device.axil_if.bready = axil_if.bready;
        bul_tb_top.u_device.axil_if.araddr = axil_if.araddr;
        bul_tb_top.u_device.axil_if.arprot = axil_if.arprot;
        bul_tb_top.u_device.axil_if.arvalid = axil_if.arvalid;
        bul_tb_top.u_device.axil_if.rready = axil_if.rready;
        bul_tb_top.u_device.axi_if.awready = axi_if.awready;
        bul_tb_top.u_device.axi_if.wready = axi_if.wready;
        bul_tb_top.u_device.axi_if.bid = axi_if.bid;
        bul_tb_top.u_device.axi_if.bresp = axi_if.bresp;
        bul_tb_top.u_device.axi_if.bvalid = axi_if.bvalid;
        bul_tb_top.u_device.axi_if.arready = axi_if.arready;
        bul_tb_top.u_device.axi_if.rid = axi_if.rid;
        bul_tb_top.u_device.axi_if.rdata = axi_if.rdata;
        bul_tb_top.u_device.axi_if.rresp = axi_if.rresp;
        bul_tb_top.u_device.axi_if.rlast = axi_if.rlast;
        bul_tb_top.u_device.axi_if.rvalid = axi_if.rvalid;
      end
    end

    // Return the device outputs
    assign fe_if.fe_gain = bul_tb_top.u_device.fe_if.fe_gain;
    assign fe_if.pps = bul_tb_top.u_device.fe_if.pps;
    assign fe_if.irq = bul_tb_top.u_device.fe_if.irq;
    assign axil_if.awready = bul_tb_top.u_device.axil_if.awready;
    assign axil_if.wready = bul_tb_top.u_device.axil_if.wready;
    assign axil_if.bresp = bul_tb_top.u_device.axil_if.bresp;
    assign axil_if.bvalid = bul_tb_top.u_device.axil_if.bvalid;
    assign axil_if.arready = bul_tb_top.u_device.axil_if.arready;
    assign axil_if.rdata = bul_tb_top.u_device.axil_if.rdata;
    assign axil_if.rresp = bul_tb_top.u_device.axil_if.rresp;
    assign axil_if.rvalid = bul_tb_top.u_device.axil_if.rvalid;
    assign axi_if.awid = bul_tb_top.u_device.axi_if.awid;
    assign axi_if.awaddr = bul_tb_top.u_device.axi_if.awaddr;
    assign axi_if.awlen = bul_tb_top.u_device.axi_if.awlen;
    assign axi_if.awsize = bul_tb_top.u_device.axi_if.awsize;
    assign axi_if.awburst = bul_tb_top.u_device.axi_if.awburst;
    assign axi_if.awcache = bul_tb_top.u_device.axi_if.awcache;
    assign axi_if.awprot = bul_tb_top.u_device.axi_if.awprot;
    assign axi_if.awvalid = bul_tb_top.u_device.axi_if.awvalid;
    assign axi_if.wdata = bul_tb_top.u_device.axi_if.wdata;
    assign axi_if.wstrb = bul_tb_top.u_device.axi_if.wstrb;
    assign axi_if.wlast = bul_tb_top.u_device.axi_if.wlast;
    assign axi_if.wvalid = bul_tb_top.u_device.axi_if.wvalid;
    assign axi_if.bready = bul_tb_top.u_device.axi_if.bready;
    assign axi_if.arid = bul_tb_top.u_device.axi_if.arid;
    assign axi_if.araddr = bul_tb_top.u_device.axi_if.araddr;
    assign axi_if.arlen = bul_tb_top.u_device.axi_if.arlen;
    assign axi_if.arsize = bul_tb_top.u_device.axi_if.arsize;
    assign axi_if.arburst = bul_tb_top.u_device.axi_if.arburst;
    assign axi_if.arcache = bul_tb_top.u_device.axi_if.arcache;
    assign axi_if.arprot = bul_tb_top.u_device.axi_if.arprot;
    assign axi_if.arvalid = bul_tb_top.u_device.axi_if.arvalid;
    assign axi_if.rready = bul_tb_top.u_device.axi_if.rready;
  end
`endif
endmodule
