// Loop processor unit testbench


module tb_loop_processor;
  import bul_pkg::*;

  `include "loop_model.svh"

  localparam int unsigned MaxCycles = 4_000_000;
  localparam realtime ClockPeriod = 10.18ns;
  localparam int unsigned Budget = 400;
  localparam longint unsigned MsSamples = FeSamplesPerMs;

  logic clk;
  logic rst_n;
  logic [NumLanes-1:0] push_valid;
  logic [NumLanes-1:0][SlotW-1:0] push_slot;
  logic [NumLanes-1:0][SlotW-1:0] read_slot;
  dump_t [NumLanes-1:0] read_dump;
  chan_cfg_t [NumChannels-1:0] cfg;
  sample_time_t sample_time;
  logic nco_valid;
  nco_update_t nco_update;
  logic record_valid;
  logic record_ready;
  dump_record_t record;
  chan_status_t [NumChannels-1:0] chan_status;
  logic [NumChannels-1:0] lock_lost;

  bul_loop_processor dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .dump_push_valid_i  (push_valid),
      .dump_push_slot_i   (push_slot),
      .dump_read_slot_o   (read_slot),
      .dump_read_i        (read_dump),
      .active_cfg_i       (cfg),
      .sample_time_i      (sample_time),
      .nco_update_valid_o (nco_valid),
      .nco_update_o       (nco_update),
      .dump_record_valid_o(record_valid),
      .dump_record_ready_i(record_ready),
      .dump_record_o      (record),
      .chan_status_o      (chan_status),
      .lock_lost_o        (lock_lost)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Two lanes of dump registers, read combinationally
  dump_t lane_regs[NumLanes][SlotsPerLane];
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      read_dump[l] = (read_slot[l] < SlotsPerLane) ? lane_regs[l][read_slot[l]] : '0;
    end
  end

  // Sample counter, two front-end samples every twelve clocks
  longint unsigned sample_count;
  int unsigned strobe_phase;
  always @(posedge clk) begin
    strobe_phase <= (strobe_phase == 11) ? 0 : strobe_phase + 1;
    if (strobe_phase == 11) sample_count <= sample_count + 2;
  end
  always_comb begin
    sample_time = '0;
    sample_time.sample_count = sample_count;
  end

  loop_model model;
  model_result_t expected[$];
  int unsigned errors;
  int unsigned checks;
  longint unsigned cycles;
  int unsigned updates_seen;
  int unsigned records_seen;
  int unsigned stale_seen;
  int unsigned lost_seen;
  int unsigned stops_seen;
  int unsigned ready_percent;
  longint min_margin;

  // Per-dump timing inside a burst
  longint unsigned burst_push_cycle;
  longint unsigned last_done_cycle;
  int unsigned burst_done;
  int unsigned max_dump_clocks;
  longint unsigned sum_dump_clocks;
  int unsigned timed_dumps;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycles, message);
  endfunction

  function automatic void check(string what, longint unsigned got, longint unsigned exp);
    checks++;
    if (got != exp) fail($sformatf("%s got 0x%0h expected 0x%0h", what, got, exp));
  endfunction

  // Compare values wider than 64 bits, such as whole updates and records
  function automatic void check_wide(string what, logic [RecordBits-1:0] got,
                                     logic [RecordBits-1:0] exp);
    checks++;
    if (got !== exp) fail($sformatf("%s got 0x%0h expected 0x%0h", what, got, exp));
  endfunction

  function automatic longint unsigned u32(longint v);
    return v & 64'hffff_ffff;
  endfunction

  function automatic longint unsigned ram_word(int unsigned channel, int unsigned word);
    return longint'(dut.u_state_ram.mem_q[channel*8+word]);
  endfunction

  // Compare the stored loop state with the model
  function automatic void check_state(int unsigned channel, model_chan_t s);
    check($sformatf("ch%0d freq", channel), ram_word(channel, 0), u32(s.freq));
    check($sformatf("ch%0d rate", channel), ram_word(channel, 1), u32(s.rate));
    check($sformatf("ch%0d code", channel), ram_word(channel, 2), u32(s.code));
    check($sformatf("ch%0d angle/metric", channel), ram_word(channel, 3), {
          16'(s.prev_angle), 16'(s.pll_metric)});
    check($sformatf("ch%0d metric/counts", channel), ram_word(channel, 4), {
          16'(s.fll_metric), 8'(s.pll_count), 8'(s.fll_count)});
    check($sformatf("ch%0d carrier word", channel), ram_word(channel, 5), u32(s.carrier_word));
    check($sformatf("ch%0d code word", channel), ram_word(channel, 6), u32(s.code_word));
  endfunction

  // Match the outputs against the model, in dump order
  int unsigned status_channel;
  model_chan_t status_state;
  bit status_pending;
  int unsigned update_index;
  int unsigned record_index;

  bit reset_held;
  always @(posedge clk) begin
    if (!rst_n) begin
      status_pending <= 1'b0;
      if (reset_held && (nco_valid || record_valid || lock_lost != '0)) begin
        fail("output active in reset");
      end
      reset_held = 1'b1;
    end else begin
      cycles++;
      reset_held = 1'b0;
      if (status_pending) begin
        check("status mode", chan_status[status_channel].mode, status_state.mode);
        check("status pll_lock", chan_status[status_channel].pll_lock, status_state.pll_lock);
        check("status fll_lock", chan_status[status_channel].fll_lock, status_state.fll_lock);
        check("status cn0", chan_status[status_channel].cn0, 0);
        status_pending <= 1'b0;
      end

      if (nco_valid) begin
        longint margin;
        int index;
        updates_seen++;
        index = -1;
        for (int k = 0; k < expected.size(); k++) begin
          if (expected[k].has_update) begin
            index = k;
            break;
          end
        end
        if (index < 0) begin
          fail("unexpected NCO update");
        end else begin
          model_result_t e;
          e = expected[index];
          expected[index].has_update = 0;
          check_wide("update", RecordBits'(nco_update), RecordBits'(e.update));
          check("lock_lost", lock_lost, e.lost ? (24'd1 << e.channel) : 24'd0);
          if (e.lost) lost_seen++;
          if (e.update.stop) stops_seen++;
          check_state(e.channel, e.state);
          status_channel <= e.channel;
          status_state   <= e.state;
          status_pending <= 1'b1;
        end
        margin = longint'(signed'(nco_update.apply_sample - 32'(sample_count)));
        if (margin < min_margin) min_margin = margin;
        if (margin <= 0) fail("update left after its apply sample");

        // Time the dump
        if (burst_done == 0) begin
          timed_dumps++;
          sum_dump_clocks += cycles - burst_push_cycle;
          if (cycles - burst_push_cycle > max_dump_clocks) begin
            max_dump_clocks = int'(cycles - burst_push_cycle);
          end
        end else begin
          timed_dumps++;
          sum_dump_clocks += cycles - last_done_cycle;
          if (cycles - last_done_cycle > max_dump_clocks) begin
            max_dump_clocks = int'(cycles - last_done_cycle);
          end
        end
        last_done_cycle = cycles;
        burst_done++;
      end else if (lock_lost != '0) begin
        fail("lock_lost without an update");
      end

      if (record_valid && record_ready) begin
        records_seen++;
        if (expected.size() == 0) begin
          fail("unexpected dump record");
        end else begin
          model_result_t e;
          e = expected[0];
          if (e.has_update) fail("record ahead of its update");
          check_wide("record", RecordBits'(record), RecordBits'(e.record));
          if (record.header.flags[0]) begin
            stale_seen++;
            if (model.chan[e.channel].valid) check_state(e.channel, model.chan[e.channel]);
          end
          void'(expected.pop_front());
        end
      end
      record_ready <= ($urandom_range(0, 99) < ready_percent);
    end
  end

  // Watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", MaxCycles);
    $finish;
  end

  // Random bank
  function automatic chan_cfg_t random_cfg();
    chan_cfg_t c;
    c = '0;
    c.spacing = spacing_e'($urandom_range(0, 3));
    c.pll_third_order = $urandom_range(0, 1);
    c.fallback_stop = ($urandom_range(0, 3) == 0);
    c.carrier_freq = 32'($signed($urandom_range(0, 10_000_000)) - 5_000_000);
    c.code_rate = 32'h2000_0000 + 32'($signed($urandom_range(0, 8000)) - 4000);
    c.fll_k1 = 16'($urandom);
    c.fll_k2 = 16'($urandom);
    c.pll_k1 = 16'($urandom);
    c.pll_k2 = 16'($urandom);
    c.pll_k3 = 16'($urandom);
    c.dll_k1 = 16'($urandom);
    c.dll_k2 = 16'($urandom);
    c.pll_lock_threshold = 16'($urandom_range(1000, 12000));
    c.fll_lock_threshold = 16'($urandom_range(1000, 12000));
    c.lock_count = 8'($urandom_range(0, 3));
    return c;
  endfunction

  // Random sums, often with a small phase so the detectors move
  function automatic logic [CorrW-1:0] rand_sum(int unsigned range);
    return CorrW'($signed($urandom_range(0, 2 * range)) - $signed(range));
  endfunction

  function automatic dump_t random_dump(int unsigned channel, logic [AssignW-1:0] assignment,
                                        longint unsigned close, int unsigned length);
    dump_t d;
    int unsigned big;
    d = '0;
    d.channel = ChanW'(channel);
    d.prn = PrnW'($urandom);
    d.generation = GenW'($urandom);
    d.assignment = assignment;
    d.length_ms = 5'(length);
    d.partial = $urandom_range(0, 1);
    d.epoch_count = $urandom;
    d.close_sample = 48'(close);
    big = (1 << 23) - 1;
    if ($urandom_range(0, 2) == 0) begin
      d.prompt.i = rand_sum(big);
      d.prompt.q = rand_sum(big);
    end else begin
      d.prompt.i = CorrW'($urandom_range(1_000_000, 8_000_000));
      if ($urandom_range(0, 1)) d.prompt.i = -d.prompt.i;
      d.prompt.q = rand_sum(400_000);
    end
    d.early.i = rand_sum(big);
    d.early.q = rand_sum(big);
    d.late.i  = rand_sum(big);
    d.late.q  = rand_sum(big);
    if ($urandom_range(0, 9) == 0) begin
      d.early = '0;
      d.late  = '0;
    end
    d.very_early.i = rand_sum(big);
    d.very_early.q = rand_sum(big);
    d.very_late.i  = rand_sum(big);
    d.very_late.q  = rand_sum(big);
    return d;
  endfunction

  // Close a set of dumps on one sample, slot by slot as a lane would
  task automatic push_burst(dump_t dumps[NumChannels], bit present[NumChannels],
                            longint unsigned close);
    sample_count = close;
    burst_done   = 0;
    for (int s = 0; s < SlotsPerLane; s++) begin
      @(negedge clk);
      push_valid = '0;
      for (int l = 0; l < NumLanes; l++) begin
        int unsigned c;
        c = l * SlotsPerLane + s;
        if (present[c]) begin
          lane_regs[l][s] = dumps[c];
          push_valid[l] = 1'b1;
          push_slot[l] = SlotW'(s);
          expected.push_back(model.process(dumps[c], cfg[c]));
        end
      end
      if (s == 0) burst_push_cycle = cycles + 1;
    end
    @(negedge clk);
    push_valid = '0;
  endtask

  task automatic wait_drained();
    int unsigned guard;
    guard = 0;
    while (expected.size() != 0 && guard < 40000) begin
      @(posedge clk);
      guard++;
    end
    if (expected.size() != 0) fail($sformatf("%0d dumps not answered", expected.size()));
    repeat (20) @(posedge clk);
  endtask

  logic [AssignW-1:0] assignment[NumChannels];
  longint unsigned next_close;

  task automatic random_bursts(int unsigned bursts, bit partial, int unsigned stale_percent,
                               int unsigned present_percent = 100);
    dump_t dumps[NumChannels];
    bit present[NumChannels];
    for (int b = 0; b < bursts; b++) begin
      int unsigned length;
      length = partial ? $urandom_range(1, 20) : 1;
      for (int c = 0; c < NumChannels; c++) begin
        present[c] = ($urandom_range(0, 99) < present_percent);
        dumps[c] = random_dump(c, assignment[c], next_close, length);
        dumps[c].superseded = ($urandom_range(0, 99) < stale_percent);
      end
      push_burst(dumps, present, next_close);
      wait_drained();
      next_close += length * MsSamples;
    end
  endtask

  // Snapshot of all stored state
  longint unsigned snapshot[NumChannels][7];
  task automatic take_snapshot();
    for (int c = 0; c < NumChannels; c++) begin
      for (int w = 0; w < 7; w++) snapshot[c][w] = ram_word(c, w);
    end
  endtask
  function automatic int unsigned snapshot_changes();
    int unsigned n;
    n = 0;
    for (int c = 0; c < NumChannels; c++) begin
      for (int w = 0; w < 7; w++) if (snapshot[c][w] != ram_word(c, w)) n++;
    end
    return n;
  endfunction

  // Closed-loop plant: one channel, carrier phase and code delay
  real plant_freq_hz;
  real plant_phase;
  real plant_tau;
  real nco_phase;
  int unsigned lost_at_step;

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom) + 1.0) / 4294967296.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  function automatic real triangle(real x);
    real a;
    a = (x < 0.0) ? -x : x;
    return (a >= 1.0) ? 0.0 : 1.0 - a;
  endfunction

  task automatic closed_loop(int unsigned num_dumps, int unsigned channel, real step_hz,
                             int unsigned step_at, output int fll_lock_at, output int pll_at,
                             output int pll_lock_at, output real final_error_hz);
    real fs;
    real old_freq_hz, new_freq_hz;
    real old_code_rate, new_code_rate;
    real amplitude, sigma, spacing;
    real sum_i, sum_q;
    real sig_code_rate;
    dump_t d;
    bit present[NumChannels];
    dump_t dumps[NumChannels];
    fs = 8.184e6;
    cfg[channel].fallback_stop = 1'b0;
    amplitude = 400_000.0;
    sigma = 5_000.0;
    spacing = 0.5;
    fll_lock_at = -1;
    pll_at = -1;
    pll_lock_at = -1;
    foreach (present[c]) present[c] = 1'b0;
    present[channel] = 1'b1;
    old_freq_hz = real'(signed'(cfg[channel].carrier_freq)) * fs / 4294967296.0;
    old_code_rate = real'(cfg[channel].code_rate) * fs / 4294967296.0;
    new_freq_hz = old_freq_hz;
    new_code_rate = old_code_rate;
    for (int k = 0; k < num_dumps; k++) begin
      if (k == step_at) begin
        plant_freq_hz += step_hz;
        cfg[channel].fallback_stop = 1'b1;
        lost_at_step = lost_seen;
      end
      sig_code_rate = 1.023e6 * (1.0 + plant_freq_hz / 1575.42e6);
      sum_i = 0.0;
      sum_q = 0.0;

      // Integrate in eight parts, the new words from the second part on
      for (int part = 0; part < 8; part++) begin
        real dt, f_nco, r_nco, err;
        dt = 1023.0 / fs;
        f_nco = (part == 0) ? old_freq_hz : new_freq_hz;
        r_nco = (part == 0) ? old_code_rate : new_code_rate;
        err = plant_phase - nco_phase + 0.5 * (plant_freq_hz - f_nco) * dt;
        sum_i += $cos(2.0 * 3.14159265358979 * err) / 8.0;
        sum_q += $sin(2.0 * 3.14159265358979 * err) / 8.0;
        plant_phase += plant_freq_hz * dt;
        nco_phase += f_nco * dt;
        plant_tau += (r_nco - sig_code_rate) * dt * -1.0;
      end
      old_freq_hz = new_freq_hz;
      old_code_rate = new_code_rate;

      d = random_dump(channel, assignment[channel], next_close, 1);
      d.superseded = 1'b0;
      d.prompt.i = CorrW'(longint'(amplitude * triangle(plant_tau) * sum_i + sigma * gauss()));
      d.prompt.q = CorrW'(longint'(amplitude * triangle(plant_tau) * sum_q + sigma * gauss()));
      d.early.i = CorrW
          '(longint'(amplitude * triangle(plant_tau - spacing / 2.0) * sum_i + sigma * gauss()));
      d.early.q = CorrW
          '(longint'(amplitude * triangle(plant_tau - spacing / 2.0) * sum_q + sigma * gauss()));
      d.late.i = CorrW
          '(longint'(amplitude * triangle(plant_tau + spacing / 2.0) * sum_i + sigma * gauss()));
      d.late.q = CorrW
          '(longint'(amplitude * triangle(plant_tau + spacing / 2.0) * sum_q + sigma * gauss()));
      dumps[channel] = d;
      push_burst(dumps, present, next_close);
      wait_drained();
      next_close += MsSamples;

      // Take the words that the update carried
      if (model.chan[channel].mode != TrackStopped || k == 0) begin
        new_freq_hz   = real'(signed'(32'(model.chan[channel].carrier_word))) * fs / 4294967296.0;
        new_code_rate = real'(model.chan[channel].code_word) * fs / 4294967296.0;
      end
      if (fll_lock_at < 0 && chan_status[channel].fll_lock) fll_lock_at = k;
      if (pll_at < 0 && chan_status[channel].mode == TrackPll) begin
        pll_at = k;

        // Narrow the FLL assistance once the PLL runs, as a host would
        cfg[channel].fll_k1 = 16'd2100;
        cfg[channel].fll_k2 = 16'd134;
      end
      if (pll_lock_at < 0 && chan_status[channel].pll_lock) pll_lock_at = k;
      if (k % 50 == 0 || k == num_dumps - 1) begin
        $display("loop_processor:   dump %0d: error %0.2f Hz, %0.3f chip, metrics %0d %0d, %s%s%s",
                 k, plant_freq_hz - new_freq_hz, plant_tau, model.chan[channel].pll_metric,
                 model.chan[channel].fll_metric, chan_status[channel].mode.name(),
                 chan_status[channel].fll_lock ? " fll_lock" : "",
                 chan_status[channel].pll_lock ? " pll_lock" : "");
      end
    end
    final_error_hz = plant_freq_hz - new_freq_hz;
  endtask

  initial begin
    int unsigned changed;
    int fll_lock_at, pll_at, pll_lock_at;
    real final_error_hz;
    dump_t dumps[NumChannels];
    bit present[NumChannels];

    model = new();
    errors = 0;
    checks = 0;
    cycles = 0;
    ready_percent = 80;
    min_margin = 64'sh7fff_ffff;
    max_dump_clocks = 0;
    sum_dump_clocks = 0;
    timed_dumps = 0;
    push_valid = '0;
    push_slot = '0;
    record_ready = 1'b0;
    sample_count = 0;
    strobe_phase = 0;
    next_close = 100_000;
    for (int c = 0; c < NumChannels; c++) begin
      cfg[c] = random_cfg();
      assignment[c] = AssignW'($urandom);
    end
    foreach (lane_regs[l, s]) lane_regs[l][s] = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // All channels close on one sample, repeatedly
    $display("loop_processor: 24 channels closing together, 12 bursts");
    random_bursts(12, 1'b0, 0);
    $display("loop_processor:   %0d updates, clocks per dump max %0d mean %0d (budget %0d)",
             updates_seen, max_dump_clocks, int'(sum_dump_clocks / timed_dumps), Budget);
    $display("loop_processor:   smallest margin to the apply sample %0d front-end samples",
             min_margin);

    // Partial dumps of random length, some channels idle
    $display("loop_processor: partial dumps of 1 to 20 ms");
    random_bursts(8, 1'b1, 0);
    random_bursts(8, 1'b1, 0, 60);

    // Coefficient change keeps the integrators
    $display("loop_processor: coefficient change");
    take_snapshot();
    for (int c = 0; c < NumChannels; c++) begin
      chan_cfg_t n;
      n = random_cfg();
      cfg[c].fll_k1 = n.fll_k1;
      cfg[c].fll_k2 = n.fll_k2;
      cfg[c].pll_k1 = n.pll_k1;
      cfg[c].pll_k2 = n.pll_k2;
      cfg[c].pll_k3 = n.pll_k3;
      cfg[c].dll_k1 = n.dll_k1;
      cfg[c].dll_k2 = n.dll_k2;
      cfg[c].pll_third_order = n.pll_third_order;
    end
    repeat (500) @(posedge clk);
    changed = snapshot_changes();
    $display("loop_processor:   %0d state words changed by the coefficient write", changed);
    if (changed != 0) fail("coefficient change touched the loop state");
    random_bursts(4, 1'b1, 0);

    // Stale dumps write nothing back
    $display("loop_processor: stale dumps");
    random_bursts(6, 1'b0, 40);
    for (int c = 0; c < NumChannels; c++) present[c] = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      dumps[c] = random_dump(c, assignment[c], next_close, 1);
      dumps[c].superseded = 1'b1;
    end
    take_snapshot();
    push_burst(dumps, present, next_close);
    wait_drained();
    next_close += MsSamples;
    changed = snapshot_changes();
    $display("loop_processor:   %0d stale records, %0d state words changed by 24 stale dumps",
             stale_seen, changed);
    if (changed != 0) fail("stale dump wrote loop state");

    // New assignments restart from the start fields
    $display("loop_processor: new assignments");
    for (int c = 0; c < NumChannels; c += 3) begin
      chan_cfg_t n;
      n = random_cfg();
      assignment[c] = assignment[c] + 1;
      cfg[c].carrier_freq = n.carrier_freq;
      cfg[c].code_rate = n.code_rate;
    end
    random_bursts(4, 1'b0, 10);

    // Record FIFO overflow drops records but never an update
    $display("loop_processor: dump ring stalled");
    ready_percent = 0;
    begin
      int unsigned drops_before;
      int unsigned updates_before;
      int unsigned live_updates;
      drops_before   = dut.u_record_fifo.drop_count_q;
      updates_before = updates_seen;
      for (int c = 0; c < NumChannels; c++) begin
        dumps[c] = random_dump(c, assignment[c], next_close, 1);
      end
      push_burst(dumps, present, next_close);
      live_updates = 0;
      foreach (expected[k]) if (expected[k].has_update) live_updates++;
      repeat (24 * Budget) @(posedge clk);
      $display("loop_processor:   %0d of %0d updates, %0d records dropped",
               updates_seen - updates_before, live_updates,
               dut.u_record_fifo.drop_count_q - drops_before);
      if (updates_seen - updates_before != live_updates) fail("updates held by the dump ring");
      if (dut.u_record_fifo.drop_count_q - drops_before != NumChannels - 4) begin
        fail("drop count wrong");
      end

      // Only the four oldest records remain
      for (int k = 0; k < NumChannels - 4; k++) void'(expected.pop_back());
      ready_percent = 100;
      wait_drained();
      next_close += MsSamples;
      ready_percent = 80;
    end

    // Reset in mid-processing
    $display("loop_processor: reset in mid-processing");
    for (int c = 0; c < NumChannels; c++) begin
      dumps[c] = random_dump(c, assignment[c], next_close, 1);
    end
    push_burst(dumps, present, next_close);
    repeat (700) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    expected.delete();
    model.reset();
    rst_n = 1'b1;

    // A dump in the first clock after reset
    for (int c = 0; c < NumChannels; c++) present[c] = (c == 5);
    dumps[5] = random_dump(5, assignment[5], next_close + MsSamples, 1);
    sample_count = next_close + MsSamples;
    lane_regs[0][5] = dumps[5];
    push_valid[0] = 1'b1;
    push_slot[0] = 4'd5;
    expected.push_back(model.process(dumps[5], cfg[5]));
    burst_done = 1;
    last_done_cycle = cycles;
    @(negedge clk);
    push_valid = '0;
    wait_drained();
    next_close += 2 * MsSamples;
    for (int c = 0; c < NumChannels; c++) present[c] = 1'b1;
    random_bursts(3, 1'b0, 5);

    // Closed loop with a simple plant
    $display("loop_processor: closed loop, FLL pull-in then PLL");
    cfg[0] = '0;
    cfg[0].spacing = SpacingHalf;
    cfg[0].carrier_freq = 32'(longint'(960.0 * 4294967296.0 / 8.184e6));
    cfg[0].code_rate = 32'h2000_0000 + 32'(longint'(960.0 / 1540.0 * 4294967296.0 / 8.184e6));
    cfg[0].fll_k1 = 16'd21000;
    cfg[0].fll_k2 = 16'd13440;
    cfg[0].pll_k1 = 16'd21000;
    cfg[0].pll_k2 = 16'd6700;
    cfg[0].dll_k1 = 16'd22400;
    cfg[0].dll_k2 = 16'd61200;
    cfg[0].pll_lock_threshold = 16'd2700;
    cfg[0].fll_lock_threshold = 16'd250;
    cfg[0].lock_count = 8'd40;
    cfg[0].fallback_stop = 1'b1;
    assignment[0] = assignment[0] + 1;
    plant_freq_hz = 1000.0;
    plant_phase = 0.3;
    plant_tau = 0.1;
    nco_phase = 0.0;
    begin
      int unsigned stops_before;
      stops_before = stops_seen;
      closed_loop(600, 0, 200.0, 400, fll_lock_at, pll_at, pll_lock_at, final_error_hz);
      $display("loop_processor:   fll_lock at dump %0d, PLL at %0d, pll_lock at %0d", fll_lock_at,
               pll_at, pll_lock_at);
      if (fll_lock_at < 0 || pll_at < 0 || pll_lock_at < 0 || pll_lock_at >= 400 ||
          pll_at < fll_lock_at) begin
        fail("closed loop did not reach PLL lock");
      end
      $display("loop_processor:   200 Hz step at dump 400: %0d loss of lock, %0d stop updates",
               lost_seen - lost_at_step, stops_seen - stops_before);
      if (lost_seen - lost_at_step != 1 || stops_seen - stops_before != 1) begin
        fail("frequency step did not stop the channel");
      end
      if (chan_status[0].mode != TrackStopped) fail("channel not stopped after the loss");
    end

    $display("loop_processor: %0d checks, %0d updates, %0d records, %0d stale, %0d losses", checks,
             updates_seen, records_seen, stale_seen, lost_seen);
    $display("loop_processor: clocks per dump max %0d mean %0d over %0d dumps (budget %0d)",
             max_dump_clocks, int'(sum_dump_clocks / timed_dumps), timed_dumps, Budget);
    if (max_dump_clocks >= Budget) fail("dump budget exceeded");
    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
