// Bank access after reset top-level test

module tb_top_bank_reset;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int SetupWindow = 512;
  localparam int SampleClocks = 12;
  localparam int MiddleChannel = 11;
  localparam int LastChannel = 23;
  localparam int LastPrn = 31;
  localparam bit [31:0] ResetCodeRate = 32'h2000_0000;
  localparam bit [31:0] LockMiddle = 32'h1357_2468;
  localparam bit [31:0] LockLast = 32'h0ACE_0BDF;
  localparam bit [31:0] Threshold = 32'h0000_0300;
  localparam bit [31:0] AssistDoppler = 32'h01F4_0672;

  bul_tb_harness #(.MaxCycles(64'd400_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_bank_reset: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Compare a register with its expected value and count the check
  task automatic expect_word(bit [15:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    axil.read(address, value);
    check(value == expected, $sformatf(
          "%s (%04h) reads %08h, expected %08h", what, address, value, expected));
  endtask

  // Assert the reset and release it, leaving the caller to present an access in the first clock
  task automatic pulse_reset();
    u_harness.rst_n <= 1'b0;
    clocks(10);
    axil.max_delay = 0;
    u_harness.rst_n <= 1'b1;
  endtask

  // Check the reset values of the bank words that the other cases write
  task automatic check_reset_banks(string label);
    int channels[2] = '{MiddleChannel, LastChannel};
    foreach (channels[i]) begin
      int c;
      c = channels[i];
      expect_word(host.chan_reg(16'h2000, c, 16'h2C), 32'h0, $sformatf(
                  "%s: shadow CH_LOCK of channel %0d", label, c));
      expect_word(host.chan_reg(16'h4000, c, 16'h2C), 32'h0, $sformatf(
                  "%s: pending CH_LOCK of channel %0d", label, c));
      expect_word(host.chan_reg(16'h6000, c, 16'h2C), 32'h0, $sformatf(
                  "%s: active CH_LOCK of channel %0d", label, c));
      expect_word(host.chan_reg(16'h4000, c, 16'h10), ResetCodeRate, $sformatf(
                  "%s: pending CH_CODE_RATE of channel %0d", label, c));
      expect_word(host.chan_reg(16'h6000, c, 16'h10), ResetCodeRate, $sformatf(
                  "%s: active CH_CODE_RATE of channel %0d", label, c));
      expect_word(host.chan_reg(16'h6000, c, 16'h34), 32'h0, $sformatf(
                  "%s: active generation of channel %0d", label, c));
    end
    expect_word(16'h0800, 32'h0, {label, ": shadow SEARCH_THRESHOLD"});
    expect_word(16'h0900, 32'h0, {label, ": active SEARCH_THRESHOLD"});
    expect_word(16'h1000 + 16'(LastPrn * 16), 32'h0, {label, ": shadow ASSIST_DOPPLER of PRN 32"});
    expect_word(16'h1400 + 16'(LastPrn * 16), 32'h0, {label, ": active ASSIST_DOPPLER of PRN 32"});
    expect_word(16'h1800 + 16'(LastPrn * 16), 32'h0, {label, ": shadow DATABIT_EDGE_MS of PRN 32"});
    expect_word(16'h1C00 + 16'(LastPrn * 16 + 8), 32'h0, {label, ": active DATABIT_SIGNS of PRN 32"
                });
  endtask

  // Wait until a channel commit performed before now is due and a disabled channel has taken it
  task automatic wait_take();
    clocks(SetupWindow + 3 * SampleClocks);
  endtask

  initial begin
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd71);
    mem = new(u_harness.axi_if, 64'd72);
    host = new(axil, mem, 64'd73);
    fe = new(u_harness.fe_if, 64'd74);
    fe.keep_samples = 0;
    axil.idle();
    fork
      mem.run();
      fe.run();
    join_none
    u_harness.reset(10);
    clocks(100);

    // Write bank words in the first clock after a reset and read them back
    $display("top_bank_reset: bank writes from the first clock after a reset");
    pulse_reset();
    axil.write(host.chan_reg(16'h2000, MiddleChannel, 16'h2C), LockMiddle);
    axil.write(host.chan_reg(16'h2000, LastChannel, 16'h2C), LockLast);
    axil.write(16'h0800, Threshold);
    axil.write(16'h1000 + 16'(LastPrn * 16), AssistDoppler);
    expect_word(host.chan_reg(16'h2000, MiddleChannel, 16'h2C), LockMiddle,
                "shadow CH_LOCK written in the first clock");
    expect_word(host.chan_reg(16'h2000, LastChannel, 16'h2C), LockLast, "shadow CH_LOCK");
    expect_word(16'h0800, Threshold, "shadow SEARCH_THRESHOLD");
    expect_word(16'h1000 + 16'(LastPrn * 16), AssistDoppler, "shadow ASSIST_DOPPLER");
    expect_word(host.chan_reg(16'h6000, LastChannel, 16'h2C), 32'h0,
                "active CH_LOCK before COMMIT");
    expect_word(host.chan_reg(16'h6000, LastChannel, 16'h10), ResetCodeRate,
                "active CH_CODE_RATE before COMMIT");
    expect_word(host.RegShadowDirty, (32'h1 << MiddleChannel) | (32'h1 << LastChannel),
                "SHADOW_DIRTY");
    axil.write(host.RegCommit, 32'd1);
    wait_take();
    expect_word(host.chan_reg(16'h6000, MiddleChannel, 16'h2C), LockMiddle, "active CH_LOCK");
    expect_word(host.chan_reg(16'h6000, LastChannel, 16'h2C), LockLast, "active CH_LOCK");
    expect_word(host.chan_reg(16'h6000, LastChannel, 16'h34), 32'd1, "active generation");
    expect_word(host.chan_reg(16'h6000, LastChannel, 16'h10), ResetCodeRate,
                "active CH_CODE_RATE after COMMIT");

    // Read the banks in the first clock after a reset
    $display("top_bank_reset: bank reads from the first clock after a reset");
    pulse_reset();
    check_reset_banks("after the second reset");

    // Write a shadow word and COMMIT at once after a reset
    $display("top_bank_reset: shadow write and COMMIT from the first clock after a reset");
    pulse_reset();
    axil.write(host.chan_reg(16'h2000, LastChannel, 16'h2C), LockLast);
    axil.write(host.RegCommit, 32'd2);
    axil.max_delay = 4;
    wait_take();
    expect_word(host.chan_reg(16'h6000, LastChannel, 16'h2C), LockLast,
                "active CH_LOCK committed right after the reset");
    expect_word(host.chan_reg(16'h6000, LastChannel, 16'h34), 32'd2, "active generation");
    expect_word(host.chan_reg(16'h6000, LastChannel, 16'h10), ResetCodeRate,
                "active CH_CODE_RATE committed right after the reset");
    expect_word(host.chan_reg(16'h6000, MiddleChannel, 16'h2C), 32'h0,
                "active CH_LOCK of an uncommitted channel");

    // Check every bank word of the cases once more after a reset in mid-access
    $display("top_bank_reset: reset while a COMMIT copies");
    axil.write(host.chan_reg(16'h2000, MiddleChannel, 16'h2C), LockMiddle);
    axil.write(host.RegCommit, 32'd3);
    u_harness.reset(10);
    clocks(200);
    check_reset_banks("after a reset during a copy");

    errors += axil.errors + mem.protocol_errors;
    $display("top_bank_reset: %0d checks, %0d register accesses", checks, axil.reads + axil.writes);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
