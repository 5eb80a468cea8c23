// Notch retunes under tracking, top-level test

module tb_top_dfe_retune;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int Channel = 15;
  localparam int Prn = 7;
  localparam int LockMs = 18;
  localparam int NumRetunes = 4;
  localparam int RetuneMs = 2;
  localparam real IfHz = 4.092e6;
  localparam real CarrierHz = 1520.0;
  localparam real JammerOffsetHz = 60311.0;
  localparam real JammerJnDb = 15.0;
  localparam real Cn0DbHz = 50.0;
  localparam real PllHz = 46.0;
  localparam real TwoPi = 6.283185307179586;

  // Notch 0 follows the jammer, notch 1 holds a frequency; each row is one retune. The rows
  // reach both ends of the adaptation rate (0 and 5) and of the notch 1 bandwidth (5 and 10),
  // and put notch 1 3.1 kHz and 0.5 kHz from the carrier.
  localparam real Notch0OffsetHz[NumRetunes] = '{0.0, 1500.0, -500.0, 4000.0};
  localparam int Notch0Bandwidth[NumRetunes] = '{8, 6, 7, 8};
  localparam int Notch0Rate[NumRetunes] = '{4, 2, 0, 5};
  localparam real Notch1Hz[NumRetunes] = '{1.0e6, -1.6e3, 300.0e3, 2.0e3};
  localparam int Notch1Bandwidth[NumRetunes] = '{5, 9, 7, 10};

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
  bul_jammer jammer;
  longint retune_samples[$];

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Standard thermal jitter of a PLL in cycles
  function automatic real pll_jitter_cycles();
    real cn0;
    cn0 = $pow(10.0, Cn0DbHz / 10.0);
    return $sqrt(PllHz / cn0 * (1.0 + 1.0 / (2.0 * 0.001 * cn0))) / TwoPi;
  endfunction

  // Check lock and the carrier phase around every retune
  function automatic void check_tracking(longint start);
    real errors_seen[$];
    longint counts[$];
    real mean, step, worst_step, base_sum, bound;
    int base_count, lock_index;
    bit locked;
    locked = 0;
    lock_index = -1;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      bul_track_error_t error_seen;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (record.channel != Channel || longint'(record.sample_count) < start) continue;
      if (!locked && record.pll_lock && record.mode == TrackPll) begin
        locked = 1;
        $display("top_dfe_retune: PLL lock at sample %0d, %0d ms after the start",
                 record.sample_count, (longint'(record.sample_count) - start) / FeSamplesPerMs);
      end
      if (!locked) continue;
      env.check(record.pll_lock && record.mode == TrackPll, $sformatf(
                "channel %0d lost PLL lock at sample %0d", Channel, record.sample_count));
      error_seen = env.truth_error(record, sat);
      errors_seen.push_back(error_seen.carrier_phase_cycles - error_seen.truth_phase_cycles);
      counts.push_back(longint'(record.sample_count));
    end
    env.check(locked, "the channel never reached PLL lock");
    env.check(
        counts.size() > 0 && retune_samples.size() == NumRetunes && counts[0] < retune_samples[0],
        $sformatf(
        "lock came after the first retune or retunes are missing (%0d)", retune_samples.size()));
    if (errors_seen.size() < 2) return;
    mean = 0.0;
    foreach (errors_seen[i]) mean += errors_seen[i];
    mean /= real'(errors_seen.size());

    // Compare each retune's epoch-to-epoch phase change with the thermal jitter
    bound = 3.0 * $sqrt(2.0) * pll_jitter_cycles();
    worst_step = 0.0;
    base_sum = 0.0;
    base_count = 0;
    for (int i = 1; i < errors_seen.size(); i++) begin
      bit across;
      step   = errors_seen[i] - errors_seen[i-1];
      across = 0;
      foreach (retune_samples[r])
      if (counts[i-1] < retune_samples[r] && counts[i] >= retune_samples[r]) across = 1;
      if (!across) begin
        base_sum += step * step;
        base_count++;
        continue;
      end
      if (abs_real(step) > worst_step) worst_step = abs_real(step);
      env.check(abs_real(step) < bound, $sformatf(
                "carrier phase step of %.4f cycle across a retune at sample %0d, bound %.4f",
                step,
                counts[i],
                bound
                ));
    end
    $display(
        "top_dfe_retune: %0d locked epochs, largest phase change across a retune %.4f cycle, rms change elsewhere %.4f cycle, bound %.4f cycle (3 sqrt(2) times %.4f)",
        errors_seen.size(), worst_step, base_count > 0 ? $sqrt(base_sum / real'(base_count)) : 0.0,
        bound, pll_jitter_cycles());
  endfunction

  initial begin
    bul_loop_settings_t settings;
    bul_dfe_settings_t  dfe_settings;
    longint start, now;
    bit [31:0] value;
    real jammer_hz;
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd631);
    mem = new(u_harness.axi_if, 64'd632);
    host = new(axil, mem, 64'd633);
    fe = new(u_harness.fe_if, 64'd634);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    pins = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_dfe_retune", axil, host, fe, monitor);
    dfe_env = new(env, pins);

    // One 50 dB-Hz satellite and a jammer 60 kHz above it, 3-bit input with AGC
    sat = new(Prn, 311.37, CarrierHz, Cn0DbHz);
    sat.doppler_rate_hz_s = 0.8;
    sat.carrier_phase_cycles = 0.3;
    fe.add_sat(sat);
    jammer_hz = CarrierHz + JammerOffsetHz;
    jammer = new(IfHz + jammer_hz, JammerJnDb);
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

    $display("top_dfe_retune: reset, notch 0 on the jammer at %.0f Hz, notch 1 idle", jammer_hz);
    u_harness.reset(10);
    axil.max_delay = 0;
    dfe_settings = bul_dfe_env::default_settings();
    dfe_settings.three_bit = 1;
    dfe_settings.agc_enable = 1;
    dfe_settings.agc_window = 2048;
    dfe_settings.step = 2;
    dfe_env.write_dfe(dfe_settings);
    dfe_env.write_notch(0, 1, 1, 6, 2, bul_ref_dfe::notch_word(jammer_hz - 5000.0));
    dfe_env.write_notch(1, 1, 0, 6, 0, bul_ref_dfe::notch_word(-400.0e3));
    axil.write(16'h0008, 32'd1);
    axil.max_delay = 3;
    dfe_env.start_rings(1);

    // Start the channel close to the truth with wide loops
    settings = env.default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = PllHz;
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
    $display("top_dfe_retune: channel %0d on PRN %0d from sample %0d", Channel, Prn, start);
    env.run_ms(LockMs);

    // Retune both notches through the notch bank, one commit each time
    for (int r = 0; r < NumRetunes; r++) begin
      dfe_env.write_notch(0, 1, 1, Notch0Bandwidth[r], Notch0Rate[r], bul_ref_dfe::notch_word(
                          jammer_hz + Notch0OffsetHz[r]));
      dfe_env.write_notch(1, 1, 0, Notch1Bandwidth[r], 0, bul_ref_dfe::notch_word(Notch1Hz[r]));
      env.sample_count(now);
      retune_samples.push_back(now);
      axil.write(16'h0008, 32'(3 + r));
      $display(
          "top_dfe_retune: retune %0d at sample %0d: notch 0 to %.0f Hz from the jammer, b %0d, R %0d; notch 1 to %.0f Hz, b %0d",
          r, now, Notch0OffsetHz[r], Notch0Bandwidth[r], Notch0Rate[r], Notch1Hz[r],
          Notch1Bandwidth[r]);
      env.run_ms(RetuneMs, RetuneMs);
      axil.read(dfe_env.RegNotchGeneration, value);
      env.check(value[15:0] == 16'(3 + r), $sformatf(
                "NOTCH_GENERATION reads %0d after the commit of %0d", value, 3 + r));
    end
    env.run_ms(2);
    dfe_env.finish();
    axil.read(host.RegLockLost, value);
    env.check(value == 0, $sformatf("LOCK_LOST reads %06h", value));
    check_tracking(start);

    $display("top_dfe_retune: notch 0 engaged for %0d DFE samples, %0d banks applied",
             env.model.dfe.engaged_samples[0], env.model.dfe.applies);
    env.check(env.model.dfe.engaged_samples[0] > 0, "notch 0 never engaged on the jammer");

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
