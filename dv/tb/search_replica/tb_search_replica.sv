// Search replica unit testbench

module tb_search_replica;
  import bul_pkg::*;

  `include "bul_ca_code.svh"

  localparam int unsigned SamplesPerMs = 2048;
  localparam int unsigned MaxCycles = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic [PrnW-1:0] prn = '0;
  logic step = 1'b0;
  logic prepare = 1'b0;
  logic [ReplicaPhaseW-1:0] phase = '0;
  logic flush = 1'b0;
  logic ready;
  logic chip;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycles = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycles <= cycles + 1;

  bul_search_replica dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .prepare_i(prepare),
      .phase_i  (phase),
      .flush_i  (flush),
      .ready_o  (ready),
      .start_i  (start),
      .prn_i    (prn),
      .step_i   (step),
      .chip_o   (chip)
  );

  // Stop a hung run
  initial begin
    wait (cycles == MaxCycles);
    $display("TEST FAILED: watchdog after %0d cycles", MaxCycles);
    $finish;
  end

  // Compare one millisecond of replica samples of a PRN with the reference code
  task automatic check_prn(int unsigned index);
    int unsigned mismatches = 0;
    @(negedge clk);
    start = 1'b1;
    prn   = PrnW'(index);
    @(negedge clk);
    start = 1'b0;
    step  = 1'b1;
    for (int unsigned n = 0; n < SamplesPerMs; n++) begin
      checks++;
      if (chip !== bul_ca_code::chip(int'(index) + 1, int'((1023 * n) / SamplesPerMs))) begin
        if (mismatches < 3) begin
          $display("ERROR: PRN %0d sample %0d chip %0b expected %0b", index + 1, n, chip,
                   bul_ca_code::chip(int'(index) + 1, int'((1023 * n) / SamplesPerMs)));
        end
        mismatches++;
      end
      @(negedge clk);
    end
    step = 1'b0;
    errors += mismatches;
  endtask

  // Prepare a start phase, wait for ready, then compare one millisecond
  task automatic check_phase(int unsigned index, int unsigned start_phase);
    int unsigned mismatches = 0;
    int unsigned waited = 0;
    @(negedge clk);
    prn = PrnW'(index);
    phase = ReplicaPhaseW'(start_phase);
    prepare = 1'b1;
    #1;
    while (!ready) begin
      @(negedge clk);
      waited++;
      #1;
    end
    if (waited > 11) begin
      $display("ERROR: start chip %0d ready after %0d clocks", start_phase / 2048, waited);
      mismatches++;
    end
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    prepare = 1'b0;
    step = 1'b1;
    for (int unsigned n = 0; n < SamplesPerMs; n++) begin
      int unsigned position = (start_phase + 1023 * n) % 2095104;
      checks++;
      if (chip !== bul_ca_code::chip(int'(index) + 1, int'(position / 2048))) begin
        if (mismatches < 3) begin
          $display("ERROR: PRN %0d phase %0d sample %0d chip %0b expected %0b", index + 1,
                   start_phase, n, chip, bul_ca_code::chip(int'(index) + 1, int'(position / 2048)));
        end
        mismatches++;
      end
      @(negedge clk);
    end
    step = 1'b0;
    errors += mismatches;
  endtask

  initial begin
    $display("search_replica: reset");
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Walk every PRN through one millisecond
    $display("search_replica: one millisecond of each of the 32 PRNs");
    for (int unsigned p = 0; p < NumPrns; p++) begin
      check_prn(p);
    end

    // Restart in mid-code and after a reset alone
    $display("search_replica: restart in mid-code and after a reset");
    @(negedge clk);
    start = 1'b1;
    prn   = PrnW'(9);
    @(negedge clk);
    start = 1'b0;
    step  = 1'b1;
    repeat (700) @(negedge clk);
    step = 1'b0;
    check_prn(21);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    check_prn(0);

    // Start phases across the code period, each start chip reached by register jumps
    $display("search_replica: start phases");
    check_phase(6, 1500);
    check_phase(25, 1023 * 2048 - 777);
    check_phase(0, 1023 * 1748);
    check_phase(4, 1023 * 1300 + 9);
    for (int unsigned k = 0; k < 10; k++) begin
      check_phase(k * 3, (32'd2048 << k) + k * 97);
    end

    // A flush drops a prepared phase
    $display("search_replica: flush of a prepared phase");
    @(negedge clk);
    phase   = ReplicaPhaseW'(2048 * 500);
    prepare = 1'b1;
    repeat (14) @(negedge clk);
    if (!ready) begin
      $display("ERROR: phase not prepared after 14 clocks");
      errors++;
    end
    flush = 1'b1;
    @(negedge clk);
    flush   = 1'b0;
    prepare = 1'b0;
    #1;
    if (dut.prepared_q) begin
      $display("ERROR: prepared phase kept across a flush");
      errors++;
    end
    check_phase(11, 2048 * 321 + 5);

    $display("search_replica: %0d checks", checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
