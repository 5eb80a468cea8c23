// Code tracking jitter and discriminator staircase top-level test

module tb_top_code_jitter;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int RunMs = 30;
  localparam int SkipMs = 4;
  localparam int NumOffsets = 3;
  localparam int NumDelays = 4;
  localparam int ClosedStatic = 12;
  localparam int ClosedMoving = 13;
  localparam int ClosedHigh = 14;
  localparam real Cn0Dbhz = 50.0;
  localparam real Spacing = 0.125;  // early-late spacing in chips
  localparam real BoundFactor = 3.0;
  localparam real BiasFactor = 0.5;
  localparam real BandLimitHz = 2.0e6;
  localparam int CleanSamples = 2 * FeSamplesPerMs;
  localparam bit [15:0] DllK1 = 16'd56000;
  localparam bit [15:0] DllK2 = 16'd61200;
  localparam real SectorMiddle = 1.0 / 32.0;

  bul_tb_harness #(.MaxCycles(64'd4_600_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_sat sat_static[NumDelays];
  bul_sat sat_moving;
  bul_sat sat_high;
  bul_ref_track_float float_model;
  real offsets[NumOffsets] = '{-0.0625, 0.0, 0.0625};

  // Noise bandwidth of the second-order DLL for the two coefficients
  function automatic real dll_bandwidth();
    real kp, ki, omega, zeta;
    kp = real'(DllK1) * 8184.0 / (8.0 * 4294967296.0) * 1000.0;
    ki = real'(DllK2) * 8184.0 / (8192.0 * 4294967296.0) * 1.0e6;
    omega = $sqrt(ki);
    zeta = kp / (2.0 * omega);
    return omega / 2.0 * (zeta + 1.0 / (4.0 * zeta));
  endfunction

  // Thermal code jitter of a non-coherent early-minus-late DLL in chips
  function automatic real thermal_jitter(real bandwidth);
    real cn0, t;
    cn0 = $pow(10.0, Cn0Dbhz / 10.0);
    t   = 1.0e-3;
    return $sqrt(bandwidth * Spacing / (2.0 * cn0) * (1.0 + 2.0 / ((2.0 - Spacing) * t * cn0)));
  endfunction

  // Write a channel on a satellite with its loops either closed or held. A held channel also
  // holds its carrier, because a carrier loop on a table sector edge would switch the lane's
  // carrier weight between two sectors inside a dump, and the lane's noise would then differ
  // from that of the float correlator.
  task automatic write_channel(int channel, bul_sat sat, real code_offset, bit closed,
                               longint start);
    bul_loop_settings_t settings;
    settings = env.default_settings();
    settings.fll_hz = closed ? 20.0 : 0.0;
    settings.pll_hz = closed ? 25.0 : 0.0;
    settings.dll_hz = 0.0;
    settings.spacing = SpacingEighth;
    env.write_loop(channel, settings);
    if (closed) axil.write(host.chan_reg(16'h2000, channel, 16'h28), {DllK2, DllK1});
    env.write_start(channel, sat, start, code_offset, 0.0);
    axil.write(host.chan_reg(16'h2000, channel, 16'h00), env.control_word(1, 0, sat.prn, settings));
  endtask

  // Return the root-mean-square code error of a channel after the settling time
  function automatic real rms_error(int channel, bul_sat sat, output int count, output real mean);
    real sum, square;
    longint first;
    sum = 0.0;
    square = 0.0;
    count = 0;
    first = -1;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      bul_track_error_t error_seen;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (record.channel != channel) continue;
      if (first < 0) first = longint'(record.sample_count);
      if (longint'(record.sample_count) < first + 2 * FeSamplesPerMs * SkipMs) continue;
      error_seen = env.truth_error(record, sat);
      sum += error_seen.code_error_chips;
      square += error_seen.code_error_chips * error_seen.code_error_chips;
      count++;
    end
    mean = count > 0 ? sum / real'(count) : 0.0;
    return count > 0 ? $sqrt(square / real'(count)) : 99.0;
  endfunction

  // Average the code discriminator of a channel's dumps, as the loop forms it
  function automatic void discriminator(int channel, output real mean, output real spread,
                                        output int count);
    real sum, square;
    sum = 0.0;
    square = 0.0;
    count = 0;
    foreach (host.received[host.RingDump][r]) begin
      dump_record_t dump;
      bit [15:0] angle;
      int early, late, q, diff;
      real value;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      if (dump.header.record_type != RecordDump) continue;
      if (int'(dump.channel) != channel || dump.header.flags[0]) continue;
      bul_ref_loop::cordic(dump.early.i, dump.early.q, angle, early);
      bul_ref_loop::cordic(dump.late.i, dump.late.q, angle, late);
      diff = early - late;
      q = early + late == 0 ? 0 : int'(longint'(diff < 0 ? -diff : diff) * 32768
                                       / longint'(early + late));
      value = real'(diff < 0 ? -q : q);
      sum += value;
      square += value * value;
      count++;
    end
    mean   = sum / real'(count);
    spread = $sqrt((square / real'(count) - mean * mean) / real'(count));
  endfunction

  // Average the float discriminator over exactly the samples of each of a channel's dumps,
  // from the DFE output that the model logged, the first dump starting at the channel's
  // start sample with the partial period that the lane folds into it
  function automatic real float_dumps(int channel, bul_sat sat, real offset, longint start,
                                      output int count);
    real sum;
    longint first;
    sum   = 0.0;
    count = 0;
    first = start;
    foreach (host.received[host.RingDump][r]) begin
      dump_record_t dump;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      if (dump.header.record_type != RecordDump) continue;
      if (int'(dump.channel) != channel || dump.header.flags[0]) continue;
      sum += float_model.dump_discriminator(
          sat,
          offset,
          Spacing,
          first,
          longint'(dump.close_sample),
          env.model.dfe_count,
          env.model.dfe_out_i,
          env.model.dfe_out_q
      );
      first = longint'(dump.close_sample) + 1;
      count++;
    end
    return count > 0 ? sum / real'(count) : 0.0;
  endfunction

  // Return the mean offset of a held channel's replica from the truth, from the code phase
  // of its measurement records
  function automatic real replica_offset(int channel, bul_sat sat, real offset);
    real sum;
    int  count;
    sum   = 0.0;
    count = 0;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      bul_track_error_t error_seen;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (int'(record.channel) != channel) continue;
      error_seen = env.truth_error(record, sat);
      sum += error_seen.code_error_chips - offset;
      count++;
    end
    return count > 0 ? sum / real'(count) : 99.0;
  endfunction

  // Find where the mean discriminator of one delay's held channels crosses zero
  function automatic bit zero_crossing(real means[NumOffsets], output real crossing);
    for (int j = 0; j + 1 < NumOffsets; j++) begin
      if (means[j] >= 0.0 && means[j+1] < 0.0) begin
        crossing = offsets[j] + means[j] / (means[j] - means[j+1]) * (offsets[j+1] - offsets[j]);
        return 1;
      end
    end
    crossing = 0.0;
    return 0;
  endfunction

  initial begin
    longint now, start, moving_start, high_start, last;
    real bandwidth, thermal, bound, bias_bound, rms_static, rms_moving, rms_high;
    real mean_static, mean_moving, mean_high;
    real means[NumOffsets], spreads[NumOffsets], crossings[NumDelays];
    real float_means[NumOffsets], clean_means[NumOffsets];
    real float_crossings[NumDelays], clean_crossings[NumDelays], reduced[NumDelays];
    real lowest, highest, design_lowest, design_highest;
    int count_static, count_moving, count_high, counts[NumOffsets], periods;
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd701);
    mem = new(u_harness.axi_if, 64'd702);
    host = new(axil, mem, 64'd703);
    fe = new(u_harness.fe_if, 64'd704);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_code_jitter", axil, host, fe, monitor);

    // Place the chip edges of four 0 Hz satellites at four points of the 1/8-chip sample grid
    for (int i = 0; i < NumDelays; i++) begin
      sat_static[i] = new(11 + i, 402.0 + 100.0 * i - (real'(i) / 32.0 + 1.0 / 64.0), 0.0, Cn0Dbhz);
      fe.add_sat(sat_static[i]);
    end
    sat_moving = new(24, 130.6047, 1000.0, Cn0Dbhz);
    fe.add_sat(sat_moving);
    sat_high = new(25, 811.3310, 4321.0, Cn0Dbhz);
    fe.add_sat(sat_high);

    // Band-limit the signals as the RF filter of an L1 front end does
    fe.band_limit_hz = BandLimitHz;
    fe.keep_samples = 1;
    fe.truth_interval = 0;
    fe.start_gap = 400;
    axil.idle();
    fork
      mem.run();
      fe.run();
      monitor.run();
    join_none

    $display("top_code_jitter: reset, then configure the DFE, epochs and rings");
    u_harness.reset(10);
    env.configure(1);
    env.sample_count(now);
    start = now + 2 * FeSamplesPerMs;

    // Start the replica carriers on the signal phases, modulo half a cycle, in the middle of
    // a carrier table sector
    foreach (sat_static[i])
    sat_static[i].carrier_phase_cycles = -0.25 * real'(env.fe_origin % 4) + SectorMiddle;
    moving_start = env.aligned_start(sat_moving, start + 500);
    high_start   = env.aligned_start(sat_high, start + 700);

    // Hold three channels per delay at fixed offsets and close the loop on three
    for (int i = 0; i < NumDelays; i++)
    for (int j = 0; j < NumOffsets; j++)
    write_channel(NumOffsets * i + j, sat_static[i], offsets[j], 0, start + 64 * j);
    write_channel(ClosedStatic, sat_static[0], 0.0, 1, start + 400);
    write_channel(ClosedMoving, sat_moving, 0.0, 1, moving_start);
    write_channel(ClosedHigh, sat_high, 0.0, 1, high_start);
    axil.write(16'h0008, 32'd1);
    env.model.keep_dfe = 1;
    env.run_ms(RunMs);
    env.drain();

    // Correlate each dump's own DFE samples in floating point, and each satellite alone
    // without noise
    $display("top_code_jitter: floating-point correlator on %0d logged DFE samples",
             env.model.dfe_count.size());
    float_model = new(fe, env.fe_origin);
    last = longint'(fe.produced.size());
    for (int i = 0; i < NumDelays; i++) begin
      for (int j = 0; j < NumOffsets; j++) begin
        float_means[j] =
            float_dumps(NumOffsets * i + j, sat_static[i], offsets[j], start + 64 * j, periods);
        env.check(periods >= RunMs - 4, $sformatf(
                  "float correlator has %0d dumps at delay %0d", periods, i));
      end
      env.check(zero_crossing(float_means, float_crossings[i]), $sformatf(
                "float discriminator of edge position %0d/64 does not cross zero", 2 * i + 1));
      float_model.dfe_clean(sat_static[i], start, CleanSamples);
      for (int j = 0; j < NumOffsets; j++)
      clean_means[j] = float_model.discriminator(sat_static[i], offsets[j], start, last, periods);
      env.check(zero_crossing(clean_means, clean_crossings[i]), $sformatf(
                "noise-free discriminator of edge position %0d/64 does not cross zero", 2 * i + 1));
    end

    // Find the discriminator zero of each delay
    for (int i = 0; i < NumDelays; i++) begin
      for (int j = 0; j < NumOffsets; j++) begin
        discriminator(NumOffsets * i + j, means[j], spreads[j], counts[j]);
        env.check(counts[j] >= RunMs - 4, $sformatf(
                  "channel %0d has %0d dumps", NumOffsets * i + j, counts[j]));
      end
      env.check(
          zero_crossing(means, crossings[i]), $sformatf(
          "discriminator of edge position %0d/64 does not cross zero within 1/16 chip", 2 * i + 1));

      $display(
          "top_code_jitter: edges %0d/64 chip before a sample: held replicas %.5f, %.5f, %.5f chip from their offsets (measurement records)",
          2 * i + 1, replica_offset(NumOffsets * i, sat_static[i], offsets[0]), replica_offset(
          NumOffsets * i + 1, sat_static[i], offsets[1]), replica_offset(
          NumOffsets * i + 2, sat_static[i], offsets[2]));

      // Remove the noise shared with the float correlator
      reduced[i] = crossings[i] - float_crossings[i] + clean_crossings[i];
      $display(
          "top_code_jitter: edges %0d/64 chip before a sample: discriminator %.0f, %.0f, %.0f at offsets -1/16, 0, +1/16, zero at %.5f chip",
          2 * i + 1, means[0], means[1], means[2], crossings[i]);
      $display(
          "top_code_jitter:   float zero on the same samples %.5f, noise-free %.5f, design %.5f, noise removed %.5f chip",
          float_crossings[i], clean_crossings[i], crossings[i] - float_crossings[i], reduced[i]);
    end
    lowest = reduced[0];
    highest = reduced[0];
    design_lowest = crossings[0] - float_crossings[0];
    design_highest = design_lowest;
    foreach (reduced[i]) begin
      if (reduced[i] < lowest) lowest = reduced[i];
      if (reduced[i] > highest) highest = reduced[i];
      if (crossings[i] - float_crossings[i] < design_lowest)
        design_lowest = crossings[i] - float_crossings[i];
      if (crossings[i] - float_crossings[i] > design_highest)
        design_highest = crossings[i] - float_crossings[i];
    end

    // Check the resting points and the closed-loop jitter against the thermal figure
    bandwidth = dll_bandwidth();
    thermal = thermal_jitter(bandwidth);
    bound = BoundFactor * thermal;
    bias_bound = BiasFactor * thermal;
    rms_static = rms_error(ClosedStatic, sat_static[0], count_static, mean_static);
    rms_moving = rms_error(ClosedMoving, sat_moving, count_moving, mean_moving);
    rms_high = rms_error(ClosedHigh, sat_high, count_high, mean_high);
    $display(
        "top_code_jitter: DLL noise bandwidth %.2f Hz, thermal jitter %.5f chip, bias bound %.5f chip, jitter bound %.5f chip",
        bandwidth, thermal, bias_bound, bound);
    $display(
        "top_code_jitter: resting point with the common noise removed moves by %.5f chip over the edge positions",
        highest - lowest);
    $display(
        "top_code_jitter: the lane's arithmetic against the float correlator moves it by %.5f chip",
        design_highest - design_lowest);
    $display("top_code_jitter: 0 Hz: rms code error %.5f chip (mean %.5f) over %0d epochs",
             rms_static, mean_static, count_static);
    $display("top_code_jitter: 1 kHz: rms code error %.5f chip (mean %.5f) over %0d epochs",
             rms_moving, mean_moving, count_moving);
    $display("top_code_jitter: 4.3 kHz: rms code error %.5f chip (mean %.5f) over %0d epochs",
             rms_high, mean_high, count_high);
    env.check(highest - lowest < bias_bound, $sformatf(
              "code error at rest depends on the edge position by %.5f chip, bound %.5f",
              highest - lowest,
              bias_bound
              ));
    env.check(
        count_static >= RunMs - SkipMs - 10 && count_moving >= RunMs - SkipMs - 10
              && count_high >= RunMs - SkipMs - 10,
        "too few measurement epochs");
    env.check(rms_static < bound, "code jitter at 0 Hz above the bound");
    env.check(rms_moving < bound, "code jitter at 1 kHz above the bound");
    env.check(rms_high < bound, "code jitter at 4.3 kHz above the bound");

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
