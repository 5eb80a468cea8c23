// Ring record rate and full-load top-level test

module tb_top_ring_rate;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [31:0] MeasBase = 32'h0003_0000;
  localparam bit [31:0] DumpBase = 32'h0004_0000;
  localparam bit [31:0] CaptureBase = 32'h0010_0000;
  localparam bit [15:0] SearchGeneration = 16'd41;
  localparam int Region = 1;
  localparam int RegionMs = 2;
  localparam int CaptureWords = 1024;
  localparam int Channels = 24;
  localparam int WorstLatency = 40;
  localparam int LoadMs = 6;


  bul_tb_harness #(.MaxCycles(64'd8_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard boards[4];
  int errors = 0;
  int checks = 0;
  longint now = 0;
  bit [31:0] dropped_base[4];

  // Clock of every write address, last data beat and response, by ID
  longint aw_clock[16][$];
  longint wlast_clock[16][$];
  longint b_clock[16][$];
  bit [3:0] aw_order[$];
  int wlast_count = 0;

  always @(posedge u_harness.clk) if (u_harness.selected) begin
    now++;
    if (u_harness.axi_if.awvalid && u_harness.axi_if.awready) begin
      aw_clock[u_harness.axi_if.awid].push_back(now);
      aw_order.push_back(u_harness.axi_if.awid);
    end
    if (u_harness.axi_if.wvalid && u_harness.axi_if.wready && u_harness.axi_if.wlast) begin
      wlast_count++;
      wlast_clock[aw_order[wlast_count-1]].push_back(now);
    end
    if (u_harness.axi_if.bvalid && u_harness.axi_if.bready)
      b_clock[u_harness.axi_if.bid].push_back(now);
  end

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_ring_rate: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  task automatic read_ring(int ring, int offset, output bit [31:0] value);
    axil.read(host.ring_reg(ring, 16'(offset)), value);
  endtask

  task automatic write_ring(int ring, int offset, bit [31:0] value);
    axil.write(host.ring_reg(ring, 16'(offset)), value);
  endtask

  // Enable channels on one start sample with 1 ms dumps
  task automatic enable_channels(bit [15:0] generation);
    for (int c = 0; c < Channels; c++) begin
      axil.write(host.chan_reg(16'h2000, c, 16'h08), 32'h0);
      axil.write(host.chan_reg(16'h2000, c, 16'h0C), 32'h0);
      axil.write(host.chan_reg(16'h2000, c, 16'h10), 32'h2000_0000);
      axil.write(host.chan_reg(16'h2000, c, 16'h00), 32'h1 | (32'(c) << 8));
    end
    axil.write(host.RegCommit, 32'(generation));
  endtask

  task automatic disable_channels(bit [15:0] generation);
    for (int c = 0; c < Channels; c++) axil.write(host.chan_reg(16'h2000, c, 16'h00), 32'h0);
    axil.write(host.RegCommit, 32'(generation));
  endtask

  // Index of the first run of bursts of one ID, from a given burst on, with no gap above a bound
  function automatic int find_run(int id, int from, int count, longint max_gap);
    int start;
    start = from;
    for (int k = from + 1; k < aw_clock[id].size(); k++) begin
      if (aw_clock[id][k] - aw_clock[id][k-1] > max_gap) start = k;
      else if (k - start + 1 >= count) return start;
    end
    return -1;
  endfunction

  // Report the clocks per record over a run of bursts against the stated rate
  // R(L) = min(1/10, 4 / (L + 16)), L the longest response latency of the run
  task automatic report_rate(string ring, int id, int from, int count);
    int start;
    longint latency;
    real measured, stated;
    start = find_run(id, from, count, 4000);
    measured = -1.0;
    latency = 0;
    if (start >= 0) begin
      measured = real'(aw_clock[id][start+count-1] - aw_clock[id][start]) / real'(count - 1);
      for (int k = start; k < start + count; k++)
      if (k < b_clock[id].size() && k < wlast_clock[id].size() &&
          b_clock[id][k] - wlast_clock[id][k] > latency)
        latency = b_clock[id][k] - wlast_clock[id][k];
    end
    stated = real'(latency + 16) / 4.0;
    if (stated < 10.0) stated = 10.0;
    $display(
        "top_ring_rate: %s ring: %0d records in a row at %0.1f clocks per record, latency up to %0d clocks, stated at most %0.1f",
        ring, count, measured, latency, stated);
    check(measured > 0.0, $sformatf("%s ring wrote no run of %0d records", ring, count));
    check(measured <= stated, $sformatf(
          "%s ring: %0.1f clocks per record, the document states at most %0.1f at latency %0d",
          ring,
          measured,
          stated,
          latency
          ));
  endtask

  // Hold a ring full so that its FIFO fills, then release it and time the drain
  task automatic hold_ring(int ring, output bit [31:0] producer);
    host.consumer_run[ring] = 0;
    clocks(3000);
    host.service(ring);
    read_ring(ring, 16'h10, producer);
    write_ring(ring, 16'h0C, 32'h0);
    write_ring(ring, 16'h14, producer - (32'h1 << host.ring_size_log2[ring]));
    write_ring(ring, 16'h0C, 32'h1);
  endtask

  task automatic release_ring(int ring, string name, bit [31:0] producer, int backlog);
    int from;
    from = aw_clock[ring].size();
    write_ring(ring, 16'h14, producer);
    host.ring_consumer[ring] = producer;
    clocks(5000);
    report_rate(name, ring, from, backlog);
    fork
      host.consume(ring);
    join_none
  endtask

  function automatic command_t capture_out(bit [15:0] id);
    command_t command;
    command = '0;
    command.opcode = CmdCaptureOut;
    command.command_id = id;
    command.search_region = RegionW'(Region);
    command.capture_words = 32'(CaptureWords);
    command.capture_address = 64'(CaptureBase);
    return command;
  endfunction

  function automatic command_t cold_search(bit [15:0] id);
    command_t command;
    command = '0;
    command.opcode = CmdSearchCold;
    command.command_id = id;
    command.prn_mask = 32'h0000_0040;
    command.search_region = RegionW'(Region);
    command.verify_region = RegionW'(Region);
    command.verify_enable = 1;
    command.search_start_ms = 0;
    command.search_length_ms = 2;
    command.verify_start_ms = 4;
    command.verify_length_ms = 2;
    command.k_ms = 1;
    command.n = 2;
    command.verify_k_ms = 1;
    command.verify_n = 1;
    return command;
  endfunction

  task automatic check_ring(int ring, string what);
    bit [31:0] dropped, next_sequence;
    foreach (host.received[ring][r]) void'(boards[ring].check_header(host.received[ring][r]));
    read_ring(ring, 16'h1C, dropped);
    dropped -= dropped_base[ring];
    read_ring(ring, 16'h20, next_sequence);
    boards[ring].check_drops(longint'(dropped), longint'(next_sequence));
    check(dropped == 0 && boards[ring].gaps == 0, $sformatf(
          "%s lost records: DROPPED %0d, %0d numbers missing", what, dropped, boards[ring].gaps));
    $display("top_ring_rate: %s: %0d records, DROPPED %0d, SEQUENCE %0d", what,
             host.received[ring].size(), dropped, next_sequence);
  endtask

  // Measurement epochs, dumps, a search and a capture-out at once
  task automatic full_load();
    bit [31:0] value, epochs_before, epochs_after;
    int results, capture_records, mismatches;
    bit last_seen;
    $display("top_ring_rate: %0d channels, 1 ms dumps and epochs, a search and a capture-out",
             Channels);
    mem.ready_percent = 70;
    mem.valid_percent = 80;
    host.consumer_run = '{0, 0, 0, 0};
    clocks(5000);
    for (int n = 1; n < 4; n++) host.service(n);
    host.setup_ring(host.RingResult, ResultBase, 5);
    host.setup_ring(host.RingMeas, MeasBase, 7);
    host.setup_ring(host.RingDump, DumpBase, 7);
    for (int n = 1; n < 4; n++) begin
      read_ring(n, 16'h20, value);
      boards[n].restart(longint'(value));
      host.received[n].delete();
      read_ring(n, 16'h1C, dropped_base[n]);
    end
    host.service_min = '{0, 100, 100, 100};
    host.service_max = '{0, 3000, 3000, 3000};
    fork
      host.consume(host.RingResult);
      host.consume(host.RingMeas);
      host.consume(host.RingDump);
    join_none
    read_ring(host.RingMeas, 16'h24, epochs_before);
    axil.write(host.RegEpochPeriod, 32'd1);
    axil.write(host.RegTbControl, 32'h1);
    clocks(98208);
    host.push_command(cold_search(16'h0E01));
    host.push_command(capture_out(16'h0E02));
    clocks(LoadMs * 98208);

    // Stop the sources and drain
    axil.write(host.RegTbControl, 32'h0);
    disable_channels(16'd44);
    clocks(2 * 98208);
    host.consumer_run = '{0, 0, 0, 0};
    clocks(5000);
    for (int n = 1; n < 4; n++) host.service(n);
    check_ring(host.RingResult, "result ring under full load");
    check_ring(host.RingMeas, "measurement ring under full load");
    check_ring(host.RingDump, "dump ring under full load");
    read_ring(host.RingMeas, 16'h24, epochs_after);
    check(epochs_after == epochs_before, $sformatf(
          "%0d measurement epochs dropped under full load", epochs_after - epochs_before));
    check(host.received[host.RingMeas].size() >= LoadMs * Channels, $sformatf(
          "%0d measurement records in %0d ms", host.received[host.RingMeas].size(), LoadMs));
    check(host.received[host.RingDump].size() >= LoadMs * Channels, $sformatf(
          "%0d dump records in %0d ms", host.received[host.RingDump].size(), LoadMs));

    // The search finished and the capture equals the reference
    results = 0;
    capture_records = 0;
    last_seen = 0;
    foreach (host.received[host.RingResult][r]) begin
      result_record_t record;
      record = result_record_t'(host.received[host.RingResult][r]);
      if (record.command_id == 16'h0E01) begin
        results++;
        check(record.header.flags == 8'(ResultOk), $sformatf(
              "search record status %0d", record.header.flags));
        if (record.last_of_command) last_seen = 1;
      end else if (record.command_id == 16'h0E02) begin
        capture_records++;
        check(record.header.flags == 8'(ResultOk), $sformatf(
              "capture-out status %0d", record.header.flags));
      end
    end
    check(results > 0 && last_seen, $sformatf(
          "the search wrote %0d records and %0s its last", results, last_seen ? "" : "not"));
    check(capture_records == 1, $sformatf("%0d capture-out records", capture_records));
    mismatches = 0;
    for (int w = 0; w < CaptureWords; w++)
      if (mem.read_word(CaptureBase + 32'(w * 8)) !== ref_model.region_word(RegionMs, w))
        mismatches++;
    check(mismatches == 0, $sformatf("%0d capture words differ under full load", mismatches));
    $display("top_ring_rate: search wrote %0d records, capture-out %0d words", results,
             CaptureWords);
  endtask

  initial begin
    bit ok;
    int first;
    bit [31:0] producer;
    u_harness.wait_selected();
    fe = new(u_harness.fe_if, 64'd91);
    ref_model = new();
    scenario = new(fe, ref_model);
    scenario.default_scenario();
    fe.start_gap = 400;
    axil = new(u_harness.axil_if, 64'd92);
    mem = new(u_harness.axi_if, 64'd93);
    host = new(axil, mem, 64'd94);
    boards[0] = new("command ring", RecordResult);
    boards[1] = new("result ring", RecordResult);
    boards[2] = new("measurement ring", RecordMeasurement);
    boards[3] = new("dump ring", RecordDump);
    ref_model.configure_dfe(fe.three_bit, scenario.if_freq, scenario.requant_shift);
    axil.idle();
    fork
      mem.run();
      fe.run();
    join_none
    u_harness.reset(6);
    axil.max_delay = 0;
    axil.write(host.RegDfeControl, (32'(scenario.requant_shift) << 8) | 32'(fe.three_bit));
    axil.write(host.RegIfFreq, scenario.if_freq);
    axil.max_delay = 3;
    check(fe.samples_since_reset == 0, "samples arrived before the DFE was configured");

    // Capture the region for the load case, set up the search bank and the rings
    host.region_command(Region, 4, 1, RegionCmdSnapshot, 32'(RegionMs));
    axil.write(host.RegSearchThreshold, 32'(scenario.cfg.threshold_factor));
    axil.write(host.RegSearchFine,
               32'(scenario.cfg.fine_step_hz) | (32'(scenario.cfg.fine_steps) << 16));
    axil.write(host.RegSearchColdRange, 32'(scenario.cfg.cold_range_hz));
    axil.write(host.RegCommit, 32'(SearchGeneration));
    host.setup_ring(host.RingCommand, CmdBase, 4);
    host.setup_ring(host.RingResult, ResultBase, 5);
    host.setup_ring(host.RingMeas, MeasBase, 6);
    host.setup_ring(host.RingDump, DumpBase, 6);
    host.service_min = '{0, 20, 20, 20};
    host.service_max = '{0, 200, 200, 200};
    fork
      host.consume(host.RingResult);
      host.consume(host.RingMeas);
      host.consume(host.RingDump);
    join_none

    // Time the rings with every response at the worst latency and no backpressure
    mem.min_latency   = WorstLatency;
    mem.max_latency   = WorstLatency;
    mem.ready_percent = 100;
    mem.valid_percent = 100;
    enable_channels(16'd42);
    axil.write(host.RegEpochPeriod, 32'd1);
    axil.write(host.RegTbControl, 32'h1);
    clocks(2 * 98208 + 5000);
    first = aw_clock[host.RingMeas].size();
    clocks(98208);
    report_rate("measurement", host.RingMeas, first, Channels);
    axil.write(host.RegTbControl, 32'h0);

    // Dump and result rings drain a backlog of one FIFO
    hold_ring(host.RingDump, producer);
    clocks(98208 + 5000);
    release_ring(host.RingDump, "dump", producer, 4);
    hold_ring(host.RingResult, producer);
    for (int i = 0; i < 4; i++) begin
      command_t command;
      command = '0;
      command.opcode = cmd_opcode_e'(8'h07);
      command.command_id = 16'(16'h0D00 + i);
      host.push_command(command);
    end
    clocks(20000);
    release_ring(host.RingResult, "result", producer, 4);
    host.wait_region(Region, RegionValid, 1500000, ok);
    check(ok, "region did not become valid");
    ref_model.consume(fe.produced);
    check(ref_model.load_region(RegionMs, 1), "reference capture is short");
    fe.keep_samples = 0;

    full_load();

    errors += axil.errors + mem.protocol_errors + ref_model.errors;
    foreach (boards[n]) errors += boards[n].errors;
    $display("top_ring_rate: %0d checks, %0d write bursts, most outstanding %0d", checks,
             mem.write_bursts, mem.max_outstanding);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
