// Notch commit beside the DFE's apply

`ifdef BUL_TB_COMBINED
`define BUL_NOTCH_DUT bul_tb_top.u_device.g_device.u_dut
`else
`define BUL_NOTCH_DUT u_harness.g_device.u_dut
`endif

module tb_top_host_notch;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [15:0] RegNotch0Freq = 16'h0164;
  localparam bit [15:0] RegActiveNotch0Freq = 16'h0184;
  localparam bit [15:0] RegNotchGeneration = 16'h0190;
  localparam bit [15:0] RegNotchPending = 16'h0194;
  localparam int Offsets = 24;

  bul_tb_harness #(.MaxCycles(64'd2_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  int errors = 0;
  int checks = 0;

  // Count applies that carry another generation than the pending one. The
  // probe only shows that the sweep reached the case, the checks below use
  // the registers.
  int other_generation = 0;

  always @(posedge u_harness.clk)
    if (u_harness.selected && u_harness.rst_n && `BUL_NOTCH_DUT.notch_apply &&
        `BUL_NOTCH_DUT.notch_apply_generation != `BUL_NOTCH_DUT.notch_pending_generation)
      other_generation++;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_host_notch: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Commit two notch banks in a row, the second at a swept distance from the
  // DFE's read of the first
  task automatic commit_pair(int offset, bit [15:0] first, bit [15:0] second);
    bit [31:0] freq_first;
    bit [31:0] freq_second;
    bit [31:0] value;
    freq_first  = 32'h0100_0000 + 32'(offset);
    freq_second = 32'h0200_0000 + 32'(offset);
    axil.write(RegNotch0Freq, freq_first);
    @(posedge u_harness.clk iff u_harness.fe_if.fe_valid);
    clocks(offset);
    axil.write(host.RegCommit, 32'(first));
    axil.write(RegNotch0Freq, freq_second);
    axil.write(host.RegCommit, 32'(second));

    // Two DFE samples apply both commits
    clocks(60);
    axil.read(RegNotchPending, value);
    check(value == 0, $sformatf("offset %0d: NOTCH_PENDING %0d after two DFE samples", offset, value
          ));
    axil.read(RegNotchGeneration, value);
    check(value == 32'(second), $sformatf(
          "offset %0d: NOTCH_GENERATION %04h, expected %04h", offset, value, second));
    axil.read(RegActiveNotch0Freq, value);
    check(value == freq_second, $sformatf(
          "offset %0d: active NOTCH0_FREQ %08h, expected %08h", offset, value, freq_second));
  endtask

  initial begin
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd311);
    mem = new(u_harness.axi_if, 64'd312);
    host = new(axil, mem, 64'd313);
    fe = new(u_harness.fe_if, 64'd314);
    fe.keep_samples = 0;
    axil.idle();
    fork
      mem.run();
      fe.run();
    join_none
    u_harness.reset(6);
    axil.max_delay = 0;
    clocks(100);

    $display("top_host_notch: %0d commit pairs across the DFE's apply", Offsets);
    for (int offset = 0; offset < Offsets; offset++) begin
      commit_pair(offset, 16'(16'h0400 + 2 * offset), 16'(16'h0401 + 2 * offset));
    end

    check(other_generation > 0, "no apply carried a generation other than the pending one");
    $display("top_host_notch: %0d applies with another generation pending", other_generation);
    errors += axil.errors + mem.protocol_errors;
    $display("top_host_notch: %0d checks", checks);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
