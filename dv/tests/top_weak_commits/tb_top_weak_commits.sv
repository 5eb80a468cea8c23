// Commits and a reassignment on weak-signal channels top-level test

module tb_top_weak_commits;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int Committed[3] = '{0, 5, 13};
  localparam int Reassigned = 14;
  localparam int Prns[5] = '{4, 11, 17, 23, 29};
  localparam real Cn0 = 40.0;
  localparam int CommitCount = 20;
  localparam int EntryLimitMs = 70;
  localparam int CommitMs = 30;
  localparam int AfterMs = 25;
  localparam int BitSyncMinCount = 2;
  localparam int BitSyncThreshold = 255;
  localparam int EnterCn0 = 4500;
  localparam int ExitCn0 = 6000;
  localparam int Cn0Average = 3;

  // Weak loops of 5 Hz (PLL) and 2 Hz (DLL) on 20 ms dumps. Weak-signal mode takes no FLL
  // assistance, so the proportional gain holds the 14,000 of the 10 Hz FLL as well, the loop
  // this test has always run.
  localparam bit [15:0] WeakPllK1 = 16'd18107;
  localparam bit [15:0] WeakPllK2 = 16'd462;
  localparam bit [15:0] WeakDllK1 = 16'd20181;
  localparam bit [15:0] WeakDllK2 = 16'd49682;

  bul_tb_harness #(.MaxCycles(64'd16_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_dv_rng rng;
  bul_sat sats[5];
  bul_loop_settings_t settings;
  bit pattern[8] = '{1, 0, 1, 1, 0, 1, 0, 0};
  bit [15:0] generation = 0;

  // Write a channel's whole bank for a satellite with weak-signal mode enabled
  task automatic write_channel(int channel, bul_sat sat, longint start, bit reload);
    env.write_start(channel, sat, start, 0.0, 0.0);
    env.write_loop(channel, settings);
    axil.write(host.chan_reg(16'h2000, channel, 16'h30), {
               18'd0, 2'(Cn0Average), 2'd0, 2'd0, 8'(settings.lock_count)});
    axil.write(host.chan_reg(16'h2000, channel, 16'h40), {
               8'd0, 8'(BitSyncThreshold), 16'(BitSyncMinCount)});
    axil.write(host.chan_reg(16'h2000, channel, 16'h44), 32'd1);
    axil.write(host.chan_reg(16'h2000, channel, 16'h48), {16'(ExitCn0), 16'(EnterCn0)});
    axil.write(host.chan_reg(16'h2000, channel, 16'h4C), {WeakPllK2, WeakPllK1});
    axil.write(host.chan_reg(16'h2000, channel, 16'h50), {WeakDllK2, WeakDllK1});
    axil.write(host.chan_reg(16'h2000, channel, 16'h00), env.control_word(
               1, reload, sat.prn, settings));
  endtask

  // Write one random change of the loop words that keeps the dump length
  task automatic random_change(int channel);
    case (rng.range(
        0, 3
    ))
      0:
      axil.write(host.chan_reg(16'h2000, channel, 16'h4C), {
                 16'(rng.range(300, 700)), 16'(rng.range(2000, 6000))});
      1:
      axil.write(host.chan_reg(16'h2000, channel, 16'h50), {
                 16'(rng.range(20000, 60000)), 16'(rng.range(10000, 30000))});
      2:
      axil.write(host.chan_reg(16'h2000, channel, 16'h04), 32'(rng.range(0, 16)) | (32'(rng.range(
                 0, 16)) << 8));
      default:
      axil.write(host.chan_reg(16'h2000, channel, 16'h2C), {
                 16'(rng.range(7000, 8000)), 16'(rng.range(5000, 7000))});
    endcase
  endtask

  // Return the mode shown in a channel's status register
  task automatic mode_of(int channel, output track_mode_e mode, output bit [31:0] value);
    axil.read(16'h8000 + 16'(channel * 16), value);
    mode = track_mode_e'(value[1:0]);
  endtask

  // Check every channel's dumps: epochs counted once, close samples rising, and every
  // measurement inside a dump carrying the dump's generation
  function automatic void check_streams(int channel, output int partial_dumps,
                                        output int split_bits, output int weak_dumps);
    int assignments[$], counts[$];
    bit stale_last[$];
    longint previous_close;
    partial_dumps = 0;
    split_bits = 0;
    weak_dumps = 0;
    env.check_dump_stream(channel, assignments, counts, stale_last);
    previous_close = -1;
    foreach (host.received[host.RingDump][r]) begin
      dump_record_t dump;
      softbit_record_t bit_record;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      if (int'(dump.channel) != channel) continue;
      if (dump.header.record_type == RecordSoftBit) begin
        bit_record = softbit_record_t'(host.received[host.RingDump][r]);
        if (bit_record.header.flags[1]) split_bits++;
        continue;
      end
      if (dump.header.flags[1]) partial_dumps++;
      if (dump.length_ms > 1) weak_dumps++;
      env.check(longint'(dump.close_sample) > previous_close, $sformatf(
                "channel %0d: dump closing at %0d after one closing at %0d",
                channel,
                dump.close_sample,
                previous_close
                ));

      // A measurement inside the dump reports the generation of the dump
      foreach (host.received[host.RingMeas][m]) begin
        meas_record_t record;
        record = meas_record_t'(host.received[host.RingMeas][m]);
        if (int'(record.channel) != channel || record.assignment != dump.assignment) continue;
        if (longint'(record.sample_count) <= previous_close
            || longint'(record.sample_count) > longint'(dump.close_sample))
          continue;
        env.check(record.header.generation == dump.header.generation, $sformatf(
                  "channel %0d: measurement at %0d has generation %0d inside a dump of generation %0d closing at %0d",
                  channel,
                  record.sample_count,
                  record.header.generation,
                  dump.header.generation,
                  dump.close_sample
                  ));
      end
      previous_close = longint'(dump.close_sample);
    end
  endfunction

  initial begin
    longint now, reassign_sample;
    track_mode_e mode;
    bit [31:0] value;
    int weak_channels, written, partial_dumps, split_bits, weak_dumps, elapsed;
    int total_partial, total_split;
    u_harness.wait_selected();
    @(posedge u_harness.clk);
    axil = new(u_harness.axil_if, 64'd1601);
    mem = new(u_harness.axi_if, 64'd1602);
    host = new(axil, mem, 64'd1603);
    fe = new(u_harness.fe_if, 64'd1604);
    rng = new(64'd1605);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_weak_commits", axil, host, fe, monitor);

    // Send data bits that change often on every satellite, with the first bit edges early so
    // that bit sync comes soon after pull-in
    foreach (sats[i]) begin
      sats[i] = new(Prns[i], 120.0 + 197.3 * i, -1400.0 + 650.0 * i, Cn0);
      sats[i].carrier_phase_cycles = 0.13 * i;
      foreach (pattern[b]) sats[i].data_bits.push_back(pattern[b]);
      sats[i].data_enable = 1;
      sats[i].data_offset_ms = 4 + i;
      fe.add_sat(sats[i]);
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

    $display("top_weak_commits: reset, then configure the DFE, epochs and rings");
    u_harness.reset(10);
    env.configure(1);

    // Start four channels that enter weak-signal mode after bit sync and a short C/N0
    // average
    settings = env.default_settings();
    settings.fll_hz = 10.0;
    settings.pll_hz = 18.0;
    settings.dll_hz = 1.0;
    settings.pll_lock_threshold = 6000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 1;
    env.sample_count(now);
    foreach (Committed[k])
    write_channel(Committed[k], sats[k], env.aligned_start(
                  sats[k], now + 2 * FeSamplesPerMs + 250 * k), 0);
    write_channel(Reassigned, sats[3], env.aligned_start(sats[3], now + 2 * FeSamplesPerMs + 900),
                  0);
    generation++;
    axil.write(host.RegCommit, 32'(generation));

    // Wait for weak-signal mode on every channel
    elapsed = 0;
    weak_channels = 0;
    while (elapsed < EntryLimitMs && weak_channels < 4) begin
      env.run_ms(1, 10);
      elapsed++;
      weak_channels = 0;
      foreach (Committed[k]) begin
        mode_of(Committed[k], mode, value);
        if (mode == TrackWeak) weak_channels++;
      end
      mode_of(Reassigned, mode, value);
      if (mode == TrackWeak) weak_channels++;
    end
    $display("top_weak_commits: %0d of 4 channels in weak-signal mode after %0d ms", weak_channels,
             elapsed);
    env.check(weak_channels == 4, "not every channel entered weak-signal mode");

    // Commit random loop changes to the weak channels at random times, which split their
    // 20 ms dumps and bits, and reassign one weak channel in the middle of a bit
    written = 0;
    fork
      begin
        for (int c = 0; c < CommitCount; c++) begin
          int changes;
          repeat (rng.range(
              20000, 2 * CommitMs * 98208 / CommitCount - 20000
          ))
          @(posedge u_harness.clk);
          changes = rng.range(1, 2);
          for (int k = 0; k < changes; k++) random_change(Committed[rng.range(0, 2)]);
          if (c == CommitCount / 2) begin
            env.sample_count(now);
            reassign_sample = now;
            write_channel(Reassigned, sats[4], now + 3 * FeSamplesPerMs / 2, 0);
            $display(
                "top_weak_commits: channel %0d reassigned from PRN %0d to PRN %0d at sample %0d",
                Reassigned, sats[3].prn, sats[4].prn, now);
          end
          generation++;
          axil.write(host.RegCommit, 32'(generation));
          written++;
        end
        $display("top_weak_commits: %0d commits written", written);
      end
      env.run_ms(CommitMs + AfterMs, 10);
    join
    env.drain();

    // Check every record stream and count the split dumps and bits
    total_partial = 0;
    total_split   = 0;
    foreach (Committed[k]) begin
      check_streams(Committed[k], partial_dumps, split_bits, weak_dumps);
      $display(
          "top_weak_commits: channel %0d: %0d partial dumps, %0d partial soft bits, %0d dumps longer than 1 ms",
          Committed[k], partial_dumps, split_bits, weak_dumps);
      total_partial += partial_dumps;
      total_split += split_bits;
      env.check(weak_dumps >= 1, $sformatf(
                "channel %0d closed no dump longer than 1 ms", Committed[k]));
    end
    env.check(written == CommitCount, "not every commit was written");
    env.check(total_partial >= CommitCount / 2 && total_split >= CommitCount / 2, $sformatf(
              "%0d partial dumps and %0d partial soft bits from %0d commits",
              total_partial,
              total_split,
              CommitCount
              ));

    // The reassigned channel restarts in FLL pull-in without bit sync on 1 ms dumps
    check_streams(Reassigned, partial_dumps, split_bits, weak_dumps);
    begin
      int new_dumps, stale;
      new_dumps = 0;
      stale = 0;
      foreach (host.received[host.RingDump][r]) begin
        dump_record_t dump;
        dump = dump_record_t'(host.received[host.RingDump][r]);
        if (int'(dump.channel) != Reassigned || dump.header.record_type != RecordDump) continue;
        if (dump.header.flags[0]) stale++;
        if (int'(dump.prn) == sats[4].prn - 1) begin
          env.check(dump.length_ms == 1 || new_dumps == 0 || new_dumps >= 20, $sformatf(
                    "new assignment's dump at %0d holds %0d ms", dump.close_sample, dump.length_ms
                    ));
          new_dumps++;
        end
      end
      env.check(
          stale == 1 && new_dumps >= AfterMs, $sformatf(
          "reassigned channel: %0d stale dumps, %0d dumps of the new assignment", stale, new_dumps
          ));
    end
    begin
      bit found;
      found = 0;
      foreach (host.received[host.RingMeas][m]) begin
        meas_record_t record;
        record = meas_record_t'(host.received[host.RingMeas][m]);
        if (int'(record.channel) != Reassigned || int'(record.prn) != sats[4].prn - 1 || found)
          continue;
        found = 1;
        $display("top_weak_commits: first record of the new assignment at %0d: mode %0d",
                 record.sample_count, record.mode);
        env.check(record.mode == TrackFll, "the new assignment does not start in FLL pull-in");
      end
      env.check(found, "no measurement record of the new assignment");
    end

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
