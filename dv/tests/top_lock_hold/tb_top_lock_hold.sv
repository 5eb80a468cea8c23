// Lock hold on weak signals and loss of a vanished signal top-level test

module tb_top_lock_hold;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int Levels = 2;
  localparam int PerLevel = 2;
  localparam int Channels = Levels * PerLevel;
  localparam real LevelCn0[Levels] = '{30.0, 35.0};
  localparam int Prns[Channels] = '{2, 8, 15, 27};
  localparam int PullInLimitMs = 40;
  localparam int LossLimitMs = 1100;

  // Loops of 15 Hz (PLL with the FLL assistance of 1,400) and 2 Hz (DLL) on 1 ms dumps,
  // from the loop processor document's design rule
  localparam bit [15:0] PllK1 = 16'd18652;
  localparam bit [15:0] PllK2 = 16'd6131;
  localparam bit [15:0] DllK1 = 16'd22250;
  localparam bit [15:0] DllK2 = 16'd60392;

  // Lock settings of the loop processor document's weak-signal rule for 1 ms dumps below
  // 40 dB-Hz (Weak signals), committed once the channel tracks, and the number of dumps
  // within which it says a vanished signal ends the lock
  localparam int RulePll = 7400;
  localparam int RuleFll = 65535;
  localparam int RuleCount = 16;
  localparam int RuleAverage = 5;
  localparam int RuleLossDumps = 1000;

  bul_tb_harness #(.MaxCycles(64'd400_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_sat sats[Channels];
  bul_loop_settings_t settings;
  int hold_ms = 60;
  bit long_run = 0;
  int checked_records = 0;

  // Run some milliseconds with the model off, reporting now and then
  task automatic run_for(int ms, string what);
    for (int m = 1; m <= ms; m++) begin
      repeat (98208) @(posedge u_harness.clk);
      if (m % (long_run ? 100 : 20) == 0 || m == ms)
        $display(
            "top_lock_hold: %s, %0d of %0d ms, %0d measurement records",
            what,
            m,
            ms,
            host.received[host.RingMeas].size()
        );
    end
  endtask

  // Check that every measurement record since the last call shows PLL lock
  function automatic int check_held(longint from_sample);
    int losses;
    losses = 0;
    for (int r = checked_records; r < host.received[host.RingMeas].size(); r++) begin
      meas_record_t record;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (int'(record.channel) >= Channels || longint'(record.sample_count) < from_sample) continue;
      if (record.mode != TrackPll || !record.pll_lock) begin
        losses++;
        if (losses <= 8)
          env.error($sformatf(
                    "channel %0d at %.0f dB-Hz: record at sample %0d in mode %0d with PLL lock %0d",
                    record.channel,
                    sats[record.channel].cn0_dbhz,
                    record.sample_count,
                    record.mode,
                    record.pll_lock
                    ));
      end
    end
    checked_records = host.received[host.RingMeas].size();
    return losses;
  endfunction

  initial begin
    bit [31:0] words[6], value;
    longint now, held_from, vanish_sample, lost_sample[Levels];
    int tracking, elapsed, losses;
    u_harness.wait_selected();
    @(posedge u_harness.clk);
    void'($value$plusargs("hold_ms=%d", hold_ms));
    long_run = $test$plusargs("lock_long");
    if (!$test$plusargs("max_cycles="))
      u_harness.watchdog_limit = 64'd98208 * longint'(hold_ms + PullInLimitMs + LossLimitMs + 20);
    axil = new(u_harness.axil_if, 64'd1701);
    mem = new(u_harness.axi_if, 64'd1702);
    host = new(axil, mem, 64'd1703);
    fe = new(u_harness.fe_if, 64'd1704);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_lock_hold", axil, host, fe, monitor);
    if (long_run)
      $display("top_lock_hold: long run, %0d ms of lock hold at 30 and 35 dB-Hz", hold_ms);
    else
      $display(
          "top_lock_hold: smoke run of %0d ms of lock hold, which checks the settings, the hold over that time and the loss of a vanished signal, but not the 2 s of the target (make lock-hold)",
          hold_ms
      );

    // Send two satellites at each level with data bits
    foreach (sats[s]) begin
      sats[s] = new(Prns[s], 90.0 + 233.1 * s, -2100.0 + 1370.0 * s, LevelCn0[s/PerLevel]);
      sats[s].carrier_phase_cycles = 0.21 * s;
      sats[s].data_bits = '{1, 0, 1, 1, 0, 1, 0, 0};
      sats[s].data_enable = 1;
      sats[s].data_offset_ms = 3 + 4 * s;
      fe.add_sat(sats[s]);
    end
    fe.keep_samples = 0;
    fe.truth_interval = 0;
    fe.start_gap = 400;
    axil.idle();
    fork
      mem.run();
      fe.run();
    join_none

    $display("top_lock_hold: reset, then configure the DFE, epochs and rings");
    u_harness.reset(10);
    env.configure(1);

    // Pull in with an FLL threshold below the noise mean, as the rule asks
    settings = env.default_settings();
    settings.fll_hz = 1.0;
    settings.pll_lock_threshold = 7000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 4;
    env.loop_words(settings, words);
    words[1] = {PllK2, PllK1};
    words[3] = {DllK2, DllK1};
    env.sample_count(now);
    foreach (sats[s]) begin
      env.write_start(s, sats[s], env.aligned_start(sats[s], now + 2 * FeSamplesPerMs + 170 * s),
                      0.0, 0.0);
      for (int w = 0; w < 6; w++)
      axil.write(host.chan_reg(16'h2000, s, 16'(16'h1C + 4 * w)), words[w]);
      axil.write(host.chan_reg(16'h2000, s, 16'h00), env.control_word(1, 0, sats[s].prn, settings));
    end
    axil.write(host.RegCommit, 32'd1);

    // Commit each level's own lock settings once every channel tracks in PLL mode
    elapsed  = 0;
    tracking = 0;
    while (elapsed < PullInLimitMs && tracking < Channels) begin
      run_for(1, "pull-in");
      elapsed++;
      tracking = 0;
      foreach (sats[s]) begin
        axil.read(16'h8000 + 16'(s * 16), value);
        if (value[1:0] == 2'(TrackPll)) tracking++;
      end
    end
    env.check(tracking == Channels, $sformatf(
              "%0d of %0d channels in PLL mode after %0d ms", tracking, Channels, elapsed));
    foreach (sats[s]) begin
      axil.write(host.chan_reg(16'h2000, s, 16'h2C), {16'(RuleFll), 16'(RulePll)});
      axil.write(host.chan_reg(16'h2000, s, 16'h30), {21'd0, 3'(RuleAverage), 8'(RuleCount)});
    end
    axil.write(host.RegCommit, 32'd2);
    $display(
        "top_lock_hold: PLL threshold %0d, FLL threshold %0d, lock count %0d, lock average %0d, committed at %0d ms",
        RulePll, RuleFll, RuleCount, RuleAverage, elapsed);

    // Hold lock, counted from the first record after the commit applies and the lock count
    // has had time to raise pll_lock
    env.sample_count(held_from);
    held_from += longint'(2 + RuleCount + 8) * FeSamplesPerMs;
    axil.write(host.RegLockLost, 32'h00FF_FFFF);
    losses = 0;
    for (int done = 0; done < hold_ms; done += 100) begin
      run_for(hold_ms - done < 100 ? hold_ms - done : 100, "holding");
      losses += check_held(held_from);
    end
    axil.read(host.RegLockLost, value);
    $display("top_lock_hold: %0d records without PLL lock over %0d ms, LOCK_LOST %06h", losses,
             hold_ms, value[23:0]);
    env.check(losses == 0 && value[Channels-1:0] == 0, "a channel lost lock while its signal held");

    // Switch off one satellite of each level and time the loss of lock in dumps, in the
    // long run only, because it takes up to 1,000 dumps
    if (!long_run) begin
      $display(
          "top_lock_hold: smoke run, the loss of a vanished signal is timed by make lock-hold");
      if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", env.total_errors());
      $finish;
    end
    env.sample_count(vanish_sample);
    for (int level = 0; level < Levels; level++) begin
      sats[level*PerLevel].enable = 0;
      lost_sample[level] = -1;
    end
    $display("top_lock_hold: satellites of channels 0 and %0d switched off at sample %0d",
             PerLevel, vanish_sample);
    for (int ms = 1; ms <= LossLimitMs; ms++) begin
      bit all_lost;
      run_for(1, "vanished");
      all_lost = 1;
      for (int level = 0; level < Levels; level++) begin
        if (lost_sample[level] >= 0) continue;
        axil.read(host.RegLockLost, value);
        if (value[level*PerLevel]) env.sample_count(lost_sample[level]);
        else all_lost = 0;
      end
      if (all_lost) break;
    end
    for (int level = 0; level < Levels; level++) begin
      int dumps;
      dumps = lost_sample[level] < 0 ? -1 : int'((lost_sample[level] - vanish_sample) / FeSamplesPerMs);
      $display(
          "top_lock_hold: %.0f dB-Hz channel lost lock %0d dumps after its signal vanished, the document states %0d",
          LevelCn0[level], dumps, RuleLossDumps);
      env.check(dumps >= 0 && dumps <= RuleLossDumps, $sformatf(
                "%.0f dB-Hz channel lost lock after %0d dumps, the document states %0d",
                LevelCn0[level],
                dumps,
                RuleLossDumps
                ));
    end

    // The channels whose signal stayed still hold lock
    losses = 0;
    for (int r = checked_records; r < host.received[host.RingMeas].size(); r++) begin
      meas_record_t record;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (int'(record.channel) % PerLevel == 0 || int'(record.channel) >= Channels) continue;
      if (record.mode != TrackPll || !record.pll_lock) losses++;
    end
    env.check(losses == 0, $sformatf("%0d records without lock on the channels still on", losses));

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
