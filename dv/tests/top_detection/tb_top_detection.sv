// Detection probability top-level test

module tb_top_detection;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam int Prn = 9;
  localparam int TrialMs = 12;  // receiver ms between trial captures
  localparam real CellTolerance = 1.5;

  bul_tb_harness #(.MaxCycles(64'd200_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  string build_dir;
  real cn0;
  int trials;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_detection: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // One satellite on the bin of a one-bin assisted search with a 64-cell window
  function automatic void place_scenario();
    bul_sat sat;
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    sat = new(Prn, 517.35, 2000.0, cn0);
    fe.add_sat(sat);
    scenario.target_prn = Prn;
    scenario.region = 3;
    scenario.first_segment = 12;
    scenario.num_segments = 1;
    scenario.cfg = '0;
    scenario.cfg.threshold_factor = 16'd1018;  // chi-square factor 3.98 for 10^-4 per cell, N = 4
    scenario.cfg.fine_steps = 1;
    scenario.cfg.max_candidates = 3'd1;
    scenario.cfg.verify_margin = 8'd40;
    scenario.cfg.leak_margin = 8'd24;
    scenario.cfg.check_margin = 8'd24;
    foreach (scenario.assist[p]) scenario.assist[p] = '0;
    scenario.assist[Prn-1].enable = 1;
    scenario.assist[Prn-1].doppler_center_hz = 16'sd2000;
    scenario.assist[Prn-1].doppler_half_width_hz = 16'd0;
    scenario.assist[Prn-1].code_half_width = CellW'(32);
    scenario.command = '0;
    scenario.command.opcode = CmdSearchAssisted;
    scenario.command.prn_mask = 32'h1 << (Prn - 1);
    scenario.command.search_region = RegionW'(scenario.region);
    scenario.command.verify_region = RegionW'(scenario.region);
    scenario.command.verify_enable = 1;
    scenario.command.search_length_ms = 4;
    scenario.command.k_ms = 1;
    scenario.command.n = 4;
    scenario.command.verify_start_ms = 4;
    scenario.command.verify_length_ms = 4;
    scenario.command.verify_k_ms = 1;
    scenario.command.verify_n = 4;
  endfunction

  // Move the region to a trial and point the code window at the truth
  function automatic real start_trial(int trial);
    real truth;
    scenario.start_ms = 2 + longint'(trial) * TrialMs;
    truth = scenario.expected_cell(0);
    scenario.assist[Prn-1].code_center = CellW'(int'(truth + 0.5) % 2048);
    scenario.command.command_id = 16'(16'hD000 + trial);
    return truth;
  endfunction

  // Return the strongest listed peak of a search record within the tolerance of the truth
  function automatic bit [31:0] truth_power(result_record_t record, real truth);
    bit [31:0] power = 0;
    for (int i = 0; i < 4; i++) begin
      real distance;
      distance = real'(record.peaks[i].peak.code_cell) - truth;
      distance -= 2048.0 * $floor((distance + 1024.0) / 2048.0);
      if (distance < 0.0) distance = -distance;
      if (distance <= CellTolerance && 32'(record.peaks[i].peak.power) > power)
        power = 32'(record.peaks[i].peak.power);
    end
    return power;
  endfunction

  // Tell whether a search record holds a peak above its threshold at the truth
  function automatic bit detected(result_record_t record, real truth);
    return truth_power(record, truth) > record.threshold;
  endfunction

  initial begin
    bit ok;
    bit [31:0] time_tag;
    bit [63:0] seed;
    int trial_seed, hits, model_hits;
    u_harness.wait_selected();
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/test/top_detection";
    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 38.0;
    if (!$value$plusargs("trials=%d", trials)) trials = 2;
    if (!$value$plusargs("trial_seed=%d", trial_seed)) trial_seed = 1;
    seed = 64'd7000 + 64'(trial_seed);
    fe = new(u_harness.fe_if, seed);
    ref_model = new();
    scenario = new(fe, ref_model);
    place_scenario();
    fe.start_gap = 400;
    if (trials <= 2)
      $display(
          "top_detection: SMOKE RUN of %0d trials at %0.2f dB-Hz; make detection runs the 200 trials",
          trials,
          cn0
      );
    else $display("top_detection: %0d trials at %0.2f dB-Hz, seed %0d", trials, cn0, trial_seed);

    // Write each trial's capture and grid for the float search and stop
    if ($test$plusargs("gen_search")) begin
      ref_model.configure_dfe(fe.three_bit, scenario.if_freq, scenario.requant_shift);
      for (int t = 0; t < trials; t++) begin
        real truth;
        truth = start_trial(t);
        while (fe.sample_index < scenario.samples_needed()) void'(fe.next_sample());
        ref_model.consume(fe.produced);
        check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
              "reference capture is short");
        scenario.write_capture(build_dir, $sformatf("capture_%0d.txt", t));
        scenario.write_grid(build_dir, $sformatf("grid_%0d.json", t), Prn, truth);
      end
      $display("top_detection: wrote %0d captures for the float search", trials);
      $finish;
    end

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
    check(fe.sample_index == 0, "front-end samples arrived before the DFE was configured");
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 6);
    fork
      host.consume(host.RingResult);
    join_none

    // Capture and search each trial in turn
    hits = 0;
    model_hits = 0;
    for (int t = 0; t < trials; t++) begin
      real truth;
      result_record_t expected[$];
      int first;
      bit seen_hit, model_hit;
      bit [31:0] seen_power, seen_floor, seen_threshold;
      string line;
      truth = start_trial(t);

      // Empty the expected records, which are static and still hold the last trial's
      expected.delete();
      if ($test$plusargs("backdoor")) begin
        logic [63:0] words[$];
        words.delete();
        host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                            RegionCmdSnapshot, u_harness.BackdoorParkMs);
        scenario.write_bank(host, 16'(100 + t));
        check(scenario.prepare(), "reference capture is short");
        for (int w = 0; w < 1024 * scenario.num_segments; w++)
        words.push_back(ref_model.region_word(scenario.start_ms, w));
        u_harness.backdoor_region(scenario.region, 32'(scenario.start_ms), words);
      end else begin
        host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                            RegionCmdSnapshot, 32'(scenario.start_ms));
        scenario.write_bank(host, 16'(100 + t));
        host.wait_region(scenario.region, RegionValid, 30 * 98208, ok);
        check(ok, $sformatf("trial %0d: region did not become valid", t));
      end
      axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
      ref_model.consume(fe.produced);
      check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
            "reference capture is short");
      ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, 16'(100 + t),
                                   time_tag, expected);
      first = host.received[host.RingResult].size();
      host.push_command(scenario.command);
      scenario.wait_last(host, first, 2_000_000);
      check(host.received[host.RingResult].size() == first + expected.size(), $sformatf(
            "trial %0d: %0d records, expected %0d",
            t,
            host.received[host.RingResult].size() - first,
            expected.size()
            ));
      if ($test$plusargs("write_captures")) begin
        scenario.write_capture(build_dir, $sformatf("capture_%0d.txt", t));
        scenario.write_grid(build_dir, $sformatf("grid_%0d.json", t), Prn, truth);
      end
      seen_hit = 0;
      model_hit = 0;
      seen_power = 0;
      seen_floor = 0;
      seen_threshold = 0;
      for (int r = first; r < host.received[host.RingResult].size(); r++) begin
        result_record_t seen;
        seen = result_record_t'(host.received[host.RingResult][r]);
        if (r - first < expected.size())
          result_board.compare(host.received[host.RingResult][r], record_t'(expected[r-first]),
                               $sformatf("trial %0d record %0d", t, r - first));
        if (seen.phase == 2'd0) begin
          seen_hit |= detected(seen, truth);
          if (truth_power(seen, truth) >= seen_power) begin
            seen_power = truth_power(seen, truth);
            seen_floor = seen.floor;
            seen_threshold = seen.threshold;
          end
        end
      end
      foreach (expected[r])
      if (expected[r].phase == 2'd0) model_hit |= detected(expected[r], truth);
      hits += seen_hit;
      model_hits += model_hit;
      line = $sformatf(
          "DETECTION seed %0d trial %0d cn0 %0.2f truth %0.2f detected %0d model %0d",
          trial_seed,
          t,
          cn0,
          truth,
          seen_hit,
          model_hit
      );
      $display("%s power %0d floor %0d threshold %0d", line, seen_power, seen_floor,
               seen_threshold);
    end
    $display("top_detection: %0d of %0d trials detected, reference model %0d", hits, trials,
             model_hits);

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_detection: %0d checks, %0d records matched", checks, result_board.matched);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
