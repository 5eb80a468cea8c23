// Carrier and code tracking jitter top-level test

`ifdef BUL_TB_COMBINED
`define TB_JITTER_LOOP `BUL_TB_DUT.u_loop_processor
`else
`define TB_JITTER_LOOP u_harness.`BUL_TB_DUT.u_loop_processor
`endif

module tb_top_jitter;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam real TwoPi = 6.283185307179586;
  localparam real NcoHz = 8.184e6 / 4294967296.0;
  localparam real Spacing = 0.5;
  localparam real PllHz = 15.0;
  localparam real FllHz = 1.0;
  localparam real DllHz = 2.0;
  localparam real WeakPllHz = 5.0;
  localparam real WeakDllHz = 2.0;

  // Coefficients for these bandwidths by the loop processor document's design rule, the
  // PLL words with the FLL assistance of 1,400 and the weak words without assistance
  localparam bit [15:0] PllK1 = 16'd18652;
  localparam bit [15:0] PllK2 = 16'd6131;
  localparam bit [15:0] DllK1 = 16'd22250;
  localparam bit [15:0] DllK2 = 16'd60392;
  localparam bit [15:0] WeakPllK1 = 16'd5507;
  localparam bit [15:0] WeakPllK2 = 16'd462;
  localparam bit [15:0] WeakDllK1 = 16'd20181;
  localparam bit [15:0] WeakDllK2 = 16'd49682;
  localparam real SmokeFactor = 3.0;
  localparam real QuantizerLossDb = 0.55;
  localparam real ChipRate = 1.023e6;

  // Search up to 10 ms for a start on the signal's carrier phase, so that the satellite
  // near 0 Hz starts on it too and no channel starts with a phase error to settle
  localparam longint StartSpan = 10 * FeSamplesPerMs;

  // New NCO words apply 1,024 DFE samples after the closing epoch
  localparam real ApplyDelayMs = 1024.0 / 8184.0;

  // Weak-signal runs start strong, enter weak-signal mode at the first C/N0 estimate and
  // then drop to the measured level
  localparam real StrongCn0 = 40.0;
  localparam int WeakEntryMs = 100;
  localparam int EnterCn0 = 4200;
  localparam int ExitCn0 = 4800;

  // Weak-signal lock rule of the loop processor document for 20 ms dumps
  localparam bit [15:0] WeakPllLockThreshold = 16'd7400;
  localparam bit [15:0] WeakFllLockThreshold = 16'd65535;
  localparam bit [7:0] WeakLockCount = 8'd16;
  localparam bit [2:0] WeakLockAverage = 3'd2;

  // Band-limit the signals as the 2 MHz RF filter of an L1 front end does, because an
  // unfiltered code edge makes the DLL rest where the sample grid puts it
  localparam real BandLimitHz = 2.0e6;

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
  bit use_model = 1;
  int seed = 0;
  string errors_file = "";
  int errors_fd = 0;
  int errors_written = 0;
  longint measure_from = -1;
  bit pattern[8] = '{1, 0, 1, 1, 0, 1, 0, 0};

  // Record the loop processor's inputs and results of every live dump, one line each, with
  // +jitter_loop_trace=<file>, for dv/scripts/loop_replay.py
  int trace_fd = 0;
  logic trace_save_q = 1'b0;

  always @(posedge u_harness.clk) begin
    dump_t traced;
    traced = `TB_JITTER_LOOP.dump;
    if (trace_fd != 0 && `TB_JITTER_LOOP.u_estimate.save_i && !trace_save_q)
      $fdisplay(
          trace_fd,
          "dump %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
          `TB_JITTER_LOOP.channel,
          traced.close_sample,
          traced.length_ms,
          `TB_JITTER_LOOP.pll_mode_q,
          `TB_JITTER_LOOP.mode,
          `TB_JITTER_LOOP.pll_lock,
          `TB_JITTER_LOOP.fll_lock,
          traced.prompt.i,
          traced.prompt.q,
          traced.early.i,
          traced.early.q,
          traced.late.i,
          traced.late.q,
          `TB_JITTER_LOOP.theta_q,
          `TB_JITTER_LOOP.phase_error_q,
          `TB_JITTER_LOOP.freq_error_q,
          `TB_JITTER_LOOP.code_error_q,
          `TB_JITTER_LOOP.freq,
          `TB_JITTER_LOOP.rate,
          `TB_JITTER_LOOP.code,
          `TB_JITTER_LOOP.carrier_word,
          `TB_JITTER_LOOP.code_word,
          `TB_JITTER_LOOP.published,
          `TB_JITTER_LOOP.cn0
      );
    if (trace_fd != 0 && `TB_JITTER_LOOP.u_mode.lock_i)
      $fdisplay(
          trace_fd,
          "lock %0d %0d %0d %0d %0d %0d",
          `TB_JITTER_LOOP.channel,
          `TB_JITTER_LOOP.u_mode.pll_metric_next,
          `TB_JITTER_LOOP.u_mode.fll_metric_next,
          `TB_JITTER_LOOP.u_mode.pll_lock_next,
          `TB_JITTER_LOOP.u_mode.fll_lock_next,
          `TB_JITTER_LOOP.u_mode.lock_lost
      );
    trace_save_q <= `TB_JITTER_LOOP.u_estimate.save_i;
  end

  // Return the noise bandwidth of the sampled second-order loop from its gains in 1/s and
  // 1/s^2, as the loop processor document defines it: the replica phase variance averaged
  // over the time within a dump, over 2 T, for discriminator noise of unit variance. The
  // loop takes the mean error over each dump of T ms, updates once per dump and applies the
  // word ApplyDelayMs after the closing epoch. The state at a closing epoch is the error,
  // the integrator and the two last words.
  function automatic real discrete_bandwidth(real kp, real ki, int dump_ms);
    real a[4][4], p[4][4], power[4][4], next[4][4], m[4], b[4];
    real t, d, l, integral;
    t = real'(dump_ms) * 1.0e-3;
    d = ApplyDelayMs * 1.0e-3;
    l = t - d;

    // Form the state update, with m the row of the dump's mean error
    m = '{1.0, 0.0, -l * l / (2.0 * t), -(d * d / 2.0 + d * l) / t};
    a[0] = '{1.0, 0.0, -l, -d};
    for (int j = 0; j < 4; j++) begin
      a[1][j] = (j == 1 ? 1.0 : 0.0) + ki * t * m[j];
      a[2][j] = a[1][j] + kp * m[j];
      a[3][j] = (j == 2 ? 1.0 : 0.0);
    end
    b = '{0.0, ki * t, ki * t + kp, 0.0};

    // Sum A^k b b' A'^k by doubling, 2^24 dumps in all
    foreach (p[i, j]) p[i][j] = b[i] * b[j];
    power = a;
    for (int step = 0; step < 24; step++) begin
      foreach (next[i, j]) begin
        next[i][j] = p[i][j];
        for (int k = 0; k < 4; k++)
        for (int n = 0; n < 4; n++) next[i][j] += power[i][k] * p[k][n] * power[j][n];
      end
      p = next;
      foreach (next[i, j]) begin
        next[i][j] = 0.0;
        for (int k = 0; k < 4; k++) next[i][j] += power[i][k] * power[k][j];
      end
      power = next;
    end

    // Integrate the error variance over the dump, before and after the word changes
    integral = d * p[0][0] - d * d * p[0][3] + d * d * d / 3.0 * p[3][3];
    integral += l * p[0][0] + l * l * l / 3.0 * p[2][2] + l * d * d * p[3][3] - l * l * p[0][2]
        - 2.0 * d * l * p[0][3] + l * l * d * p[2][3];
    return integral / t / (2.0 * t);
  endfunction

  // Gains of the carrier and code loops in 1/s and 1/s^2 from their coefficients. The FLL
  // assistance adds the angle difference of two dumps to the frequency integrator, which
  // sums to a proportional term, so its coefficient joins the PLL's.
  function automatic void pll_gains(int k1, int k2, int fll_k1, output real kp, output real ki);
    kp = real'(k1 + fll_k1) * NcoHz;
    ki = real'(k2) / 16.0 * NcoHz * 1000.0;
  endfunction

  function automatic void dll_gains(int k1, int k2, output real kp, output real ki);
    kp = real'(k1) / 8.0 * NcoHz;
    ki = real'(k2) / 8192.0 * NcoHz * 1000.0;
  endfunction

  // Return the noise bandwidth of committed PLL or DLL words at a dump length
  function automatic real pll_bandwidth(bit [15:0] k1, bit [15:0] k2, int fll_k1, int dump_ms);
    real kp, ki;
    pll_gains(int'(k1), int'(k2), fll_k1, kp, ki);
    return discrete_bandwidth(kp, ki, dump_ms);
  endfunction

  function automatic real dll_bandwidth(bit [15:0] k1, bit [15:0] k2, int dump_ms);
    real kp, ki;
    dll_gains(int'(k1), int'(k2), kp, ki);
    return discrete_bandwidth(kp, ki, dump_ms);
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

      env.check(errors_seen[$].mode == (weak_run ? TrackWeak : TrackPll) && errors_seen[$].pll_lock,
                $sformatf(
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
      $display("top_jitter: %s jitter of this run only, judged over all runs by jitter_stats.py",
               name);
    end else begin
      env.check(ratio < SmokeFactor, $sformatf(
                "%s jitter is %.3f of the thermal figure, above the smoke bound %.1f",
                name,
                ratio,
                SmokeFactor
                ));
    end
  endfunction

  // Append the truth errors of the measurement records received since the last call
  function automatic void write_errors();
    if (errors_fd == 0) return;
    for (int r = errors_written; r < host.received[host.RingMeas].size(); r++) begin
      meas_record_t record;
      bul_track_error_t seen;
      bul_sat sat;
      int channel;
      real folded;
      record  = meas_record_t'(host.received[host.RingMeas][r]);
      channel = int'(record.channel);
      if (channel >= sats.size()) continue;
      sat = sats[channel];
      seen = env.truth_error(record, sat);
      folded = seen.carrier_phase_cycles - seen.truth_phase_cycles;
      folded = 2.0 * folded - $floor(2.0 * folded + 0.5);
      $fdisplay(errors_fd, "error %0d %0d %.7f %.7f %0d %0d", channel, seen.sample_count,
                folded / 2.0, seen.code_error_chips, seen.mode, seen.pll_lock);
    end
    errors_written = host.received[host.RingMeas].size();

    // Give the float C/N0 so far, the last line of a channel counting
    foreach (sats[s])
    if (env.meter != null && env.meter.blocks[s] >= 10)
      $fdisplay(errors_fd, "cn0 %0d %.4f %0d", s, env.meter.cn0_dbhz(s), env.meter.blocks[s]);
    $fflush(errors_fd);
  endfunction

  // Run the block, with the model compared every millisecond unless the model is off
  task automatic run_for(int ms, int report_ms);
    if (use_model) begin
      env.run_ms(ms, report_ms);
      write_errors();
      return;
    end
    for (int m = 1; m <= ms; m++) begin
      repeat (98208) @(posedge u_harness.clk);
      env.advance();
      if (m % report_ms == 0 || m == ms) begin
        write_errors();
        $display("top_jitter: %0d of %0d ms, %0d measurement records, model off, DFE model on", m,
                 ms, host.received[host.RingMeas].size());
      end
    end
  endtask

  // Stop the samples and let the rings drain, comparing the records when the model runs
  task automatic finish_rings();
    bit [31:0] value;
    if (use_model) begin
      env.drain();
      return;
    end
    fe.hold = 1;
    repeat (30000) @(posedge u_harness.clk);
    host.consumer_run[host.RingMeas] = 0;
    host.consumer_run[host.RingDump] = 0;
    repeat (4000) @(posedge u_harness.clk);
    host.service(host.RingMeas);
    host.service(host.RingDump);
    axil.read(host.ring_reg(host.RingDump, 16'h1C), value);
    env.check(value == 0, $sformatf("dump ring DROPPED reads %0d", value));
    axil.read(host.ring_reg(host.RingMeas, 16'h1C), value);
    env.check(value == 0, $sformatf("measurement ring DROPPED reads %0d", value));
    axil.read(host.ring_reg(host.RingMeas, 16'h24), value);
    env.check(value == 0, $sformatf("EPOCHS_DROPPED reads %0d", value));
    $display("top_jitter: drained, %0d measurement records, not compared with the model",
             host.received[host.RingMeas].size());
  endtask

  // Write the run's settings for the pooled analysis
  function automatic void write_header(bit [31:0] words[6], real pll_hz, real dll_hz);
    $fdisplay(errors_fd, "param seed %0d", seed);
    $fdisplay(errors_fd, "param cn0_dbhz %.3f", cn0_dbhz);
    $fdisplay(errors_fd, "param sats %0d", sat_count);
    $fdisplay(errors_fd, "param run_ms %0d", run_ms);
    $fdisplay(errors_fd, "param settle_ms %0d", settle_ms);
    $fdisplay(errors_fd, "param dump_ms %0d", weak_run ? 20 : 1);
    $fdisplay(errors_fd, "param spacing_chips %.4f", Spacing);
    $fdisplay(errors_fd, "param pll_hz %.4f", pll_hz);
    $fdisplay(errors_fd, "param dll_hz %.4f", dll_hz);
    $fdisplay(errors_fd, "param fll_k1 %0d", weak_run ? 16'd0 : words[0][15:0]);
    $fdisplay(errors_fd, "param pll_k1 %0d", words[1][15:0]);
    $fdisplay(errors_fd, "param pll_k2 %0d", words[1][31:16]);
    $fdisplay(errors_fd, "param dll_k1 %0d", words[3][15:0]);
    $fdisplay(errors_fd, "param dll_k2 %0d", words[3][31:16]);
    $fdisplay(errors_fd, "param noise_sigma %.6f", fe.noise_sigma);
    $fdisplay(errors_fd, "param threshold %.6f", fe.threshold);
    $fdisplay(errors_fd, "param three_bit %0d", fe.three_bit);
    $fdisplay(errors_fd, "param sample_rate %.1f", fe.SampleRate);
    $fdisplay(errors_fd, "param band_limit_hz %.1f", fe.band_limit_hz);
    $fdisplay(errors_fd, "param model %0d", use_model);
    $fdisplay(errors_fd, "param apply_delay_ms %.6f", ApplyDelayMs);
    foreach (sats[s])
    $fdisplay(errors_fd, "sat %0d %0d %.3f %.3f", s, sats[s].prn, cn0_dbhz, sats[s].doppler_hz);
  endfunction

  // Return the mean of the float C/N0 of all channels in dB-Hz, or -99 before any
  function automatic real effective_cn0();
    real total;
    int  count;
    total = 0.0;
    count = 0;
    if (env.meter == null) return -99.0;
    foreach (sats[s]) begin
      real value;
      value = env.meter.cn0_dbhz(s);
      if (value < -90.0) continue;
      total += $pow(10.0, value / 10.0);
      count++;
    end
    return count > 0 ? 10.0 * $log10(total / real'(count)) : -99.0;
  endfunction

  // Return the loss of the filtered code against the unfiltered replica at zero delay, the
  // integral of the step response s(u) - s(-u) over the first chip; the other satellites'
  // share of the noise changes by less than 0.02 dB and is left as it is
  function automatic real filter_loss_db();
    int  centre;
    real sum;
    if (fe.band_limit_hz <= 0.0) return 0.0;
    fe.build_filter();
    centre = bul_fe_model::FilterHalfChips * bul_fe_model::FilterSteps;
    sum = 0.0;
    for (int i = 1; i <= bul_fe_model::FilterSteps; i++)
    sum += fe.filter_step[centre+i] - fe.filter_step[centre-i];
    return -20.0 * $log10(sum / real'(bul_fe_model::FilterSteps));
  endfunction

  initial begin
    bit [31:0] words[6], measured[6];
    string trace_file;
    int assist;
    real effective, predicted;
    longint now;
    real pll_hz, dll_hz, carrier_rms, code_rms, span_s;
    int samples;
    u_harness.wait_selected();
    @(posedge u_harness.clk);
    void'($value$plusargs("jitter_ms=%d", run_ms));
    void'($value$plusargs("jitter_settle_ms=%d", settle_ms));
    void'($value$plusargs("jitter_cn0=%f", cn0_dbhz));
    void'($value$plusargs("jitter_sats=%d", sat_count));
    void'($value$plusargs("jitter_seed=%d", seed));
    void'($value$plusargs("jitter_errors=%s", errors_file));
    long_run  = $test$plusargs("jitter_long");
    use_model = !$test$plusargs("jitter_no_model");
    if (!$test$plusargs("max_cycles="))
      u_harness.watchdog_limit = 64'd98208 * longint'(run_ms + WeakEntryMs + 30);

    axil = new(u_harness.axil_if, 64'd901 + 64'(seed) * 64'd1000);
    mem = new(u_harness.axi_if, 64'd902 + 64'(seed) * 64'd1000);
    host = new(axil, mem, 64'd903 + 64'(seed) * 64'd1000);
    fe = new(u_harness.fe_if, 64'd904 + 64'(seed) * 64'd1000);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_jitter", axil, host, fe, monitor);
    if ($value$plusargs("jitter_loop_trace=%s", trace_file)) begin
      trace_fd = $fopen(trace_file, "w");
      env.check(trace_fd != 0, $sformatf("cannot open %s", trace_file));
    end
    if (long_run)
      $display(
          "top_jitter: long run of %0d ms at %.1f dB-Hz on %0d channels, seed %0d, model %s",
          run_ms,
          cn0_dbhz,
          sat_count,
          seed,
          use_model ? "on" : "off"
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
    fe.band_limit_hz = BandLimitHz;
    fe.keep_samples = 0;
    fe.truth_interval = 0;
    fe.start_gap = 400;
    axil.idle();
    fork
      mem.run();
      fe.run();
    join_none
    fork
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

    // Set the loops designed for their dump length, 1 ms before and 20 ms in weak-signal mode
    words[1] = {PllK2, PllK1};
    words[3] = {DllK2, DllK1};
    measured = words;
    if (weak_run) begin
      measured[1] = {WeakPllK2, WeakPllK1};
      measured[3] = {WeakDllK2, WeakDllK1};
    end
    assist = weak_run ? 0 : int'(words[0][15:0]);
    pll_hz = pll_bandwidth(measured[1][15:0], measured[1][31:16], assist, weak_run ? 20 : 1);
    dll_hz = dll_bandwidth(measured[3][15:0], measured[3][31:16], weak_run ? 20 : 1);
    $display(
        "top_jitter: PLL %0d and %0d with FLL assistance %0d, noise bandwidth %.3f Hz at %0d ms dumps; DLL %0d and %0d, %.3f Hz",
        measured[1][15:0], measured[1][31:16], assist, pll_hz, weak_run ? 20 : 1,
        measured[3][15:0], measured[3][31:16], dll_hz);
    env.check(
        pll_hz > 0.995 * (weak_run ? WeakPllHz : PllHz)
              && pll_hz < 1.005 * (weak_run ? WeakPllHz : PllHz),
        $sformatf("PLL noise bandwidth %.3f Hz of the designed words", pll_hz));
    env.check(
        dll_hz > 0.995 * (weak_run ? WeakDllHz : DllHz)
              && dll_hz < 1.005 * (weak_run ? WeakDllHz : DllHz),
        $sformatf("DLL noise bandwidth %.3f Hz of the designed words", dll_hz));
    if (errors_file != "") begin
      errors_fd = $fopen(errors_file, "w");
      env.check(errors_fd != 0, $sformatf("cannot open %s", errors_file));
      if (errors_fd != 0) write_header(measured, pll_hz, dll_hz);
    end
    env.sample_count(now);
    foreach (sats[s]) begin
      longint start;
      start = env.aligned_start(sats[s], now + 2 * FeSamplesPerMs + 200 * s, 0.02, StartSpan);
      env.write_start(s, sats[s], start, 0.0, 0.0);
      for (int w = 0; w < 6; w++)
      axil.write(host.chan_reg(16'h2000, s, 16'(16'h1C + 4 * w)), words[w]);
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

    // Correlate the DFE output in float with the truth, which needs no settled loop
    env.meter = new(fe, env.fe_origin, sats);
    env.meter.first_count = now;
    env.model.keep_dfe = 1;
    env.model.dfe_only = !use_model;

    // Enter weak-signal mode strong, then drop every satellite to the measured level
    if (weak_run) begin
      int weak_channels;
      bit [31:0] weak_lock;
      run_for(WeakEntryMs, long_run ? 50 : 5);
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

      // Commit the weak-signal lock rule, which leaves a lost signal to the PLL detector
      weak_lock = {WeakFllLockThreshold, WeakPllLockThreshold};
      foreach (sats[s]) begin
        axil.write(host.chan_reg(16'h2000, s, 16'h2C), weak_lock);
        axil.write(host.chan_reg(16'h2000, s, 16'h30), {21'd0, WeakLockAverage, WeakLockCount});
      end
      axil.write(16'h0008, 32'd2);
      $display(
          "top_jitter: weak-signal lock rule committed, PLL threshold %0d, FLL %0d, count %0d, average %0d",
          WeakPllLockThreshold, WeakFllLockThreshold, WeakLockCount, WeakLockAverage);

      env.sample_count(measure_from);
      measure_from += longint'(settle_ms) * FeSamplesPerMs;
      env.meter = new(fe, env.fe_origin, sats);
      env.meter.first_count = measure_from;
      if (errors_fd != 0) $fdisplay(errors_fd, "param measure_from %0d", measure_from);
      foreach (sats[s]) sats[s].cn0_dbhz = cn0_dbhz;
      $display("top_jitter: %0d channels in weak-signal mode, all satellites now at %.1f dB-Hz",
               weak_channels, cn0_dbhz);
    end
    run_for(run_ms, long_run ? 50 : 5);
    finish_rings();

    // Measure both jitters and compare them with the thermal expressions
    write_errors();
    jitter(carrier_rms, code_rms, samples, span_s);
    if (errors_fd != 0) begin
      $fdisplay(errors_fd, "end %0d", samples);
      $fclose(errors_fd);
    end
    if (trace_fd != 0) $fclose(trace_fd);
    $display(
        "top_jitter: %0d records over %.3f s of channel time, PLL noise bandwidth %.2f Hz with the FLL assistance, DLL %.2f Hz",
        samples, span_s, pll_hz, dll_hz);
    effective = effective_cn0();
    $display(
        "top_jitter: effective C/N0 %.2f dB-Hz from a float correlation of the DFE output over %0d samples, nominal %.1f",
        effective, env.meter.samples, cn0_dbhz);
    predicted = cn0_dbhz - QuantizerLossDb - filter_loss_db() - 10.0 *
        $log10(1.0 + 2.0 / 3.0 * real'(sat_count - 1) * $pow(10.0, cn0_dbhz / 10.0) / ChipRate);
    $display(
        "top_jitter: the Gaussian model of the 2-bit quantizer and the other satellites, with the %.2f dB loss of the %.1f MHz filter, predicts %.2f dB-Hz",
        filter_loss_db(), fe.band_limit_hz / 1.0e6, predicted);
    env.check(
        effective > predicted - (long_run ? 1.0 : 2.0)
              && effective < predicted + (long_run ? 1.0 : 2.0),
        $sformatf("effective C/N0 %.2f dB-Hz against %.2f predicted", effective, predicted));
    if (effective > -90.0) cn0_dbhz = effective;
    judge("carrier phase", "cycle", carrier_rms, 1.0 / 1024.0, pll_thermal(
          pll_hz, weak_run ? 0.02 : 1.0e-3), 4.0 * pll_hz * span_s);
    judge("code", "chip", code_rms, 1.0 / 1024.0, dll_thermal(dll_hz, weak_run ? 0.02 : 1.0e-3),
          4.0 * dll_hz * span_s);

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
