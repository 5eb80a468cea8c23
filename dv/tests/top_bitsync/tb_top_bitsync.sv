// Bit sync, soft bits, bit-edge commits and C/N0 top-level test

module tb_top_bitsync;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int Main = 0;
  localparam int Levels = 3;
  localparam int LevelChannel[Levels] = '{13, 14, 15};
  localparam int LevelPrn[Levels] = '{9, 17, 22};
  localparam real LevelCn0[Levels] = '{35.0, 40.0, 45.0};
  localparam real MainCn0 = 45.0;
  localparam int MainPrn = 5;
  localparam int RunMs = 92;
  localparam int LengthCommitMs = 40;
  localparam int SplitCommitMs = 74;
  localparam int BitSyncMinCount = 2;
  localparam int BitSyncThreshold = 255;
  localparam bit [15:0] GenSetup = 16'd1;
  localparam bit [15:0] GenLength = 16'd2;
  localparam bit [15:0] GenSplit = 16'd3;
  localparam bit [15:0] GenLock = 16'd4;
  localparam real QuantizerLossDb = 0.55;
  localparam real ChipRate = 1.023e6;
  localparam real Sigmas = 3.0;
  localparam real RoundingDb = 0.03;

  // Lock metrics in phase lock with 1 ms dumps, mean and standard deviation in 2^-16 cycle,
  // from the loop processor document (Choosing the thresholds)
  localparam int MetricRows = 6;
  localparam real MetricCn0[MetricRows] = '{30.0, 34.0, 35.0, 40.0, 45.0, 50.0};
  localparam real PllMean[MetricRows] = '{5873.0, 4018.0, 3568.0, 1928.0, 1069.0, 597.0};
  localparam real PllSd[MetricRows] = '{1107.0, 839.0, 750.0, 388.0, 211.0, 118.0};
  localparam real FllMean[MetricRows] = '{7298.0, 5525.0, 4964.0, 2694.0, 1489.0, 832.0};
  localparam real FllSd[MetricRows] = '{1307.0, 1234.0, 1154.0, 635.0, 346.0, 193.0};
  localparam real RuleSigmas = 2.5;
  localparam int RuleLockCount = 16;
  localparam int RulePllCap = 7000;
  localparam int RuleCappedCount = 64;

  // Weak-signal rule below 40 dB-Hz with 1 ms dumps (Weak signals): longer metric average,
  // PLL threshold 7,400, and the FLL detector left out once the channel tracks
  localparam real WeakRuleBelow = 40.0;
  localparam int WeakAverage = 5;
  localparam int WeakPll = 7400;
  localparam int WeakFll = 65535;
  localparam int WeakCount = 16;

  // First-estimate accuracy of the C/N0 estimator on 1 ms dumps with bit sync
  // (C/N0 estimator, Accuracy): standard deviation in dB at 35, 40 and 45 dB-Hz, and the
  // bound on the mean error
  localparam real AccuracyCn0[3] = '{35.0, 40.0, 45.0};
  localparam real FirstSd[3] = '{0.86, 0.71, 0.69};
  localparam real FirstMeanDb = 0.5;
  localparam int PullInPll = 6000;
  localparam int PullInFll = 8000;
  localparam int PullInCount = 4;

  bul_tb_harness #(.MaxCycles(64'd12_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_sat main_sat;
  bul_sat level_sats[Levels];
  bul_loop_settings_t settings;
  longint main_start;
  longint length_commit_sample;
  longint split_commit_sample;

  // Data bits with frequent changes that a shift by one bit would not reproduce
  bit pattern[8] = '{1, 0, 1, 1, 0, 1, 0, 0};

  // Write the bit-sync word and the rest of a channel's bank, then its control word
  task automatic write_channel(int channel, bul_sat sat, longint start, dump_len_e length);
    bul_loop_settings_t channel_settings;
    channel_settings = settings;
    channel_settings.dump_len = length;
    env.write_start(channel, sat, start, 0.0, 0.0);
    env.write_loop(channel, channel_settings);
    axil.write(host.chan_reg(16'h2000, channel, 16'h40), {
               8'd0, 8'(BitSyncThreshold), 16'(BitSyncMinCount)});
    axil.write(host.chan_reg(16'h2000, channel, 16'h00), env.control_word(
               1, 0, sat.prn, channel_settings));
  endtask

  // Return the epoch count modulo 20 of the main channel's epochs that end a data bit
  function automatic int expected_edge();
    real replica_chips;
    longint period;
    replica_chips = env.truth_chips(main_sat, main_start) - env.ReplicaCentre;
    period = longint'($floor(replica_chips / 1023.0));
    return int'(((longint'(main_sat.data_offset_ms) - period) % 20 + 20) % 20);
  endfunction

  // Return the data bit that the front-end model sends at a sample count
  function automatic int bit_at(longint sample_count);
    real chips;
    int  index;
    chips = env.truth_chips(main_sat, sample_count);
    index = int'($floor((chips - 1023.0 * main_sat.data_offset_ms) / 20460.0));
    index = ((index % 8) + 8) % 8;
    return pattern[index] ? -1 : 1;
  endfunction

  // Check the soft-bit records of the main channel against the front-end bits
  function automatic void check_soft_bits();
    int costas, count, split_count, split_length;
    bit [31:0] last_number;
    bit have_last;
    costas = 0;
    count = 0;
    split_count = 0;
    split_length = 0;
    have_last = 0;
    foreach (host.received[host.RingDump][r]) begin
      softbit_record_t record;
      int sign_seen, sign_sent;
      longint middle;
      record = softbit_record_t'(host.received[host.RingDump][r]);
      if (record.header.record_type != RecordSoftBit || int'(record.channel) != Main) continue;
      middle = longint'(record.close_sample) - longint'(record.length_ms) * FeSamplesPerMs / 2;
      sign_seen = $signed(record.prompt.i) < 0 ? -1 : 1;
      sign_sent = bit_at(middle);
      if (costas == 0) costas = sign_seen * sign_sent;
      $display(
          "top_bitsync: soft bit %0d at sample %0d: %0d ms, generation %0d, flags %02h, prompt %0d, sent %0d",
          record.bit_number, record.close_sample, record.length_ms, record.header.generation,
          record.header.flags, $signed(record.prompt.i), sign_sent);
      env.check(sign_seen == costas * sign_sent, $sformatf(
                "soft bit %0d has sign %0d, the front end sent %0d (Costas sign %0d)",
                record.bit_number,
                sign_seen,
                sign_sent,
                costas
                ));
      if (record.header.flags[1]) begin
        split_count++;
        split_length += int'(record.length_ms);
      end else begin
        env.check(record.length_ms == 20, $sformatf(
                  "whole soft bit %0d holds %0d ms", record.bit_number, record.length_ms));
      end
      if (have_last && !record.header.flags[1])
        env.check(record.bit_number == last_number + 1 || record.bit_number == last_number,
                  $sformatf("soft bit number %0d after %0d", record.bit_number, last_number));
      last_number = record.bit_number;
      have_last   = 1;
      count++;
    end
    env.check(count >= 3, $sformatf("%0d soft-bit records of the main channel", count));
    env.check(split_count == 2 && split_length == 20, $sformatf(
              "the commit inside a 20 ms bit gave %0d partial records with %0d ms",
              split_count,
              split_length
              ));
  endfunction

  // Check the main channel's dumps around the coherent-length and splitting commits
  function automatic void check_commit_dumps(int bit_end);
    bit seen_length, seen_split_partial;
    seen_length = 0;
    seen_split_partial = 0;
    foreach (host.received[host.RingDump][r]) begin
      dump_record_t dump;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      if (dump.header.record_type != RecordDump || int'(dump.channel) != Main) continue;
      if (longint'(dump.close_sample) <= length_commit_sample) continue;
      if (dump.header.generation == GenSetup)
        env.check(!dump.header.flags[1], $sformatf(
                  "partial dump at sample %0d before the coherent-length commit applied",
                  dump.close_sample
                  ));
      if (dump.header.generation == GenLength && !seen_length) begin
        seen_length = 1;
        env.check(
            dump.length_ms == 20 && !dump.header.flags[1] && int'(dump.epoch_count % 20) == bit_end,
            $sformatf(
            "first dump after the coherent-length commit: %0d ms, flags %02h, epoch %0d",
            dump.length_ms,
            dump.header.flags,
            dump.epoch_count
            ));
      end
      if (dump.header.generation == GenLength && dump.header.flags[1]
          && longint'(dump.close_sample) > split_commit_sample)
        seen_split_partial = 1;
    end
    env.check(seen_length, "no dump of the coherent-length generation");
    env.check(seen_split_partial, "no partial dump from the commit inside a bit");
  endfunction

  // Return the C/N0 the estimator should see: the configured level less the 2-bit quantizer
  // and the cross-correlation of the other satellites, which adds noise like a white floor
  function automatic real effective_cn0(real cn0_dbhz, bul_sat own);
    real interference;
    interference = 0.0;
    foreach (fe.sats[s])
    if (fe.sats[s] != own) interference += $pow(10.0, fe.sats[s].cn0_dbhz / 10.0) / ChipRate;
    return cn0_dbhz - QuantizerLossDb - 10.0 * $log10(1.0 + 2.0 / 3.0 * interference);
  endfunction

  // Apply the document's lock rule at the lowest tabulated C/N0 at or below a channel's own
  function automatic void lock_rule(real cn0_dbhz, inout bul_loop_settings_t rule);
    int row;
    row = 0;
    rule.lock_average = 0;
    if (cn0_dbhz < WeakRuleBelow) begin
      rule.pll_lock_threshold = WeakPll;
      rule.fll_lock_threshold = WeakFll;
      rule.lock_count = WeakCount;
      rule.lock_average = WeakAverage;
      $display(
          "top_bitsync: weak-signal lock rule at %.2f dB-Hz: PLL %0d, FLL %0d, count %0d, average %0d",
          cn0_dbhz, rule.pll_lock_threshold, rule.fll_lock_threshold, rule.lock_count,
          rule.lock_average);
      return;
    end
    for (int r = 0; r < MetricRows; r++) if (MetricCn0[r] <= cn0_dbhz) row = r;
    rule.pll_lock_threshold = int'($floor(PllMean[row] + RuleSigmas * PllSd[row] + 0.5));
    rule.fll_lock_threshold = int'($floor(FllMean[row] + RuleSigmas * FllSd[row] + 0.5));
    rule.lock_count = RuleLockCount;
    if (rule.pll_lock_threshold > RulePllCap) begin
      rule.pll_lock_threshold = RulePllCap;
      rule.lock_count = RuleCappedCount;
    end
    $display(
        "top_bitsync: lock rule at %.2f dB-Hz (table row %.0f dB-Hz): PLL %0d, FLL %0d, count %0d",
        cn0_dbhz, MetricCn0[row], rule.pll_lock_threshold, rule.fll_lock_threshold,
        rule.lock_count);
  endfunction

  // Return the first-estimate standard deviation of the accuracy statement at a C/N0,
  // interpolated between its rows
  function automatic real cn0_sigma(real cn0_dbhz);
    if (cn0_dbhz <= AccuracyCn0[0]) return FirstSd[0];
    for (int r = 0; r + 1 < 3; r++)
    if (cn0_dbhz <= AccuracyCn0[r+1])
      return FirstSd[r] + (FirstSd[r+1] - FirstSd[r]) * (cn0_dbhz - AccuracyCn0[r])
          / (AccuracyCn0[r+1] - AccuracyCn0[r]);
    return FirstSd[2];
  endfunction

  // Report the mode, lock and bit-sync changes of a channel
  function automatic void report_modes(int channel);
    bit [4:0] shown;
    shown = '1;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (int'(record.channel) != channel || {record.fll_lock, record.pll_lock, record.mode} == shown)
        continue;
      shown = {record.fll_lock, record.pll_lock, record.mode};
      $display(
          "top_bitsync: channel %0d at sample %0d: mode %0d, FLL lock %0d, PLL lock %0d, C/N0 %0d",
          channel, record.sample_count, record.mode, record.fll_lock, record.pll_lock, record.cn0);
    end
  endfunction

  // Report the model's lock metrics over the dumps before each loss of lock of a channel,
  // which shows the detector that fell
  function automatic void report_lock_losses(int channel);
    int history[$];
    track_mode_e last_mode;
    last_mode = TrackFll;
    foreach (env.model.loop_events[e]) begin
      bul_loop_event_t entry;
      entry = env.model.loop_events[e];
      if (entry.channel != channel || entry.stale) continue;
      if (last_mode inside {TrackPll, TrackWeak} && entry.loop.mode == TrackFll) begin
        $display("top_bitsync: channel %0d lost lock on the dump closing at DFE sample %0d",
                 channel, entry.close_n);
        foreach (history[h]) begin
          bul_loop_event_t past;
          past = env.model.loop_events[history[h]];
          $display(
              "top_bitsync:   dump at %0d: e_p %0d d_f %0d, PLL metric %0d count %0d lock %0d, FLL metric %0d count %0d lock %0d",
              past.close_n, past.trace.e_p, past.trace.d_f, past.loop.pll_metric,
              past.loop.pll_count, past.loop.pll_lock, past.loop.fll_metric, past.loop.fll_count,
              past.loop.fll_lock);
        end
        $display("top_bitsync:   losing dump: e_p %0d d_f %0d", entry.trace.e_p, entry.trace.d_f);
      end
      last_mode = entry.loop.mode;
      history.push_back(e);
      if (history.size() > 20) void'(history.pop_front());
    end
  endfunction

  // Check the last published C/N0 of each level channel against a float correlation of the
  // DFE output over the channel's dumps in PLL mode
  function automatic void check_cn0();
    for (int level = 0; level < Levels; level++) begin
      meas_record_t last;
      longint pll_from;
      int blocks;
      bit found;
      real seen, expected, bound;
      found = 0;
      pll_from = -1;
      foreach (host.received[host.RingMeas][r]) begin
        meas_record_t record;
        record = meas_record_t'(host.received[host.RingMeas][r]);
        if (int'(record.channel) != LevelChannel[level]) continue;
        if (record.mode != TrackPll) pll_from = -1;
        else if (pll_from < 0) pll_from = longint'(record.sample_count);
        last  = record;
        found = 1;
      end
      env.check(found && last.cn0 != 0 && pll_from >= 0, $sformatf(
                "channel %0d published no C/N0", LevelChannel[level]));
      if (!found || last.cn0 == 0 || pll_from < 0) continue;
      seen = real'(last.cn0) / 100.0;
      expected = env.meter.window_dbhz(level + 1, pll_from, longint'(last.sample_count), blocks);
      bound = FirstMeanDb + Sigmas * cn0_sigma(expected) + RoundingDb;
      $display(
          "top_bitsync: channel %0d at %.1f dB-Hz: C/N0 %.2f dB-Hz, float correlation of the DFE output %.2f over %0d periods (Gaussian model %.2f), bound +/-%.2f dB",
          LevelChannel[level], LevelCn0[level], seen, expected, blocks, effective_cn0(
          LevelCn0[level], level_sats[level]), bound);
      env.check(seen > expected - bound && seen < expected + bound, $sformatf(
                "channel %0d C/N0 %.2f dB-Hz, expected %.2f +/- %.2f",
                LevelChannel[level],
                seen,
                expected,
                bound
                ));
    end
  endfunction

  initial begin
    longint now;
    bit [31:0] value;
    int bit_end;
    int elapsed;
    bit lock_committed;
    u_harness.wait_selected();
    @(posedge u_harness.clk);
    axil = new(u_harness.axil_if, 64'd1101);
    mem = new(u_harness.axi_if, 64'd1102);
    host = new(axil, mem, 64'd1103);
    fe = new(u_harness.fe_if, 64'd1104);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_bitsync", axil, host, fe, monitor);

    // Send data bits that change often on every satellite
    main_sat = new(MainPrn, 211.37, 1234.0, MainCn0);
    main_sat.carrier_phase_cycles = 0.3;
    foreach (pattern[b]) main_sat.data_bits.push_back(pattern[b]);
    main_sat.data_enable = 1;
    main_sat.data_offset_ms = 5;
    fe.add_sat(main_sat);
    for (int level = 0; level < Levels; level++) begin
      level_sats[level] =
          new(LevelPrn[level], 100.0 + 250.0 * level, -1800.0 + 1500.0 * level, LevelCn0[level]);
      foreach (pattern[b]) level_sats[level].data_bits.push_back(pattern[b]);
      level_sats[level].data_enable = 1;
      level_sats[level].data_offset_ms = 7 + level;
      fe.add_sat(level_sats[level]);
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

    $display("top_bitsync: reset, then configure the DFE, epochs and rings");
    u_harness.reset(10);
    env.configure(1);

    // Start every channel on its satellite with 1 ms dumps
    settings = env.default_settings();
    settings.fll_hz = 10.0;
    settings.pll_hz = 18.0;
    settings.dll_hz = 1.0;
    settings.pll_lock_threshold = PullInPll;
    settings.fll_lock_threshold = PullInFll;
    settings.lock_count = PullInCount;
    env.sample_count(now);
    main_start = env.aligned_start(main_sat, now + 2 * FeSamplesPerMs);
    write_channel(Main, main_sat, main_start, DumpLen1);
    for (int level = 0; level < Levels; level++)
    write_channel(LevelChannel[level], level_sats[level], env.aligned_start(
                  level_sats[level], now + 2 * FeSamplesPerMs + 300 * level), DumpLen1);
    axil.write(host.RegCommit, 32'(GenSetup));
    bit_end = expected_edge();

    // Correlate the DFE output in float for the C/N0 checks
    env.meter = new(fe, env.fe_origin, fe.sats);
    env.meter.first_count = now;
    env.model.keep_dfe = 1;
    $display("top_bitsync: main channel from sample %0d, data bits end on epochs %0d mod 20",
             main_start, bit_end);

    // Pull in with wide lock settings, then commit each level channel's own settings once
    // all of them track in PLL mode, as the rule asks where its FLL threshold lies above the
    // noise mean
    elapsed = 0;
    lock_committed = 0;
    while (elapsed < LengthCommitMs && !lock_committed) begin
      int tracking;
      env.run_ms(1);
      elapsed++;
      tracking = 0;
      foreach (LevelChannel[level]) begin
        axil.read(16'h8000 + 16'(LevelChannel[level] * 16), value);
        if (value[1:0] == 2'(TrackPll)) tracking++;
      end
      if (tracking < Levels) continue;
      foreach (LevelChannel[level]) begin
        bul_loop_settings_t rule;
        rule = settings;
        lock_rule(effective_cn0(LevelCn0[level], level_sats[level]), rule);
        env.write_loop(LevelChannel[level], rule);
      end
      axil.write(host.RegCommit, 32'(GenLock));
      lock_committed = 1;
      $display("top_bitsync: level channels in PLL mode at %0d ms, their lock settings committed",
               elapsed);
    end
    env.check(lock_committed, $sformatf(
              "the level channels were not all in PLL mode by %0d ms", LengthCommitMs));
    if (elapsed < LengthCommitMs) env.run_ms(LengthCommitMs - elapsed);

    // Commit 20 ms dumps inside a bit once the channel has bit sync, with the main
    // channel's own lock settings
    axil.read(16'h8000 + 16'(Main * 16), value);
    $display("top_bitsync: CH_STATUS %08h before the coherent-length commit", value);
    env.check(value[6] && int'(value[12:8]) == bit_end, $sformatf(
              "CH_STATUS %08h, expected bit sync with bit edge %0d", value, bit_end));
    settings.dump_len = DumpLen20;
    lock_rule(effective_cn0(MainCn0, main_sat), settings);
    env.write_loop(Main, settings);
    axil.write(host.chan_reg(16'h2000, Main, 16'h00), env.control_word(1, 0, MainPrn, settings));
    env.sample_count(length_commit_sample);
    axil.write(host.RegCommit, 32'(GenLength));

    // Commit new DLL coefficients inside a 20 ms bit, which splits it
    env.run_ms(SplitCommitMs - LengthCommitMs);
    settings.dll_hz = 1.5;
    env.write_loop(Main, settings);
    env.sample_count(split_commit_sample);
    axil.write(host.RegCommit, 32'(GenSplit));
    env.run_ms(RunMs - SplitCommitMs);
    env.drain();

    $display("top_bitsync: checking the soft bits, the commits and the C/N0 estimates");
    report_modes(Main);
    foreach (LevelChannel[level]) report_modes(LevelChannel[level]);
    foreach (LevelChannel[level]) report_lock_losses(LevelChannel[level]);
    check_soft_bits();
    check_commit_dumps(bit_end);
    check_cn0();

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
