// Acquisition resampler unit testbench

module tb_acq_resampler;
  import bul_pkg::*;

  localparam int Delay = 2;
  localparam int WatchdogCycles = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dfe_valid = 1'b0;
  dfe_sample_t dfe_sample = '0;
  sample_time_t sample_time = '0;
  logic acq_valid;
  acq_sample_t acq_sample;
  logic acq_block_start;
  logic [MsW-1:0] acq_ms;

  always #5 clk = ~clk;

  bul_acq_resampler dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .dfe_valid_i      (dfe_valid),
      .dfe_sample_i     (dfe_sample),
      .sample_time_i    (sample_time),
      .acq_valid_o      (acq_valid),
      .acq_sample_o     (acq_sample),
      .acq_block_start_o(acq_block_start),
      .acq_ms_o         (acq_ms)
  );

  typedef struct {
    longint cycle;
    bit [3:0] sample;
    bit block_start;
    int unsigned ms;
    int threshold;
  } expect_t;

  // Reference model of the documented resampler
  class resampler_model;
    bit started;
    int counter;
    int sum_i;
    int sum_q;
    bit first;
    int unsigned ms;
    int threshold;
    int count;

    function new();
      clear();
    endfunction

    function void clear();
      started = 0;
      counter = 0;
      sum_i = 0;
      sum_q = 0;
      first = 0;
      ms = 0;
      threshold = 4;
      count = 0;
    endfunction

    static function bit [1:0] quantize(int value, int threshold);
      int magnitude;
      magnitude = (value < 0) ? -value : value;
      return {value < 0, magnitude > threshold};
    endfunction

    function bit push(int i, int q, bit ms_start, int unsigned ms_count, output bit [3:0] sample,
                      output bit block_start, output int unsigned block_ms);
      if (!started && !ms_start) return 0;
      if (ms_start) begin
        if (started) begin
          if (count >= 1536 && threshold < 27) threshold++;
          else if (count < 1024 && threshold > 0) threshold--;
          count = 0;
        end
        started = 1;
        counter = 0;
        sum_i = 0;
        sum_q = 0;
        first = 1;
        ms = ms_count;
      end
      sum_i += i;
      sum_q += q;
      if (counter + 256 >= 1023) begin
        sample = {quantize(sum_i, threshold), quantize(sum_q, threshold)};
        block_start = first;
        block_ms = ms;
        count += int'(sample[2]) + int'(sample[0]);
        if (count > 8191) count = 8191;
        first   = 0;
        sum_i   = 0;
        sum_q   = 0;
        counter = counter + 256 - 1023;
        return 1;
      end
      counter += 256;
      return 0;
    endfunction
  endclass

  resampler_model model = new();
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  expect_t expected[$];
  int per_block[int unsigned];
  int thresholds_seen[int];
  int unsigned ms_counter = 1000;

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

  // Compare every output with the model
  always @(posedge clk) begin
    if (rst_n && acq_valid) begin
      if (expected.size() == 0) begin
        $display("ERROR: unexpected acq_valid at cycle %0d", cycle);
        errors++;
      end else begin
        expect_t e;
        e = expected.pop_front();
        if (e.cycle != cycle || e.sample != acq_sample || e.block_start != acq_block_start ||
            e.ms != acq_ms) begin
          if (errors < 20)
            $display(
                "ERROR: cycle %0d expected %b start %0d ms %0d at %0d, got %b start %0d ms %0d",
                cycle,
                e.sample,
                e.block_start,
                e.ms,
                e.cycle,
                acq_sample,
                acq_block_start,
                acq_ms
            );
          errors++;
        end
        per_block[acq_ms]++;
        thresholds_seen[e.threshold]++;
        checked++;
      end
    end
    if (rst_n && expected.size() > 0 && expected[0].cycle < cycle) begin
      $display("ERROR: output due at cycle %0d missing", expected[0].cycle);
      void'(expected.pop_front());
      errors++;
    end
  end

  // Draw a DFE component with the given spread
  function automatic int draw(int spread);
    int value;
    value = ($urandom_range(0, 2 * spread) + $urandom_range(0, 2 * spread)) / 2 - spread;
    if (value > 7) value = 7;
    if (value < -7) value = -7;
    return value;
  endfunction

  // Drive DFE samples every twelve clocks, ms_start every ms_length samples
  task automatic drive(int samples, int ms_length, int first_index, int spread);
    int index;
    bit [3:0] sample;
    bit block_start;
    int unsigned block_ms;
    index = first_index;
    for (int n = 0; n < samples; n++) begin
      dfe_valid = 1'b1;
      dfe_sample.i = 4'(draw(spread));
      dfe_sample.q = 4'(draw(spread));
      sample_time.ms_start = (index == 0);
      if (index == 0) ms_counter++;
      sample_time.ms_count = ms_counter;
      sample_time.sample_count += 2;
      if (model.push(
              int'(dfe_sample.i),
              int'(dfe_sample.q),
              sample_time.ms_start,
              ms_counter,
              sample,
              block_start,
              block_ms
          )) begin
        expected.push_back('{cycle + Delay, sample, block_start, block_ms, model.threshold});
      end
      index = (index + 1) % ms_length;
      @(negedge clk);
      dfe_valid = 1'b0;
      sample_time.ms_start = 1'b0;
      repeat (11) @(negedge clk);
    end
  endtask

  task automatic check_blocks(string name, int unsigned first_ms, int unsigned last_ms);
    for (int unsigned ms = first_ms; ms <= last_ms; ms++) begin
      if (!per_block.exists(ms) || per_block[ms] != AcqSamplesPerMs) begin
        $display("ERROR: %s: ms %0d gave %0d samples", name, ms, per_block.exists(ms
                 ) ? per_block[ms] : 0);
        errors++;
      end
    end
    $display("%s: ms %0d to %0d checked for 2048 samples, threshold now %0d, %0d errors", name,
             first_ms, last_ms, model.threshold, errors);
  endtask

  initial begin
    int unsigned first_ms;
    void'($urandom(77));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Start in mid-millisecond, then run whole milliseconds of wide input
    first_ms = ms_counter + 1;
    drive(3000 + 6 * DfeSamplesPerMs, DfeSamplesPerMs, DfeSamplesPerMs - 3000, 7);
    repeat (4) @(negedge clk);
    check_blocks("wide input", first_ms, first_ms + 5);
    if (per_block.exists(first_ms - 1)) begin
      $display("ERROR: output before the first ms_start");
      errors++;
    end

    // Narrow the input so the threshold walks down
    first_ms = ms_counter + 1;
    drive(8 * DfeSamplesPerMs, DfeSamplesPerMs, 0, 1);
    repeat (4) @(negedge clk);
    check_blocks("narrow input", first_ms, first_ms + 7);

    // Cut one millisecond short, then recover
    drive(5000, DfeSamplesPerMs, 0, 3);
    first_ms = ms_counter + 1;
    drive(2 * DfeSamplesPerMs, DfeSamplesPerMs, 0, 3);
    repeat (4) @(negedge clk);
    check_blocks("after short ms", first_ms, first_ms + 1);

    // Reset in mid-block, then offer ms_start in the first cycle after reset
    fork
      drive(DfeSamplesPerMs, DfeSamplesPerMs, 0, 4);
      begin
        repeat (12 * 3000 + 5) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    dfe_valid = 1'b0;
    repeat (2) @(negedge clk);
    if (acq_valid !== 1'b0) begin
      $display("ERROR: acq_valid_o high in reset");
      errors++;
    end
    expected.delete();
    model.clear();
    rst_n = 1'b1;
    first_ms = ms_counter + 1;
    drive(3 * DfeSamplesPerMs, DfeSamplesPerMs, 0, 4);
    repeat (4) @(negedge clk);
    check_blocks("after reset", first_ms, first_ms + 2);

    if (expected.size() != 0) begin
      $display("ERROR: %0d outputs never appeared", expected.size());
      errors++;
    end
    if (thresholds_seen.num() < 5) begin
      $display("ERROR: threshold took only %0d values", thresholds_seen.num());
      errors++;
    end
    $display("thresholds used: %0d distinct values", thresholds_seen.num());
    if (errors == 0) begin
      $display("TEST PASSED (%0d samples checked)", checked);
    end else begin
      $display("TEST FAILED (%0d errors, %0d samples checked)", errors, checked);
    end
    $finish;
  end

endmodule
