// Search abort top-level test

module tb_top_search_abort;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [31:0] CaptureBase = 32'h0010_0000;
  localparam longint ReleaseBound = 8192;

  // A shadow write held behind a search bank copy: the copy of 200 clocks, 40 clocks behind
  // the scheduler's table reads, 20 clocks behind an earlier bank access, and the handshakes
  localparam longint HeldWriteBound = 200 + 40 + 20 + 8;
  localparam bit [15:0] SpareDataBits = 16'h1800 + 16'(31 * 16 + 8);

  bul_tb_harness #(.MaxCycles(64'd30_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  bit [31:0] time_tag;
  bit [15:0] generation = 16'd40;
  int errors = 0;
  int checks = 0;
  bit cycling;
  bit cycle_done;
  bit latch_busy[3];
  int latch_fills;
  logic [63:0] latch_words[$];

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_search_abort: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Read PRODUCER of the result ring
  task automatic result_count(output bit [31:0] count);
    axil.read(host.ring_reg(host.RingResult, 16'h10), count);
  endtask

  // Wait until the block has written a number of records of this command
  task automatic wait_written(bit [31:0] target, int max_clocks, output bit reached);
    bit [31:0] count;
    int waited;
    waited  = 0;
    reached = 0;
    while (waited < max_clocks) begin
      result_count(count);
      if (count >= target) begin
        reached = 1;
        return;
      end
      clocks(20);
      waited += 20;
    end
  endtask

  // Write ABORT and time the release of the region
  task automatic abort_and_time(string label);
    longint start, released;
    bit [31:0] value;
    axil.max_delay = 0;
    axil.write(host.RegAbort, 32'h1);
    start = u_harness.cycle;
    $display("top_search_abort: %s: ABORT written at %0t, clock %0d", label, $time, start);
    do
      axil.read(host.region_reg(scenario.region, 16'h0C), value);
    while (value[1:0] == 2'(RegionOwned) && u_harness.cycle - start < 40000);
    released = u_harness.cycle - start;
    axil.max_delay = 3;
    check(value[1:0] == 2'(RegionValid) && value[6:4] == 0, $sformatf(
          "%s: region state %0d owners %0d after the abort", label, value[1:0], value[6:4]));
    check(released <= ReleaseBound, $sformatf(
          "%s: region released %0d clocks after the abort write", label, released));
    $display("top_search_abort: %s: region released within %0d clocks of the abort write", label,
             released);
  endtask

  // Check that a command's records are a prefix of the prediction ending in the aborted record
  task automatic check_aborted(string label, int first, const ref result_record_t expected[$],
                               input int phase_hit);
    int count, last;
    result_record_t final_record;
    bit found;
    found = 0;
    for (int waited = 0; waited < 400000 && !found; waited += 1000) begin
      for (int r = first; r < host.received[host.RingResult].size(); r++) begin
        result_record_t record;
        record = result_record_t'(host.received[host.RingResult][r]);
        if (record.last_of_command) found = 1;
      end
      if (!found) clocks(1000);
    end
    check(found, $sformatf("%s: no final record", label));
    if (!found) return;
    count = host.received[host.RingResult].size() - first;
    last = first + count - 1;
    final_record = result_record_t'(host.received[host.RingResult][last]);
    check(final_record.header.flags == 8'(ResultAborted), $sformatf(
          "%s: final record status %0d", label, final_record.header.flags));
    for (int r = first; r < last; r++) begin
      result_record_t seen;
      seen = result_record_t'(host.received[host.RingResult][r]);
      if (r - first < expected.size()) begin
        result_record_t predicted;
        predicted = expected[r-first];
        predicted.last_of_command = 0;
        result_board.compare(host.received[host.RingResult][r], record_t'(predicted), $sformatf(
                             "%s record %0d", label, r - first));
      end else check(0, $sformatf("%s: more records than predicted before the abort", label));
    end
    begin
      int phase_seen;
      result_record_t previous;
      phase_seen = -1;
      if (count > 1) begin
        previous   = result_record_t'(host.received[host.RingResult][last-1]);
        phase_seen = int'(previous.phase);
      end
      $display(
          "top_search_abort: %s: %0d of %0d predicted records before the aborted record, last in phase %0d",
          label, count - 1, expected.size(), phase_seen);
      if (phase_hit >= 0) begin
        bit in_phase;
        // The abort fell in the phase when the next predicted record belongs to it
        in_phase = count - 1 < expected.size() && int'(expected[count-1].phase) == phase_hit;
        check(in_phase, $sformatf("%s: the abort did not fall in phase %0d", label, phase_hit));
      end
    end
  endtask

  // Commit the search bank again while the command reads its tables, hold a shadow write behind
  // the copy and check its response time. The words are written with their own values, so the
  // next command's bank is unchanged.
  task automatic commit_while_running(string label);
    longint committed, held;
    axil.max_delay = 0;
    axil.write(SpareDataBits, 32'h0);
    axil.write(host.RegCommit, 32'(generation));
    committed = u_harness.cycle;
    axil.write(SpareDataBits, 32'h0);
    held = u_harness.cycle - committed;
    axil.max_delay = 3;
    check(held <= HeldWriteBound, $sformatf(
          "%s: shadow write after a COMMIT answered %0d clocks after it, bound %0d",
          label,
          held,
          HeldWriteBound
          ));
    $display("top_search_abort: %s: shadow write after a COMMIT answered %0d clocks after it",
             label, held);
  endtask

  // Read PRODUCER of the result ring every few clocks until it reaches a count, and give the
  // clock at which it did
  task automatic time_written(bit [31:0] target, int max_clocks, output longint seen_clock);
    bit [31:0] count;
    longint start;
    start = u_harness.cycle;
    seen_clock = -1;
    axil.max_delay = 0;
    do begin
      result_count(count);
      if (count >= target) seen_clock = u_harness.cycle;
    end while (seen_clock < 0 && u_harness.cycle - start < max_clocks);
    axil.max_delay = 3;
  endtask

  // Run a whole command and compare every record with the reference model
  task automatic whole_command(string label, bit [15:0] command_id, output longint check_gap);
    result_record_t expected[$];
    bit [31:0] written_before;
    longint search_done, check_seen;
    int first, search_records;
    generation++;
    scenario.command.command_id = command_id;
    scenario.write_bank(host, generation);
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, generation,
                                 time_tag, expected);
    search_records = 0;
    foreach (expected[r]) search_records += expected[r].phase == 2'd0;
    first = host.received[host.RingResult].size();
    result_count(written_before);
    host.push_command(scenario.command);
    time_written(written_before + 32'(search_records - 1), 3_000_000, search_done);
    time_written(written_before + 32'(search_records), 3_000_000, check_seen);
    check_gap = check_seen - search_done;
    $display("top_search_abort: %s: last search record written %0d clocks after the one before it",
             label, check_gap);
    scenario.wait_last(host, first, 3_000_000);
    check(host.received[host.RingResult].size() == first + expected.size(), $sformatf(
          "%s: %0d records, expected %0d",
          label,
          host.received[host.RingResult].size() - first,
          expected.size()
          ));
    for (int r = first; r < host.received[host.RingResult].size(); r++)
      if (r - first < expected.size())
        result_board.compare(host.received[host.RingResult][r], record_t'(expected[r-first]),
                             $sformatf("%s record %0d", label, r - first));
  endtask

  // Make the other three regions valid by backdoor over and over, each as soon as its last
  // latch is stored, so that a channel latch is always pending or running. A latch goes ahead
  // of a read of the latch store, so the check phase of a command waits on its latch read.
  task automatic cycle_latches();
    int regions[3] = '{0, 2, 3};
    latch_fills = 0;
    cycle_done  = 0;
    foreach (latch_busy[i]) latch_busy[i] = 0;
    while (cycling) begin
      for (int i = 0; i < 3; i++) begin
        if (latch_busy[i] || !cycling) continue;
        host.region_command(regions[i], 12 + i, 1, RegionCmdSnapshot, u_harness.BackdoorParkMs);
        latch_busy[i] = 1;
        fork
          automatic int index = i;
          begin
            u_harness.backdoor_region(regions[index], 32'(scenario.start_ms), latch_words);
            latch_fills++;
            latch_busy[index] = 0;
          end
        join_none
      end
      @(posedge u_harness.clk);
    end
    while (latch_busy[0] || latch_busy[1] || latch_busy[2]) @(posedge u_harness.clk);
    cycle_done = 1;
  endtask

  // Keep channel latches coming from the end of the search phase on, so that the check phase
  // waits on its latch read, then abort in that wait
  task automatic abort_latch_wait(longint check_gap);
    result_record_t expected[$];
    bit [31:0] written_before, count;
    bit reached;
    int first, search_records;
    longint search_done;
    generation++;
    scenario.command.command_id = 16'hAB20;
    scenario.write_bank(host, generation);
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, generation,
                                 time_tag, expected);
    search_records = 0;
    foreach (expected[r]) search_records += expected[r].phase == 2'd0;
    check(expected.size() > search_records + 1 && expected[search_records].phase == 2'd1,
          "latch wait: the reference model predicts no check record");
    latch_words.delete();
    for (int w = 0; w < 1024; w++)
      latch_words.push_back(ref_model.region_word(scenario.start_ms, w));
    first = host.received[host.RingResult].size();
    result_count(written_before);
    host.push_command(scenario.command);

    // Start the latches two search records before the end of the search phase
    wait_written(written_before + 32'(search_records - 2), 3_000_000, reached);
    check(reached, "latch wait: the search phase did not reach its last pass");
    cycling = 1;
    fork
      cycle_latches();
    join_none
    $display(
        "top_search_abort: latch wait: latches of three other regions kept coming from search record %0d on",
        search_records - 2);

    // The last search record stays in the output stage until the first check record follows
    // it, so wait well past its normal time and see it held
    time_written(written_before + 32'(search_records - 1), 3_000_000, search_done);
    check(search_done >= 0, "latch wait: the search records were not written");
    clocks(int'(2 * check_gap) + 2_000);
    result_count(count);
    check(count == written_before + 32'(search_records - 1), $sformatf(
          "latch wait: %0d records after the last search record but one while latches kept coming",
          count - written_before - 32'(search_records - 1)
          ));
    $display(
        "top_search_abort: latch wait: the last search record still held %0d clocks after the one before it, %0d latches so far",
        u_harness.cycle - search_done, latch_fills);
    abort_and_time("latch wait");
    cycling = 0;
    check_aborted("latch wait", first, expected, 1);
    while (!cycle_done) @(posedge u_harness.clk);
    $display("top_search_abort: latch wait: %0d latches of the other regions stored in all",
             latch_fills);
  endtask

  // Check the abort-done interrupt, give the verdict and end the run
  task automatic finish();
    bit [31:0] value;
    axil.read(host.RegIrqStatus, value);
    check(value[13], "abort-done interrupt bit not set");
    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_search_abort: %0d checks, %0d records matched", checks, result_board.matched);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  endtask

  // Start a search, wait for a point in it, abort and check the outcome
  task automatic abort_search(string label, int phase_hit, int delay_clocks);
    result_record_t expected[$];
    bit [31:0] written_before;
    bit reached;
    int first, search_records, check_records;
    generation++;
    scenario.command.command_id = scenario.command.command_id + 16'd1;
    scenario.write_bank(host, generation);
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, generation,
                                 time_tag, expected);
    search_records = 0;
    check_records  = 0;
    foreach (expected[r]) begin
      search_records += expected[r].phase == 2'd0;
      check_records += expected[r].phase == 2'd1;
    end
    $display(
        "top_search_abort: %s: the reference predicts %0d search, %0d check and %0d verification records, %0d leakage frames",
        label, search_records, check_records, expected.size() - search_records - check_records,
        ref_model.search.leak_frames);
    first = host.received[host.RingResult].size();
    result_count(written_before);
    host.push_command(scenario.command);

    // Wait for the last record before the phase, then a little more
    if (phase_hit == 1) wait_written(written_before + 32'(search_records), 3_000_000, reached);
    else if (phase_hit == 2)
      wait_written(written_before + 32'(search_records + check_records), 3_000_000, reached);
    else reached = 1;
    check(reached, $sformatf("%s: the command never reached phase %0d", label, phase_hit));
    clocks(delay_clocks);
    if (phase_hit == 0) commit_while_running(label);
    abort_and_time(label);
    check_aborted(label, first, expected, phase_hit);
  endtask

  initial begin
    bit ok;
    bit [31:0] value;
    u_harness.wait_selected();
    fe = new(u_harness.fe_if, 64'd5151);
    ref_model = new();
    scenario = new(fe, ref_model);
    scenario.abort_scenario();
    fe.start_gap = 400;
    axil = new(u_harness.axil_if, 64'd51);
    mem = new(u_harness.axi_if, 64'd52);
    host = new(axil, mem, 64'd53);
    result_board = new("result ring", RecordResult);
    axil.idle();
    ref_model.configure_dfe(fe.three_bit, scenario.if_freq, scenario.requant_shift);
    fork
      mem.run();
      fe.run();
    join_none
    u_harness.reset();
    clocks(2);
    axil.max_delay = 0;
    axil.write(host.RegDfeControl, (32'(scenario.requant_shift) << 8) | 32'(fe.three_bit));
    axil.write(host.RegIfFreq, scenario.if_freq);
    axil.max_delay = 3;
    check(fe.sample_index == 0, "front-end samples arrived before the DFE was configured");
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 7);
    fork
      host.consume(host.RingResult);
    join_none

    // Capture the region
    $display("top_search_abort: capturing %0d ms in region %0d", 8 * scenario.num_segments,
             scenario.region);
    if ($test$plusargs("backdoor")) begin
      logic [63:0] words[$];
      words.delete();
      $display("top_search_abort: filling the region by backdoor");
      host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                          RegionCmdSnapshot, u_harness.BackdoorParkMs);
      check(scenario.prepare(), "reference capture is short");
      for (int w = 0; w < 1024 * scenario.num_segments; w++)
      words.push_back(ref_model.region_word(scenario.start_ms, w));
      u_harness.backdoor_region(scenario.region, 32'(scenario.start_ms), words);
    end else begin
      host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                          RegionCmdSnapshot, 32'(scenario.start_ms));
      host.wait_region(scenario.region, RegionValid,
                       int'(scenario.samples_needed() / 16368 + 2) * 98208, ok);
      check(ok, "region did not become valid");
    end
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    ref_model.consume(fe.produced);
    check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
          "reference capture is short");
    fe.keep_samples = 0;

    // Abort in a wait of the check phase on a latch read, between two whole commands
    if ($test$plusargs("latch_wait")) begin
      longint gap, gap_after;
      whole_command("before the latch wait", 16'hAB1F, gap);
      abort_latch_wait(gap);
      whole_command("after the latch wait", 16'hAB21, gap_after);
      finish();
    end

    // Abort in a leakage pass of the check phase, when no Sum reads the buffer
    abort_search("check phase", 1, 1500);

    // Abort a capture-out transfer in mid-stream
    begin
      command_t command;
      int first;
      result_record_t expected[$];
      command = '0;
      command.opcode = CmdCaptureOut;
      command.command_id = 16'hAB0C;
      command.search_region = RegionW'(scenario.region);
      command.capture_words = 32'(1024 * scenario.num_segments);
      command.capture_address = 64'(CaptureBase);
      mem.ready_percent = 20;
      first = host.received[host.RingResult].size();
      host.push_command(command);
      begin
        int waited = 0;
        int bursts;
        bursts = mem.write_bursts;
        while (mem.write_bursts < bursts + 4 && waited < 600000) begin
          clocks(10);
          waited += 10;
        end
      end
      abort_and_time("capture-out");
      check_aborted("capture-out", first, expected, -1);
      mem.ready_percent = 70;
    end

    // Abort in the search and verification phases, while Sums read the buffer
    abort_search("search phase", 0, 30000);
    abort_search("verification phase", 2, 3000);

    // Run the whole command once more, so an abort leaves nothing behind
    begin
      result_record_t expected[$];
      int first;
      generation++;
      scenario.command.command_id = 16'hAB10;
      scenario.write_bank(host, generation);
      ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, generation,
                                   time_tag, expected);
      first = host.received[host.RingResult].size();
      host.push_command(scenario.command);
      scenario.wait_last(host, first, 3_000_000);
      check(host.received[host.RingResult].size() == first + expected.size(), $sformatf(
            "whole command after the aborts: %0d records, expected %0d",
            host.received[host.RingResult].size() - first,
            expected.size()
            ));
      for (int r = first; r < host.received[host.RingResult].size(); r++)
      if (r - first < expected.size())
        result_board.compare(host.received[host.RingResult][r], record_t'(expected[r-first]),
                             $sformatf("whole command record %0d", r - first));
    end
    finish();
  end
endmodule
