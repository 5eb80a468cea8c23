// Abort with a queued command top-level test

module tb_top_abort_queued;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [15:0] Generation = 16'd61;
  localparam int SecondRegion = 2;
  localparam int SecondSegment = 8;
  localparam int AbortAhead = 5000;
  localparam longint ReleaseBound = 8192;

  bul_tb_harness #(.MaxCycles(64'd30_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_abort_queued: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Read PRODUCER of the result ring
  task automatic result_count(output bit [31:0] count);
    axil.read(host.ring_reg(host.RingResult, 16'h10), count);
  endtask

  // Park a region and fill it by backdoor with the reference capture
  task automatic fill(int region, int first_segment);
    logic [63:0] words[$];
    host.region_command(region, first_segment, scenario.num_segments, RegionCmdSnapshot,
                        u_harness.BackdoorParkMs);
    for (int w = 0; w < 1024 * scenario.num_segments; w++)
      words.push_back(ref_model.region_word(scenario.start_ms, w));
    u_harness.backdoor_region(region, 32'(scenario.start_ms), words);
  endtask

  // Write ABORT and time the release of the first command's region
  task automatic abort_and_time();
    longint start, released;
    bit [31:0] value;
    axil.max_delay = 0;
    axil.write(host.RegAbort, 32'h1);
    start = u_harness.cycle;
    do
      axil.read(host.region_reg(scenario.region, 16'h0C), value);
    while (value[1:0] == 2'(RegionOwned) && u_harness.cycle - start < 40000);
    released = u_harness.cycle - start;
    axil.max_delay = 3;
    check(value[1:0] == 2'(RegionValid) && value[6:4] == 0, $sformatf(
          "region %0d state %0d owners %0d after the abort", scenario.region, value[1:0], value[6:4]
          ));
    check(released <= ReleaseBound, $sformatf(
          "region %0d released %0d clocks after the abort write, bound %0d",
          scenario.region,
          released,
          ReleaseBound
          ));
    $display("top_abort_queued: region %0d released within %0d clocks of the abort write",
             scenario.region, released);
  endtask

  initial begin
    bit [31:0] time_tag, produced, status;
    result_record_t expected_first[$], expected_second[$];
    command_t first_command, second_command;
    int first, first_count;
    longint start, duration;
    bit found;
    u_harness.wait_selected();
    fe = new(u_harness.fe_if, 64'd6161);
    ref_model = new();
    scenario = new(fe, ref_model);

    // Two PRNs at K = 4 ms, N = 4, each verified over 8 blocks in its own pass
    scenario.benchmark_scenario(2, 4, 8, 1018);
    scenario.start_ms = 2;
    fe.start_gap = 400;
    axil = new(u_harness.axil_if, 64'd91);
    mem = new(u_harness.axi_if, 64'd92);
    host = new(axil, mem, 64'd93);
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
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 7);
    fork
      host.consume(host.RingResult);
    join_none

    // Fill two regions with the same capture, one for each command
    check(scenario.prepare(), "reference capture is short");
    fill(scenario.region, scenario.first_segment);
    fill(SecondRegion, SecondSegment);
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    fe.keep_samples = 0;
    scenario.write_bank(host, Generation);

    // Predict both commands and find the records of the first one's last pass
    first_command = scenario.command;
    first_command.command_id = 16'hAB51;
    second_command = scenario.command;
    second_command.command_id = 16'hAB52;
    second_command.search_region = RegionW'(SecondRegion);
    second_command.verify_region = RegionW'(SecondRegion);
    ref_model.search.run_command(first_command, scenario.cfg, scenario.assist, Generation, time_tag,
                                 expected_first);
    ref_model.search.run_command(second_command, scenario.cfg, scenario.assist, Generation,
                                 time_tag, expected_second);
    $display("top_abort_queued: the reference predicts %0d records for each command",
             expected_first.size());

    // Run the first command once alone and time it from its push to its last record
    begin
      command_t timing_command;
      result_record_t expected_timing[$];
      timing_command = first_command;
      timing_command.command_id = 16'hAB50;
      ref_model.search.run_command(timing_command, scenario.cfg, scenario.assist, Generation,
                                   time_tag, expected_timing);
      host.push_command(timing_command);
      start = u_harness.cycle;
      produced = 0;
      for (
          int waited = 0; waited < 6_000_000 && produced < 32'(expected_timing.size()); waited += 20
      ) begin
        clocks(20);
        result_count(produced);
      end
      duration = u_harness.cycle - start;
      scenario.wait_last(host, 0, 100_000);
      check(host.received[host.RingResult].size() == expected_timing.size(), $sformatf(
            "command alone wrote %0d records, expected %0d",
            host.received[host.RingResult].size(),
            expected_timing.size()
            ));
      foreach (host.received[host.RingResult][r])
      if (r < expected_timing.size())
        result_board.compare(host.received[host.RingResult][r], record_t'(expected_timing[r]),
                             $sformatf("command alone record %0d", r));
      first = host.received[host.RingResult].size();
      $display(
          "top_abort_queued: the command alone took %0d clocks from its push to its last record",
          duration);
    end

    // Queue both, then abort the first in its last pass, a little before it would end
    host.push_command(first_command);
    start = u_harness.cycle;
    host.push_command(second_command);
    clocks(int'(duration) - AbortAhead - int'(u_harness.cycle - start));
    result_count(produced);
    axil.read(host.RegSearchStatus, status);
    check(produced < 32'(first + expected_first.size()) && status[1], $sformatf(
          "the first command ended before the abort (%0d of %0d records, status %h)",
          produced - 32'(first),
          expected_first.size(),
          status
          ));
    $display(
        "top_abort_queued: ABORT %0d clocks before the first command would end, after %0d of its %0d records",
        AbortAhead, produced - 32'(first), expected_first.size());
    abort_and_time();

    // The first command ends in the aborted record after a prefix of its prediction
    found = 0;
    for (int waited = 0; waited < 400_000 && !found; waited += 1000) begin
      for (int r = first; r < host.received[host.RingResult].size(); r++) begin
        result_record_t record;
        record = result_record_t'(host.received[host.RingResult][r]);
        if (!found && record.last_of_command) begin
          found = 1;
          first_count = r + 1;
        end
      end
      if (!found) clocks(1000);
    end
    check(found, "no final record of the aborted command");
    if (found) begin
      result_record_t final_record;
      final_record = result_record_t'(host.received[host.RingResult][first_count-1]);
      check(
          final_record.command_id == first_command.command_id && final_record.header.flags == 8'(ResultAborted),
          $sformatf(
          "first command's final record: command %h status %0d, expected %h status %0d",
          final_record.command_id,
          final_record.header.flags,
          first_command.command_id,
          ResultAborted
          ));
      check(first_count - 1 - first < expected_first.size(), $sformatf(
            "aborted command wrote %0d records before its final one, all %0d predicted",
            first_count - 1 - first,
            expected_first.size()
            ));
      $display(
          "top_abort_queued: the aborted command wrote %0d of its %0d records before the aborted one",
          first_count - 1 - first, expected_first.size());
      for (int r = first; r < first_count - 1 && r - first < expected_first.size(); r++)
      result_board.compare(host.received[host.RingResult][r], record_t'(expected_first[r-first]),
                           $sformatf("aborted command record %0d", r - first));
    end else first_count = host.received[host.RingResult].size();

    // The queued command runs whole, every record as predicted
    scenario.wait_last(host, first_count, 6_000_000);
    clocks(2000);
    check(host.received[host.RingResult].size() == first_count + expected_second.size(), $sformatf(
          "queued command wrote %0d records, expected %0d",
          host.received[host.RingResult].size() - first_count,
          expected_second.size()
          ));
    for (int r = first_count; r < host.received[host.RingResult].size(); r++) begin
      void'(result_board.check_header(host.received[host.RingResult][r]));
      if (r - first_count < expected_second.size())
        result_board.compare(host.received[host.RingResult][r],
                             record_t'(expected_second[r-first_count]), $sformatf(
                             "queued command record %0d", r - first_count));
    end
    axil.read(host.region_reg(SecondRegion, 16'h0C), status);
    check(status[1:0] == 2'(RegionValid), $sformatf(
          "region %0d in state %0d after the queued command", SecondRegion, status[1:0]));
    axil.read(host.RegIrqStatus, status);
    check(status[13], "abort-done interrupt bit not set");

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_abort_queued: %0d checks, %0d records matched", checks, result_board.matched);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
