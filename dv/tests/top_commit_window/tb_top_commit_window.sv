// Commit window top-level test

module tb_top_commit_window;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int FirstCaseMs = 4;
  localparam int SampleClocks = 12;
  localparam int ReplacingChannels[8] = '{0, 3, 8, 11, 12, 15, 20, 23};
  localparam int SweepOffsets[7] = '{-4, 3, 5, 8, 13, 14, 16};

  bul_tb_harness #(.MaxCycles(64'd9_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_dv_rng rng;
  bul_generation_check generations;

  // One commit as it was performed, with the epoch it was aimed at
  typedef struct {
    string label;
    bit [15:0] generation;
    longint clock;
    longint epoch_n;
    bit [NumChannels-1:0] channels;
  } commit_t;

  // One case: a commit due at an offset from the epoch strobe, and an optional replacing one
  typedef struct {
    string label;
    int due_offset;
    bit replacing;
    int replacing_offset;
    bit replacing_all;
    bit exact;
    bit exact_replacing;
  } case_t;

  commit_t commits[$];
  case_t cases[$];
  bit [15:0] generation = 0;
  int latency = 3;
  longint first_epoch_n;

  // Outcome of the specification's rule per channel and generation: a take sample or -1
  longint expected_take[int];

  // Front-end strobe clock of a DFE sample, from the steady strobe pattern
  function automatic longint strobe_clock(longint n);
    int first;
    first = 0;
    while (first < monitor.fe_segment.size() && monitor.fe_segment[first] != env.model.segment)
    first++;
    return monitor.fe_edge[first] + 6 * (2 * n + 1) + 11;
  endfunction

  // Last clock in which a due pending bank still applies at a channel's epoch: slot s of
  // a lane reads its pending bank 3 + s clocks after the strobe of the epoch sample
  function automatic longint deadline(longint n, int channel);
    return strobe_clock(n) + 2 + channel % SlotsPerLane;
  endfunction

  // Write one random change to fields that leave the NCOs alone. The loops stay open, because
  // a carrier word would move the code rate through the carrier aiding.
  task automatic random_change(int channel, bit control_only);
    bit [31:0] control;
    control = env.control_word(1, 0, channel + 1, env.default_settings());
    control[18:16] = channel % 2 == 0 ? 3'(DumpLen1) : 3'(DumpLen2);
    control[21:20] = 2'(rng.range(0, 3));
    axil.write(host.chan_reg(16'h2000, channel, 16'h00), control);
    if (control_only) return;
    case (rng.range(
        0, 2
    ))
      0:
      axil.write(host.chan_reg(16'h2000, channel, 16'h04), 32'(rng.range(0, 20)) | (32'(rng.range(
                 0, 20)) << 8));
      1:
      axil.write(host.chan_reg(16'h2000, channel, 16'h2C), 32'(rng.range(1000, 8000
                 )) | (32'(rng.range(1000, 8000)) << 16));
      default: axil.write(host.chan_reg(16'h2000, channel, 16'h30), 32'(rng.range(0, 8)));
    endcase
  endtask

  function automatic void add_case(string label, int due_offset, bit replacing = 0,
                                   int replacing_offset = 0, bit replacing_all = 0);
    case_t entry;
    entry.label = label;
    entry.due_offset = due_offset;
    entry.replacing = replacing;
    entry.replacing_offset = replacing_offset;
    entry.replacing_all = replacing_all;
    entry.exact = 0;
    entry.exact_replacing = 0;
    cases.push_back(entry);
  endfunction

  // Add a case whose COMMIT is performed in the take point of a slot, the clock in which the
  // slot runs the code epoch and the measurement latch of its channels
  function automatic void add_epoch_case(int slot);
    add_case($sformatf("committed in the epoch and latch clock of slot %0d", slot),
             env.model.setup_window + 2 + slot);
    cases[$].exact = 1;
  endfunction

  // Add a case that commits all channels due long before the epoch and replaces 8 of them with
  // a COMMIT performed in the take point of a slot. The channels of that slot have a due bank
  // replaced in the clock of their take, the channels of earlier slots have taken theirs.
  function automatic void add_replacing_epoch_case(int slot);
    add_case($sformatf("due, replaced on 8 channels in the take point of slot %0d", slot), -300, 1,
             env.model.setup_window + 2 + slot, 0);
    cases[$].exact_replacing = 1;
  endfunction

  // Epoch of a case, 2 and 3 ms apart in turn so that it meets both phases of a 2 ms dump
  function automatic longint case_epoch(int index);
    return first_epoch_n + longint'(FirstCaseMs + (5 * index) / 2) * DfeSamplesPerMs;
  endfunction

  // Perform a COMMIT in a chosen clock, as far as the slave allows
  task automatic commit_at(string label, longint clock, longint epoch_n,
                           bit [NumChannels-1:0] channels);
    longint called;
    int saved;
    commit_t entry;
    saved = axil.max_delay;
    axil.max_delay = 0;
    while (monitor.clock < clock - latency) @(posedge u_harness.clk);
    called = monitor.clock;
    generation++;
    axil.write(16'h0008, 32'(generation));
    axil.max_delay = saved;
    latency = int'(monitor.writes[$].clock - called);
    if (latency < 1 || latency > 8) latency = 3;
    entry.label = label;
    entry.generation = generation;
    entry.clock = monitor.writes[$].clock;
    entry.epoch_n = epoch_n;
    entry.channels = channels;
    commits.push_back(entry);
    $display(
        "top_commit_window: %s: generation %0d performed at clock %0d, due %0d clocks after the strobe of sample %0d",
        label, generation, entry.clock, int'(entry.clock + env.model.setup_window - strobe_clock(
        epoch_n)), 2 * epoch_n);
  endtask

  // Measure the write latency on a register that the slave never holds. The latency of the
  // last COMMIT is too long when the slave held it behind shadow writes.
  task automatic calibrate_latency();
    bit [31:0] value;
    longint called;
    int saved;
    axil.read(host.RegIrqEnable, value);
    saved = axil.max_delay;
    axil.max_delay = 0;
    @(posedge u_harness.clk);
    called = monitor.clock;
    axil.write(host.RegIrqEnable, value);
    axil.max_delay = saved;
    latency = int'(monitor.writes[$].clock - called);
    if (latency < 1 || latency > 8) latency = 3;
  endtask

  // Run one case on the epoch of a DFE sample
  task automatic run_case(case_t c, longint epoch_n);
    longint due_clock;
    int saved;
    bit [NumChannels-1:0] all, some;
    all  = '1;
    some = '0;
    foreach (ReplacingChannels[i]) some[ReplacingChannels[i]] = 1;
    for (int channel = 0; channel < NumChannels; channel++) random_change(channel, 0);
    due_clock = strobe_clock(epoch_n) + c.due_offset;
    if (c.exact) calibrate_latency();
    commit_at(c.label, due_clock - env.model.setup_window, epoch_n, all);
    if (c.exact)
      env.check(commits[$].clock == due_clock - env.model.setup_window, $sformatf(
                "%s: COMMIT performed in clock %0d, aimed at %0d",
                c.label,
                commits[$].clock,
                due_clock - env.model.setup_window
                ));
    if (c.replacing) begin
      bit [NumChannels-1:0] channels;
      longint aimed;
      channels = c.replacing_all ? all : some;
      aimed = strobe_clock(epoch_n) + c.replacing_offset - env.model.setup_window;
      saved = axil.max_delay;
      axil.max_delay = 0;
      for (int channel = 0; channel < NumChannels; channel++)
      if (channels[channel]) random_change(channel, 1);
      axil.max_delay = saved;
      if (c.exact_replacing) calibrate_latency();
      commit_at({c.label, ", replacing"}, aimed, epoch_n, channels);
      if (c.exact_replacing)
        env.check(commits[$].clock == aimed, $sformatf(
                  "%s: replacing COMMIT performed in clock %0d, aimed at %0d",
                  c.label,
                  commits[$].clock,
                  aimed
                  ));
    end
  endtask

  // Apply the rule of the specification to the commits performed, channel by channel
  function automatic void predict(longint last_n);
    for (int channel = 0; channel < NumChannels; channel++) begin
      int next, pending;
      longint due;
      next = 0;
      pending = -1;
      due = 0;
      for (longint n = first_epoch_n; n <= last_n; n += DfeSamplesPerMs) begin
        longint limit;
        limit = deadline(n, channel);
        while (next < commits.size() && commits[next].clock <= limit) begin
          if (commits[next].channels[channel]) begin
            if (pending >= 0)
              expected_take[bul_generation_check::key(channel, commits[pending].generation)] = -1;
            pending = next;
            due = commits[next].clock + longint'(env.model.setup_window);
          end
          next++;
        end
        if (pending >= 0 && due <= limit) begin
          expected_take[bul_generation_check::key(channel, commits[pending].generation)] = n;
          pending = -1;
        end
      end
    end
  endfunction

  // Compare the model's takes and replacements with the rule
  function automatic void check_model_takes();
    int agreed;
    agreed = 0;
    foreach (env.model.bank_events[e]) begin
      bul_bank_event_t entry;
      longint want;
      entry = env.model.bank_events[e];
      if (entry.segment != env.model.segment || int'(entry.generation) < 2) continue;
      if (!expected_take.exists(bul_generation_check::key(entry.channel, entry.generation)))
        continue;
      want = expected_take[bul_generation_check::key(entry.channel, entry.generation)];
      if ((entry.replaced && want == -1) || (!entry.replaced && want == entry.take_n)) agreed++;
      else
        env.error($sformatf(
                  "model: channel %0d generation %0d %s, the rule gives %s",
                  entry.channel,
                  entry.generation,
                  entry.replaced ? "replaced" : $sformatf(
                      "taken at sample %0d", 2 * entry.take_n
                  ),
                  want < 0 ? "replaced" : $sformatf(
                      "sample %0d", 2 * want
                  )
                  ));
    end
    $display("top_commit_window: the model's takes agree with the rule in %0d banks", agreed);
  endfunction

  // Check each generation's first records on every channel against the rule
  function automatic void check_records(output int on_time, output int replaced);
    on_time  = 0;
    replaced = 0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      longint dump_close[$];
      bit [GenW-1:0] dump_generation[$];
      longint meas_sample[$];
      bit [GenW-1:0] meas_generation[$];
      foreach (host.received[host.RingDump][r]) begin
        dump_record_t dump;
        dump = dump_record_t'(host.received[host.RingDump][r]);
        if (dump.header.record_type != RecordDump || int'(dump.channel) != channel) continue;
        dump_close.push_back(longint'(dump.close_sample));
        dump_generation.push_back(dump.header.generation);
      end
      foreach (host.received[host.RingMeas][r]) begin
        meas_record_t record;
        record = meas_record_t'(host.received[host.RingMeas][r]);
        if (int'(record.channel) != channel) continue;
        meas_sample.push_back(longint'(record.sample_count));
        meas_generation.push_back(record.header.generation);
      end
      foreach (expected_take[k]) begin
        int first_dump, first_meas, g;
        longint take;
        if (k >> GenW != channel) continue;
        g = k % (1 << GenW);
        take = expected_take[k];
        first_dump = -1;
        first_meas = -1;
        foreach (dump_generation[i])
        if (first_dump < 0 && int'(dump_generation[i]) == g) first_dump = i;
        foreach (meas_generation[i])
        if (first_meas < 0 && int'(meas_generation[i]) == g) first_meas = i;
        if (take < 0) begin
          replaced++;
          env.check(first_dump < 0 && first_meas < 0, $sformatf(
                    "channel %0d: replaced generation %0d appears in a record", channel, g));
          continue;
        end
        if (first_dump < 0 && first_meas < 0
            && (meas_sample.size() == 0
                || 2 * take + 2 * DfeSamplesPerMs > meas_sample[meas_sample.size()-1])) begin
          continue;
        end
        env.check(
            first_dump > 0 && dump_close[first_dump-1] == 2 * take
                  && dump_close[first_dump] > 2 * take,
            $sformatf(
            "channel %0d: first dump of generation %0d is not the one after the dump at its epoch, sample %0d",
            channel,
            g,
            2 * take
            ));
        env.check(first_meas >= 0 && meas_sample[first_meas] == 2 * take + 2 * DfeSamplesPerMs,
                  $sformatf(
                  "channel %0d: generation %0d first measured at sample %0d, expected %0d",
                  channel,
                  g,
                  first_meas >= 0 ? meas_sample[first_meas] : -1,
                  2 * take + 2 * DfeSamplesPerMs
                  ));
        on_time++;
      end
    end
  endfunction

  initial begin
    longint now, start_n;
    int on_time, replaced, taken_before, taken_after, case_ms;
    bul_sat sats[2];
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd601);
    mem = new(u_harness.axi_if, 64'd602);
    host = new(axil, mem, 64'd603);
    fe = new(u_harness.fe_if, 64'd604);
    rng = new(64'd605);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_commit_window", axil, host, fe, monitor);
    generations = new();
    sats[0] = new(3, 0.0, 0.0, 49.0);
    sats[1] = new(16, 311.0, 0.0, 46.0);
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

    // List the cases: all channels due, the sweep, then replacing commits
    add_case("all due 300 clocks early", -300);
    add_case("all due 60 clocks early", -60);
    add_case("all due on the strobe", 0);
    add_case("all due in the last clock of slot 0", 2);
    foreach (SweepOffsets[i])
    add_case($sformatf("sweep, due %0d after the strobe", SweepOffsets[i]), SweepOffsets[i]);
    add_case("due, replaced on 8 channels after the epoch", -88, 1, 52, 0);
    add_case("due, replaced on 8 channels before the epoch", -160, 1, -20, 0);
    add_case("due, replaced on all channels inside the epoch", -88, 1, 8, 1);
    add_case("partly due, replaced on all channels after the epoch", 5, 1, 60, 1);
    add_epoch_case(0);
    add_epoch_case(SlotsPerLane - 1);
    add_replacing_epoch_case(0);
    add_replacing_epoch_case(SlotsPerLane - 1);
    case_ms = FirstCaseMs + (5 * cases.size()) / 2 + 2;

    $display("top_commit_window: reset, then configure the DFE, epochs and rings");
    u_harness.reset(10);
    env.configure(1);
    u_harness.watchdog_limit = longint'(case_ms + 16) * 98208;
    $display("top_commit_window: setup window of %0d clocks, %0d cases", env.model.setup_window,
             cases.size());

    // Start every channel with open loops, so that all code epochs fall on the ms starts
    env.sample_count(now);
    start_n = now / 2 + 2 * DfeSamplesPerMs;
    start_n = start_n - start_n % DfeSamplesPerMs + 1;
    first_epoch_n = start_n - 1 + DfeSamplesPerMs;
    for (int channel = 0; channel < NumChannels; channel++) begin
      bul_loop_settings_t settings;
      settings = env.default_settings();
      settings.fll_hz = 0.0;
      settings.pll_hz = 0.0;
      settings.dll_hz = 0.0;
      settings.dump_len = channel % 2 == 0 ? DumpLen1 : DumpLen2;
      env.write_loop(channel, settings);
      axil.write(host.chan_reg(16'h2000, channel, 16'h08), 32'(2 * start_n));
      axil.write(host.chan_reg(16'h2000, channel, 16'h00), env.control_word(
                 1, 0, channel + 1, settings));
    end
    generation = 1;
    axil.write(16'h0008, 32'(generation));
    $display("top_commit_window: 24 channels start at sample %0d, first epoch at sample %0d",
             2 * start_n, 2 * first_epoch_n);

    // Run the cases, each on its own epoch with a free epoch after it
    fork
      foreach (cases[i]) begin
        longint epoch_n;
        epoch_n = case_epoch(i);
        while (monitor.clock < strobe_clock(
            epoch_n - DfeSamplesPerMs
        ) + 100)
        @(posedge u_harness.clk);
        run_case(cases[i], epoch_n);
      end
      env.run_ms(case_ms + 2);
    join
    env.drain();

    // Check the takes against the rule, in the model and in the records
    predict(first_epoch_n + longint'(case_ms) * DfeSamplesPerMs);
    check_model_takes();
    check_records(on_time, replaced);
    generations.run(env);
    taken_before = 0;
    taken_after  = 0;
    foreach (commits[k]) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        longint take;
        if (!commits[k].channels[channel]) continue;
        if (!expected_take.exists(bul_generation_check::key(channel, commits[k].generation)))
          continue;
        take = expected_take[bul_generation_check::key(channel, commits[k].generation)];
        if (take == commits[k].epoch_n) taken_before++;
        else if (take > commits[k].epoch_n) taken_after++;
      end
    end
    $display(
        "top_commit_window: %0d generations first seen at their epoch, %0d replaced and never seen",
        on_time, replaced);
    $display(
        "top_commit_window: by the rule %0d channel commits taken at their epoch, %0d at the next",
        taken_before, taken_after);
    env.check(taken_before > 0 && taken_after > 0 && replaced > 0,
              "the cases did not reach both sides of the window and a replacement");
    env.check(commits.size() >= cases.size(), "not every case committed");

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
