// DFE unit testbench

module tb_dfe;
  import bul_pkg::*;

  localparam int Latency = 11;
  localparam int WatchdogCycles = 2_000_000;
  localparam int SamplesPerPhase = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  dfe_cfg_t cfg;
  logic fe_valid = 1'b0;
  logic [2:0] fe_sample = '0;
  logic [5:0] fe_gain;
  logic dfe_valid;
  dfe_sample_t dfe_sample;

  always #5 clk = ~clk;

  bul_dfe dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .fe_valid_i  (fe_valid),
      .fe_sample_i (fe_sample),
      .fe_gain_o   (fe_gain),
      .dfe_valid_o (dfe_valid),
      .dfe_sample_o(dfe_sample)
  );

  // Reference model of the documented arithmetic
  class dfe_model;
    int taps[11] = '{3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3};
    int cos_table[64];
    int sin_table[64];
    longint unsigned phase;
    int line_i[11];
    int line_q[11];
    int count;

    function new();
      for (int a = 0; a < 64; a++) begin
        real angle;
        angle = 2.0 * 3.14159265358979323846 * real'(2 * a + 1) / 128.0;
        cos_table[a] = nearest(127.0 * $cos(angle));
        sin_table[a] = nearest(127.0 * $sin(angle));
      end
      clear();
    endfunction

    static function int nearest(real value);
      return (value < 0.0) ? -$rtoi(-value + 0.5) : $rtoi(value + 0.5);
    endfunction

    function void clear();
      phase = 0;
      count = 0;
      foreach (line_i[j]) begin
        line_i[j] = 0;
        line_q[j] = 0;
      end
    endfunction

    // Round half away from zero
    static function int rnd(int value, int shift);
      int magnitude;
      if (shift == 0) return value;
      magnitude = (value < 0) ? -value : value;
      magnitude = (magnitude + (1 << (shift - 1))) >> shift;
      return (value < 0) ? -magnitude : magnitude;
    endfunction

    static function int clamp7(int value);
      if (value > 7) return 7;
      if (value < -7) return -7;
      return value;
    endfunction

    // Feed one front-end sample, return 1 with the output on odd samples
    function bit push(bit [2:0] raw, dfe_cfg_t c, output int out_i, output int out_q);
      int magnitude;
      int x;
      int index;
      longint sum_i;
      longint sum_q;
      magnitude = c.three_bit ? int'(raw[1:0]) : int'(raw[1]);
      x = (2 * magnitude + 1) * (raw[2] ? -1 : 1);
      index = int'(phase >> 26);
      phase = (phase + longint'(c.if_freq)) & 64'hFFFF_FFFF;
      for (int j = 10; j > 0; j--) begin
        line_i[j] = line_i[j-1];
        line_q[j] = line_q[j-1];
      end
      line_i[0] = x * cos_table[index];
      line_q[0] = -x * sin_table[index];
      count++;
      if ((count % 2) == 1) return 1'b0;
      sum_i = 0;
      sum_q = 0;
      for (int j = 0; j < 11; j++) begin
        sum_i += taps[j] * line_i[j];
        sum_q += taps[j] * line_q[j];
      end
      out_i = clamp7(rnd(rnd(int'(sum_i), 9), int'(c.requant_shift)));
      out_q = clamp7(rnd(rnd(int'(sum_q), 9), int'(c.requant_shift)));
      return 1'b1;
    endfunction
  endclass

  dfe_model model = new();
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int saturated = 0;
  int value_hist[int];
  int expect_i[$];
  int expect_q[$];
  longint expect_cycle[$];

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

  // Compare every DFE output with the model
  always @(posedge clk) begin
    if (rst_n && dfe_valid) begin
      if (expect_i.size() == 0) begin
        $display("ERROR: unexpected dfe_valid at cycle %0d", cycle);
        errors++;
      end else begin
        int ei, eq;
        longint ec;
        ei = expect_i.pop_front();
        eq = expect_q.pop_front();
        ec = expect_cycle.pop_front();
        if (ec != cycle || int'(dfe_sample.i) != ei || int'(dfe_sample.q) != eq) begin
          if (errors < 20)
            $display(
                "ERROR: cycle %0d expected (%0d,%0d) at %0d, got (%0d,%0d)",
                cycle,
                ei,
                eq,
                ec,
                dfe_sample.i,
                dfe_sample.q
            );
          errors++;
        end
        checked++;
        if (ei == 7 || ei == -7) saturated++;
        value_hist[ei]++;
      end
    end
  end

  // Check that missing outputs are noticed
  always @(posedge clk) begin
    if (rst_n && expect_cycle.size() > 0 && expect_cycle[0] < cycle) begin
      $display("ERROR: output due at cycle %0d missing", expect_cycle[0]);
      void'(expect_cycle.pop_front());
      void'(expect_i.pop_front());
      void'(expect_q.pop_front());
      errors++;
    end
  end

  // Check the gain code
  logic [5:0] gain_expected;
  logic rst_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && rst_seen && fe_gain != gain_expected) begin
      $display("ERROR: fe_gain_o %0d, expected %0d", fe_gain, gain_expected);
      errors++;
    end
    gain_expected <= cfg.manual_gain;
    rst_seen <= rst_n;
  end

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    fe_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    expect_i.delete();
    expect_q.delete();
    expect_cycle.delete();
    model.clear();
    rst_n = 1'b1;
  endtask

  // Drive n samples, one every six clocks, starting at the next negative edge
  task automatic drive(int samples, int first_gap);
    int out_i, out_q;
    repeat (first_gap) @(negedge clk);
    for (int n = 0; n < samples; n++) begin
      fe_valid  = 1'b1;
      fe_sample = 3'($urandom);
      if (model.push(fe_sample, cfg, out_i, out_q)) begin
        expect_i.push_back(out_i);
        expect_q.push_back(out_q);
        expect_cycle.push_back(cycle + Latency);
      end
      @(negedge clk);
      fe_valid = 1'b0;
      repeat (5) @(negedge clk);
    end
  endtask

  task automatic run_phase(string name, bit three_bit, int shift, int samples);
    cfg.three_bit = three_bit;
    cfg.requant_shift = 4'(shift);
    cfg.if_freq = $urandom;
    cfg.manual_gain = 6'($urandom);
    apply_reset(3);
    drive(samples, 0);
    repeat (Latency + 2) @(negedge clk);
    $display("phase %s: three_bit %0d shift %0d if_freq 0x%08h, checked %0d outputs, %0d errors",
             name, three_bit, shift, cfg.if_freq, checked, errors);
  endtask

  initial begin
    void'($urandom(1234));
    cfg = '0;
    cfg.agc_enable = 1'b1;
    cfg.blanker_enable = 1'b1;
    cfg.blanker_threshold = 16'hffff;
    repeat (3) @(negedge clk);

    // Run both input modes at working shifts
    run_phase("3-bit", 1'b1, 7, SamplesPerPhase);
    run_phase("2-bit", 1'b0, 6, SamplesPerPhase);

    // Sweep the requantizer shift, including saturation and no rounding
    for (int shift = 0; shift < 16; shift += 3) begin
      run_phase("shift sweep", shift[0], shift, 600);
    end
    run_phase("shift 15", 1'b1, 15, 300);

    // Check a typical IF of 4.092 MHz, where the image lands at the decimation alias
    cfg.three_bit = 1'b1;
    cfg.requant_shift = 4'd7;
    cfg.if_freq = 32'h4000_0000;
    apply_reset(2);
    drive(2000, 0);
    repeat (Latency + 2) @(negedge clk);
    $display("phase fs/4 IF: checked %0d outputs, %0d errors", checked, errors);

    // Reset in mid-traffic, then drive a sample in the first cycle after reset
    fork
      drive(400, 0);
      begin
        repeat (1003) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    fe_valid = 1'b0;
    repeat (2) @(negedge clk);
    if (dfe_valid !== 1'b0 || dfe_sample !== '0) begin
      $display("ERROR: outputs not cleared in reset");
      errors++;
    end
    expect_i.delete();
    expect_q.delete();
    expect_cycle.delete();
    model.clear();
    rst_n = 1'b1;
    drive(1000, 0);
    repeat (Latency + 2) @(negedge clk);
    $display("phase reset in traffic: checked %0d outputs, %0d errors", checked, errors);

    if (expect_cycle.size() != 0) begin
      $display("ERROR: %0d outputs never appeared", expect_cycle.size());
      errors++;
    end
    if (saturated == 0 || value_hist.num() < 10) begin
      $display("ERROR: stimulus too narrow (%0d saturated, %0d distinct values)", saturated,
               value_hist.num());
      errors++;
    end
    if (errors == 0 && checked > 8000) begin
      $display("TEST PASSED (%0d outputs checked)", checked);
    end else begin
      $display("TEST FAILED (%0d errors, %0d outputs checked)", errors, checked);
    end
    $finish;
  end

endmodule
