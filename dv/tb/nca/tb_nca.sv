// NCA unit testbench

module tb_nca;
  import bul_pkg::*;

  localparam int unsigned Cells = 2048;
  localparam int unsigned PowerMax = (1 << NcaW) - 1;
  localparam int unsigned WatchdogCycles = 3_000_000;

  typedef enum int {
    PowerNoise,
    PowerSaturate,
    PowerTies,
    PowerPeak
  } power_mode_e;

  localparam int unsigned ResultLatency = 15;

  logic clk;
  logic rst_n;
  logic abort;
  logic pass_valid;
  logic pass_ready;
  nca_pass_t pass_cfg;
  logic in_valid;
  nca_sample_t in_sample;
  logic result_valid;
  logic result_ready;
  nca_bin_result_t result;
  logic pass_done;
  logic idle;

  bul_nca u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .abort_i       (abort),
      .pass_valid_i  (pass_valid),
      .pass_ready_o  (pass_ready),
      .pass_i        (pass_cfg),
      .in_valid_i    (in_valid),
      .in_sample_i   (in_sample),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .result_o      (result),
      .pass_done_o   (pass_done),
      .idle_o        (idle)
  );

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Reference model, written from the unit document
  int unsigned model_cell[Cells];
  bit model_saturated;
  int model_bins;
  int model_log2;
  int model_window_start;
  int model_factor;
  int model_frames_done;
  longint unsigned model_pass_sum;
  peak_t model_peaks[4];
  power_scale_t model_scale;
  logic [GenW-1:0] model_generation;
  // Tag driven with the frames of the current pass
  power_scale_t tag_scale = '0;
  logic [GenW-1:0] tag_generation = '0;
  nca_bin_result_t model_pending_q[$];
  longint unsigned pass_end_cycle = 0;
  bit pass_end_driven = 0;
  nca_bin_result_t expected_q[$];
  bit expected_last_q[$];
  int errors = 0;
  int results_checked = 0;
  int passes_done = 0;
  int pass_done_expected = 0;
  bit pass_done_due = 0;

  function automatic int bitrev11(int p);
    int r = 0;
    for (int b = 0; b < 11; b++) begin
      r |= ((p >> b) & 1) << (10 - b);
    end
    return r;
  endfunction

  function automatic void model_start_pass(nca_pass_t p);
    model_bins = int'(p.num_bins);
    model_log2 = int'(p.cells_log2);
    model_window_start = int'(p.window_start);
    model_factor = int'(p.threshold_factor);
    model_frames_done = 0;
    model_pass_sum = 0;
    model_pending_q.delete();
    model_saturated = 0;
  endfunction

  function automatic void model_clear_frame();
    foreach (model_peaks[i]) model_peaks[i] = '0;
  endfunction

  function automatic void model_sample(nca_sample_t s);
    int v = (int'(s.code_cell) - model_window_start + Cells) % Cells;
    int w = 1 << model_log2;
    int a;
    longint unsigned total;
    int unsigned value;
    int pos;
    model_scale = s.power_scale;
    model_generation = s.generation;
    // Every sample of the pass counts in the floor, in the window or not
    model_pass_sum += longint'(s.power);
    if (v < w) begin
      a = int'(s.bin_slot) * w + v;
      if (s.clipped) model_saturated = 1;
      if (s.first_block) begin
        value = s.power;
      end else begin
        total = longint'(model_cell[a]) + longint'(s.power);
        if (total > PowerMax) begin
          value = PowerMax;
          model_saturated = 1;
        end else begin
          value = int'(total);
        end
      end
      model_cell[a] = value;
      if (s.last_block) begin
        pos = 4;
        for (int i = 3; i >= 0; i--) begin
          if (value > model_peaks[i].power) pos = i;
        end
        if (pos < 4) begin
          for (int i = 3; i > pos; i--) model_peaks[i] = model_peaks[i-1];
          model_peaks[pos].power = value;
          model_peaks[pos].code_cell = s.code_cell;
        end
      end
    end
    // Hold the bin results until the pass ends, then give all of them the
    // floor of the pass, computed here by a plain division
    if (s.frame_last && s.last_block) begin
      nca_bin_result_t r;
      r = '0;
      r.bin_slot = s.bin_slot;
      for (int i = 0; i < 4; i++) r.peaks[i] = model_peaks[i];
      model_pending_q.push_back(r);
      model_frames_done++;
      model_clear_frame();
      if (model_frames_done == model_bins) begin
        longint unsigned floor_value = model_pass_sum / longint'(model_bins * Cells);
        if (floor_value > PowerMax) floor_value = PowerMax;
        foreach (model_pending_q[i]) begin
          r = model_pending_q[i];
          r.floor = 32'(floor_value);
          r.threshold = 32'((floor_value * longint'(model_factor)) >> 8);
          r.saturated = model_saturated;
          r.power_scale = model_scale;
          r.generation = model_generation;
          expected_q.push_back(r);
          expected_last_q.push_back(i == model_pending_q.size() - 1);
        end
        model_pending_q.delete();
        pass_end_driven = 1;
      end
    end
  endfunction

  function automatic int unsigned make_power(power_mode_e mode, int bin, int position);
    case (mode)
      PowerPeak: begin
        if (bin == 0 && position < 4) return 1 << 21;
        return $urandom_range(0, 4095);
      end
      PowerSaturate: return $urandom_range(1 << 21, 1 << 23);
      PowerTies: return $urandom_range(0, 3);
      default: begin
        if ($urandom_range(0, 255) == 0) return $urandom_range(1 << 18, 1 << 20);
        return $urandom_range(0, 4095);
      end
    endcase
  endfunction

  // Stimulus tasks
  task automatic idle_inputs();
    in_valid <= 1'b0;
    in_sample <= '0;
    pass_valid <= 1'b0;
    abort <= 1'b0;
  endtask

  function automatic nca_pass_t make_pass(int bin_count, int log2, int window_start, int factor);
    nca_pass_t p;
    p.num_bins = 7'(bin_count);
    p.cells_log2 = 4'(log2);
    p.window_start = 11'(window_start);
    p.threshold_factor = 16'(factor);
    return p;
  endfunction

  task automatic start_pass(int bin_count, int log2, int window_start, int factor, bit now = 0);
    nca_pass_t p = make_pass(bin_count, log2, window_start, factor);
    if (!now) @(posedge clk);
    while (!pass_ready) @(posedge clk);
    pass_valid <= 1'b1;
    pass_cfg   <= p;
    in_valid   <= 1'b0;
    model_start_pass(p);
    model_clear_frame();
    @(posedge clk);
    pass_valid <= 1'b0;
  endtask

  // Open a pass while the input keeps running; the model takes it later
  task automatic open_pass(nca_pass_t p);
    while (!pass_ready) @(posedge clk);
    pass_valid <= 1'b1;
    pass_cfg   <= p;
    @(posedge clk);
    pass_valid <= 1'b0;
  endtask

  // Drive one frame; stop_at cuts it for abort and reset cases
  int last_offset = 0;

  // A sample clipped by the datapath: bin, and place after the window start
  int clip_bin = -1;
  int clip_place = 0;
  int clip_cell = -1;

  // A chained frame starts on the cells where the previous frame ended, so the
  // first reads of a frame meet the last writes of the one before
  task automatic drive_frame(int bin, bit first, bit last, power_mode_e mode, int stop_at = Cells,
                             bit chained = 0, int fixed_offset = -1);
    int offset = chained ? (last_offset + 1023) % Cells : $urandom_range(0, Cells - 1);
    nca_sample_t s;
    if (fixed_offset >= 0) offset = fixed_offset;
    last_offset = offset;
    for (int p = 0; p < stop_at; p++) begin
      s.bin_slot = 6'(bin);
      s.code_cell = 11'((bitrev11(p) + offset) % Cells);
      s.power = 24'(make_power(mode, bin, p));
      s.clipped = bin == clip_bin && int'(s.code_cell) == clip_cell;
      if (s.clipped) s.power = '1;
      s.first_block = first;
      s.last_block  = last;
      s.frame_last  = p == Cells - 1;
      s.power_scale = tag_scale;
      s.generation  = tag_generation;
      in_valid  <= 1'b1;
      in_sample <= s;
      if (stop_at == Cells) model_sample(s);
      @(posedge clk);
    end
    if (stop_at != Cells) in_valid <= 1'b0;
  endtask

  // Leave the input idle for a number of clocks
  task automatic gap(int clocks);
    if (clocks != 0) begin
      in_valid <= 1'b0;
      repeat (clocks) @(posedge clk);
    end
  endtask

  task automatic run_pass(int bin_count, int log2, int blocks, power_mode_e mode, int max_gap,
                          bit wait_done = 1, bit now = 0, bit chained = 0);
    int order[$];
    int window_start = $urandom_range(0, Cells - 1);
    int factor = $urandom_range(256, 2048);
    $display("[%0d] pass: %0d bins x %0d cells, %0d blocks, mode %s, window start %0d", cycle,
             bin_count, 1 << log2, blocks, mode.name(), window_start);
    start_pass(bin_count, log2, window_start, factor, now);
    clip_cell = (window_start + clip_place) % Cells;
    for (int b = 0; b < blocks; b++) begin
      order.delete();
      for (int k = 0; k < bin_count; k++) order.push_back(k);
      order.shuffle();
      foreach (order[k]) begin
        drive_frame(order[k], b == 0, b == blocks - 1, mode, Cells, chained);
        gap($urandom_range(0, max_gap));
      end
    end
    in_valid <= 1'b0;
    if (wait_done) wait_results();
  endtask

  // Passes back to back: the next pass opens during the last frame of the
  // current one and its first frame follows that frame without a gap. Every
  // pass has its own tag, so a result showing another pass's tag fails.
  task automatic run_gapless(int passes, int bin_count, int log2, int blocks, power_mode_e mode);
    nca_pass_t next;
    int order[$];
    $display("[%0d] %0d gapless passes: %0d bins x %0d cells, %0d blocks, mode %s", cycle, passes,
             bin_count, 1 << log2, blocks, mode.name());
    start_pass(bin_count, log2, $urandom_range(0, Cells - 1), $urandom_range(256, 2048));
    for (int q = 0; q < passes; q++) begin
      tag_scale = power_scale_t'($urandom);
      tag_generation = GenW'($urandom);
      next = make_pass(bin_count, log2, $urandom_range(0, Cells - 1), $urandom_range(256, 2048));
      for (int b = 0; b < blocks; b++) begin
        order.delete();
        for (int k = 0; k < bin_count; k++) order.push_back(k);
        order.shuffle();
        foreach (order[k]) begin
          if (q + 1 < passes && b == blocks - 1 && k == bin_count - 1) begin
            fork
              open_pass(next);
            join_none
          end
          drive_frame(order[k], b == 0, b == blocks - 1, mode);
        end
      end
      if (q + 1 < passes) begin
        model_start_pass(next);
        model_clear_frame();
      end
    end
    in_valid <= 1'b0;
    wait_results();
  endtask

  // The next pass's first frame writes, one clock after the old pass's final
  // read, the same cell, which holds the next pass's peak. Its second block
  // reads that cell back, so an old final value written over the first-block
  // value changes the next pass's peak.
  task automatic run_hazard_pair();
    nca_pass_t next;
    int window_a = $urandom_range(0, Cells - 1);
    int window_b = $urandom_range(0, Cells - 1);
    int offset_a = $urandom_range(0, Cells - 1);
    int shared_cell = (Cells - 1 + offset_a - window_a + Cells) % Cells;
    $display("[%0d] first write one clock after the final read of cell %0d", cycle, shared_cell);
    start_pass(1, 11, window_a, 512);
    tag_scale = power_scale_t'($urandom);
    tag_generation = GenW'($urandom);
    next = make_pass(1, 11, window_b, 700);
    drive_frame(0, 1, 0, PowerNoise);
    fork
      open_pass(next);
    join_none
    drive_frame(0, 0, 1, PowerNoise, Cells, 0, offset_a);
    model_start_pass(next);
    model_clear_frame();
    tag_generation = tag_generation + 1'b1;
    drive_frame(0, 1, 0, PowerPeak, Cells, 0, (window_b + shared_cell) % Cells);
    drive_frame(0, 0, 1, PowerPeak);
    in_valid <= 1'b0;
    wait_results();
  endtask

  task automatic wait_results();
    int guard = 0;
    while (expected_q.size() != 0 || pass_done_due) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        $display("TEST FAILED: results missing, %0d still expected", expected_q.size());
        $finish;
      end
    end
  endtask

  // Result monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (pass_done) begin
        if (!pass_done_due) begin
          $display("TEST FAILED: unexpected pass_done at cycle %0d", cycle);
          errors++;
        end
        pass_done_due <= 0;
        passes_done++;
      end else if (pass_done_due) begin
        $display("TEST FAILED: pass_done missing at cycle %0d", cycle);
        errors++;
        pass_done_due <= 0;
      end
      if (result_valid && result_ready) begin
        if (expected_q.size() == 0) begin
          $display("TEST FAILED: unexpected result for bin %0d", result.bin_slot);
          errors++;
        end else begin
          nca_bin_result_t e;
          bit last;
          e = expected_q.pop_front();
          last = expected_last_q.pop_front();
          if (result !== e) begin
            $display("TEST FAILED: bin %0d result mismatch", e.bin_slot);
            $display("  got      bin %0d floor %0d threshold %0d sat %0d", result.bin_slot,
                     result.floor, result.threshold, result.saturated);
            $display("  expected bin %0d floor %0d threshold %0d sat %0d", e.bin_slot, e.floor,
                     e.threshold, e.saturated);
            for (int i = 0; i < 4; i++) begin
              $display("  peak %0d got %0d@%0d expected %0d@%0d", i, result.peaks[i].power,
                       result.peaks[i].code_cell, e.peaks[i].power, e.peaks[i].code_cell);
            end
            errors++;
          end
          results_checked++;
          if (last) pass_done_due <= 1;
        end
      end
    end
  end

  // Check the latency from the pass's last input sample to its first result
  int   latency_checked = 0;
  int   saturated_results = 0;
  logic result_valid_q = 1'b0;
  always @(posedge clk) begin
    result_valid_q <= result_valid;
    if (rst_n && in_valid && in_sample.frame_last && in_sample.last_block && pass_end_driven) begin
      pass_end_cycle  = cycle;
      pass_end_driven = 0;
    end
    if (rst_n && result_valid && !result_valid_q && pass_end_cycle != 0) begin
      if (int'(cycle - pass_end_cycle) != ResultLatency) begin
        $display("TEST FAILED: pass end to result_valid_o %0d clocks, expected %0d",
                 cycle - pass_end_cycle, ResultLatency);
        errors++;
      end
      latency_checked++;
      pass_end_cycle = 0;
    end
    if (result_valid && result_ready && result.saturated) saturated_results++;
  end

  // No result is offered in reset
  always @(negedge clk) begin
    if (!rst_n && cycle > 0 && (result_valid || pass_done)) begin
      $display("TEST FAILED: result offered in reset at cycle %0d", cycle);
      errors++;
    end
  end

  // Random consumer
  always @(posedge clk) begin
    result_ready <= $urandom_range(0, 9) < 7;
  end

  task automatic check_idle(int limit);
    int n = 0;
    while (!idle) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        $display("TEST FAILED: idle_o not high limit %0d clocks", limit);
        errors++;
        return;
      end
    end
  endtask

  initial begin
    int shapes[$];
    int saturated_before;
    rst_n = 1'b0;
    idle_inputs();
    pass_cfg = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!idle) begin
      $display("TEST FAILED: not idle after reset");
      errors++;
    end

    // Fixed shapes, the first with frames chained on the same cells
    run_pass(1, 11, 4, PowerNoise, 0, 1, 0, 1);
    run_pass(2, 10, 3, PowerNoise, 0, 1, 0, 1);
    run_pass(12, 7, 2, PowerNoise, 0);
    run_pass(32, 6, 2, PowerTies, 0);
    run_pass(2, 10, 4, PowerSaturate, 0);
    run_pass(3, 9, 2, PowerNoise, 40);

    // Pass sizes that are not a power of two, at the largest floor and with
    // a strong peak in one bin
    run_pass(3, 9, 3, PowerSaturate, 0);
    run_pass(31, 6, 2, PowerSaturate, 0);
    run_pass(12, 7, 3, PowerPeak, 0);
    run_pass(5, 8, 1, PowerPeak, 0);

    // A power clipped by the datapath in one bin flags every result of the
    // pass, and one outside the code window flags nothing
    $display("[%0d] clipped power inside and outside the window", cycle);
    clip_bin = 2;
    clip_place = 17;
    saturated_before = saturated_results;
    run_pass(4, 8, 2, PowerNoise, 0);
    repeat (ResultLatency + 4) @(posedge clk);
    if (saturated_results != saturated_before + 4) begin
      $display("TEST FAILED: %0d of 4 results flagged after a clipped power",
               saturated_results - saturated_before);
      errors++;
    end
    clip_place = 256 + 40;
    saturated_before = saturated_results;
    run_pass(4, 8, 2, PowerNoise, 0);
    repeat (ResultLatency + 4) @(posedge clk);
    if (saturated_results != saturated_before) begin
      $display("TEST FAILED: a clipped power outside the window flagged the pass");
      errors++;
    end
    clip_bin = -1;

    // Passes back to back, the next one starting while results drain
    $display("[%0d] back-to-back passes", cycle);
    run_pass(4, 8, 2, PowerNoise, 0, 0);
    run_pass(1, 11, 2, PowerNoise, 0, 0);
    run_pass(8, 8, 2, PowerTies, 0);

    // Passes without gaps, N = 1 and N = 2, with a tag per pass
    clip_bin = -1;
    run_gapless(6, 1, 11, 1, PowerNoise);
    run_gapless(4, 4, 9, 1, PowerPeak);
    run_gapless(3, 2, 10, 2, PowerNoise);
    run_hazard_pair();

    // Random shapes
    for (int r = 0; r < 6; r++) begin
      int log2;
      int max_bin_count;
      int bin_count;
      int blocks;
      log2 = $urandom_range(6, 11);
      max_bin_count = 2048 >> log2;
      bin_count = $urandom_range(1, max_bin_count > 32 ? 32 : max_bin_count);
      blocks = $urandom_range(1, 3);
      if (bin_count * blocks > 40) blocks = 1;
      run_pass(bin_count, log2, blocks, power_mode_e'($urandom_range(0, 2)), 3);
    end
    check_idle(10);

    // Abort in the middle of a frame
    $display("[%0d] abort in mid-pass", cycle);
    start_pass(4, 8, 100, 512);
    for (int k = 0; k < 4; k++) drive_frame(k, 1, 0, PowerNoise);
    gap(3);
    drive_frame(2, 0, 0, PowerNoise, 700);
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    expected_q.delete();
    expected_last_q.delete();
    check_idle(8);
    run_pass(4, 8, 2, PowerNoise, 0);

    // Abort while the results of a pass wait
    $display("[%0d] abort with results waiting", cycle);
    start_pass(2, 10, 7, 300);
    force result_ready = 1'b0;
    drive_frame(0, 1, 1, PowerNoise);
    drive_frame(1, 1, 1, PowerNoise);
    in_valid <= 1'b0;
    repeat (ResultLatency + 2) @(posedge clk);
    if (!result_valid) begin
      $display("TEST FAILED: no result waiting before the abort");
      errors++;
    end
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    expected_q.delete();
    expected_last_q.delete();
    pass_end_cycle  = 0;
    pass_end_driven = 0;
    @(posedge clk);
    if (result_valid) begin
      $display("TEST FAILED: result still valid after abort");
      errors++;
    end
    release result_ready;
    check_idle(8);

    // Both sets hold a pass: a third pass is refused until results are taken,
    // and an abort frees both sets
    $display("[%0d] abort with the next pass accumulating", cycle);
    force result_ready = 1'b0;
    start_pass(1, 11, 30, 400);
    fork
      open_pass(make_pass(1, 11, 900, 400));
    join_none
    drive_frame(0, 1, 1, PowerNoise);
    drive_frame(0, 1, 1, PowerNoise, 1500);
    repeat (ResultLatency + 2) @(posedge clk);
    if (pass_ready || !result_valid) begin
      $display("TEST FAILED: both sets held, pass_ready_o %0b result_valid_o %0b", pass_ready,
               result_valid);
      errors++;
    end
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    expected_q.delete();
    expected_last_q.delete();
    pass_end_cycle  = 0;
    pass_end_driven = 0;
    @(posedge clk);
    if (!pass_ready || result_valid) begin
      $display("TEST FAILED: sets not freed by the abort");
      errors++;
    end
    release result_ready;
    check_idle(8);
    run_gapless(2, 2, 10, 1, PowerNoise);

    // Reset in mid-traffic, then a pass in the first clock after reset
    $display("[%0d] reset in mid-pass", cycle);
    start_pass(2, 10, 5, 256);
    drive_frame(0, 1, 0, PowerNoise);
    drive_frame(1, 1, 0, PowerNoise, 300);
    rst_n <= 1'b0;
    expected_q.delete();
    expected_last_q.delete();
    pass_done_due <= 0;
    pass_end_cycle  = 0;
    pass_end_driven = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run_pass(2, 10, 2, PowerNoise, 0, 1, 1);
    check_idle(10);

    repeat (20) @(posedge clk);
    $display("[%0d] %0d results checked, %0d passes done", cycle, results_checked, passes_done);
    if (results_checked < 60 || passes_done != 40 || saturated_results == 0 ||
        latency_checked != 42) begin
      $display(
          "TEST FAILED: coverage short (%0d results, %0d passes, %0d saturated, %0d latencies)",
          results_checked, passes_done, saturated_results, latency_checked);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
