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
  logic active_read;
  logic [ChanW-1:0] active_channel;
  logic active_ready;
  chan_cfg_t active_cfg;
  logic [ChanW-1:0] active_read_channel_q;
  int unsigned port_phase = 0;

  // Hold the bank port for 12 clocks in every 48, as a burst of lane reads
  // after takes on every slot does
  always_ff @(posedge clk) begin
    port_phase <= (port_phase + 1) % 48;
  end

  assign active_ready = port_phase >= 12;

  // Give the read channel's bank two clocks after the read, as the host does
  always_ff @(posedge clk) begin
    if (active_read) begin
      active_read_channel_q <= active_channel;
    end
    active_cfg <= cfg[active_read_channel_q];
  end
  sample_time_t sample_time;
  logic nco_valid;
  nco_update_t nco_update;
  logic record_valid;
  logic record_ready;
  dump_record_t record;
  chan_status_t [NumChannels-1:0] chan_status;
  logic [NumChannels-1:0] lock_lost;
  logic dfe_valid;
  logic record_dropped;

  bul_loop_processor dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .dump_push_valid_i    (push_valid),
      .dump_push_slot_i     (push_slot),
      .dump_read_slot_o     (read_slot),
      .dump_read_i          (read_dump),
      .active_read_o        (active_read),
      .active_channel_o     (active_channel),
      .active_ready_i       (active_ready),
      .active_cfg_i         (active_cfg),
      .dfe_valid_i          (dfe_valid),
      .sample_time_i        (sample_time),
      .nco_update_valid_o   (nco_valid),
      .nco_update_o         (nco_update),
      .dump_record_valid_o  (record_valid),
      .dump_record_ready_i  (record_ready),
      .dump_record_o        (record),
      .chan_status_o        (chan_status),
      .lock_lost_o          (lock_lost),
      .dump_record_dropped_o(record_dropped)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Two lanes of dump registers, read through a register as the lane does
  dump_t lane_regs[NumLanes][SlotsPerLane];
  always @(posedge clk) begin
    for (int l = 0; l < NumLanes; l++) begin
      read_dump[l] <= (read_slot[l] < SlotsPerLane) ? lane_regs[l][read_slot[l]] : '0;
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
  assign dfe_valid = rst_n && strobe_phase == 11;

  // Status the RTL should show: staged with each result, shown from the
  // first sample after the apply sample, three clocks after the strobe
  typedef struct {
    chan_status_t status;
    logic [31:0]  apply;
  } staged_t;
  staged_t staged[NumChannels][$];
  chan_status_t shown[NumChannels];
  logic [31:0] strobe_sample[4];
  bit strobe_seen[4];
  int unsigned status_checks;
  int unsigned drops_seen;

  function automatic void reset_status();
    for (int c = 0; c < NumChannels; c++) begin
      staged[c].delete();
      shown[c] = '{mode: TrackFll, default: '0};
    end
    foreach (strobe_seen[k]) strobe_seen[k] = 0;
  endfunction

  function automatic void stage_result(model_result_t r);
    if (r.stage) begin
      staged[r.channel].push_back('{r.status, r.update.apply_sample});
      if (!r.live) staged[r.channel][$].apply = r.record.close_sample[31:0] + 32'd2048;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_status();
    end else begin
      if (strobe_seen[3]) begin
        for (int c = 0; c < NumChannels; c++) begin
          while (staged[c].size() > 0 && $signed(
              strobe_sample[3] - staged[c][0].apply
          ) > 0) begin
            shown[c] = staged[c][0].status;
            void'(staged[c].pop_front());
          end
          if (chan_status[c] !== shown[c]) begin
            errors++;
            if (errors <= 30) begin
              $display("ERROR cycle %0d: ch%0d status %p expected %p", cycles, c, chan_status[c],
                       shown[c]);
            end
          end
          status_checks++;
        end
      end
      for (int k = 3; k > 0; k--) begin
        strobe_seen[k]   = strobe_seen[k-1];
        strobe_sample[k] = strobe_sample[k-1];
      end
      strobe_seen[0]   = dfe_valid;
      strobe_sample[0] = 32'(sample_count);
      if (record_dropped) drops_seen++;
    end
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
  int unsigned softbits_seen;
  int unsigned split_softbits_seen;
  longint min_margin;

  // Per-dump timing inside a burst
  longint unsigned burst_push_cycle;
  longint unsigned last_done_cycle;
  bit untimed = 1'b0;
  int unsigned untimed_intervals = 0;
  int unsigned burst_done;
  int unsigned max_dump_clocks;
  longint unsigned sum_dump_clocks;
  int unsigned timed_dumps;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycles, message);
  endfunction

  // Check that the bank port is read only while it is free
  always @(posedge clk) begin
    if (rst_n && active_read && !active_ready) begin
      fail("active bank read while the port is held");
    end
  end

  // Time each dropped record of a waiting stale dump from the clock of its pop, which the
  // document counts as clock 0: the push is in clock 385 and the drop pulse one clock later
  localparam int unsigned DropPulseClock = 386;
  bit time_drops;
  int unsigned drop_clock;
  int unsigned timed_drops;
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_clock = 0;
    end else begin
      drop_clock++;
      if (time_drops && record_dropped) begin
        timed_drops++;
        if (drop_clock != DropPulseClock)
          fail($sformatf(
               "stale record dropped %0d clocks after its pop, expected %0d",
               drop_clock,
               DropPulseClock
               ));
      end
      if (active_read) drop_clock = 0;
    end
  end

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
    return longint'(dut.u_state_ram.mem_q[channel*32+word]);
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
    check($sformatf("ch%0d signal sum", channel), {
          ram_word(channel, 9) [23:0], ram_word(channel, 8) [31:0]},
          64'(s.signal_sum) & 64'h00ff_ffff_ffff_ffff);
    check($sformatf("ch%0d power sum", channel), {
          ram_word(channel, 11) [23:0], ram_word(channel, 10) [31:0]}, s.power_sum);
    check($sformatf("ch%0d previous prompt", channel), {
          ram_word(channel, 27) [23:0], ram_word(channel, 26) [23:0]}, {
          24'(s.prev_prompt_q), 24'(s.prev_prompt_i)});
  endfunction

  // Match the outputs against the model, in dump order
  int unsigned update_index;
  int unsigned record_index;

  bit reset_held;
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_held && (nco_valid || record_valid || lock_lost != '0)) begin
        fail("output active in reset");
      end
      reset_held = 1'b1;
    end else begin
      cycles++;
      reset_held = 1'b0;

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
          last_update[e.channel] = nco_update;
        end
        margin = longint'(signed'(nco_update.apply_sample - 32'(sample_count)));
        if (margin < min_margin) min_margin = margin;
        if (margin <= 0) fail("update left after its apply sample");

        // Time the dump. An interval that holds a dump without an update is not
        // timed, because that dump may wait for the record FIFO. The budget of
        // every dump is checked by the design's own assertion.
        if (untimed) begin
          untimed_intervals++;
        end else if (burst_done == 0) begin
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
        untimed = 1'b0;
        burst_done++;
      end else if (lock_lost != '0) begin
        fail("lock_lost without an update");
      end

      if (dut.record_push && !dut.live_q) untimed = 1'b1;

      if (record_valid && record_ready) begin
        records_seen++;
        if (expected.size() == 0) begin
          fail("unexpected dump record");
        end else begin
          model_result_t e;
          e = expected[0];
          if (e.has_update) fail("record ahead of its update");
          if (e.record_taken) begin
            check_wide("soft-bit record", RecordBits'(record), RecordBits'(e.softbit));
            softbits_seen++;
            if (record.header.flags[1]) split_softbits_seen++;
            void'(expected.pop_front());
          end else begin
            check_wide("record", RecordBits'(record), RecordBits'(e.record));
            if (record.header.flags[0]) begin
              stale_seen++;
              if (model.chan[e.channel].valid) check_state(e.channel, model.chan[e.channel]);
            end
            if (e.has_soft) expected[0].record_taken = 1;
            else void'(expected.pop_front());
          end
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
    c.lock_average = 3'($urandom_range(0, 7));
    c.cn0_average = 2'($urandom_range(0, 3));
    c.bit_sync_min_count = 16'($urandom_range(0, 3));
    c.bit_sync_threshold = 8'($urandom_range(0, 255));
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
    d.epoch_phase = 5'($urandom_range(0, 19));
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
    untimed      = 1'b0;

    // Let the time base show the closing sample before the lane pushes
    repeat (26) @(negedge clk);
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
          stage_result(expected[$]);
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
      if (fll_lock_at < 0 && model.chan[channel].fll_lock) fll_lock_at = k;
      if (pll_at < 0 && model.chan[channel].mode == TrackPll) begin
        pll_at = k;

        // Narrow the FLL assistance once the PLL runs, as a host would
        cfg[channel].fll_k1 = 16'd2100;
        cfg[channel].fll_k2 = 16'd134;
      end
      if (pll_lock_at < 0 && model.chan[channel].pll_lock) pll_lock_at = k;
      if (k % 50 == 0 || k == num_dumps - 1) begin
        $display("loop_processor:   dump %0d: error %0.2f Hz, %0.3f chip, metrics %0d %0d, %s%s%s",
                 k, plant_freq_hz - new_freq_hz, plant_tau, model.chan[channel].pll_metric,
                 model.chan[channel].fll_metric, model.chan[channel].mode.name(),
                 model.chan[channel].fll_lock ? " fll_lock" : "",
                 model.chan[channel].pll_lock ? " pll_lock" : "");
      end
    end
    final_error_hz = plant_freq_hz - new_freq_hz;
  endtask

  // Bank for the directed tracking tests, quick to lock on a clean prompt
  function automatic chan_cfg_t tracking_cfg();
    chan_cfg_t c;
    c = '0;
    c.spacing = SpacingHalf;
    c.code_rate = 32'h2000_0000;
    c.fll_k1 = 16'd2100;
    c.fll_k2 = 16'd134;
    c.pll_k1 = 16'd21000;
    c.pll_k2 = 16'd6700;
    c.dll_k1 = 16'd11200;
    c.dll_k2 = 16'd15300;
    c.pll_lock_threshold = 16'd20000;
    c.fll_lock_threshold = 16'd20000;
    c.lock_count = 8'd1;
    c.weak_pll_k1 = 16'd8000;
    c.weak_pll_k2 = 16'd900;
    c.weak_dll_k1 = 16'd2000;
    c.weak_dll_k2 = 16'd400;
    return c;
  endfunction

  // One dump of a phase-locked signal in noise: amplitude and noise per
  // component in sum units, data bit taken from the epoch count
  longint unsigned track_epoch[NumChannels];
  bit track_bits[NumChannels][int];
  int unsigned track_generation[NumChannels];
  nco_update_t last_update[NumChannels];

  function automatic int data_bit(int unsigned channel, longint unsigned epoch,
                                  int unsigned edge_phase);
    longint bit_index;
    bit_index = (longint'(epoch) - longint'(edge_phase) - 1 + 2000) / 20;
    if (!track_bits[channel].exists(int'(bit_index))) begin
      track_bits[channel][int'(bit_index)] = ($urandom_range(0, 99) < 80) ?
          !track_bits[channel][int'(bit_index)-1] : track_bits[channel][int'(bit_index)-1];
    end
    return track_bits[channel][int'(bit_index)] ? -1 : 1;
  endfunction

  task automatic track_dump(int unsigned channel, int unsigned length, bit partial, real cn0_dbhz,
                            real sigma_ms, int unsigned edge_phase, real phase_rad = 0.0);
    dump_t d;
    dump_t dumps[NumChannels];
    bit present[NumChannels];
    real sigma, amplitude_ms, sum_i;
    foreach (present[c]) present[c] = (c == channel);
    sigma = sigma_ms * $sqrt(real'(length));
    amplitude_ms = sigma_ms * $sqrt(2.0 * $pow(10.0, cn0_dbhz / 10.0) * 0.001);
    sum_i = 0.0;
    for (int k = 1; k <= length; k++) begin
      sum_i += amplitude_ms * real'(data_bit(channel, track_epoch[channel] + k, edge_phase));
    end
    track_epoch[channel] += length;
    d = '0;
    d.channel = ChanW'(channel);
    d.prn = PrnW'(channel);
    d.generation = GenW'(track_generation[channel]);
    d.assignment = assignment[channel];
    d.length_ms = 5'(length);
    d.partial = partial;
    d.epoch_count = 32'(track_epoch[channel]);
    d.epoch_phase = 5'(track_epoch[channel] % 20);
    d.close_sample = 48'(next_close);
    d.prompt.i = CorrW'(longint'(sum_i * $cos(phase_rad) + sigma * gauss()));
    d.prompt.q = CorrW'(longint'(sum_i * $sin(phase_rad) + sigma * gauss()));
    d.early.i = CorrW'(longint'(0.75 * sum_i + sigma * gauss()));
    d.early.q = CorrW'(longint'(sigma * gauss()));
    d.late.i = CorrW'(longint'(0.75 * sum_i + sigma * gauss()));
    d.late.q = CorrW'(longint'(sigma * gauss()));
    dumps[channel] = d;
    push_burst(dumps, present, next_close);
    wait_drained();
    next_close += length * MsSamples;
  endtask

  // Length of the next dump as the lane would close it
  function automatic int unsigned lane_length(int unsigned channel);
    if (model.chan[channel].mode == TrackWeak && model.chan[channel].bit_sync) begin
      return 20 - int'((track_epoch[channel] + 20 - model.chan[channel].bit_edge) % 20);
    end
    return 1;
  endfunction

  // Bit sync, soft bits, weak-signal entry and exit, a split bit and a
  // reassignment in weak-signal mode on one channel
  task automatic weak_signal_test();
    int unsigned channel;
    int unsigned sync_at, weak_at, exit_at, reenter_at;
    int unsigned soft_before, split_before, edge_phase;
    int cn0_pll, cn0_weak;
    channel = 3;
    edge_phase = 7;
    cfg[channel] = tracking_cfg();
    cfg[channel].bit_sync_min_count = 16'd20;
    cfg[channel].bit_sync_threshold = 8'd179;
    cfg[channel].weak_enable = 1'b1;
    cfg[channel].weak_enter_cn0 = 16'd5000;
    cfg[channel].weak_exit_cn0 = 16'd3000;
    assignment[channel] = assignment[channel] + 1;
    track_epoch[channel] = 0;
    track_bits[channel].delete();
    track_bits[channel][99] = 1'b0;
    track_generation[channel] = 40;
    soft_before = softbits_seen;
    split_before = split_softbits_seen;
    sync_at = 0;
    weak_at = 0;
    exit_at = 0;
    reenter_at = 0;
    cn0_pll = -1;
    cn0_weak = -1;
    for (int k = 0; k < 3000 && reenter_at == 0; k++) begin
      int unsigned length;
      track_mode_e mode_before;
      mode_before = model.chan[channel].mode;
      length = lane_length(channel);

      // A commit inside the second 20 ms bit splits it
      if (weak_at != 0 && k == weak_at + 2 && length == 20) begin
        track_dump(channel, 6, 1'b1, 40.0, 2000.0, edge_phase);
        track_generation[channel]++;
        length = 14;
      end
      track_dump(channel, length, 1'b0, 40.0, 2000.0, edge_phase);
      if (sync_at == 0 && model.chan[channel].bit_sync) begin
        sync_at = k;
        $display("loop_processor:   bit sync at dump %0d, bit edge %0d", k,
                 model.chan[channel].bit_edge);
        if (model.chan[channel].bit_edge != edge_phase) fail("bit sync on the wrong epoch");
      end
      if (mode_before == TrackPll && model.chan[channel].mode == TrackWeak) begin
        if (weak_at == 0) begin
          weak_at = k;
          cn0_pll = int'(model.chan[channel].cn0);
          $display("loop_processor:   weak-signal mode at dump %0d, C/N0 %0d (0.01 dB-Hz)", k,
                   cn0_pll);
        end else begin
          reenter_at = k;
        end
      end
      if (mode_before == TrackWeak && model.chan[channel].mode == TrackPll) begin
        exit_at  = k;
        cn0_weak = int'(model.chan[channel].cn0);
        $display("loop_processor:   back to PLL at dump %0d, C/N0 %0d (0.01 dB-Hz)", k, cn0_weak);
      end
    end
    $display("loop_processor:   %0d soft-bit records, %0d marked partial",
             softbits_seen - soft_before, split_softbits_seen - split_before);
    if (sync_at == 0 || weak_at == 0 || exit_at == 0 || reenter_at == 0) begin
      fail("weak-signal entry and exit not seen");
    end
    if (split_softbits_seen - split_before != 2) fail("split bit did not give two partial records");
    if (softbits_seen - soft_before < 60) fail("too few soft-bit records");

    // C/N0 of a 40 dB-Hz signal within three standard deviations of the
    // estimator: 0.42 dB from 1 ms dumps after full averaging, and 0.78 dB
    // from 20 ms dumps, whose first estimate after the restart of the
    // average holds only 64 dumps
    if (cn0_pll < 4000 - 130 || cn0_pll > 4000 + 130) fail("C/N0 from 1 ms dumps off");
    if (cn0_weak < 4000 - 235 || cn0_weak > 4000 + 235) fail("C/N0 from 20 ms dumps off");

    // Reassign the channel in weak-signal mode: the stale dump writes nothing
    // back and the new assignment starts in FLL pull-in with 1 ms dumps
    if (model.chan[channel].mode != TrackWeak) fail("channel not in weak-signal mode");
    begin
      dump_t dumps[NumChannels];
      bit present[NumChannels];
      foreach (present[c]) present[c] = (c == channel);
      dumps[channel] = random_dump(channel, assignment[channel], next_close, 20);
      dumps[channel].superseded = 1'b1;
      push_burst(dumps, present, next_close);
      wait_drained();
      next_close += 20 * MsSamples;
    end
    assignment[channel]  = assignment[channel] + 1;
    track_epoch[channel] = 0;
    track_dump(channel, 1, 1'b0, 40.0, 2000.0, edge_phase);
    if (last_update[channel].weak_mode || last_update[channel].bit_sync) begin
      fail("reassigned channel kept weak-signal mode or bit sync");
    end
    if (model.chan[channel].mode != TrackFll || model.chan[channel].cn0 != 0) begin
      fail("reassigned channel did not restart in FLL pull-in");
    end
    repeat (2100 * 6) @(posedge clk);
    if (chan_status[channel].mode != TrackFll || chan_status[channel].bit_sync ||
        chan_status[channel].cn0 != 0) begin
      fail("status of the reassigned channel not reset");
    end
  endtask

  // C/N0 estimate against the signal's C/N0, over 400 dumps after lock
  task automatic cn0_point(int unsigned channel, real cn0_dbhz, int unsigned length, real bias_db,
                           real tolerance_db, real phase_rad = 0.0, bit [1:0] average = 2'd0,
                           int unsigned dumps = 400);
    int estimate;
    cfg[channel] = tracking_cfg();
    cfg[channel].cn0_average = average;
    assignment[channel] = assignment[channel] + 1;
    track_epoch[channel] = 0;
    track_bits[channel].delete();
    track_bits[channel][99] = 1'b0;
    for (int k = 0; k < int'(dumps); k++) begin
      track_dump(channel, length, 1'b0, cn0_dbhz, 2000.0, 0, phase_rad);
    end
    estimate = int'(model.chan[channel].cn0);
    $display(
        "loop_processor:   %0.0f dB-Hz, %0d ms dumps, phase %0.2f rad, average %0d, %0d dumps: C/N0 %0.2f dB-Hz (tolerance %0.2f dB)",
        cn0_dbhz, length, phase_rad, average, dumps, real'(estimate) / 100.0, tolerance_db);
    if (model.chan[channel].mode != TrackPll) fail("C/N0 channel not in PLL");
    if (real'(estimate) / 100.0 - cn0_dbhz - bias_db > tolerance_db ||
        cn0_dbhz + bias_db - real'(estimate) / 100.0 > tolerance_db) begin
      fail("C/N0 estimate off");
    end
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
      int unsigned offered;
      int unsigned kept;
      model_result_t held[$];
      drops_before   = drops_seen;
      updates_before = updates_seen;
      for (int c = 0; c < NumChannels; c++) begin
        dumps[c] = random_dump(c, assignment[c], next_close, 1);
      end
      push_burst(dumps, present, next_close);
      live_updates = 0;
      offered = 0;
      foreach (expected[k]) begin
        if (expected[k].has_update) live_updates++;
        offered += expected[k].has_soft ? 2 : 1;
      end
      repeat (24 * Budget) @(posedge clk);
      $display("loop_processor:   %0d of %0d updates, %0d of %0d records dropped",
               updates_seen - updates_before, live_updates, drops_seen - drops_before, offered);
      if (updates_seen - updates_before != live_updates) fail("updates held by the dump ring");
      if (drops_seen - drops_before != offered - 4) fail("dropped record pulses wrong");

      // Only the four oldest records remain
      kept = 0;
      foreach (expected[k]) begin
        if (kept < 4) begin
          kept++;
          if (expected[k].has_soft) begin
            if (kept < 4) kept++;
            else expected[k].has_soft = 0;
          end
          held.push_back(expected[k]);
        end
      end
      expected = held;
      ready_percent = 100;
      wait_drained();
      next_close += MsSamples;
      ready_percent = 80;
    end

    // Stale dumps wait for room in the record FIFO, within the dump budget
    $display("loop_processor: 24 stale dumps against a slow dump ring");
    ready_percent = 5;
    begin
      int unsigned drops_before;
      int unsigned records_before;
      model_result_t held[$];
      drops_before   = drops_seen;
      records_before = records_seen;
      for (int c = 0; c < NumChannels; c++) begin
        dumps[c] = random_dump(c, assignment[c], next_close, 1);
        dumps[c].superseded = 1'b1;
      end
      push_burst(dumps, present, next_close);
      wait_drained();
      next_close += MsSamples;
      $display("loop_processor:   %0d stale records taken, %0d dropped",
               records_seen - records_before, drops_seen - drops_before);
      if (drops_seen != drops_before) fail("stale dump records dropped");
      if (records_seen - records_before != NumChannels) fail("stale dump records missing");

      // A stalled ring ends each wait at the budget and drops the record
      $display("loop_processor: 24 stale dumps against a stalled dump ring");
      ready_percent = 0;
      drops_before  = drops_seen;
      for (int c = 0; c < NumChannels; c++) begin
        dumps[c] = random_dump(c, assignment[c], next_close, 1);
        dumps[c].superseded = 1'b1;
      end
      timed_drops = 0;
      time_drops  = 1;
      push_burst(dumps, present, next_close);
      repeat (NumChannels * Budget) @(posedge clk);
      time_drops = 0;
      $display("loop_processor:   %0d of %0d stale records dropped, %0d timed from their pop",
               drops_seen - drops_before, NumChannels, timed_drops);
      if (timed_drops != NumChannels - 4) fail("dropped stale records not timed");
      if (drops_seen - drops_before != NumChannels - 4)
        fail("stale records not dropped at the budget");
      foreach (expected[k]) if (k < 4) held.push_back(expected[k]);
      expected = held;
      ready_percent = 100;
      wait_drained();
      next_close += MsSamples;
    end
    ready_percent = 80;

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
    stage_result(expected[$]);
    burst_done = 1;
    last_done_cycle = cycles;
    @(negedge clk);
    push_valid = '0;
    wait_drained();
    next_close += 2 * MsSamples;
    for (int c = 0; c < NumChannels; c++) present[c] = 1'b1;
    random_bursts(3, 1'b0, 5);

    // Tracking features on channel 3
    $display("loop_processor: bit sync, soft bits and weak-signal mode");
    weak_signal_test();

    // C/N0 accuracy without bit sync, against the estimator's stated mean error and three of
    // its standard deviations
    $display("loop_processor: C/N0 estimate against the signal");
    cn0_point(4, 30.0, 1, 1.62, 1.3);
    cn0_point(4, 45.0, 1, 0.02, 1.1);
    cn0_point(4, 55.0, 1, 0.02, 1.1);
    cn0_point(4, 20.0, 20, 0.45, 1.3);
    cn0_point(4, 30.0, 20, 0.02, 1.1);

    // A static carrier phase error of 0.4 rad leaves the estimate where it was
    cn0_point(4, 50.0, 1, 0.01, 1.1, 0.4);

    // The shortest average publishes after 8 pairs, its standard deviation 2 dB
    cn0_point(4, 40.0, 1, 0.26, 6.0, 0.0, 2'd3, 16);
    if (model.chan[4].cn0_count < 8 || model.chan[4].cn0 == 0)
      fail("short C/N0 average not published");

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
      repeat (2100 * 6) @(posedge clk);
      if (chan_status[0].mode != TrackStopped) fail("channel not stopped after the loss");
    end

    $display("loop_processor: %0d checks, %0d updates, %0d records, %0d stale, %0d losses", checks,
             updates_seen, records_seen, stale_seen, lost_seen);
    $display("loop_processor: %0d soft-bit records (%0d split), %0d status checks", softbits_seen,
             split_softbits_seen, status_checks);
    $display(
        "loop_processor: clocks per dump max %0d mean %0d over %0d dumps (budget %0d), %0d intervals with a dump without update not timed",
        max_dump_clocks, int'(sum_dump_clocks / timed_dumps), timed_dumps, Budget,
        untimed_intervals);
    if (max_dump_clocks >= Budget) fail("dump budget exceeded");
    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
