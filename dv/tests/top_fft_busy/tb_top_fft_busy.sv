// FFT load top-level test

module tb_top_fft_busy;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [63:0] FeSeed = 64'd9090;
  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [15:0] Generation = 16'd31;
  localparam real BusyTarget = 0.90;

  bul_tb_harness #(.MaxCycles(64'd80_000_000)) u_harness ();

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
      $display("ERROR top_fft_busy: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask


  initial begin
    bit ok, benchmark;
    bit [31:0] time_tag, busy, active;
    result_record_t expected[$];
    int confirmed;
    real ratio;
    u_harness.wait_selected();
    benchmark = $test$plusargs("benchmark");
    fe = new(u_harness.fe_if, FeSeed);
    ref_model = new();
    scenario = new(fe, ref_model);

    // Run the whole benchmark command, or a smoke run of two PRNs over 24 ms. The threshold
    // factors give 10^-4 per cell for N = 24 and N = 4.
    if (benchmark) scenario.benchmark_scenario(8, 24, 8, 497);
    else scenario.benchmark_scenario(2, 4, 2, 1018);
    scenario.start_ms = 2;
    fe.start_gap = 400;
    if (benchmark)
      $display("top_fft_busy: benchmark command, 8 PRNs, 96 ms search and 32 ms verification span");
    else
      $display(
          "top_fft_busy: SMOKE RUN, 2 PRNs, 16 ms search and 8 ms verification span; the 90%% target is measured by make fft-busy"
      );

    axil = new(u_harness.axil_if, 64'd71);
    mem = new(u_harness.axi_if, 64'd72);
    host = new(axil, mem, 64'd73);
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
    host.setup_ring(host.RingResult, ResultBase, 8);
    fork
      host.consume(host.RingResult);
    join_none

    // Capture the region
    $display("top_fft_busy: capturing %0d ms in region %0d from ms %0d", 8 * scenario.num_segments,
             scenario.region, scenario.start_ms);
    if ($test$plusargs("backdoor")) begin
      logic [63:0] words[$];
      words.delete();
      $display("top_fft_busy: filling the region by backdoor");
      host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                          RegionCmdSnapshot, u_harness.BackdoorParkMs);
      scenario.write_bank(host, Generation);
      check(scenario.prepare(), "reference capture is short");
      for (int w = 0; w < 1024 * scenario.num_segments; w++)
        words.push_back(ref_model.region_word(scenario.start_ms, w));
      u_harness.backdoor_region(scenario.region, 32'(scenario.start_ms), words);
    end else begin
      host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                          RegionCmdSnapshot, 32'(scenario.start_ms));
      scenario.write_bank(host, Generation);
      host.wait_region(scenario.region, RegionValid,
                       int'(scenario.samples_needed() / 16368 + 2) * 98208, ok);
      check(ok, "region did not become valid");
    end
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    ref_model.consume(fe.produced);
    check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
          "reference capture is short");
    fe.keep_samples = 0;
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, Generation,
                                 time_tag, expected);
    confirmed = 0;
    foreach (ref_model.search.verified[v]) confirmed += ref_model.search.verified[v].confirmed;
    $display(
        "top_fft_busy: reference model predicts %0d records, %0d candidates verified, %0d confirmed",
        expected.size(), ref_model.search.verified.size(), confirmed);

    // Clear the counters, run the command and read them after its last record
    axil.write(host.RegPerfControl, 32'h1);
    host.push_command(scenario.command);
    scenario.wait_last(host, 0, 60_000_000);
    clocks(200);
    axil.read(host.RegPerfFftBusy, busy);
    axil.read(host.RegPerfSearchActive, active);
    check(host.received[host.RingResult].size() == expected.size(), $sformatf(
          "%0d records, expected %0d", host.received[host.RingResult].size(), expected.size()));
    foreach (host.received[host.RingResult][r]) begin
      void'(result_board.check_header(host.received[host.RingResult][r]));
      if (r < expected.size())
        result_board.compare(host.received[host.RingResult][r], record_t'(expected[r]), $sformatf(
                             "record %0d", r));
    end

    // Compare the FFT load with the target over the whole command
    ratio = active == 0 ? 0.0 : real'(busy) / real'(active);
    check(active > 0, "PERF_SEARCH_ACTIVE did not count");
    $display("top_fft_busy: %s: FFT busy %0d of %0d clocks with the command active, %0.2f%%",
             benchmark ? "benchmark" : "SMOKE RUN", busy, active, 100.0 * ratio);
    if (benchmark)
      check(ratio >= BusyTarget, $sformatf(
            "FFT busy %0.2f%% over the benchmark command, target %0.0f%%",
            100.0 * ratio,
            100.0 * BusyTarget
            ));
    else
      $display(
          "top_fft_busy: SMOKE RUN, the busy figure of a short command is not held to the target"
      );
    check(
        confirmed == scenario.fe.sats.size(), $sformatf(
        "%0d of %0d satellites confirmed by the reference model", confirmed, scenario.fe.sats.size()
        ));

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_fft_busy: %0d checks, %0d records matched", checks, result_board.matched);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
