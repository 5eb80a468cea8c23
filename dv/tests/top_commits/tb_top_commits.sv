// Random commits under traffic top-level test

module tb_top_commits;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int TimingChannel = 0;
  localparam int Touched[7] = '{0, 1, 2, 3, 4, 12, 13};
  localparam int Untouched[2] = '{6, 18};
  localparam int SatPrns[4] = '{3, 9, 22, 7};

  bul_tb_harness #(.MaxCycles(64'd9_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_dv_rng rng;
  bul_sat sats[4];
  bul_generation_check generations;

  int commit_count = 1000;
  int run_ms = 24;
  bit [15:0] generation = 0;
  bit [31:0] control[NumChannels];
  bul_loop_settings_t settings[NumChannels];
  longint commit_clocks[$];
  int aim_offsets[int];
  int kinds[6];

  // Aimed commits, each with the DFE sample of its epoch and where its due clock fell
  typedef struct {
    bit [15:0] generation;
    longint epoch_n;
    int landed;
  } aimed_t;
  aimed_t aimed[$];

  function automatic bul_sat sat_of(int prn);
    foreach (sats[i]) if (sats[i].prn == prn) return sats[i];
    return sats[0];
  endfunction

  // Front-end strobe clock of a DFE sample, from the steady strobe pattern
  function automatic longint strobe_clock(longint n);
    int first;
    first = 0;
    while (first < monitor.fe_segment.size() && monitor.fe_segment[first] != env.model.segment)
    first++;
    return monitor.fe_edge[first] + 6 * (2 * n + 1) + 11;
  endfunction

  // Write one random change into a channel's shadow bank
  task automatic random_change(int channel);
    int kind;
    bul_loop_settings_t s;
    s = settings[channel];
    kind = rng.range(0, 5);
    if (channel == TimingChannel && (kind == 0 || kind == 4 || kind == 5)) kind = 1;
    kinds[kind]++;
    case (kind)
      0: begin
        s.fll_hz = real'(rng.range(5, 22));
        s.pll_hz = real'(rng.range(8, 30));
        s.dll_hz = real'(rng.range(0, 20)) / 10.0;
        s.third_order = rng.range(0, 3) == 0;
        s.pll_lock_threshold = rng.range(1000, 8000);
        s.fll_lock_threshold = rng.range(1000, 8000);
        s.lock_count = rng.range(0, 8);
        env.write_loop(channel, s);
      end
      1: s.spacing = spacing_e'(rng.range(0, 3));
      2: s.dump_len = dump_len_e'(rng.range(0, 5));
      3:
      axil.write(host.chan_reg(16'h2000, channel, 16'h04), 32'(rng.range(0, 20)) | (32'(rng.range(
                 0, 20)) << 8));
      default: begin
        bul_sat sat;
        longint now;
        int prn;
        prn = SatPrns[rng.range(0, 3)];
        sat = sat_of(prn);
        env.sample_count(now);
        env.write_start(channel, sat, now + rng.range(-2000, 3 * FeSamplesPerMs), real'(rng.range(
                        -100, 100)) / 1000.0, real'(rng.range(-10, 10)));
        control[channel] = env.control_word(1, kind == 5, prn, s);
      end
    endcase
    settings[channel] = s;
    if (kind != 4 && kind != 5)
      control[channel] = (control[channel] & ~32'h0137_0002)
        | (32'(s.dump_len) << 16) | (32'(s.spacing) << 20) | (32'(s.third_order) << 24);
    if (channel != TimingChannel && rng.range(0, 40) == 0) control[channel][0] = 0;
    else control[channel][0] = 1;
    axil.write(host.chan_reg(16'h2000, channel, 16'h00), control[channel]);
    control[channel][1] = 0;
  endtask

  // Commit with the due clock landing at an offset from the next millisecond's first strobe
  int latency = 3;
  task automatic aimed_commit(int offset);
    longint next_ms, target, called;
    int saved, landed;
    aimed_t entry;
    next_ms = (monitor.clock - strobe_clock(0)) / 12 + 40 + env.model.setup_window / 12;
    next_ms = (next_ms / DfeSamplesPerMs + 1) * DfeSamplesPerMs;
    target = strobe_clock(next_ms) + offset - env.model.setup_window;
    saved = axil.max_delay;
    axil.max_delay = 0;
    while (monitor.clock < target - latency) @(posedge u_harness.clk);
    called = monitor.clock;
    generation++;
    axil.write(16'h0008, 32'(generation));
    axil.max_delay = saved;
    commit_clocks.push_back(monitor.writes[$].clock);
    landed  = int'(monitor.writes[$].clock + env.model.setup_window - strobe_clock(next_ms));
    latency = int'(monitor.writes[$].clock - called);
    if (aim_offsets.exists(landed)) aim_offsets[landed]++;
    else aim_offsets[landed] = 1;
    entry.generation = generation;
    entry.epoch_n = next_ms;
    entry.landed = landed;
    aimed.push_back(entry);

    // Hold the next commit until the epoch has read the pending bank
    while (monitor.clock < strobe_clock(next_ms) + 20) @(posedge u_harness.clk);
  endtask

  // Check that each aimed commit was taken at the epoch its due clock gives. The timing
  // channel sits in slot 0 of lane 0, which reads its pending bank 3 clocks after the strobe.
  // A coherent-length change on a channel with bit sync waits for a bit edge instead.
  function automatic void check_aimed();
    int on_time, later, replaced, late_replaced, wrong;
    on_time = 0;
    later = 0;
    replaced = 0;
    late_replaced = 0;
    wrong = 0;
    foreach (aimed[a]) begin
      longint take_n;
      bit found, was_replaced, waits;
      found = 0;
      was_replaced = 0;
      waits = 0;
      foreach (env.model.bank_events[e]) begin
        bul_bank_event_t event_entry;
        event_entry = env.model.bank_events[e];
        if (event_entry.segment != env.model.segment || event_entry.channel != TimingChannel
            || event_entry.generation != aimed[a].generation)
          continue;
        found = 1;
        was_replaced = event_entry.replaced;
        waits = event_entry.waits_bit_edge;
        take_n = event_entry.take_n;
      end
      if (!found) begin
        wrong++;
        env.error(
            $sformatf(
            "aimed generation %0d never left the timing channel's pending bank", aimed[a].generation
            ));
      end else if (was_replaced) begin
        replaced++;
        if (aimed[a].landed > 2) late_replaced++;
        if (aimed[a].landed <= 2 && !waits) begin
          wrong++;
          env.error(
              $sformatf(
              "aimed generation %0d was due at its epoch but was replaced", aimed[a].generation));
        end
      end else if (aimed[a].landed <= 2 && !waits) begin
        if (take_n == aimed[a].epoch_n) on_time++;
        else begin
          wrong++;
          env.error($sformatf(
                    "aimed generation %0d due %0d clocks after the strobe taken at sample %0d, not %0d",
                    aimed[a].generation,
                    aimed[a].landed,
                    2 * take_n,
                    2 * aimed[a].epoch_n
                    ));
        end
      end else if (take_n > aimed[a].epoch_n
                   || (waits && aimed[a].landed <= 2 && take_n == aimed[a].epoch_n)) begin
        later++;
      end else begin
        wrong++;
        env.error($sformatf(
                  "aimed generation %0d due %0d clocks after the strobe taken at sample %0d, before its window",
                  aimed[a].generation,
                  aimed[a].landed,
                  2 * take_n
                  ));
      end
    end
    $display(
        "top_commits: aimed commits taken at their epoch %0d, later %0d, replaced %0d (%0d of them due after the epoch), wrong %0d",
        on_time, later, replaced, late_replaced, wrong);
    env.check(wrong == 0 && on_time > 0 && later + late_replaced > 0,
              "aimed commits did not split at the last clock of their window");
  endfunction

  // Check that no dump of a committed channel was lost or repeated within its assignment
  function automatic void check_touched_streams();
    int assignments[$], counts[$], total;
    bit stale_last[$];
    total = 0;
    foreach (Touched[t]) begin
      env.check_dump_stream(Touched[t], assignments, counts, stale_last);
      foreach (counts[i]) total += counts[i];
    end
    $display("top_commits: %0d dumps of the committed channels count their epochs without a gap",
             total);
  endfunction

  // Check that the timing channel's dumps closed on millisecond starts
  function automatic void check_timing_channel();
    int regular, off, regular_meas;
    regular = 0;
    off = 0;
    foreach (host.received[host.RingDump][r]) begin
      dump_record_t dump;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      if (dump.header.record_type != RecordDump) continue;
      if (int'(dump.channel) != TimingChannel) continue;
      if (dump.close_sample % FeSamplesPerMs == 0) regular++;
      else off++;
      if (regular + off <= 4)
        $display(
            "top_commits: timing channel dump at sample %0d (%0d into its ms), length %0d, flags %0h",
            dump.close_sample,
            dump.close_sample % FeSamplesPerMs,
            dump.length_ms,
            dump.header.flags
        );
    end
    regular_meas = 0;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (int'(record.channel) != TimingChannel || regular_meas++ >= 5) continue;
      $display(
          "top_commits: timing channel at sample %0d: code phase %0d, code word %08h, carrier word %08h, generation %0d",
          record.sample_count, record.code_phase_1024, record.code_rate, record.carrier_freq,
          record.header.generation);
    end
    $display("top_commits: timing channel closed %0d dumps on millisecond starts, %0d elsewhere",
             regular, off);
    env.check(off == 0 && regular > run_ms / 2,
              "timing channel epochs left the millisecond starts");
  endfunction

  // Check that every epoch number appears once per active channel, in order
  function automatic void check_epochs();
    longint last_epoch;
    int gaps;
    last_epoch = -1;
    gaps = 0;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (longint'(record.epoch_number) != last_epoch) begin
        if (last_epoch >= 0 && longint'(record.epoch_number) != last_epoch + 1) gaps++;
        last_epoch = longint'(record.epoch_number);
      end
    end
    env.check(gaps == 0, $sformatf("%0d gaps in the measurement epoch numbers", gaps));
  endfunction

  // Compare the untouched channels with a model run that saw no commit to the others
  function automatic void check_untouched(longint settle_clock);
    bul_ref_track_monitor quiet;
    bul_ref_track reference;
    int seen_index, expect_index, compared;
    quiet = new(null, null);
    quiet.fe_edge = monitor.fe_edge;
    quiet.fe_code = monitor.fe_code;
    quiet.fe_segment = monitor.fe_segment;
    foreach (monitor.writes[w]) begin
      bit [15:0] a;
      bit keep;
      a = monitor.writes[w].address;
      keep = 1;
      if (monitor.writes[w].clock > settle_clock && a >= 16'h2000 && a < 16'h2C00)
        foreach (Touched[t]) if (int'((a - 16'h2000) >> 7) == Touched[t]) keep = 0;
      if (keep) quiet.writes.push_back(monitor.writes[w]);
    end
    reference = new(quiet);
    reference.keep_loop_events = 0;
    reference.advance(monitor.clock);
    compared = 0;
    foreach (Untouched[u]) begin
      expect_index = 0;
      foreach (host.received[host.RingDump][r]) begin
        record_t seen;
        dump_record_t dump;
        seen = host.received[host.RingDump][r];
        dump = dump_record_t'(seen);
        if (int'(dump.channel) != Untouched[u]) continue;
        while (expect_index < reference.dumps.size()
               && int'(reference.dumps[expect_index].record.channel) != Untouched[u])
        expect_index++;
        if (expect_index >= reference.dumps.size()) begin
          env.error($sformatf(
                    "channel %0d has more dumps than the run without commits", Untouched[u]));
          break;
        end
        env.compare_record("untouched dump", int'(seen[31:0]), seen,
                           record_t'(reference.dumps[expect_index].record), '0);
        expect_index++;
        compared++;
      end
    end
    $display("top_commits: %0d dumps of untouched channels equal the run without commits",
             compared);
    env.check(compared > 2 * run_ms - 8, "too few untouched dumps compared");
  endfunction

  initial begin
    longint now, start_n, settle_clock;
    u_harness.wait_selected();
    if ($value$plusargs("commits=%d", commit_count));
    if ($value$plusargs("run_ms=%d", run_ms));
    u_harness.watchdog_limit = longint'(run_ms + 12) * 98208;
    axil = new(u_harness.axil_if, 64'd501);
    mem = new(u_harness.axi_if, 64'd502);
    host = new(axil, mem, 64'd503);
    fe = new(u_harness.fe_if, 64'd504);
    rng = new(64'd505);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_commits", axil, host, fe, monitor);
    generations = new();
    $display("top_commits: setup window of %0d clocks", env.model.setup_window);
    sats[0] = new(3, 0.0, 0.0, 49.0);
    sats[1] = new(9, 402.6, 2450.0, 47.0);
    sats[2] = new(22, 77.1, -980.0, 46.0);
    sats[3] = new(7, 933.4, 610.0, 48.0);
    foreach (sats[i]) fe.add_sat(sats[i]);
    fe.keep_samples = 0;
    fe.truth_interval = 0;
    fe.start_gap = 400;
    axil.idle();
    fork
      mem.run();
      fe.run();
      monitor.run();
    join_none

    $display("top_commits: reset, then configure the DFE, epochs and rings");
    u_harness.reset(10);
    env.configure(1);

    // Assign the timing channel, the touched channels and the untouched ones
    env.sample_count(now);
    start_n = now / 2 + 2 * DfeSamplesPerMs;
    start_n = start_n - start_n % DfeSamplesPerMs + 1;
    foreach (settings[c]) begin
      settings[c] = env.default_settings();
      settings[c].fll_hz = 20.0;
      settings[c].pll_hz = 25.0;
      settings[c].dll_hz = 2.0;
    end
    settings[TimingChannel].fll_hz = 0.0;
    settings[TimingChannel].pll_hz = 0.0;
    settings[TimingChannel].dll_hz = 0.0;
    env.write_loop(TimingChannel, settings[TimingChannel]);
    axil.write(host.chan_reg(16'h2000, TimingChannel, 16'h08), 32'(2 * start_n));
    control[TimingChannel] = env.control_word(1, 0, 3, settings[TimingChannel]);
    axil.write(host.chan_reg(16'h2000, TimingChannel, 16'h00), control[TimingChannel]);
    foreach (Touched[t]) begin
      int c, prn;
      c = Touched[t];
      if (c == TimingChannel) continue;
      prn = SatPrns[t%4];
      env.write_loop(c, settings[c]);
      env.write_start(c, sat_of(prn), 2 * start_n + 200 * t, 0.0, 0.0);
      control[c] = env.control_word(1, 0, prn, settings[c]);
      axil.write(host.chan_reg(16'h2000, c, 16'h00), control[c]);
    end
    foreach (Untouched[u]) begin
      int c;
      c = Untouched[u];
      env.write_loop(c, settings[c]);
      env.write_start(c, sats[u+1], 2 * start_n + 5000, 0.01, 2.0);
      control[c] = env.control_word(1, 0, sats[u+1].prn, settings[c]);
      axil.write(host.chan_reg(16'h2000, c, 16'h00), control[c]);
    end
    generation = 1;
    axil.write(16'h0008, 32'(generation));
    settle_clock = monitor.clock;
    env.run_ms(3);

    // Commit at random under traffic, one per millisecond aimed at the epoch slot
    $display("top_commits: %0d random commits over %0d ms", commit_count, run_ms);
    fork
      begin
        int per_ms, written;
        per_ms  = (commit_count + run_ms - 1) / run_ms;
        written = 0;
        for (int ms = 0; ms < run_ms && written < commit_count; ms++) begin
          longint ms_end;
          random_change(TimingChannel);
          aimed_commit(ms % 20 - 3);
          written++;
          ms_end = monitor.clock + 98208 - 3000;
          for (int i = 1; i < per_ms && written < commit_count; i++) begin
            int changes;
            changes = rng.range(1, 3);
            for (int k = 0; k < changes; k++) random_change(Touched[rng.range(0, 6)]);
            repeat (rng.range(10, (98208 - 3000) / per_ms)) @(posedge u_harness.clk);
            if (monitor.clock > ms_end) break;
            generation++;
            axil.write(16'h0008, 32'(generation));
            commit_clocks.push_back(monitor.writes[$].clock);
            written++;
          end
          $display("top_commits: %0d commits written", written);
        end
      end
      env.run_ms(run_ms + 2);
    join
    env.drain();

    // Report where the aimed commits landed
    foreach (aim_offsets[offset])
    $display(
        "top_commits: %0d aimed commits due %0d clocks after the epoch strobe",
        aim_offsets[offset],
        offset
    );
    env.check(aim_offsets.exists(2) && aim_offsets.exists(3),
              "no commit landed in the last clock before or the first clock of the epoch slot");
    $display(
        "top_commits: changes by kind: loop %0d, spacing %0d, length %0d, offsets %0d, new satellite %0d, reload %0d",
        kinds[0], kinds[1], kinds[2], kinds[3], kinds[4], kinds[5]);
    $display("top_commits: model took %0d banks and restarted %0d times", env.model.takes,
             env.model.restarts);
    env.check(commit_clocks.size() == commit_count, "not every commit was written");
    check_timing_channel();
    check_epochs();
    check_aimed();
    check_touched_streams();
    generations.run(env);
    check_untouched(settle_clock);

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
