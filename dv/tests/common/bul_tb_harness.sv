// Top-level testbench harness

// Device path for hierarchical references, the same in every copy of the combined build
`ifdef BUL_TB_COMBINED
`define BUL_TB_DUT bul_tb_top.u_device.g_device.u_dut
`else
`define BUL_TB_DUT g_device.u_dut
`endif
`define BUL_TB_BUFFER `BUL_TB_DUT.u_capture_buffer
`define BUL_TB_REGION(r) `BUL_TB_BUFFER.u_regions.gen_region[r]
`define BUL_TB_LATCH `BUL_TB_DUT.u_search_scheduler.u_latch
`define BUL_TB_FFT `BUL_TB_DUT.u_fft

// Close a parked capture as a finished one, from the locals of finish_region
`define BUL_TB_FINISH_REGION(r) \
  begin \
    `BUL_TB_REGION(r).region_state_q = bul_pkg::RegionValid; \
    `BUL_TB_REGION(r).region_owners_q = '0; \
    `BUL_TB_REGION(r).time_tag_q = time_tag_ms; \
    `BUL_TB_REGION(r).wrap_q = wrap_offset; \
  end

// Count of harnesses that the run selected
package bul_tb_harness_pkg;
  int selected_count = 0;
endpackage

module bul_tb_harness #(
    parameter longint MaxCycles = 64'd20_000_000,
    parameter bit     Device    = 1'b0
);
  localparam int BackdoorLatchClocks = 400_000;
  localparam logic [31:0] BackdoorParkMs = 32'h4000_0000;
  timeunit 1ns; timeprecision 1ps;

  // Follow the clock of the one device in every copy of the combined build, so
  // that all the tests' clock edges share a single trigger in the simulator
`ifdef BUL_TB_COMBINED
  wire  clk = bul_tb_top.u_device.device_clk;
  logic device_clk = 1'b0;
`else
  logic clk = 1'b0;
`endif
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

  // Check whether +test names the enclosing module without its tb_ prefix
  function automatic bit chosen();
    string wanted;
    return $value$plusargs(
        "test=%s", wanted
    ) && {"tb_", wanted} == enclosing_module(
        $sformatf("%m")
    );
  endfunction

  // Give the test the device's interfaces, or the one idle set in the copies not chosen.
  // Keep a single idle set for the whole build, because Verilator compares every member
  // of every instance of an interface type at each evaluation once any virtual interface
  // of that type is waited on.
`ifdef BUL_TB_COMBINED
  if (Device) begin : g_idle
    logic idle_clk = 1'b0;
    bul_fe_if idle_fe_if (.clk(idle_clk));
    bul_axil_if idle_axil_if (.clk(idle_clk));
    bul_axi_if idle_axi_if (.clk(idle_clk));
  end
  function automatic virtual bul_fe_if test_fe_if();
    if (chosen()) return bul_tb_top.u_device.g_device.device_fe_if;
    return bul_tb_top.u_device.g_idle.idle_fe_if;
  endfunction
  function automatic virtual bul_axil_if test_axil_if();
    if (chosen()) return bul_tb_top.u_device.g_device.device_axil_if;
    return bul_tb_top.u_device.g_idle.idle_axil_if;
  endfunction
  function automatic virtual bul_axi_if test_axi_if();
    if (chosen()) return bul_tb_top.u_device.g_device.device_axi_if;
    return bul_tb_top.u_device.g_idle.idle_axi_if;
  endfunction
  virtual bul_fe_if   fe_if = test_fe_if();
  virtual bul_axil_if axil_if = test_axil_if();
  virtual bul_axi_if  axi_if = test_axi_if();
`else
  virtual bul_fe_if   fe_if = g_device.device_fe_if;
  virtual bul_axil_if axil_if = g_device.device_axil_if;
  virtual bul_axi_if  axi_if = g_device.device_axi_if;
`endif

  initial begin
    test_name = enclosing_module($sformatf("%m"));
    if (chosen()) begin
      selected = 1'b1;
      bul_tb_harness_pkg::selected_count++;
      if ($value$plusargs("max_cycles=%d", watchdog_limit)) begin
        $display("harness: watchdog limit %0d clocks", watchdog_limit);
      end
    end
  end

  // Wait until this copy is chosen
  //
  // Every copy waits on the one shared count, so that the combined build keeps
  // a single trigger for all the tests' waits instead of one for each harness.
  task automatic wait_selected();
    while (!selected) @(bul_tb_harness_pkg::selected_count);
  endtask

  // Run the 98.208 MHz clock of the chosen copy only, so the others cost nothing
  initial begin
    #0;
    if (selected) begin
`ifdef BUL_TB_COMBINED
      forever #5.09 bul_tb_top.u_device.device_clk = ~bul_tb_top.u_device.device_clk;
`else
      forever #5.09 clk = ~clk;
`endif
    end
  end

`ifdef BUL_TB_COMBINED
  // Pass the reset of the chosen copy to the device
  always @(rst_n) if (selected && !Device) bul_tb_top.u_device.rst_n = rst_n;
`endif

  always @(posedge clk) begin
    if (selected) cycle <= cycle + 1;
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

  // Probe the FFT's input valid and first sample at its ports
  function automatic logic [1:0] fft_input();
    return {`BUL_TB_FFT.in_first_i, `BUL_TB_FFT.in_valid_i};
  endfunction

  // Capture-buffer backdoor
  localparam int BufferWordAddrW = $clog2(bul_pkg::SegmentWords);
  int backdoor_fills = 0;

  // Write one word of a buffer segment through its SRAM model
  function automatic void buffer_write(int segment, int address, logic [63:0] word);
    logic [BufferWordAddrW-1:0] index;
    index = BufferWordAddrW'(address);
    case (segment)
      0: `BUL_TB_BUFFER.gen_segment[0].u_sram.backdoor_write(index, word);
      1: `BUL_TB_BUFFER.gen_segment[1].u_sram.backdoor_write(index, word);
      2: `BUL_TB_BUFFER.gen_segment[2].u_sram.backdoor_write(index, word);
      3: `BUL_TB_BUFFER.gen_segment[3].u_sram.backdoor_write(index, word);
      4: `BUL_TB_BUFFER.gen_segment[4].u_sram.backdoor_write(index, word);
      5: `BUL_TB_BUFFER.gen_segment[5].u_sram.backdoor_write(index, word);
      6: `BUL_TB_BUFFER.gen_segment[6].u_sram.backdoor_write(index, word);
      7: `BUL_TB_BUFFER.gen_segment[7].u_sram.backdoor_write(index, word);
      8: `BUL_TB_BUFFER.gen_segment[8].u_sram.backdoor_write(index, word);
      9: `BUL_TB_BUFFER.gen_segment[9].u_sram.backdoor_write(index, word);
      10: `BUL_TB_BUFFER.gen_segment[10].u_sram.backdoor_write(index, word);
      11: `BUL_TB_BUFFER.gen_segment[11].u_sram.backdoor_write(index, word);
      12: `BUL_TB_BUFFER.gen_segment[12].u_sram.backdoor_write(index, word);
      13: `BUL_TB_BUFFER.gen_segment[13].u_sram.backdoor_write(index, word);
      14: `BUL_TB_BUFFER.gen_segment[14].u_sram.backdoor_write(index, word);
      15: `BUL_TB_BUFFER.gen_segment[15].u_sram.backdoor_write(index, word);
      default: $display("harness: no buffer segment %0d", segment);
    endcase
  endfunction

  // Read one word of a buffer segment through its SRAM model
  function automatic logic [63:0] buffer_read(int segment, int address);
    logic [BufferWordAddrW-1:0] index;
    index = BufferWordAddrW'(address);
    case (segment)
      0: return `BUL_TB_BUFFER.gen_segment[0].u_sram.backdoor_read(index);
      1: return `BUL_TB_BUFFER.gen_segment[1].u_sram.backdoor_read(index);
      2: return `BUL_TB_BUFFER.gen_segment[2].u_sram.backdoor_read(index);
      3: return `BUL_TB_BUFFER.gen_segment[3].u_sram.backdoor_read(index);
      4: return `BUL_TB_BUFFER.gen_segment[4].u_sram.backdoor_read(index);
      5: return `BUL_TB_BUFFER.gen_segment[5].u_sram.backdoor_read(index);
      6: return `BUL_TB_BUFFER.gen_segment[6].u_sram.backdoor_read(index);
      7: return `BUL_TB_BUFFER.gen_segment[7].u_sram.backdoor_read(index);
      8: return `BUL_TB_BUFFER.gen_segment[8].u_sram.backdoor_read(index);
      9: return `BUL_TB_BUFFER.gen_segment[9].u_sram.backdoor_read(index);
      10: return `BUL_TB_BUFFER.gen_segment[10].u_sram.backdoor_read(index);
      11: return `BUL_TB_BUFFER.gen_segment[11].u_sram.backdoor_read(index);
      12: return `BUL_TB_BUFFER.gen_segment[12].u_sram.backdoor_read(index);
      13: return `BUL_TB_BUFFER.gen_segment[13].u_sram.backdoor_read(index);
      14: return `BUL_TB_BUFFER.gen_segment[14].u_sram.backdoor_read(index);
      15: return `BUL_TB_BUFFER.gen_segment[15].u_sram.backdoor_read(index);
      default: return 'x;
    endcase
  endfunction

  // Read word w of a region in capture order, the oldest word first
  function automatic logic [63:0] region_read(int region, int word);
    int words, physical;
    bul_pkg::region_status_t status;
    status = `BUL_TB_DUT.region_status[region];
    words = int'(status.num_segments) * bul_pkg::SegmentWords;
    physical = (word + int'(status.wrap_offset) / bul_pkg::SamplesPerWord) % words;
    return buffer_read(
        (int'(`BUL_TB_BUFFER.u_regions.first_q[region]) +
                        physical / bul_pkg::SegmentWords) % bul_pkg::NumSegments,
        physical % bul_pkg::SegmentWords
    );
  endfunction

  // Check that a region waits for the park start and has not begun to write
  function automatic bit parked(int region);
    case (region)
      0: return `BUL_TB_REGION(0).start_ms_q == BackdoorParkMs && !`BUL_TB_REGION(0).started_q;
      1: return `BUL_TB_REGION(1).start_ms_q == BackdoorParkMs && !`BUL_TB_REGION(1).started_q;
      2: return `BUL_TB_REGION(2).start_ms_q == BackdoorParkMs && !`BUL_TB_REGION(2).started_q;
      3: return `BUL_TB_REGION(3).start_ms_q == BackdoorParkMs && !`BUL_TB_REGION(3).started_q;
      default: return 1'b0;
    endcase
  endfunction

  // Make a parked region valid with its time tag and wrap offset
  function automatic void finish_region(int region, logic [31:0] time_tag_ms,
                                        logic [bul_pkg::BufferAddrW-1:0] wrap_offset);
    case (region)
      0: `BUL_TB_FINISH_REGION(0)
      1: `BUL_TB_FINISH_REGION(1)
      2: `BUL_TB_FINISH_REGION(2)
      3: `BUL_TB_FINISH_REGION(3)
      default: $display("harness: no region %0d", region);
    endcase
  endfunction

  // Fill a parked region by backdoor with words in capture order and make it valid
  //
  // The test parks the region first with a snapshot command whose start is
  // BackdoorParkMs, so that the RTL takes the segments, drops the regions that
  // overlap them and refuses them if a job owns them, exactly as for a real
  // capture, but never writes. The words then go straight into the SRAM models
  // and the region closes as a finished capture with the given time tag. A ring
  // holds its oldest word at wrap_words. With latch set, the channel latch of
  // the region is taken from the next measurement epoch, as after an RTL
  // capture, and the task returns once it is written.
  task automatic backdoor_region(int region, logic [31:0] time_tag_ms,
                                 const ref logic [63:0] words[$], input int wrap_words = 0,
                                 input bit latch = 1'b1);
    bul_pkg::region_status_t status;
    int first_segment, total, waited;
    @(negedge clk);
    status = `BUL_TB_DUT.region_status[region];
    first_segment = int'(`BUL_TB_BUFFER.u_regions.first_q[region]);
    total = int'(status.num_segments) * bul_pkg::SegmentWords;

    // Check that the region is parked and the words fit it
    if (!rst_n || status.state != bul_pkg::RegionCapturing || !parked(
            region
        ) || words.size() != total || wrap_words < 0 || wrap_words >= total) begin
      $display("harness: backdoor fill of region %0d refused: state %0d, %0d words for %0d",
               region, status.state, words.size(), total);
      $display("TEST FAILED");
      $finish;
      return;
    end

    // Write the words and close the region in one step between clock edges
    for (int w = 0; w < total; w++) begin
      int physical;
      physical = (w + wrap_words) % total;
      buffer_write((first_segment + physical / bul_pkg::SegmentWords) % bul_pkg::NumSegments,
                   physical % bul_pkg::SegmentWords, words[w]);
    end
    finish_region(region, time_tag_ms,
                  (bul_pkg::BufferAddrW)'(wrap_words * bul_pkg::SamplesPerWord));
    `BUL_TB_LATCH.latched_q[region] = 1'b0;
    if (latch) `BUL_TB_LATCH.pending_q[region] = 1'b1;
    backdoor_fills++;
    $display("harness: region %0d filled by backdoor, %0d words from segment %0d, time tag %0d",
             region, total, first_segment, time_tag_ms);

    // Wait for the channel latch, which follows an RTL capture as well
    if (latch) begin
      waited = 0;
      while (!`BUL_TB_LATCH.latched_q[region] && waited < BackdoorLatchClocks) begin
        @(posedge clk);
        waited++;
      end
      if (!`BUL_TB_LATCH.latched_q[region]) begin
        $display("harness: channel latch of region %0d not written within %0d clocks", region,
                 BackdoorLatchClocks);
        $display("TEST FAILED");
        $finish;
      end
      $display("harness: channel latch of region %0d written after %0d clocks", region, waited);
    end
  endtask

  // Device, its interfaces and the port invariants
  if (HasDevice) begin : g_device
    bul_fe_if device_fe_if (.clk(clk));
    bul_axil_if device_axil_if (.clk(clk));
    bul_axi_if device_axi_if (.clk(clk));

    assign device_fe_if.rst_n   = rst_n;
    assign device_axil_if.rst_n = rst_n;
    assign device_axi_if.rst_n  = rst_n;
    initial device_fe_if.time_mark = 1'b0;

    bul_baseband u_dut (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .fe_valid_i      (device_fe_if.fe_valid),
        .fe_sample_i     (device_fe_if.fe_sample),
        .fe_gain_o       (device_fe_if.fe_gain),
        .time_mark_i     (device_fe_if.time_mark),
        .pps_o           (device_fe_if.pps),
        .s_axil_awaddr_i (device_axil_if.awaddr),
        .s_axil_awprot_i (device_axil_if.awprot),
        .s_axil_awvalid_i(device_axil_if.awvalid),
        .s_axil_awready_o(device_axil_if.awready),
        .s_axil_wdata_i  (device_axil_if.wdata),
        .s_axil_wstrb_i  (device_axil_if.wstrb),
        .s_axil_wvalid_i (device_axil_if.wvalid),
        .s_axil_wready_o (device_axil_if.wready),
        .s_axil_bresp_o  (device_axil_if.bresp),
        .s_axil_bvalid_o (device_axil_if.bvalid),
        .s_axil_bready_i (device_axil_if.bready),
        .s_axil_araddr_i (device_axil_if.araddr),
        .s_axil_arprot_i (device_axil_if.arprot),
        .s_axil_arvalid_i(device_axil_if.arvalid),
        .s_axil_arready_o(device_axil_if.arready),
        .s_axil_rdata_o  (device_axil_if.rdata),
        .s_axil_rresp_o  (device_axil_if.rresp),
        .s_axil_rvalid_o (device_axil_if.rvalid),
        .s_axil_rready_i (device_axil_if.rready),
        .m_axi_awid_o    (device_axi_if.awid),
        .m_axi_awaddr_o  (device_axi_if.awaddr),
        .m_axi_awlen_o   (device_axi_if.awlen),
        .m_axi_awsize_o  (device_axi_if.awsize),
        .m_axi_awburst_o (device_axi_if.awburst),
        .m_axi_awcache_o (device_axi_if.awcache),
        .m_axi_awprot_o  (device_axi_if.awprot),
        .m_axi_awvalid_o (device_axi_if.awvalid),
        .m_axi_awready_i (device_axi_if.awready),
        .m_axi_wdata_o   (device_axi_if.wdata),
        .m_axi_wstrb_o   (device_axi_if.wstrb),
        .m_axi_wlast_o   (device_axi_if.wlast),
        .m_axi_wvalid_o  (device_axi_if.wvalid),
        .m_axi_wready_i  (device_axi_if.wready),
        .m_axi_bid_i     (device_axi_if.bid),
        .m_axi_bresp_i   (device_axi_if.bresp),
        .m_axi_bvalid_i  (device_axi_if.bvalid),
        .m_axi_bready_o  (device_axi_if.bready),
        .m_axi_arid_o    (device_axi_if.arid),
        .m_axi_araddr_o  (device_axi_if.araddr),
        .m_axi_arlen_o   (device_axi_if.arlen),
        .m_axi_arsize_o  (device_axi_if.arsize),
        .m_axi_arburst_o (device_axi_if.arburst),
        .m_axi_arcache_o (device_axi_if.arcache),
        .m_axi_arprot_o  (device_axi_if.arprot),
        .m_axi_arvalid_o (device_axi_if.arvalid),
        .m_axi_arready_i (device_axi_if.arready),
        .m_axi_rid_i     (device_axi_if.rid),
        .m_axi_rdata_i   (device_axi_if.rdata),
        .m_axi_rresp_i   (device_axi_if.rresp),
        .m_axi_rlast_i   (device_axi_if.rlast),
        .m_axi_rvalid_i  (device_axi_if.rvalid),
        .m_axi_rready_o  (device_axi_if.rready),
        .irq_o           (device_fe_if.irq)
    );

    // Port invariants, checked on the pin reset
    bul_port_checks u_port_checks (
        .clk    (clk),
        .rst_n  (rst_n),
        .axil_if(device_axil_if),
        .axi_if (device_axi_if),
        .fe_if  (device_fe_if)
    );
  end
endmodule
