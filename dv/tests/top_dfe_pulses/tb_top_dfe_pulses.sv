// Pulse blanker top-level test

module tb_top_dfe_pulses;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [31:0] CaptureBase = 32'h0010_0000;
  localparam longint PulsePeriod = 4092 + 13;
  localparam longint PulseWidth = 40;
  localparam real PulseAmplitude = 40.0;
  localparam int BlankerThreshold = 14;
  localparam int BlankerWindow = 16;
  localparam int BlankerHold = 24;
  localparam real CellTolerance = 1.5;

  bul_tb_harness #(.MaxCycles(64'd12_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_dfe_pin_monitor pins;
  bul_dfe_env dfe_env;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  bul_pulse_train pulses;
  int pulse_samples[2];
  int blanked[2];

  // Truth code cell of the target at the region start, for a stream that began at a sample
  function automatic real truth_cell(longint origin);
    real dfe_sample, fe_sample, chips;
    dfe_sample = 8184.0 * real'(scenario.start_ms) + 511.0 / 256.0;
    fe_sample = 2.0 * dfe_sample - 4.0 + real'(origin);
    chips = fe.code_chips(fe.sats[0], longint'($floor(fe_sample))) +
        (fe_sample - $floor(fe_sample)) * 1.023e6 / 16.368e6;
    chips = chips - 1023.0 * $floor(chips / 1023.0);
    return ((1023.0 - chips) * 2048.0 / 1023.0) - 2048.0 * $floor((1023.0 - chips) / 1023.0);
  endfunction

  // Write the search bank of the scenario's target and commit it
  task automatic write_search_bank(bit [15:0] generation);
    int p;
    axil.write(16'h0800, 32'(scenario.cfg.threshold_factor));
    axil.write(16'h0804, 32'(scenario.cfg.fine_step_hz) | (32'(scenario.cfg.fine_steps) << 16));
    axil.write(16'h0808, 32'(scenario.cfg.cold_range_hz));
    p = scenario.target_prn - 1;
    axil.write(16'h1000 + 16'(p * 16), {
               scenario.assist[p].doppler_half_width_hz, scenario.assist[p].doppler_center_hz});
    axil.write(
        16'h1004 + 16'(p * 16),
        (32'(scenario.assist[p].code_half_width) << 16) | 32'(scenario.assist[p].code_center));
    axil.write(16'h1008 + 16'(p * 16), 32'(scenario.assist[p].enable));
    axil.write(host.RegCommit, 32'(generation));
  endtask

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Capture one segment with or without the blanker and check the capture and the search
  task automatic run_phase(int phase, bit blanker_on);
    bul_dfe_settings_t settings;
    command_t command;
    result_record_t expected[$];
    bit ok;
    bit [31:0] time_tag;
    int first, words, mismatches, best;
    real distance;

    // Reset and configure the DFE before the first sample
    fe.three_bit = 0;
    u_harness.reset(10);
    pins.events.delete();
    pins.reads.delete();
    dfe_env.reads_checked = 0;
    ref_model = new();
    ref_model.configure_dfe(0, scenario.if_freq, scenario.requant_shift);
    ref_model.dfe.cfg.blanker_enable = blanker_on;
    ref_model.dfe.cfg.blanker_threshold = 16'(BlankerThreshold);
    ref_model.dfe.cfg.blanker_window = 16'(BlankerWindow);
    ref_model.dfe.cfg.blanker_hold = 16'(BlankerHold);
    scenario.ref_model = ref_model;
    axil.max_delay = 0;
    settings = bul_dfe_env::default_settings();
    settings.blanker_enable = blanker_on;
    settings.blanker_threshold = BlankerThreshold;
    settings.blanker_window = BlankerWindow;
    settings.blanker_hold = BlankerHold;
    settings.requant_shift = scenario.requant_shift;
    settings.manual_gain = 32;
    dfe_env.write_dfe(settings);
    axil.max_delay = 3;
    env.check(fe.samples_since_reset == 0, "samples arrived before the DFE was configured");
    dfe_env.start_rings(1);
    scenario.assist[scenario.target_prn-1].code_center = CellW'(truth_cell(env.fe_origin));
    $display("top_dfe_pulses: phase %0d, blanker %s, capturing region %0d from ms %0d", phase,
             blanker_on ? "on" : "off", scenario.region, scenario.start_ms);

    // Capture a segment and stream it out
    host.forget_rings();
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 5);
    fork
      host.consume(host.RingResult);
    join_none
    host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                        RegionCmdSnapshot, 32'(scenario.start_ms));
    write_search_bank(16'(5 + phase));
    host.wait_region(scenario.region, RegionValid,
                     int'(scenario.samples_needed() / 16368 + 2) * 98208, ok);
    env.check(ok, "region did not become valid");
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    ref_model.consume(fe.produced);
    env.check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
              "reference capture is short");
    pulse_samples[phase] = 0;
    for (longint k = 0; k < fe.samples_since_reset; k++)
      if (pulses.active(fe.sample_index - fe.samples_since_reset + k)) pulse_samples[phase]++;
    blanked[phase] = int'(ref_model.dfe.blanked_count);
    $display("top_dfe_pulses: %0d samples inside pulses, the reference blanked %0d",
             pulse_samples[phase], blanked[phase]);

    command = '0;
    command.opcode = CmdCaptureOut;
    command.command_id = 16'(16'h0C10 + phase);
    command.search_region = RegionW'(scenario.region);
    words = 1024 * scenario.num_segments;
    command.capture_words = 32'(words);
    command.capture_address = 64'(CaptureBase);
    first = host.received[host.RingResult].size();
    host.push_command(command);
    host.wait_records(host.RingResult, first + 1, 400000);
    mismatches = 0;
    for (int w = 0; w < words; w++) begin
      bit [63:0] seen_word, expected_word;
      expected_word = ref_model.region_word(scenario.start_ms, w);
      seen_word = mem.read_word(CaptureBase + 32'(w * 8));
      if (seen_word !== expected_word) mismatches++;
    end
    env.check(mismatches == 0, $sformatf(
              "%0d of %0d captured words differ from the reference", mismatches, words));
    $display("top_dfe_pulses: capture-out of %0d words, %0d differ", words, mismatches);

    // Search and compare every record, then check the detection against the truth
    first = host.received[host.RingResult].size();
    host.push_command(scenario.command);
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, 16'(5 + phase),
                                 time_tag, expected);
    host.wait_records(host.RingResult, first + expected.size(), 2000000);
    env.check(host.received[host.RingResult].size() == first + expected.size(), $sformatf(
              "%0d search records, expected %0d",
              host.received[host.RingResult].size() - first,
              expected.size()
              ));
    best = -1;
    for (
        int r = 0; r < expected.size() && first + r < host.received[host.RingResult].size(); r++
    ) begin
      result_board.compare(host.received[host.RingResult][first+r], record_t'(expected[r]),
                           $sformatf("phase %0d result record %0d", phase, r));
      if (best < 0 || real'(expected[r].peaks[0].peak.power) / real'(expected[r].floor + 1)
          > real'(expected[best].peaks[0].peak.power) / real'(expected[best].floor + 1))
        best = r;
    end
    env.check(best >= 0, "no search record predicted");
    if (best >= 0) begin
      distance = real'(expected[best].peaks[0].peak.code_cell) - truth_cell(env.fe_origin);
      if (distance > 1024.0) distance -= 2048.0;
      if (distance < -1024.0) distance += 2048.0;
      $display("top_dfe_pulses: best bin %0d Hz, cell %0d (truth %.2f), detected %0d",
               $signed(expected[best].doppler_hz), expected[best].peaks[0].peak.code_cell,
               truth_cell(env.fe_origin), expected[best].detected);
      env.check(expected[best].detected, "the strongest bin is not detected");
      env.check(distance <= CellTolerance && distance >= -CellTolerance, $sformatf(
                "best cell %0d is %.2f cells from the truth",
                expected[best].peaks[0].peak.code_cell,
                distance
                ));
    end

    // Compare the blanked count and every status read with the timed model
    dfe_env.finish();
    host.consumer_run[host.RingResult] = 0;
    clocks(host.service_max[host.RingResult] + 100);
    env.check(ref_model.dfe.blanked_count <= env.model.dfe.blanked_count, $sformatf(
              "the capture reference blanked %0d samples, the timed model %0d",
              ref_model.dfe.blanked_count,
              env.model.dfe.blanked_count
              ));
  endtask

  initial begin
    u_harness.wait_selected();
    fe = new(u_harness.fe_if, 64'd651);
    ref_model = new();
    scenario = new(fe, ref_model);
    scenario.default_scenario();

    // Replace the scenario's weak pulses by strong RF pulses that saturate the converter
    fe.pulse_period = 0;
    pulses = new(PulsePeriod, PulseWidth, PulseAmplitude);
    pulses.freq_hz = 4.2e6;
    fe.add_pulses(pulses);
    fe.keep_samples = 1;
    fe.truth_interval = 0;
    fe.start_gap = 3000;

    axil = new(u_harness.axil_if, 64'd652);
    mem = new(u_harness.axi_if, 64'd653);
    host = new(axil, mem, 64'd654);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    pins = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_dfe_pulses", axil, host, fe, monitor);
    dfe_env = new(env, pins);
    result_board = new("result ring", RecordResult);
    axil.idle();
    fork
      mem.run();
      fe.run();
      monitor.run();
      pins.run();
    join_none

    run_phase(0, 0);
    env.check(blanked[0] == 0, $sformatf("%0d samples blanked with the blanker off", blanked[0]));
    run_phase(1, 1);
    env.check(blanked[1] > pulse_samples[1] / 2, $sformatf(
              "only %0d of %0d pulse samples blanked", blanked[1], pulse_samples[1]));
    env.check(
        real'(blanked[1]) <= 1.2 * real'(pulse_samples[1]) * real'(PulseWidth + BlankerHold)
        / real'(PulseWidth),
        $sformatf(
        "%0d samples blanked for %0d pulse samples, the blanker fires on noise",
        blanked[1],
        pulse_samples[1]
        ));

    env.errors += result_board.errors;
    $display("top_dfe_pulses: %0d records matched", result_board.matched);
    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
