// Weak-signal mode, loss of signal and fallback top-level test

module tb_top_weak;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int Weak = 2;
  localparam int Fallback = 14;
  localparam int Stop = 15;
  localparam real StrongCn0 = 40.0;
  localparam real WeakCn0 = 25.0;
  localparam int LossMs = 45;
  localparam int WeakWaitMs = 90;
  localparam int HoldMs = 45;
  localparam int BitSyncMinCount = 2;
  localparam int BitSyncThreshold = 255;
  localparam int EnterCn0 = 4200;
  localparam int ExitCn0 = 4800;
  localparam int WeakCn0Average = 3;

  // Weak-signal loops of 5 Hz (PLL) and 0.5 Hz (DLL) from the bandwidth table. Weak-signal
  // mode takes no FLL assistance, so the proportional gain holds the 14,000 of the 10 Hz FLL
  // as well, the loop this test has always run.
  localparam bit [15:0] WeakPllK1 = 16'd21000;
  localparam bit [15:0] WeakPllK2 = 16'd748;
  localparam bit [15:0] WeakDllK1 = 16'd5600;
  localparam bit [15:0] WeakDllK2 = 16'd3825;

  bul_tb_harness #(.MaxCycles(64'd18_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_sat sats[3];
  int channels[3] = '{Weak, Fallback, Stop};
  int prns[3] = '{6, 12, 19};
  bul_loop_settings_t settings;
  longint starts[3];
  bit pattern[8] = '{1, 0, 1, 1, 0, 1, 0, 0};

  // Return the epoch count modulo 20 of a channel's epochs that end a data bit
  function automatic int expected_edge(int index);
    longint period;
    period = longint
        '($floor((env.truth_chips(sats[index], starts[index]) - env.ReplicaCentre) / 1023.0));
    return int'(((longint'(sats[index].data_offset_ms) - period) % 20 + 20) % 20);
  endfunction

  // Write a channel's bank with bit sync and the weak-signal words, then its control word
  task automatic write_channel(int index, bit fallback_stop);
    bul_loop_settings_t channel_settings;
    channel_settings = settings;
    channel_settings.fallback_stop = fallback_stop;
    env.write_start(channels[index], sats[index], starts[index], 0.0, 0.0);
    env.write_loop(channels[index], channel_settings);

    // Give the weak channel a short C/N0 average, so that it enters weak-signal mode soon
    // after bit sync. The other two keep the long average and stay in PLL tracking until
    // their satellites are switched off, because a loss on 20 ms dumps is detected late.
    if (index == 0)
      axil.write(host.chan_reg(16'h2000, channels[index], 16'h30), {
                 18'd0, 2'(WeakCn0Average), 4'd0, 8'(channel_settings.lock_count)});
    axil.write(host.chan_reg(16'h2000, channels[index], 16'h40), {
               8'd0, 8'(BitSyncThreshold), 16'(BitSyncMinCount)});
    axil.write(host.chan_reg(16'h2000, channels[index], 16'h44), 32'd1);
    axil.write(host.chan_reg(16'h2000, channels[index], 16'h48), {16'(ExitCn0), 16'(EnterCn0)});
    axil.write(host.chan_reg(16'h2000, channels[index], 16'h4C), {WeakPllK2, WeakPllK1});
    axil.write(host.chan_reg(16'h2000, channels[index], 16'h50), {WeakDllK2, WeakDllK1});
    axil.write(host.chan_reg(16'h2000, channels[index], 16'h00), env.control_word(
               1, 0, prns[index], channel_settings));
  endtask

  // Return the measurement records of one channel
  function automatic void records_of(int channel, output meas_record_t records[$]);
    records.delete();
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (int'(record.channel) == channel) records.push_back(record);
    end
  endfunction

  // Return whether the weak channel has sent a 20 ms dump
  function automatic bit weak_dump_seen();
    foreach (host.received[host.RingDump][r]) begin
      dump_record_t dump;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      if (int'(dump.channel) == Weak && dump.header.record_type == RecordDump
          && dump.length_ms == 20)
        return 1;
    end
    return 0;
  endfunction

  // Check that the weak channel entered weak-signal mode and held lock at 25 dB-Hz
  function automatic void check_weak(longint drop_sample, int bit_end);
    meas_record_t records[$];
    int weak_records, held, weak_dumps, soft_bits, costas;
    records_of(Weak, records);
    weak_records = 0;
    held = 0;
    foreach (records[r]) begin
      if (records[r].mode == TrackWeak) weak_records++;
      if (longint'(records[r].sample_count) > drop_sample) begin
        env.check(records[r].mode == TrackWeak && records[r].pll_lock, $sformatf(
                  "weak channel at sample %0d after the drop: mode %0d, PLL lock %0d",
                  records[r].sample_count,
                  records[r].mode,
                  records[r].pll_lock
                  ));
        held++;
      end
    end
    $display("top_weak: %0d records in weak-signal mode, %0d after the drop to %.0f dB-Hz",
             weak_records, held, WeakCn0);
    env.check(held >= HoldMs - 5, $sformatf("%0d records after the drop", held));

    // Check the 20 ms dumps on bit edges and the soft bits against the sent bits
    weak_dumps = 0;
    soft_bits = 0;
    costas = 0;
    foreach (host.received[host.RingDump][r]) begin
      dump_record_t dump;
      softbit_record_t bit_record;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      bit_record = softbit_record_t'(host.received[host.RingDump][r]);
      if (int'(dump.channel) != Weak) continue;
      if (longint'(dump.header.record_type == RecordSoftBit ? bit_record.close_sample
                   : dump.close_sample) <= drop_sample)
        continue;
      if (dump.header.record_type == RecordDump) begin
        env.check(dump.length_ms == 20 && int'(dump.epoch_count % 20) == bit_end, $sformatf(
                  "weak dump at sample %0d: %0d ms, epoch %0d",
                  dump.close_sample,
                  dump.length_ms,
                  dump.epoch_count
                  ));
        weak_dumps++;
      end else if (bit_record.header.record_type == RecordSoftBit) begin
        int index, sent, seen;
        real chips;
        chips = env.truth_chips(sats[0], longint'(bit_record.close_sample) - 10 * FeSamplesPerMs);
        index = int'($floor((chips - 1023.0 * sats[0].data_offset_ms) / 20460.0));
        sent  = pattern[((index%8)+8)%8] ? -1 : 1;
        seen  = $signed(bit_record.prompt.i) < 0 ? -1 : 1;
        if (costas == 0) costas = seen * sent;
        env.check(seen == costas * sent && bit_record.length_ms == 20, $sformatf(
                  "soft bit %0d: sign %0d, sent %0d, %0d ms",
                  bit_record.bit_number,
                  seen,
                  sent,
                  bit_record.length_ms
                  ));
        soft_bits++;
      end
    end
    $display("top_weak: %0d weak dumps and %0d soft bits after the drop", weak_dumps, soft_bits);
    env.check(weak_dumps >= 2 && soft_bits >= 2, "too few weak dumps or soft bits after the drop");
  endfunction

  // Check the two channels whose satellites were switched off
  task automatic check_fallback(longint loss_sample);
    meas_record_t records[$];
    bit [31:0] value;
    bit fell_back;
    bit stale_seen;
    axil.read(host.RegLockLost, value);
    env.check(value[Fallback] && value[Stop], $sformatf(
              "LOCK_LOST %06h, expected channels %0d and %0d", value[23:0], Fallback, Stop));

    // Fall back to FLL pull-in with bit sync kept
    records_of(Fallback, records);
    fell_back = 0;
    foreach (records[r])
      if (longint'(records[r].sample_count) > loss_sample && records[r].mode == TrackFll)
        fell_back = 1;
    env.check(fell_back, "the fallback channel shows no record in FLL pull-in after the loss");
    axil.read(16'h8000 + 16'(Fallback * 16), value);
    $display("top_weak: fallback channel CH_STATUS %08h", value);
    env.check(value[1:0] == 2'(TrackFll) && value[6], $sformatf(
              "fallback channel CH_STATUS %08h, expected FLL pull-in with bit sync", value));

    // Stop, with the last dump stale and nothing after it
    axil.read(16'h8000 + 16'(Stop * 16), value);
    $display("top_weak: stopping channel CH_STATUS %08h", value);
    env.check(value[1:0] == 2'(TrackStopped), $sformatf(
              "stopping channel CH_STATUS %08h, expected stopped", value));
    stale_seen = 0;
    foreach (host.received[host.RingDump][r]) begin
      dump_record_t dump;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      if (int'(dump.channel) != Stop || dump.header.record_type != RecordDump) continue;
      env.check(
          !stale_seen, $sformatf(
          "stopping channel closes a dump at sample %0d after its stale dump", dump.close_sample));
      if (dump.header.flags[0]) stale_seen = 1;
    end
    env.check(stale_seen, "the stopping channel has no stale dump");
  endtask

  initial begin
    longint now, loss_sample, drop_sample;
    bit [31:0] value;
    int bit_end, elapsed;
    bit synced;
    u_harness.wait_selected();
    @(posedge u_harness.clk);
    axil = new(u_harness.axil_if, 64'd1201);
    mem = new(u_harness.axi_if, 64'd1202);
    host = new(axil, mem, 64'd1203);
    fe = new(u_harness.fe_if, 64'd1204);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_weak", axil, host, fe, monitor);

    // Send data bits that change often on three satellites at the strong level
    foreach (sats[i]) begin
      sats[i] = new(prns[i], 150.0 + 310.0 * i, 800.0 - 1300.0 * i, StrongCn0);
      sats[i].carrier_phase_cycles = 0.2 * i;
      foreach (pattern[b]) sats[i].data_bits.push_back(pattern[b]);
      sats[i].data_enable = 1;
      sats[i].data_offset_ms = 6 + 3 * i;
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

    $display("top_weak: reset, then configure the DFE, epochs and rings");
    u_harness.reset(10);
    env.configure(1);

    // Start the channels with weak-signal mode enabled
    settings = env.default_settings();
    settings.fll_hz = 10.0;
    settings.pll_hz = 18.0;
    settings.dll_hz = 1.0;
    settings.pll_lock_threshold = 6000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 1;
    env.sample_count(now);
    foreach (sats[i]) starts[i] = env.aligned_start(sats[i], now + 2 * FeSamplesPerMs + 300 * i);
    write_channel(0, 0);
    write_channel(1, 0);
    write_channel(2, 1);
    axil.write(host.RegCommit, 32'd1);
    bit_end = expected_edge(0);
    $display("top_weak: weak channel data bits end on epochs %0d mod 20", bit_end);

    // Switch off the satellites of the fallback and stopping channels once both track with
    // PLL lock and bit sync
    elapsed = 0;
    synced  = 0;
    while (elapsed < LossMs && !synced) begin
      bit [31:0] fallback_status, stop_status;
      env.run_ms(1, 10);
      elapsed++;
      axil.read(16'h8000 + 16'(Fallback * 16), fallback_status);
      axil.read(16'h8000 + 16'(Stop * 16), stop_status);
      synced = fallback_status[1:0] == 2'(TrackPll) && fallback_status[4] && fallback_status[6]
          && stop_status[1:0] == 2'(TrackPll) && stop_status[4] && stop_status[6];
    end
    env.sample_count(loss_sample);
    sats[1].enable = 0;
    sats[2].enable = 0;
    $display("top_weak: satellites of channels %0d and %0d switched off at sample %0d, %0d ms in",
             Fallback, Stop, loss_sample, elapsed);

    // Wait for weak-signal mode and its first 20 ms dump, then drop the weak channel's
    // satellite to 25 dB-Hz. The drop must not fall on the 1 ms dumps before the lane
    // switches, where the lock detector would see 25 dB-Hz on 1 ms dumps.
    while (elapsed < WeakWaitMs) begin
      env.run_ms(1, 10);
      elapsed++;
      axil.read(16'h8000 + 16'(Weak * 16), value);
      if (value[1:0] == 2'(TrackWeak) && weak_dump_seen()) break;
    end
    $display("top_weak: weak channel CH_STATUS %08h after %0d ms", value, elapsed);
    env.check(
        value[1:0] == 2'(TrackWeak) && value[6] && int'(value[12:8]) == bit_end, $sformatf(
        "weak channel CH_STATUS %08h, expected weak-signal mode with bit edge %0d", value, bit_end
        ));
    env.sample_count(drop_sample);
    sats[0].cn0_dbhz = WeakCn0;
    env.run_ms(HoldMs);
    env.drain();

    check_weak(drop_sample, bit_end);
    check_fallback(loss_sample);

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
