// Two jammers and two notches, top-level test

module tb_top_dfe_jammers;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int Channel = 20;
  localparam int Prn = 7;
  localparam int RunMs = 22;
  localparam int ReadMs = 2;
  localparam int SettleMs = 2;
  localparam real IfHz = 4.092e6;
  localparam real CarrierHz = 1520.0;
  localparam real FixedOffsetHz = -180.0e3;
  localparam real MovingOffsetHz = 90.0e3;
  localparam real SweepHz = 4.0e3;
  localparam real SweepPeriodS = 8.0e-3;
  localparam real JammerJnDb = 15.0;
  localparam real FoundToleranceHz = 1000.0;

  bul_tb_harness #(.MaxCycles(64'd10_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_dfe_pin_monitor pins;
  bul_dfe_env dfe_env;
  bul_sat sat;
  bul_jammer fixed_jammer;
  bul_jammer moving_jammer;

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Read both notch frequencies and compare them with the jammers at the time of the read
  task automatic check_notches(int ms);
    longint count;
    real found0, found1, fixed_hz, moving_hz, t;
    env.sample_count(count);
    dfe_env.found_hz(0, found0);
    dfe_env.found_hz(1, found1);
    t = real'(env.fe_origin + count) / fe.SampleRate;
    fixed_hz = fixed_jammer.frequency(t) - IfHz;
    moving_hz = moving_jammer.frequency(t) - IfHz;
    $display(
        "top_dfe_jammers: %0d ms: notch 0 at %.1f Hz (jammer %.1f Hz), notch 1 at %.1f Hz (jammer %.1f Hz)",
        ms, found0, fixed_hz, found1, moving_hz);
    env.check(abs_real(found0 - fixed_hz) < FoundToleranceHz, $sformatf(
              "%0d ms: notch 0 at %.1f Hz, fixed jammer at %.1f Hz", ms, found0, fixed_hz));
    env.check(abs_real(found1 - moving_hz) < FoundToleranceHz, $sformatf(
              "%0d ms: notch 1 at %.1f Hz, moving jammer at %.1f Hz", ms, found1, moving_hz));
  endtask

  initial begin
    bul_loop_settings_t settings;
    bul_dfe_settings_t  dfe_settings;
    longint start, now, lock_from;
    int locked_records;
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd661);
    mem = new(u_harness.axi_if, 64'd662);
    host = new(axil, mem, 64'd663);
    fe = new(u_harness.fe_if, 64'd664);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    pins = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_dfe_jammers", axil, host, fe, monitor);
    dfe_env = new(env, pins);

    // A 50 dB-Hz satellite, a fixed jammer below it and one sweeping above it
    sat = new(Prn, 311.37, CarrierHz, 50.0);
    sat.doppler_rate_hz_s = 0.8;
    sat.carrier_phase_cycles = 0.3;
    fe.add_sat(sat);
    fixed_jammer = new(IfHz + CarrierHz + FixedOffsetHz, JammerJnDb);
    fe.add_jammer(fixed_jammer);
    moving_jammer = new(IfHz + CarrierHz + MovingOffsetHz, JammerJnDb);
    moving_jammer.sweep_hz = SweepHz;
    moving_jammer.sweep_period_s = SweepPeriodS;
    moving_jammer.phase_cycles = 0.37;
    fe.add_jammer(moving_jammer);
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

    $display(
        "top_dfe_jammers: reset, jammers at %.0f Hz and %.0f Hz +- %.0f Hz, notches sweep from below them",
        CarrierHz + FixedOffsetHz, CarrierHz + MovingOffsetHz, SweepHz);
    u_harness.reset(10);
    axil.max_delay = 0;
    dfe_settings = bul_dfe_env::default_settings();
    dfe_settings.three_bit = 1;
    dfe_settings.agc_enable = 1;
    dfe_settings.agc_window = 2048;
    dfe_settings.step = 2;
    dfe_env.write_dfe(dfe_settings);
    dfe_env.write_notch(0, 1, 1, 6, 2, bul_ref_dfe::notch_word(CarrierHz + FixedOffsetHz - 15.0e3));
    dfe_env.write_notch(1, 1, 1, 6, 2, bul_ref_dfe::notch_word(CarrierHz + MovingOffsetHz - 15.0e3
                        ));
    axil.write(16'h0008, 32'd1);
    axil.max_delay = 3;
    dfe_env.start_rings(1);

    // Track the satellite with wide loops from close to the truth
    settings = env.default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 46.0;
    settings.dll_hz = 2.0;
    settings.pll_lock_threshold = 6000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 1;
    env.sample_count(now);
    start = env.aligned_start(sat, now + 2 * FeSamplesPerMs);
    env.write_start(Channel, sat, start, 0.03, 5.0);
    env.write_loop(Channel, settings);
    axil.write(host.chan_reg(16'h2000, Channel, 16'h00), env.control_word(1, 0, Prn, settings));
    axil.write(16'h0008, 32'd2);
    $display("top_dfe_jammers: channel %0d on PRN %0d from sample %0d", Channel, Prn, start);

    env.run_ms(SettleMs, SettleMs);
    for (int m = SettleMs; m < RunMs; m += ReadMs) begin
      check_notches(m);
      env.run_ms(ReadMs, ReadMs);
    end
    check_notches(RunMs);
    dfe_env.finish();

    // The channel must lock and hold PLL lock to the end
    lock_from = -1;
    locked_records = 0;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (record.channel != Channel) continue;
      if (lock_from < 0 && record.pll_lock && record.mode == TrackPll)
        lock_from = longint'(record.sample_count);
      if (lock_from < 0) continue;
      locked_records++;
      env.check(record.pll_lock && record.mode == TrackPll, $sformatf(
                "channel %0d out of PLL lock at sample %0d", Channel, record.sample_count));
    end
    $display("top_dfe_jammers: PLL lock %0d ms after the start, %0d records in lock",
             (lock_from - start) / (FeSamplesPerMs), locked_records);
    env.check(lock_from >= 0 && locked_records >= 3, $sformatf(
              "channel %0d locked at sample %0d with %0d records in lock",
              Channel,
              lock_from,
              locked_records
              ));

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
