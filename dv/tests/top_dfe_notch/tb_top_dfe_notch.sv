// Notch against a narrowband jammer, top-level test

module tb_top_dfe_notch;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int Channel = 4;
  localparam int Prn = 7;
  localparam int PhaseMs = 16;
  localparam int HoldMs = 4;
  localparam real IfHz = 4.092e6;
  localparam real JammerOffsetHz = 47137.0;
  localparam real JammerJnDb = 20.0;
  localparam real FoundToleranceHz = 1000.0;
  localparam real CodeTolerance = 0.1;
  localparam real DopplerMeanTolerance = 1.5;

  bul_tb_harness #(.MaxCycles(64'd9_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_dfe_pin_monitor pins;
  bul_dfe_env dfe_env;
  bul_sat sat;
  bul_jammer jammer;

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Assign the channel from a start sample near the present, aligned on the carrier
  task automatic start_channel(bit reload, bul_loop_settings_t settings, output longint start);
    longint now;
    env.sample_count(now);
    start = env.aligned_start(sat, now + 2 * FeSamplesPerMs);
    env.write_start(Channel, sat, start, 0.03, 5.0);
    env.write_loop(Channel, settings);
    axil.write(host.chan_reg(16'h2000, Channel, 16'h00), env.control_word(1, reload, Prn, settings
               ));
  endtask

  // Count the records of the channel after a sample that show PLL lock
  function automatic int locked_records(longint from_count, longint to_count, output int total);
    int locked;
    locked = 0;
    total  = 0;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (record.channel != Channel || longint'(record.sample_count) < from_count
          || longint'(record.sample_count) >= to_count)
        continue;
      total++;
      if (record.pll_lock && record.mode == TrackPll) locked++;
    end
    return locked;
  endfunction

  initial begin
    bul_loop_settings_t settings;
    bul_dfe_settings_t  dfe_settings;
    longint start1, start2, end1, lock_from;
    int locked, total;
    real found, truth, worst_code, doppler_mean;
    int records;
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd621);
    mem = new(u_harness.axi_if, 64'd622);
    host = new(axil, mem, 64'd623);
    fe = new(u_harness.fe_if, 64'd624);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    pins = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_dfe_notch", axil, host, fe, monitor);
    dfe_env = new(env, pins);

    // One 50 dB-Hz satellite and a 20 dB J/N carrier 47 kHz above it, 3-bit input with AGC
    sat = new(Prn, 311.37, 1520.0, 50.0);
    sat.doppler_rate_hz_s = 0.8;
    sat.carrier_phase_cycles = 0.3;
    fe.add_sat(sat);
    jammer = new(IfHz + 1520.0 + JammerOffsetHz, JammerJnDb);
    fe.add_jammer(jammer);
    fe.three_bit = 1;
    fe.gain_law = 1;
    fe.keep_samples = 0;
    fe.truth_interval = 0;
    fe.start_gap = 3000;
    axil.idle();
    fork
      mem.run();
      fe.run();
      monitor.run();
      pins.run();
    join_none

    $display("top_dfe_notch: reset, 3-bit input with AGC, jammer at %.0f Hz baseband, J/N %.0f dB",
             1520.0 + JammerOffsetHz, JammerJnDb);
    u_harness.reset(10);
    axil.max_delay = 0;
    dfe_settings = bul_dfe_env::default_settings();
    dfe_settings.three_bit = 1;
    dfe_settings.agc_enable = 1;
    dfe_settings.agc_window = 2048;
    dfe_settings.step = 2;
    dfe_env.write_dfe(dfe_settings);
    axil.max_delay = 3;
    dfe_env.start_rings(1);

    settings = env.default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 46.0;
    settings.dll_hz = 2.0;
    settings.pll_lock_threshold = 6000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 1;

    // Track without the notch
    start_channel(0, settings, start1);
    axil.write(16'h0008, 32'd1);
    $display("top_dfe_notch: channel %0d starts at sample %0d with both notches off", Channel,
             start1);
    env.run_ms(PhaseMs + 2);
    env.sample_count(end1);
    locked = locked_records(start1, end1, total);
    $display("top_dfe_notch: without the notch %0d of %0d records in PLL lock", locked, total);
    env.check(total >= PhaseMs - 2, $sformatf("%0d records without the notch", total));
    env.check(locked == 0, $sformatf(
              "the jammer did not break tracking: %0d of %0d records in PLL lock", locked, total));

    // Switch notch 0 on from 0 Hz and restart the channel in the same commit
    dfe_env.write_notch(0, 1, 1, 6, 2, 32'h0);
    start_channel(1, settings, start2);
    axil.write(16'h0008, 32'd2);
    $display("top_dfe_notch: notch 0 on and channel %0d restarts at sample %0d", Channel, start2);
    env.run_ms(PhaseMs + HoldMs + 2);

    // Check the notch frequency against the jammer
    dfe_env.found_hz(0, found);
    truth = 1520.0 + JammerOffsetHz;
    $display("top_dfe_notch: NOTCH0_FOUND %.1f Hz, jammer at %.1f Hz", found, truth);
    env.check(
        abs_real(found - truth) < FoundToleranceHz, $sformatf(
        "notch 0 at %.1f Hz, jammer at %.1f Hz, tolerance %.0f Hz", found, truth, FoundToleranceHz
        ));

    // Check lock from the first locked record to the end and the truth of the last records
    dfe_env.finish();
    lock_from = -1;
    worst_code = 0.0;
    doppler_mean = 0.0;
    records = 0;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      bul_track_error_t error_seen;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (record.channel != Channel || longint'(record.sample_count) < start2) continue;
      if (lock_from < 0 && record.pll_lock && record.mode == TrackPll)
        lock_from = longint'(record.sample_count);
      if (lock_from < 0) continue;
      env.check(record.pll_lock && record.mode == TrackPll, $sformatf(
                "channel %0d out of PLL lock at sample %0d after locking at %0d",
                Channel,
                record.sample_count,
                lock_from
                ));
      error_seen = env.truth_error(record, sat);
      if (abs_real(error_seen.code_error_chips) > worst_code)
        worst_code = abs_real(error_seen.code_error_chips);
      doppler_mean += error_seen.doppler_error_hz;
      records++;
    end
    env.check(lock_from >= 0 && lock_from <= start2 + FeSamplesPerMs * PhaseMs, $sformatf(
              "with the notch the channel locked at sample %0d, %0d ms after its start",
              lock_from,
              (lock_from - start2) / (FeSamplesPerMs)
              ));
    env.check(records >= HoldMs, $sformatf("%0d locked records with the notch", records));
    if (records > 0) doppler_mean /= real'(records);
    $display(
        "top_dfe_notch: with the notch, locked %0d ms after the start, %0d records in lock, code error up to %.4f chip, mean Doppler error %.2f Hz",
        (lock_from - start2) / (FeSamplesPerMs), records, worst_code, doppler_mean);
    env.check(worst_code < CodeTolerance, $sformatf(
              "code error %.4f chip, limit %.2f", worst_code, CodeTolerance));
    env.check(abs_real(doppler_mean) < DopplerMeanTolerance, $sformatf(
              "mean Doppler error %.2f Hz, limit %.1f", doppler_mean, DopplerMeanTolerance));


    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
