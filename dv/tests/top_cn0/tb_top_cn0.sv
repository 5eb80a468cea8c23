// C/N0 estimate against a float correlation top-level test

module tb_top_cn0;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int Levels = 3;
  localparam int PerLevel = 2;
  localparam int Tracked = Levels * PerLevel;
  localparam real LevelCn0[Levels] = '{30.0, 40.0, 50.0};
  localparam int Others = 2;
  localparam real OtherCn0 = 45.0;
  localparam int MaxRunMs = 110;
  localparam int BitSyncMinCount = 2;
  localparam int BitSyncThreshold = 255;
  localparam int Cn0Average = 1;

  // Every satellite is sent at 40 dB-Hz or more until bit sync, with its first two bit
  // edges 4 and 24 code periods after its channel starts
  localparam real SyncCn0 = 40.0;
  localparam int EdgeLeadMs = 4;

  // First-estimate accuracy of the estimator on 1 ms dumps with bit sync, from the loop
  // processor document (C/N0 estimator, Accuracy): standard deviation for cn0_average 0,
  // its factor for cn0_average 1, and the bound on the mean error
  localparam real FirstSd[Levels] = '{1.23, 0.71, 0.67};
  localparam real AverageFactor = 1.4;
  localparam real FirstMeanDb = 0.5;
  localparam real Sigmas = 3.0;
  localparam real RoundingDb = 0.03;

  // Loops of 15 Hz (PLL with the FLL assistance of 1,400) and 2 Hz (DLL) on 1 ms dumps,
  // from the loop processor document's design rule
  localparam bit [15:0] PllK1 = 16'd18652;
  localparam bit [15:0] PllK2 = 16'd6131;
  localparam bit [15:0] DllK1 = 16'd22250;
  localparam bit [15:0] DllK2 = 16'd60392;

  bul_tb_harness #(.MaxCycles(64'd14_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_sat sats[$];
  longint starts[Tracked];
  bul_loop_settings_t settings;
  bit pattern[8] = '{1, 0, 1, 1, 0, 1, 0, 0};

  // Find a channel's first published estimate and the first sample of its PLL dumps
  function automatic bit first_estimate(int channel, output meas_record_t estimate,
                                        output longint pll_from);
    pll_from = -1;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (int'(record.channel) != channel) continue;
      if (record.mode != TrackPll) pll_from = -1;
      else if (pll_from < 0) pll_from = longint'(record.sample_count);
      if (record.mode == TrackPll && record.cn0 != 0) begin
        estimate = record;
        return 1;
      end
    end
    return 0;
  endfunction

  // Return the epoch count modulo 20 of a channel's epochs that end a data bit
  function automatic int expected_edge(int channel);
    longint period;
    period = longint
        '($floor((env.truth_chips(sats[channel], starts[channel]) - env.ReplicaCentre) / 1023.0));
    return int'(((longint'(sats[channel].data_offset_ms) - period) % 20 + 20) % 20);
  endfunction

  initial begin
    bit [31:0] words[6];
    longint now;
    int published;
    bit released;
    longint drop_sample;
    u_harness.wait_selected();
    @(posedge u_harness.clk);
    axil = new(u_harness.axil_if, 64'd1501);
    mem = new(u_harness.axi_if, 64'd1502);
    host = new(axil, mem, 64'd1503);
    fe = new(u_harness.fe_if, 64'd1504);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_cn0", axil, host, fe, monitor);

    // Send two satellites at each level and two more that only add their signal
    for (int s = 0; s < Tracked + Others; s++) begin
      bul_sat sat;
      real level;
      level = s < Tracked ? LevelCn0[s/PerLevel] : OtherCn0;
      sat = new(
          3 + 2 * s,
          57.0 + 131.7 * real'(s),
          -1900.0 + 710.0 * real'(s),
          level < SyncCn0 ? SyncCn0 : level
      );
      sat.carrier_phase_cycles = 0.17 * real'(s);
      foreach (pattern[b]) sat.data_bits.push_back(pattern[b]);
      sat.data_enable = 1;
      sat.data_offset_ms = (3 * s) % 20;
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

    $display("top_cn0: reset, then configure the DFE, epochs and rings");
    u_harness.reset(10);
    env.configure(1);

    // Start the tracked channels on their satellites held in FLL pull-in (an FLL threshold
    // of 0 never locks) until they have bit sync, so that every pair of the estimate is
    // taken with bit sync, as the accuracy statement assumes. At 30 dB-Hz about one dump in six
    // changes sign on noise, which clears a histogram that needs two changes in one bin, so
    // the weak satellites are sent at 40 dB-Hz until bit sync.
    settings = env.default_settings();
    settings.fll_hz = 1.0;
    settings.pll_lock_threshold = 7000;
    settings.fll_lock_threshold = 0;
    settings.lock_count = 1;
    env.loop_words(settings, words);
    words[1] = {PllK2, PllK1};
    words[3] = {DllK2, DllK1};
    words[5] = {18'd0, 2'(Cn0Average), 2'd0, 2'd0, 8'd1};
    env.sample_count(now);
    for (int s = 0; s < Tracked; s++) begin
      starts[s] = env.aligned_start(sats[s], now + 2 * FeSamplesPerMs + 150 * s);
      sats[s].data_offset_ms = int'($floor(env.truth_chips(sats[s], starts[s]) / 1023.0)) +
          EdgeLeadMs;
      env.write_start(s, sats[s], starts[s], 0.0, 0.0);
      for (int w = 0; w < 6; w++)
      axil.write(host.chan_reg(16'h2000, s, 16'(16'h1C + 4 * w)), words[w]);
      axil.write(host.chan_reg(16'h2000, s, 16'h40), {
                 8'd0, 8'(BitSyncThreshold), 16'(BitSyncMinCount)});
      axil.write(host.chan_reg(16'h2000, s, 16'h00), env.control_word(1, 0, sats[s].prn, settings));
    end
    axil.write(host.RegCommit, 32'd1);

    // Log the DFE output for the float correlation; the lanes of the model stay off
    env.meter = new(fe, env.fe_origin, sats);
    env.meter.first_count = now;
    env.model.keep_dfe = 1;
    env.model.dfe_only = 1;
    $display("top_cn0: %0d channels at 30, 40 and 50 dB-Hz and %0d more satellites at %.0f dB-Hz",
             Tracked, Others, OtherCn0);

    // Once every channel has bit sync, drop the weak satellites to their level and let every
    // channel enter PLL tracking. The FLL threshold of 65,535 and the PLL threshold of 0 keep
    // the channels in TrackPll, because a loss of lock would restart the average and its
    // comparison window. Lock at 30 dB-Hz is the subject of top_lock_hold.
    released = 0;
    for (int ms = 1; ms <= MaxRunMs; ms++) begin
      repeat (98208) @(posedge u_harness.clk);
      env.advance();
      if (!released) begin
        int synced;
        synced = 0;
        for (int s = 0; s < Tracked; s++) begin
          bit [31:0] value;
          axil.read(16'h8000 + 16'(s * 16), value);
          if (value[6]) synced++;
        end
        if (synced == Tracked) begin
          for (int s = 0; s < Tracked; s++) begin
            bit [31:0] value;
            axil.read(16'h8000 + 16'(s * 16), value);
            env.check(int'(value[12:8]) == expected_edge(s), $sformatf(
                      "channel %0d: bit edge %0d, the data bits end on epochs %0d mod 20",
                      s,
                      value[12:8],
                      expected_edge(
                          s
                      )
                      ));
            sats[s].cn0_dbhz = LevelCn0[s/PerLevel];
            axil.write(host.chan_reg(16'h2000, s, 16'h2C), {16'd65535, 16'd0});
          end
          axil.write(host.RegCommit, 32'd2);
          env.sample_count(drop_sample);
          released = 1;
          $display(
              "top_cn0: every channel has bit sync at %0d ms, satellites at their levels, PLL entry committed",
              ms);
        end
        continue;
      end
      published = 0;
      for (int s = 0; s < Tracked; s++) begin
        meas_record_t estimate;
        longint pll_from;
        if (first_estimate(s, estimate, pll_from)) published++;
      end
      if (ms % 10 == 0)
        $display("top_cn0: %0d ms, %0d of %0d channels have an estimate", ms, published, Tracked);
      if (published == Tracked) break;
    end
    env.check(released, "the channels did not all reach bit sync");
    env.check(published == Tracked, $sformatf(
              "%0d of %0d channels published an estimate in %0d ms", published, Tracked, MaxRunMs));

    // Compare each first estimate with the float C/N0 over the dumps it averages
    for (int s = 0; s < Tracked; s++) begin
      meas_record_t estimate;
      longint pll_from;
      real seen, expected, bound;
      int blocks;
      if (!first_estimate(s, estimate, pll_from)) continue;
      seen = real'(estimate.cn0) / 100.0;
      expected = env.meter.window_dbhz(s, pll_from, longint'(estimate.sample_count), blocks);
      bound = FirstMeanDb + Sigmas * AverageFactor * FirstSd[s/PerLevel] + RoundingDb;
      $display(
          "top_cn0: channel %0d at %.0f dB-Hz: first estimate %.2f dB-Hz at sample %0d, float C/N0 %.2f over %0d periods, bound +/-%.2f dB",
          s, sats[s].cn0_dbhz, seen, estimate.sample_count, expected, blocks, bound);
      env.check(blocks >= 30, $sformatf("channel %0d: %0d float periods", s, blocks));
      env.check(pll_from > drop_sample, $sformatf(
                "channel %0d: PLL records from sample %0d, before the drop at %0d",
                s,
                pll_from,
                drop_sample
                ));
      env.check(seen > expected - bound && seen < expected + bound, $sformatf(
                "channel %0d C/N0 %.2f dB-Hz, float %.2f +/- %.2f", s, seen, expected, bound));
    end
    env.check(env.meter.samples > 0, "no DFE samples reached the float correlation");

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
