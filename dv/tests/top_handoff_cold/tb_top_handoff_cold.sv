// Cold search handoff with the worst bin error

module tb_top_handoff_cold;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam int Satellites = 2;
  localparam int Prns[Satellites] = '{14, 22};
  localparam real TruthHz[Satellites] = '{1500.0, -1000.0};  // midway between 500 Hz bins
  localparam real DelayChips[Satellites] = '{431.6, 87.2};
  localparam int FirstChannel = 5;
  localparam bit [15:0] GenChannels = 16'd3;
  localparam bit [15:0] GenSearch = 16'd4;
  localparam real DopplerTolerance = 25.0;
  localparam real CodeTolerance = 0.1;  // chip, the handoff code phase at the start sample
  localparam int LaterMs = 2000;  // a handoff this long after the verification span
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
  bul_sat sats[Satellites];
  bul_loop_settings_t settings;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_handoff_cold: %s", message);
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

  // Place two satellites each 250 Hz from the two nearest bins of a cold search with 500 Hz
  // bins, searched in one command with a third PRN that is absent and comes last
  function automatic void place_scenario();
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    for (int i = 0; i < Satellites; i++) begin
      sats[i] = new(Prns[i], DelayChips[i], TruthHz[i], 44.0);
      sats[i].carrier_phase_cycles = 0.2 + 0.3 * real'(i);
      fe.add_sat(sats[i]);
    end
    scenario.region = 2;
    scenario.first_segment = 8;
    scenario.num_segments = 2;
    scenario.cfg = '0;
    scenario.cfg.threshold_factor = 16'd735;  // chi-square factor 2.87 for 10^-4 per cell, N = 8
    scenario.cfg.fine_steps = 2;
    scenario.cfg.fine_step_hz = 500;
    scenario.cfg.cold_range_hz = 2000;
    scenario.cfg.handoff_pool = 24'h3 << FirstChannel;
    scenario.cfg.check_margin = 8'd24;
    scenario.cfg.verify_margin = 8'd40;
    scenario.cfg.doppler_tolerance_hz = 16'd60;
    scenario.cfg.leak_margin = 8'd36;  // default, 9 dB
    scenario.cfg.max_candidates = 3'd2;
    scenario.cfg.verify_step_hz = 16'd50;
    scenario.cfg.verify_steps = 4'd6;
    scenario.command = '0;
    scenario.command.opcode = CmdSearchCold;
    scenario.command.flags = 8'h01;
    scenario.command.command_id = 16'h0C5D;
    scenario.command.prn_mask = (32'h1 << (Prns[0] - 1)) | (32'h1 << (Prns[1] - 1)) | 32'h1 << 29;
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

  // Give both pool channels a loop bank, disabled, so that the handoffs arm them
  task automatic setup_channels();
    bit [31:0] words[6];
    settings = bul_ref_track_env::default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 46.0;
    settings.dll_hz = 2.0;
    settings.pll_lock_threshold = 6000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 1;
    bul_ref_track_env::loop_words(settings, words);
    for (int i = 0; i < Satellites; i++) begin
      for (int w = 0; w < 6; w++)
      axil.write(host.chan_reg(16'h2000, FirstChannel + i, 16'(16'h1C + 4 * w)), words[w]);
      axil.write(host.chan_reg(16'h2000, FirstChannel + i, 16'h00), bul_ref_track_env::control_word(
                 0, 0, 1, settings));
    end
    axil.write(host.RegCommit, 32'(GenChannels));
  endtask

  // Code phase error of handoff fields against the truth at their start, in chips
  function automatic real code_error(int index, bit [31:0] start, bit [31:0] chip, bit [31:0] frac);
    real phase, truth;
    phase = real'(chip) + real'(frac) / 4294967296.0;
    truth = fe.code_chips(sats[index], longint'(start) - longint'(bul_ref_track_env::FilterDelay)) -
        bul_ref_track_env::ReplicaCentre;
    return wrap_chips(phase - truth);
  endfunction

  // Compare a handed-off active bank with the model and the truth, then carry the same handoff
  // LaterMs further with the model's rule, once from the refined Doppler and once from the
  // search bin, as a handoff made seconds after the capture would be. The refined one must stay
  // within the same 0.1 chip, the handoff's aim, from which a 25 Hz Doppler error drifts by
  // 0.016 chip per second.
  task automatic check_handoff(int index, bul_verified_t outcome, int bin_hz);
    bit [31:0] words[7];
    bit [31:0] carrier, rate, chip, frac, ts, later;
    real doppler, error, later_error, bin_error, later_limit;
    bul_verified_t coarse;
    int channel;
    channel = FirstChannel + index;
    for (int w = 0; w < 7; w++) axil.read(host.chan_reg(16'h6000, channel, 16'(4 * w)), words[w]);
    check(words[0][0] && words[0][2] && words[0][12:8] == 5'(Prns[index] - 1), $sformatf(
          "channel %0d active control %08h, expected enable, handoff and PRN field %0d",
          channel,
          words[0],
          Prns[index] - 1
          ));
    check(words[2] % 16368 == 0, $sformatf("start sample %0d is not a whole ms", words[2]));
    ts = words[2] / 16368;
    bul_ref_search::handoff_fields(outcome, outcome.time_tag, ts, carrier, rate, chip, frac);
    check(words[3] == carrier && words[4] == rate && words[5] == chip && words[6] == frac,
          $sformatf("channel %0d handoff fields differ from the model's refined handoff", channel));
    doppler = real'($signed(words[3])) * 8.184e6 / 4294967296.0;
    error   = code_error(index, words[2], words[5], words[6]);
    $display(
        "top_handoff_cold: PRN %0d on channel %0d from ms %0d, %0d ms after the verification span: Doppler %.2f Hz (truth %.0f), code phase %.4f chip from the truth",
        Prns[index], channel, ts, ts - outcome.time_tag, doppler, TruthHz[index], error);
    check(abs_real(doppler - TruthHz[index]) <= DopplerTolerance, $sformatf(
          "PRN %0d handoff Doppler %.2f Hz is more than %.0f Hz from the truth",
          Prns[index],
          doppler,
          DopplerTolerance
          ));
    check(abs_real(error) <= CodeTolerance, $sformatf(
          "PRN %0d handoff code phase %.4f chip from the truth, limit %.2f",
          Prns[index],
          error,
          CodeTolerance
          ));

    // Carry the handoff LaterMs further, refined and from the bin alone
    later = ts + LaterMs;
    bul_ref_search::handoff_fields(outcome, outcome.time_tag, later, carrier, rate, chip, frac);
    later_error = code_error(index, later * 16368, chip, frac);
    coarse = outcome;
    coarse.refined_doppler = bin_hz;
    bul_ref_search::handoff_fields(coarse, outcome.time_tag, later, carrier, rate, chip, frac);
    bin_error   = code_error(index, later * 16368, chip, frac);
    later_limit = CodeTolerance;
    $display(
        "top_handoff_cold: PRN %0d handed off %0d ms later: code phase %.4f chip from the truth with the refined Doppler (limit %.4f), %.4f chip with the %0d Hz bin",
        Prns[index], LaterMs, later_error, later_limit, bin_error, bin_hz);
    check(abs_real(later_error) <= later_limit, $sformatf(
          "PRN %0d handoff %0d ms later is %.4f chip from the truth, limit %.4f",
          Prns[index],
          LaterMs,
          later_error,
          later_limit
          ));
  endtask

  initial begin
    bit ok;
    bit [31:0] time_tag, value;
    result_record_t expected[$];
    bul_verified_t outcomes[Satellites];
    bit confirmed[Satellites];
    int best_bins[Satellites];
    int first, locked_ms[Satellites];
    u_harness.wait_selected();
    fe = new(u_harness.fe_if, 64'd1515);
    ref_model = new();
    scenario = new(fe, ref_model);
    place_scenario();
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
    check(fe.sample_index == 0, "front-end samples arrived before the DFE was configured");
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 7);
    fork
      host.consume(host.RingResult);
    join_none
    setup_channels();

    // Capture, then search three PRNs cold with 500 Hz bins and hand off the two present
    for (int i = 0; i < Satellites; i++)
    $display(
        "top_handoff_cold: PRN %0d at 44 dB-Hz and %.0f Hz, 250 Hz from two bins",
        Prns[i],
        TruthHz[i]
    );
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

    // Find each satellite's best search bin and its verification in the model
    for (int i = 0; i < Satellites; i++) begin
      int best;
      best = -1;
      foreach (expected[r])
      if (expected[r].phase == 2'd0 && int'(expected[r].prn) == Prns[i] - 1 && (best < 0
          || expected[r].peaks[0].peak.power > expected[best].peaks[0].peak.power))
        best = r;
      best_bins[i] = best < 0 ? 0 : $signed(expected[best].doppler_hz);
      confirmed[i] = 0;
      foreach (ref_model.search.verified[v])
      if (ref_model.search.verified[v].prn == Prns[i] && ref_model.search.verified[v].confirmed)
      begin
        outcomes[i]  = ref_model.search.verified[v];
        confirmed[i] = 1;
      end
      $display(
          "top_handoff_cold: PRN %0d best search bin %0d Hz, %.0f Hz from the truth; verified at %0d Hz, refined to %0d Hz, cell %0d and %0d/16",
          Prns[i], best_bins[i], real'(best_bins[i]) - TruthHz[i], outcomes[i].doppler,
          outcomes[i].refined_doppler, outcomes[i].peak_cell, outcomes[i].code_frac);
      check(confirmed[i], $sformatf("the reference model does not confirm PRN %0d", Prns[i]));
      check(abs_real(real'(best_bins[i]) - TruthHz[i]) >= 240.0, $sformatf(
            "PRN %0d's best bin is %.0f Hz from the truth, not the worst case",
            Prns[i],
            real'(best_bins[i]) - TruthHz[i]
            ));
    end
    first = host.received[host.RingResult].size();
    host.push_command(scenario.command);
    scenario.wait_last(host, first, 4_000_000);
    check(
        host.received[host.RingResult].size() == first + expected.size(), $sformatf(
        "%0d records, expected %0d", host.received[host.RingResult].size() - first, expected.size()
        ));
    for (int r = first; r < host.received[host.RingResult].size(); r++)
    if (r - first < expected.size())
      result_board.compare(host.received[host.RingResult][r], record_t'(expected[r-first]),
                           $sformatf("record %0d", r - first));

    // Check the banks once the disabled channels have taken the handoffs
    clocks(2000);
    for (int i = 0; i < Satellites; i++)
    if (confirmed[i]) check_handoff(i, outcomes[i], best_bins[i]);

    // Let both channels pull in within TrackMs, then check that they hold the lock for HoldMs
    foreach (locked_ms[i]) locked_ms[i] = -1;
    for (int ms = 1; ms <= TrackMs && (locked_ms[0] < 0 || locked_ms[1] < 0); ms++) begin
      clocks(98208);
      for (int i = 0; i < Satellites; i++) begin
        axil.read(16'h8000 + 16'((FirstChannel + i) * 16), value);
        if (locked_ms[i] < 0 && value[1:0] == 2'(TrackPll) && value[4]) locked_ms[i] = ms;
      end
    end
    for (int i = 0; i < Satellites; i++) begin
      $display("top_handoff_cold: channel %0d in PLL lock after %0d ms (limit %0d ms)",
               FirstChannel + i, locked_ms[i], TrackMs);
      check(locked_ms[i] > 0, $sformatf(
            "channel %0d did not pull in within %0d ms", FirstChannel + i, TrackMs));
    end
    for (int ms = 0; ms < HoldMs; ms++) clocks(98208);
    for (int i = 0; i < Satellites; i++) begin
      axil.read(16'h8000 + 16'((FirstChannel + i) * 16), value);
      $display("top_handoff_cold: %0d ms later channel %0d mode %0d PLL lock %0d FLL lock %0d",
               HoldMs, FirstChannel + i, value[1:0], value[4], value[5]);
      check(
          value[1:0] == 2'(TrackPll) && value[4], $sformatf(
          "channel %0d lost the lock within %0d ms: CH_STATUS %08h", FirstChannel + i, HoldMs, value
          ));
    end

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_handoff_cold: %0d checks, %0d records matched", checks, result_board.matched);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
