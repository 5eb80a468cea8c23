// Capture-buffer backdoor top-level test

module tb_top_backdoor;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [63:0] FeSeed = 64'd2024;
  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [31:0] CaptureBase = 32'h0010_0000;
  localparam int RingRegion = 0;
  localparam int RingSegment = 0;
  localparam int SnapshotRegion = 1;
  localparam int SnapshotSegment = 4;
  localparam int FilledSnapshotRegion = 2;
  localparam int FilledSnapshotSegment = 8;
  localparam int FilledRingRegion = 3;
  localparam int FilledRingSegment = 12;
  localparam longint SnapshotStartMs = 2;
  localparam int RegionWords = 1024;
  localparam int FreezeAfterMs = 11;

  bul_tb_harness #(.MaxCycles(64'd4_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  int errors = 0;
  int checks = 0;
  int capture_outs = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_backdoor: %s", message);
    end
  endfunction

  // Compare every word of a region, in capture order, with the reference capture from a ms
  function automatic int compare_with_reference(int region, longint first_ms, string what);
    int mismatches;
    mismatches = 0;
    for (int w = 0; w < RegionWords; w++) begin
      logic [63:0] seen, expected;
      seen = u_harness.region_read(region, w);
      expected = ref_model.region_word(first_ms, w);
      if (seen !== expected) begin
        mismatches++;
        if (mismatches <= 5)
          $display(
              "ERROR top_backdoor: %s word %0d is %016h, expected %016h", what, w, seen, expected
          );
      end
    end
    $display("top_backdoor: %s: %0d words compared with the reference capture, %0d differ", what,
             RegionWords, mismatches);
    return mismatches;
  endfunction

  // Compare two segments word for word as the SRAM models hold them
  function automatic int compare_segments(int first, int second, string what);
    int mismatches;
    mismatches = 0;
    for (int a = 0; a < RegionWords; a++) begin
      if (u_harness.buffer_read(first, a) !== u_harness.buffer_read(second, a)) begin
        mismatches++;
        if (mismatches <= 5)
          $display(
              "ERROR top_backdoor: %s address %0d is %016h, RTL capture %016h",
              what,
              a,
              u_harness.buffer_read(
                  second, a
              ),
              u_harness.buffer_read(
                  first, a
              )
          );
      end
    end
    $display("top_backdoor: %s: %0d addresses compared with the RTL capture, %0d differ", what,
             RegionWords, mismatches);
    return mismatches;
  endfunction

  // Compare the status registers of a filled region with those of its RTL capture
  task automatic compare_status(int filled, int captured, string what);
    bit [31:0] seen, expected;
    for (int offset = 16'h0C; offset <= 16'h14; offset += 4) begin
      axil.read(host.region_reg(filled, 16'(offset)), seen);
      axil.read(host.region_reg(captured, 16'(offset)), expected);
      check(seen == expected, $sformatf(
            "%s register +0x%02h reads %08h, the RTL capture %08h", what, offset, seen, expected));
    end
  endtask

  // Stream a region to host memory and return its words
  task automatic capture_out(int region, output bit [63:0] words[$]);
    command_t command;
    result_record_t record;
    int first;
    bit [31:0] address;
    capture_outs++;
    address = CaptureBase + 32'(capture_outs) * 32'h0001_0000;
    first = host.received[host.RingResult].size();
    command = '0;
    command.opcode = CmdCaptureOut;
    command.command_id = 16'(16'h0D00 + capture_outs);
    command.search_region = RegionW'(region);
    command.capture_words = 32'(RegionWords);
    command.capture_address = 64'(address);
    host.push_command(command);
    host.wait_records(host.RingResult, first + 1, 400000);
    words.delete();
    if (host.received[host.RingResult].size() != first + 1) begin
      check(0, $sformatf("no capture-out record for region %0d", region));
      return;
    end
    record = result_record_t'(host.received[host.RingResult][first]);
    check(record.header.flags == 8'(ResultOk) && record.last_of_command, $sformatf(
          "capture-out of region %0d ends with status %0d", region, record.header.flags));
    for (int w = 0; w < RegionWords; w++) words.push_back(mem.read_word(address + 32'(w * 8)));
  endtask

  // Compare the capture-out streams of a filled region and its RTL capture
  task automatic compare_capture_out(int filled, int captured, string what);
    bit [63:0] seen[$], expected[$];
    int mismatches;
    capture_out(filled, seen);
    capture_out(captured, expected);
    mismatches = 0;
    foreach (expected[w]) if (w >= seen.size() || seen[w] !== expected[w]) mismatches++;
    check(seen.size() == RegionWords && mismatches == 0, $sformatf(
          "%s capture-out differs from the RTL capture in %0d of %0d words",
          what,
          mismatches,
          RegionWords
          ));
    $display("top_backdoor: %s: capture-out of %0d words compared with the RTL capture, %0d differ",
             what, RegionWords, mismatches);
  endtask

  initial begin
    bit ok;
    bit [31:0] ring_tag, ring_wrap, value;
    logic [63:0] ring_words[$];
    logic [63:0] snapshot_words[$];
    u_harness.wait_selected();
    fe = new(u_harness.fe_if, FeSeed);
    ref_model = new();
    scenario = new(fe, ref_model);
    scenario.default_scenario();
    fe.start_gap = 400;

    axil = new(u_harness.axil_if, 64'd21);
    mem = new(u_harness.axi_if, 64'd22);
    host = new(axil, mem, 64'd23);
    axil.idle();
    ref_model.configure_dfe(fe.three_bit, scenario.if_freq, scenario.requant_shift);
    fork
      mem.run();
      fe.run();
    join_none
    u_harness.reset();
    repeat (2) @(posedge u_harness.clk);

    // Configure the DFE before the first sample arrives
    axil.max_delay = 0;
    axil.write(host.RegDfeControl, (32'(scenario.requant_shift) << 8) | 32'(fe.three_bit));
    axil.write(host.RegIfFreq, scenario.if_freq);
    axil.max_delay = 3;
    check(fe.sample_index == 0, "front-end samples arrived before the DFE was configured");
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 5);
    fork
      host.consume(host.RingResult);
    join_none

    // Capture a ring and a snapshot region through the RTL
    $display(
        "top_backdoor: capturing a ring in region %0d and a snapshot from ms %0d in region %0d",
        RingRegion, SnapshotStartMs, SnapshotRegion);
    host.region_command(RingRegion, RingSegment, 1, RegionCmdRing);
    host.region_command(SnapshotRegion, SnapshotSegment, 1, RegionCmdSnapshot,
                        32'(SnapshotStartMs));
    host.wait_region(SnapshotRegion, RegionValid, 14 * 98208, ok);
    check(ok, "snapshot region did not become valid");
    while (fe.sample_index < longint'(FreezeAfterMs) * 16368) @(posedge u_harness.clk);
    host.region_command(RingRegion, RingSegment, 1, RegionCmdFreeze);
    host.wait_region(RingRegion, RegionValid, 3 * 98208, ok);
    check(ok, "ring region did not become valid after the freeze");
    axil.read(host.region_reg(RingRegion, 16'h10), ring_tag);
    axil.read(host.region_reg(RingRegion, 16'h14), ring_wrap);
    $display("top_backdoor: ring valid with time tag %0d and wrap offset %0d", ring_tag, ring_wrap);
    check(ring_wrap != 0 && ring_wrap % 16 == 0, $sformatf(
          "ring wrap offset %0d, expected a nonzero multiple of 16 after the wrap", ring_wrap));

    // Check the RTL captures against the reference chain
    ref_model.consume(fe.produced);
    check(ref_model.complete_ms() >= longint'(ring_tag) + 8, "reference capture is short");
    check(compare_with_reference(SnapshotRegion, SnapshotStartMs, "RTL snapshot") == 0,
          "the RTL snapshot differs from the reference capture");
    check(compare_with_reference(RingRegion, longint'(ring_tag), "RTL ring") == 0,
          "the RTL ring differs from the reference capture");

    // Fill a snapshot region by backdoor from the same stimulus and compare it
    for (int w = 0; w < RegionWords; w++)
    snapshot_words.push_back(ref_model.region_word(SnapshotStartMs, w));
    host.region_command(FilledSnapshotRegion, FilledSnapshotSegment, 1, RegionCmdSnapshot,
                        u_harness.BackdoorParkMs);
    u_harness.backdoor_region(FilledSnapshotRegion, 32'(SnapshotStartMs), snapshot_words);
    check(compare_segments(SnapshotSegment, FilledSnapshotSegment, "backdoor snapshot") == 0,
          "the backdoor snapshot differs from the RTL snapshot");
    compare_status(FilledSnapshotRegion, SnapshotRegion, "backdoor snapshot");

    // Fill a ring region with the same time tag and wrap offset and compare it
    for (int w = 0; w < RegionWords; w++)
    ring_words.push_back(ref_model.region_word(longint'(ring_tag), w));
    host.region_command(FilledRingRegion, FilledRingSegment, 1, RegionCmdSnapshot,
                        u_harness.BackdoorParkMs);
    u_harness.backdoor_region(FilledRingRegion, ring_tag, ring_words, int'(ring_wrap) / 16);
    check(compare_segments(RingSegment, FilledRingSegment, "backdoor ring") == 0,
          "the backdoor ring differs from the RTL ring");
    compare_status(FilledRingRegion, RingRegion, "backdoor ring");

    // Read the filled regions through the design and compare the streams
    compare_capture_out(FilledSnapshotRegion, SnapshotRegion, "backdoor snapshot");
    compare_capture_out(FilledRingRegion, RingRegion, "backdoor ring");
    axil.read(host.region_reg(FilledRingRegion, 16'h0C), value);
    check(value[1:0] == 2'(RegionValid) && value[6:4] == 0, $sformatf(
          "backdoor ring status %08h after its capture-out", value));

    errors += axil.errors + mem.protocol_errors + ref_model.errors;
    $display("top_backdoor: %0d checks, %0d backdoor fills", checks, u_harness.backdoor_fills);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
