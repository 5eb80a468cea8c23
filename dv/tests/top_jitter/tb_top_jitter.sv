// Carrier and code tracking jitter top-level test

module tb_top_jitter;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam real TwoPi = 6.283185307179586;
  localparam real NcoHz = 8.184e6 / 4294967296.0;
  localparam real Spacing = 0.5;
  localparam real PllHz = 15.0;
  localparam real FllHz = 1.0;
  localparam real DllHz = 2.0;
  localparam real TargetShare = 0.2;
  localparam real ConfidenceShare = 0.1;
  localparam real SmokeFactor = 3.0;

  // Weak-signal runs start strong, enter weak-signal mode at the first C/N0 estimate and
  // then drop to the measured level
  localparam real StrongCn0 = 40.0;
  localparam int WeakEntryMs = 100;
  localparam int EnterCn0 = 4200;
  localparam int ExitCn0 = 4800;
  localparam bit [15:0] WeakPllK1 = 16'd7000;
  localparam bit [15:0] WeakPllK2 = 16'd748;
  localparam bit [15:0] WeakDllK1 = 16'd22400;
  localparam bit [15:0] WeakDllK2 = 16'd61200;

  bul_tb_harness #(.MaxCycles(64'd20_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_sat sats[$];
  bul_loop_settings_t settings;

  // Run length, settling time, level and number of satellites, from plusargs
  int run_ms = 14;
  int settle_ms = 6;
  real cn0_dbhz = 50.0;
  int sat_count = 3;
  bit long_run = 0;
  bit weak_run = 0;
  longint measure_from = -1;
  bit pattern[8] = '{1, 0, 1, 1, 0, 1, 0, 0};

  // Return the noise bandwidth of a second-order loop from its gains in 1/s and 1/s^2
  function automatic real noise_bandwidth(real kp, real ki);
    return kp / 4.0 + ki / (4.0 * kp);
  endfunction

  // Find the PLL noise bandwidth of the committed words, with the FLL assistance, which
  // integrates the angle difference and so adds its gain to the proportional term
  function automatic real pll_bandwidth(bit [31:0] words[6]);
    real kp, ki;
    kp = (real'(words[1][15:0]) + real'(words[0][15:0])) * NcoHz;
    ki = real'(words[1][31:16]) / 16.0 * NcoHz * 1000.0;
    return noise_bandwidth(kp, ki);
  endfunction

  function automatic real dll_bandwidth(bit [31:0] words[6]);
    real kp, ki;
    kp = real'(words[3][15:0]) / 8.0 * NcoHz;
    ki = real'(words[3][31:16]) / 8192.0 * NcoHz * 1000.0;
    return noise_bandwidth(kp, ki);
  endfunction

  // Thermal carrier-phase jitter of a Costas PLL in cycles
  function automatic real pll_thermal(real bandwidth, real dump_s);
    real cn0;
    cn0 = $pow(10.0, cn0_dbhz / 10.0);
    return $sqrt(bandwidth / cn0 * (1.0 + 1.0 / (2.0 * dump_s * cn0))) / TwoPi;
  endfunction

  // Thermal code jitter of a non-coherent early-minus-late DLL in chips
  function automatic real dll_thermal(real bandwidth, real dump_s);
    real cn0;
    cn0 = $pow(10.0, cn0_dbhz / 10.0);
    return $sqrt(
        bandwidth * Spacing / (2.0 * cn0) * (1.0 + 2.0 / ((2.0 - Spacing) * dump_s * cn0))
    );
  endfunction

  // Gather the errors of every channel against the truth after the settling time, each
  // about its own channel mean, and return the root-mean-square carrier and code errors
  function automatic void jitter(output real carrier_rms, output real code_rms, output int samples,
                                 output real span_s);
    real carrier_square, code_square;
    int channels;
    carrier_square = 0.0;
    code_square = 0.0;
    samples = 0;
    span_s = 0.0;
    channels = 0;
    foreach (sats[s]) begin
      bul_track_error_t errors_seen[$];
      real phase_mean, code_mean;
      longint first;
      first = -1;
      foreach (host.received[host.RingMeas][r]) begin
        meas_record_t record;
        record = meas_record_t'(host.received[host.RingMeas][r]);
        if (int'(record.channel) != s) continue;
        if (first < 0) first = longint'(record.sample_count);
        if (longint'(record.sample_count) < first + longint'(settle_ms) * FeSamplesPerMs) continue;
        if (longint'(record.sample_count) < measure_from) continue;
        errors_seen.push_back(env.truth_error(record, sats[s]));
      end
      if (errors_seen.size() < 2) continue;
      env.check(errors_seen[$].mode == TrackPll && errors_seen[$].pll_lock, $sformatf(
                "channel %0d ends in mode %0d with PLL lock %0d",
                s,
                errors_seen[$].mode,
                errors_seen[$].pll_lock
                ));

      // Remove each channel's mean, folding the carrier phase to half a cycle
      phase_mean = 0.0;
      code_mean  = 0.0;
      foreach (errors_seen[i]) begin
        real folded;
        folded = errors_seen[i].carrier_phase_cycles - errors_seen[i].truth_phase_cycles;
        folded = 2.0 * folded - $floor(2.0 * folded + 0.5);
        phase_mean += folded / 2.0;
        code_mean += errors_seen[i].code_error_chips;
      end
      phase_mean /= real'(errors_seen.size());
      code_mean /= real'(errors_seen.size());
      foreach (errors_seen[i]) begin
        real folded;
        folded = errors_seen[i].carrier_phase_cycles - errors_seen[i].truth_phase_cycles;
        folded = 2.0 * folded - $floor(2.0 * folded + 0.5);
        folded = folded / 2.0 - phase_mean;
        carrier_square += folded * folded;
        code_square += (errors_seen[i].code_error_chips - code_mean)
            * (errors_seen[i].code_error_chips - code_mean);
      end
      samples += errors_seen.size();
      span_s += real'(errors_seen[$].sample_count - errors_seen[0].sample_count) / fe.SampleRate;
      channels++;
    end
    env.check(channels == sats.size(), $sformatf(
              "%0d of %0d channels have records after the settling time", channels, sats.size()));
    carrier_rms = samples > 0 ? $sqrt(carrier_square / real'(samples)) : 99.0;
    code_rms = samples > 0 ? $sqrt(code_square / real'(samples)) : 99.0;
  endfunction

  // Compare one measured jitter with its thermal figure
  function automatic void judge(string name, string unit, real measured, real resolution,
                                real thermal, real independent);
    real corrected, ratio, half_width;

    // Remove the rounding of the measurement field, uniform over one step
    corrected = measured * measured - resolution * resolution / 12.0;
    corrected = corrected > 0.0 ? $sqrt(corrected) : 0.0;
    ratio = corrected / thermal;
    half_width = 1.96 / $sqrt(2.0 * independent);
    $display(
        "top_jitter: %s jitter %.5f %s (rounding removed), thermal %.5f %s, ratio %.3f, 95%% interval of the ratio +/-%.3f from %.0f independent samples",
        name, corrected, unit, thermal, unit, ratio, half_width * ratio, independent);
    if (long_run) begin
      env.check(half_width <= ConfidenceShare, $sformatf(
                "%s: %.0f independent samples give a 95%% interval of +/-%.1f%%, above %.0f%%",
                name,
                independent,
                100.0 * half_width,
                100.0 * ConfidenceShare
                ));
      env.check(
          ratio > 1.0 - TargetShare && ratio < 1.0 + TargetShare, $sformatf(
          "%s jitter is %.3f of the thermal figure, outside 1 +/- %.1f", name, ratio, TargetShare));
    end else begin
      env.check(ratio < SmokeFactor, $sformatf(
                "%s jitter is %.3f of the thermal figure, above the smoke bound %.1f",
                name,
                ratio,
                SmokeFactor
                ));
    end
  endfunction

  initial begin
    bit [31:0] words[6];
    longint now;
    real pll_hz, dll_hz, carrier_rms, code_rms, span_s;
    int samples;
    u_harness.wait_selected();
    @(posedge u_harness.clk);
    void'($value$plusargs("jitter_ms=%d", run_ms));
    void'($value$plusargs("jitter_settle_ms=%d", settle_ms));
    void'($value$plusargs("jitter_cn0=%f", cn0_dbhz));
    void'($value$plusargs("jitter_sats=%d", sat_count));
    long_run = $test$plusargs("jitter_long");
    if (!$test$plusargs("max_cycles="))
      u_harness.watchdog_limit = 64'd98208 * longint'(run_ms + WeakEntryMs + 30);

    axil = new(u_harness.axil_if, 64'd901);
    mem = new(u_harness.axi_if, 64'd902);
    host = new(axil, mem, 64'd903);
    fe = new(u_harness.fe_if, 64'd904);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_jitter", axil, host, fe, monitor);
    if (long_run)
      $display(
          "top_jitter: long run of %0d ms at %.1f dB-Hz on %0d channels",
          run_ms,
          cn0_dbhz,
          sat_count
      );
    else
      $display(
          "top_jitter: smoke run of %0d ms at %.1f dB-Hz on %0d channels, which checks the records and the measurement but not the jitter target (make jitter)",
          run_ms,
          cn0_dbhz,
          sat_count
      );
    env.check(sat_count >= 1 && sat_count <= 24, "satellite count outside 1 to 24");
    weak_run = cn0_dbhz < 35.0;

    // Spread the satellites in Doppler, so their codes slide over the sample grid
    for (int s = 0; s < sat_count; s++) begin
      bul_sat sat;
      sat = new(
          1 + s,
          37.0 + 83.37 * real'(s),
          -2150.0 + 1730.0 * real'(s % 4) + 97.0 * s,
          weak_run ? StrongCn0 : cn0_dbhz
      );
      sat.carrier_phase_cycles = 0.11 * real'(s);
      if (weak_run) begin
        foreach (pattern[b]) sat.data_bits.push_back(pattern[b]);
        sat.data_enable = 1;
        sat.data_offset_ms = s % 20;
      end
      sats.push_back(sat);
      fe.add_sat(sat);
    end
    fe.keep_samples = 0;
    fe.truth_interval = 0;
    fe.start_gap = 400;
    axil.idle();
    fork
      mem.run();
      fe.run();
      monitor.run();
    join_none

    $display("top_jitter: reset, then configure the DFE, epochs and rings");
    u_harness.reset(10);
    env.configure(1);

    // Start every channel on its satellite with a narrow FLL assistance
    settings = env.default_settings();
    settings.fll_hz = FllHz;
    settings.pll_hz = PllHz;
    settings.dll_hz = DllHz;
    settings.spacing = SpacingHalf;
    settings.pll_lock_threshold = 6000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 1;
    env.loop_words(settings, words);
    if (weak_run) begin
      words[1] = {WeakPllK2, WeakPllK1};
      words[3] = {WeakDllK2, WeakDllK1};
    end
    pll_hz = pll_bandwidth(words);
    dll_hz = dll_bandwidth(words);
    env.sample_count(now);
    foreach (sats[s]) begin
      longint start;
      start = env.aligned_start(sats[s], now + 2 * FeSamplesPerMs + 200 * s);
      env.write_start(s, sats[s], start, 0.0, 0.0);
      env.write_loop(s, settings);
      if (weak_run) begin
        axil.write(host.chan_reg(16'h2000, s, 16'h40), {8'd0, 8'd255, 16'd2});
        axil.write(host.chan_reg(16'h2000, s, 16'h44), 32'd1);
        axil.write(host.chan_reg(16'h2000, s, 16'h48), {16'(ExitCn0), 16'(EnterCn0)});
        axil.write(host.chan_reg(16'h2000, s, 16'h4C), {WeakPllK2, WeakPllK1});
        axil.write(host.chan_reg(16'h2000, s, 16'h50), {WeakDllK2, WeakDllK1});
      end
      axil.write(host.chan_reg(16'h2000, s, 16'h00), env.control_word(1, 0, sats[s].prn, settings));
    end
    axil.write(16'h0008, 32'd1);

    // Enter weak-signal mode strong, then drop every satellite to the measured level
    if (weak_run) begin
      int weak_channels;
      env.run_ms(WeakEntryMs, long_run ? 50 : 5);
      weak_channels = 0;
      foreach (sats[s]) begin
        bit [31:0] value;
        axil.read(16'h8000 + 16'(s * 16), value);
        if (value[1:0] == 2'(TrackWeak)) weak_channels++;
      end
      env.check(weak_channels == sats.size(), $sformatf(
                "%0d of %0d channels in weak-signal mode after %0d ms",
                weak_channels,
                sats.size(),
                WeakEntryMs
                ));
      env.sample_count(measure_from);
      measure_from += longint'(settle_ms) * FeSamplesPerMs;
      foreach (sats[s]) sats[s].cn0_dbhz = cn0_dbhz;
      $display("top_jitter: %0d channels in weak-signal mode, all satellites now at %.1f dB-Hz",
               weak_channels, cn0_dbhz);
    end
    env.run_ms(run_ms, long_run ? 50 : 5);
    env.drain();

    // Measure both jitters and compare them with the thermal expressions
    jitter(carrier_rms, code_rms, samples, span_s);
    $display(
        "top_jitter: %0d records over %.3f s of channel time, PLL noise bandwidth %.2f Hz with the FLL assistance, DLL %.2f Hz",
        samples, span_s, pll_hz, dll_hz);
    judge("carrier phase", "cycle", carrier_rms, 1.0 / 1024.0, pll_thermal(
          pll_hz, weak_run ? 0.02 : 1.0e-3), 4.0 * pll_hz * span_s);
    judge("code", "chip", code_rms, 1.0 / 1024.0, dll_thermal(dll_hz, weak_run ? 0.02 : 1.0e-3),
          4.0 * dll_hz * span_s);

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
