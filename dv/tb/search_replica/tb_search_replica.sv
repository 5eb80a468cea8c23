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
  logic chip;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycles = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycles <= cycles + 1;

  bul_search_replica dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start),
      .prn_i  (prn),
      .step_i (step),
      .chip_o (chip)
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

    $display("search_replica: %0d checks", checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
