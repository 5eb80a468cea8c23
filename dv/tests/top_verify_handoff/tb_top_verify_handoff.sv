// Verification and refined handoff top-level test

module tb_top_verify_handoff;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam int Prn = 14;
  localparam int Channel = 5;
  localparam bit [15:0] GenChannels = 16'd3;
  localparam bit [15:0] GenSearch = 16'd4;
  localparam real TruthDopplerHz = 1510.0;
  localparam real DopplerTolerance = 25.0;
  localparam real CodeTolerance = 0.1;  // chip, the handoff code phase at the start sample
  localparam real FeSamplesPerMs = 16368.0;
  localparam int TrackMs = 40;
  localparam int HoldMs = 8;

  bul_tb_harness #(.MaxCycles(64'd16_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  bul_sat sat;
  bul_loop_settings_t settings;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_verify_handoff: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real wrap_chips(real value);
    return value - 1023.0 * $floor(value / 1023.0 + 0.5);
  endfunction

  // Place one satellite 240 Hz from the nearest bin of a cold search with 500 Hz bins
  function automatic void place_scenario();
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    sat = new(Prn, 431.6, TruthDopplerHz, 44.0);
    sat.carrier_phase_cycles = 0.2;
    fe.add_sat(sat);
    scenario.region = 2;
    scenario.first_segment = 8;
    scenario.num_segments = 2;
    scenario.cfg = '0;
    scenario.cfg.threshold_factor = 16'd735;  // chi-square factor 2.87 for 10^-4 per cell, N = 8
    scenario.cfg.fine_steps = 2;
    scenario.cfg.fine_step_hz = 500;
    scenario.cfg.cold_range_hz = 2000;
    scenario.cfg.handoff_pool = 24'h1 << Channel;
    scenario.cfg.check_margin = 8'd24;
    scenario.cfg.verify_margin = 8'd40;
    scenario.cfg.doppler_tolerance_hz = 16'd60;
    scenario.cfg.leak_margin = 8'd24;
    scenario.cfg.max_candidates = 3'd2;
    scenario.cfg.verify_step_hz = 16'd50;
    scenario.cfg.verify_steps = 4'd6;
    scenario.command = '0;
    scenario.command.opcode = CmdSearchCold;
    scenario.command.flags = 8'h01;
    scenario.command.command_id = 16'h0E55;
    scenario.command.prn_mask = 32'h1 << (Prn - 1);
    scenario.command.search_region = RegionW'(scenario.region);
    scenario.command.verify_region = RegionW'(scenario.region);
    scenario.command.verify_enable = 1;
    scenario.command.search_start_ms = 0;
    scenario.command.search_length_ms = 8;
    scenario.command.k_ms = 1;
    scenario.command.n = 8;
    scenario.command.verify_start_ms = 8;
    scenario.command.verify_length_ms = 8;
    scenario.command.verify_k_ms = 4;
    scenario.command.verify_n = 2;
  endfunction

  // Give the pool channel a loop bank, disabled, so the handoff arms it
  task automatic setup_channel();
    bit [31:0] words[6];
    settings = bul_ref_track_env::default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 46.0;
    settings.dll_hz = 2.0;
    settings.pll_lock_threshold = 6000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 1;
    bul_ref_track_env::loop_words(settings, words);
    for (int w = 0; w < 6; w++)
      axil.write(host.chan_reg(16'h2000, Channel, 16'(16'h1C + 4 * w)), words[w]);
    axil.write(host.chan_reg(16'h2000, Channel, 16'h00), bul_ref_track_env::control_word(
               0, 0, 1, settings));
    axil.write(host.RegCommit, 32'(GenChannels));
  endtask

  // Compare the handed-off pending or active bank with the model and with the truth
  task automatic check_handoff(bul_verified_t outcome);
    bit [31:0] words[7];
    bit [31:0] carrier, rate, chip, frac, ts;
    real phase, truth_phase, doppler;
    for (int w = 0; w < 7; w++) axil.read(host.chan_reg(16'h6000, Channel, 16'(4 * w)), words[w]);
    check(words[0][0] && words[0][2] && words[0][12:8] == 5'(Prn - 1), $sformatf(
          "active control %08h, expected enable, handoff and PRN field %0d", words[0], Prn - 1));
    check(words[2] % 16368 == 0, $sformatf("start sample %0d is not a whole ms", words[2]));
    ts = words[2] / 16368;
    bul_ref_search::handoff_fields(outcome, outcome.time_tag, ts, carrier, rate, chip, frac);
    $display(
        "top_verify_handoff: active bank start %0d carrier %08h rate %08h chip %0d frac %08h, model carrier %08h rate %08h chip %0d frac %08h",
        words[2], words[3], words[4], words[5], words[6], carrier, rate, chip, frac);
    check(words[3] == carrier && words[4] == rate && words[5] == chip && words[6] == frac,
          "handoff fields differ from the refined handoff of the reference model");

    // Compare with the truth at the start sample
    phase = real'(words[5]) + real'(words[6]) / 4294967296.0;
    truth_phase = fe.code_chips(sat, longint'(words[2]) - longint'(bul_ref_track_env::FilterDelay))
        - bul_ref_track_env::ReplicaCentre;
    doppler = real'($signed(words[3])) * 8.184e6 / 4294967296.0;
    $display(
        "top_verify_handoff: handoff code phase %.4f chip, truth %.4f, error %.4f; Doppler %.2f Hz, truth %.2f",
        phase, truth_phase - 1023.0 * $floor(truth_phase / 1023.0), wrap_chips(phase - truth_phase
        ), doppler, TruthDopplerHz);
    check(abs_real(doppler - TruthDopplerHz) <= DopplerTolerance, $sformatf(
          "handoff Doppler %.2f Hz is more than %.0f Hz from the truth", doppler, DopplerTolerance
          ));
    check(abs_real(wrap_chips(phase - truth_phase)) <= CodeTolerance, $sformatf(
          "handoff code phase %.4f chip from the truth, limit %.2f",
          wrap_chips(
              phase - truth_phase
          ),
          CodeTolerance
          ));
  endtask

  initial begin
    bit ok, confirmed;
    bit [31:0] time_tag, value;
    result_record_t expected[$];
    bul_verified_t  outcome;
    int first, search_best, locked_ms;
    u_harness.wait_selected();
    fe = new(u_harness.fe_if, 64'd1414);
    ref_model = new();
    scenario = new(fe, ref_model);
    place_scenario();
    fe.start_gap = 400;
    axil = new(u_harness.axil_if, 64'd81);
    mem = new(u_harness.axi_if, 64'd82);
    host = new(axil, mem, 64'd83);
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
    setup_channel();

    // Capture, then search cold with 500 Hz bins and hand off
    $display("top_verify_handoff: PRN %0d at 44 dB-Hz and %.0f Hz, 240 Hz from the nearest bin",
             Prn, TruthDopplerHz);
    host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                        RegionCmdSnapshot, 32'(scenario.start_ms));
    scenario.write_bank(host, GenSearch);
    host.wait_region(scenario.region, RegionValid,
                     int'(scenario.samples_needed() / 16368 + 2) * 98208, ok);
    check(ok, "region did not become valid");
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    ref_model.consume(fe.produced);
    check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
          "reference capture is short");
    fe.keep_samples = 0;
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, GenSearch,
                                 time_tag, expected);
    search_best = -1;
    foreach (expected[r])
    if (expected[r].phase == 2'd0 && (search_best < 0
        || expected[r].peaks[0].peak.power > expected[search_best].peaks[0].peak.power))
      search_best = r;
    confirmed = 0;
    foreach (ref_model.search.verified[v])
    if (ref_model.search.verified[v].prn == Prn && ref_model.search.verified[v].confirmed) begin
      outcome   = ref_model.search.verified[v];
      confirmed = 1;
    end
    if (search_best >= 0)
      $display(
          "top_verify_handoff: best search bin %0d Hz, %.0f Hz from the truth",
          $signed(
              expected[search_best].doppler_hz
          ),
          real'($signed(
              expected[search_best].doppler_hz
          )) - TruthDopplerHz
      );
    check(confirmed, "the reference model does not confirm the satellite");
    if (confirmed)
      $display(
          "top_verify_handoff: the reference verifies %0d Hz, refined to %0d Hz, cell %0d and %0d/16",
          outcome.doppler,
          outcome.refined_doppler,
          outcome.peak_cell,
          outcome.code_frac
      );
    first = host.received[host.RingResult].size();
    host.push_command(scenario.command);
    scenario.wait_last(host, first, 3_000_000);
    check(
        host.received[host.RingResult].size() == first + expected.size(), $sformatf(
        "%0d records, expected %0d", host.received[host.RingResult].size() - first, expected.size()
        ));
    for (int r = first; r < host.received[host.RingResult].size(); r++)
    if (r - first < expected.size())
      result_board.compare(host.received[host.RingResult][r], record_t'(expected[r-first]),
                           $sformatf("record %0d", r - first));

    // Check the banks once the disabled channel has taken the handoff
    clocks(2000);
    if (confirmed) check_handoff(outcome);

    // Let the channel pull in within TrackMs, then check that it holds the lock for HoldMs
    locked_ms = -1;
    for (int ms = 1; ms <= TrackMs && locked_ms < 0; ms++) begin
      clocks(98208);
      axil.read(16'h8000 + 16'(Channel * 16), value);
      if (value[1:0] == 2'(TrackPll) && value[4]) locked_ms = ms;
    end
    $display("top_verify_handoff: channel %0d in PLL lock after %0d ms (limit %0d ms)", Channel,
             locked_ms, TrackMs);
    check(locked_ms > 0, $sformatf(
          "channel %0d did not pull in within %0d ms: CH_STATUS %08h", Channel, TrackMs, value));
    if (locked_ms > 0) begin
      for (int ms = 0; ms < HoldMs; ms++) clocks(98208);
      axil.read(16'h8000 + 16'(Channel * 16), value);
      $display("top_verify_handoff: %0d ms later channel %0d mode %0d PLL lock %0d FLL lock %0d",
               HoldMs, Channel, value[1:0], value[4], value[5]);
      check(value[1:0] == 2'(TrackPll) && value[4], $sformatf(
            "channel %0d lost the lock within %0d ms: CH_STATUS %08h", Channel, HoldMs, value));
    end

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_verify_handoff: %0d checks, %0d records matched", checks, result_board.matched);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
