// Tracking pull-in top-level test

module tb_top_track;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int Channel = 3;
  localparam int NoiseChannel = 17;
  localparam int Prn = 7;
  localparam int RunMs = 40;
  localparam int SettledMs = 8;
  localparam real CodeOffsetChips = 0.03;
  localparam real CarrierOffsetHz = 8.0;
  localparam real CodeTolerance = 0.05;
  localparam real DopplerTolerance = 12.0;
  localparam real DopplerMeanTolerance = 1.5;
  localparam real PhaseTolerance = 0.1;

  bul_tb_harness #(.MaxCycles(64'd7_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_sat sat;

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Check the settled measurements of the tracked channel against the truth
  function automatic void check_truth();
    bul_track_error_t errors_seen[$];
    real phase_mean, worst_code, worst_doppler, worst_phase, doppler_mean;
    longint last_count;
    int records;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (record.channel == Channel) errors_seen.push_back(env.truth_error(record, sat));
    end
    env.check(errors_seen.size() > SettledMs, $sformatf(
              "%0d measurement records of channel %0d", errors_seen.size(), Channel));
    if (errors_seen.size() <= SettledMs) return;
    last_count = errors_seen[$].sample_count;
    phase_mean = 0.0;
    doppler_mean = 0.0;
    records = 0;
    foreach (errors_seen[i]) begin
      if (errors_seen[i].sample_count <= last_count - 2 * FeSamplesPerMs * SettledMs) continue;
      phase_mean += errors_seen[i].carrier_phase_cycles - errors_seen[i].truth_phase_cycles;
      doppler_mean += errors_seen[i].doppler_error_hz;
      records++;
    end
    phase_mean /= real'(records);
    doppler_mean /= real'(records);
    worst_code = 0.0;
    worst_doppler = 0.0;
    worst_phase = 0.0;
    foreach (errors_seen[i]) begin
      real phase_error;
      if (errors_seen[i].sample_count <= last_count - 2 * FeSamplesPerMs * SettledMs) continue;
      phase_error = errors_seen[i].carrier_phase_cycles - errors_seen[i].truth_phase_cycles
          - phase_mean;
      if (abs_real(errors_seen[i].code_error_chips) > worst_code)
        worst_code = abs_real(errors_seen[i].code_error_chips);
      if (abs_real(errors_seen[i].doppler_error_hz) > worst_doppler)
        worst_doppler = abs_real(errors_seen[i].doppler_error_hz);
      if (abs_real(phase_error) > worst_phase) worst_phase = abs_real(phase_error);
    end
    $display(
        "top_track: last %0d ms: code error up to %.4f chip, Doppler error up to %.2f Hz (mean %.2f Hz), carrier phase within %.3f cycle",
        SettledMs, worst_code, worst_doppler, doppler_mean, worst_phase);
    env.check(abs_real(doppler_mean) < DopplerMeanTolerance, $sformatf(
              "mean Doppler error %.2f Hz, limit %.1f", doppler_mean, DopplerMeanTolerance));
    env.check(worst_code < CodeTolerance, $sformatf(
              "code error %.4f chip, limit %.2f", worst_code, CodeTolerance));
    env.check(worst_doppler < DopplerTolerance, $sformatf(
              "Doppler error %.2f Hz, limit %.1f", worst_doppler, DopplerTolerance));
    env.check(worst_phase < PhaseTolerance, $sformatf(
              "carrier phase wander %.3f cycle, limit %.2f", worst_phase, PhaseTolerance));
    env.check(errors_seen[$].mode == TrackPll && errors_seen[$].pll_lock, $sformatf(
              "channel %0d ends in mode %0d with PLL lock %0d",
              Channel,
              errors_seen[$].mode,
              errors_seen[$].pll_lock
              ));
  endfunction

  // Report the mode and lock changes of the tracked channel
  function automatic void report_modes();
    bit [3:0] shown;
    shown = 4'hF;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (record.channel != Channel || {record.fll_lock, record.pll_lock, record.mode} == shown)
        continue;
      shown = {record.fll_lock, record.pll_lock, record.mode};
      $display("top_track: epoch %0d, sample %0d: mode %0d, FLL lock %0d, PLL lock %0d",
               record.epoch_number, record.sample_count, record.mode, record.fll_lock,
               record.pll_lock);
    end
  endfunction

  // Print the loop state of the tracked channel every few dumps
  function automatic void report_loop();
    int shown;
    shown = 0;
    foreach (env.model.loop_events[i]) begin
      bul_loop_event_t entry;
      entry = env.model.loop_events[i];
      if (entry.channel != Channel || entry.stale) continue;
      if (shown++ % 4 != 0) continue;
      $display(
          "top_track: dump at sample %0d: mode %0d, PLL metric %0d, FLL metric %0d, phase error %0d, frequency step %0d, code error %0d",
          2 * entry.close_n, entry.loop.mode, entry.loop.pll_metric, entry.loop.fll_metric,
          entry.trace.e_p, entry.trace.d_f, entry.trace.e_c);
    end
  endfunction

  initial begin
    bul_loop_settings_t settings;
    bul_loop_settings_t noise_settings;
    longint now;
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd201);
    mem = new(u_harness.axi_if, 64'd202);
    host = new(axil, mem, 64'd203);
    fe = new(u_harness.fe_if, 64'd204);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_track", axil, host, fe, monitor);
    sat = new(Prn, 311.37, 1520.0, 48.0);
    sat.doppler_rate_hz_s = 0.8;
    sat.carrier_phase_cycles = 0.3;
    fe.add_sat(sat);
    fe.keep_samples = 0;
    fe.truth_interval = 0;
    fe.start_gap = 400;
    axil.idle();
    fork
      mem.run();
      fe.run();
      monitor.run();
    join_none

    $display("top_track: reset, then configure the DFE, epochs and rings");
    u_harness.reset(10);
    env.configure(1);

    // Assign the tracked channel and a channel with no signal
    settings = env.default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 46.0;
    settings.dll_hz = 2.0;
    settings.pll_lock_threshold = 6000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 1;
    noise_settings = settings;
    noise_settings.dump_len = DumpLen2;
    noise_settings.spacing = SpacingQuarter;
    env.sample_count(now);
    now = env.aligned_start(sat, now + 2 * FeSamplesPerMs);
    env.write_start(Channel, sat, now, CodeOffsetChips, CarrierOffsetHz);
    env.write_loop(Channel, settings);
    axil.write(host.chan_reg(16'h2000, Channel, 16'h00), env.control_word(1, 0, Prn, settings));
    env.write_start(NoiseChannel, sat, now + 100, 0.0, -200.0);
    env.write_loop(NoiseChannel, noise_settings);
    axil.write(host.chan_reg(16'h2000, NoiseChannel, 16'h04), 32'h0000_0C0C);
    axil.write(host.chan_reg(16'h2000, NoiseChannel, 16'h00), env.control_word(
               1, 0, 12, noise_settings));
    axil.write(16'h0008, 32'd1);
    $display("top_track: channel %0d on PRN %0d from sample %0d, %.2f chip and %.1f Hz off",
             Channel, Prn, now, CodeOffsetChips, CarrierOffsetHz);

    env.run_ms(RunMs);
    env.drain();
    report_modes();
    report_loop();
    check_truth();
    $display("top_track: model took %0d banks, restarted %0d times, applied %0d NCO updates",
             env.model.takes, env.model.restarts, env.model.updates_applied);
    env.check(env.model.updates_applied > RunMs - 5, "too few NCO updates applied in the model");

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
