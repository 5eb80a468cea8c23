// Directed acquisition top-level test

module tb_top_acq;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [1:0] Slverr = 2'b10;
  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [31:0] CaptureBase = 32'h0010_0000;
  localparam int Region = 1;

  bul_tb_harness #(.MaxCycles(64'd8_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  int errors = 0;
  int checks = 0;
  longint region_ms = 2;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_acq: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Reset the block and the models, then read in the first clock after it
  task automatic reset_block(bit asynchronous);
    host.consumer_run = '{0, 0, 0, 0};
    if (asynchronous) u_harness.reset_async(6);
    else u_harness.reset(6);
    ref_model.reset();
    host.forget_rings();
    axil.max_delay = 0;
    axil.expect_read(host.RegId, 32'h4255_4C47, '1, "ID in the first clock after reset");
    axil.write(host.RegDfeControl, 32'(scenario.requant_shift) << 8);
    axil.max_delay = 3;
    check(fe.samples_since_reset == 0, "samples arrived before the DFE was configured");
    for (int r = 0; r < 4; r++)
      axil.expect_read(host.region_reg(r, 16'h0C), 32'h0, '1, "REGION_STATUS after reset");
  endtask

  task automatic start_rings();
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 4);
    result_board.restart();
    host.received[host.RingResult].delete();
    fork
      host.consume(host.RingResult);
    join_none
  endtask

  function automatic command_t capture_out(bit [15:0] id, int words);
    command_t command;
    command = '0;
    command.opcode = CmdCaptureOut;
    command.command_id = id;
    command.search_region = RegionW'(Region);
    command.capture_words = 32'(words);
    command.capture_address = 64'(CaptureBase);
    return command;
  endfunction

  function automatic command_t cold_search(bit [15:0] id, int blocks);
    command_t command;
    command = '0;
    command.opcode = CmdSearchCold;
    command.command_id = id;
    command.prn_mask = 32'h0000_0040;
    command.search_region = RegionW'(Region);
    command.verify_region = RegionW'(Region);
    command.verify_enable = 1;
    command.search_start_ms = 0;
    command.search_length_ms = 4;
    command.verify_start_ms = 4;
    command.verify_length_ms = 4;
    command.k_ms = 1;
    command.n = 8'(blocks);
    command.verify_k_ms = 1;
    command.verify_n = 1;
    return command;
  endfunction

  // Wait for the next result record with a given command and return it
  task automatic wait_result(bit [15:0] id, bit last, int max_clocks, output result_record_t record,
                             output bit found);
    int waited = 0;
    found = 0;
    while (waited < max_clocks) begin
      foreach (host.received[host.RingResult][r]) begin
        record = result_record_t'(host.received[host.RingResult][r]);
        if (record.command_id == id && (!last || record.last_of_command)) begin
          found = 1;
          return;
        end
      end
      clocks(500);
      waited += 500;
    end
  endtask

  // Compare the first words of the region in host memory with the reference
  function automatic int compare_capture(int words);
    int mismatches = 0;
    for (int w = 0; w < words; w++) begin
      bit [63:0] expected, seen;
      expected = ref_model.region_word(region_ms, w);
      seen = mem.read_word(CaptureBase + 32'(w * 8));
      if (seen !== expected) begin
        mismatches++;
        if (mismatches <= 3)
          $display("ERROR top_acq: capture word %0d is %016h, expected %016h", w, seen, expected);
      end
    end
    return mismatches;
  endfunction

  task automatic capture_region(output bit ok);
    host.region_command(Region, 4, 1, RegionCmdSnapshot, 32'(region_ms));
    host.wait_region(Region, RegionValid, 1500000, ok);
    check(ok, "region did not become valid");
    ref_model.consume(fe.produced);
    check(ref_model.load_region(region_ms, 1), "reference capture is short");
  endtask

  initial begin
    bit ok, found;
    bit [31:0] value;
    result_record_t record;
    u_harness.wait_selected();
    fe = new(u_harness.fe_if, 64'd77);
    ref_model = new();
    scenario = new(fe, ref_model);
    scenario.default_scenario();
    fe.start_gap = 400;
    axil = new(u_harness.axil_if, 64'd31);
    mem = new(u_harness.axi_if, 64'd32);
    host = new(axil, mem, 64'd33);
    result_board = new("result ring", RecordResult);
    ref_model.configure_dfe(fe.three_bit, scenario.if_freq, scenario.requant_shift);
    axil.idle();
    fork
      mem.run();
      fe.run();
    join_none
    reset_block(0);

    // Reset in the middle of a capture
    $display("top_acq: reset during capture");
    host.region_command(Region, 4, 1, RegionCmdSnapshot, 32'd1);
    clocks(3 * 98208);
    axil.read(host.region_reg(Region, 16'h0C), value);
    check(value[1:0] == 2'(RegionCapturing), $sformatf(
          "region state %0d before the reset", value[1:0]));
    reset_block(1);

    // Capture and stream the region out, first with a bus error
    $display("top_acq: capture-out with an error response, then without");
    start_rings();
    capture_region(ok);
    mem.add_error(1, Slverr, 5, CaptureBase, 32'hFFF0_0000);
    host.push_command(capture_out(16'h0C01, 1024));
    wait_result(16'h0C01, 1, 600000, record, found);
    check(found && record.header.flags == 8'(ResultBusError), $sformatf(
          "capture-out with a bus error gave status %0d", record.header.flags));
    host.push_command(capture_out(16'h0C02, 1024));
    wait_result(16'h0C02, 1, 600000, record, found);
    check(found && record.header.flags == 8'(ResultOk), $sformatf(
          "capture-out gave status %0d", record.header.flags));
    check(compare_capture(1024) == 0, "captured region differs from the reference");

    // Refuse a search without a verification span before it owns anything
    begin
      command_t command;
      command = cold_search(16'h5A00, 1);
      command.verify_enable = 0;
      host.push_command(command);
      wait_result(16'h5A00, 1, 200000, record, found);
      check(found && record.header.flags == 8'(ResultNoVerifySpan), $sformatf(
            "search without a verification span gave status %0d", record.header.flags));
      axil.read(host.region_reg(Region, 16'h0C), value);
      check(value[1:0] == 2'(RegionValid) && value[6:4] == 0, $sformatf(
            "region state %0d owners %0d after the refused search", value[1:0], value[6:4]));
    end

    // Abort a search and time the release of the region
    $display("top_acq: abort in mid-search");
    axil.write(16'h0808, 32'd10000);
    axil.write(16'h0800, 32'h0000_0400);
    axil.write(host.RegCommit, 32'd6);
    host.push_command(cold_search(16'h5A01, 4));
    begin
      int waited = 0;
      do begin
        axil.read(host.region_reg(Region, 16'h0C), value);
        waited++;
      end while (value[1:0] != 2'(RegionOwned) && waited < 20000);
      check(value[1:0] == 2'(RegionOwned), "search never owned the region");
    end
    clocks(60000);
    begin
      longint start, released;
      axil.max_delay = 0;
      axil.write(host.RegAbort, 32'h1);
      start = u_harness.cycle;
      do
      axil.read(host.region_reg(Region, 16'h0C), value);
      while (value[1:0] == 2'(RegionOwned) && u_harness.cycle - start < 20000);
      released = u_harness.cycle - start;
      axil.max_delay = 3;
      check(value[1:0] == 2'(RegionValid) && value[6:4] == 0, $sformatf(
            "region state %0d owners %0d after the abort", value[1:0], value[6:4]));
      check(released <= 8192, $sformatf("region released %0d clocks after the abort", released));
      $display("top_acq: region released within %0d clocks of the abort write", released);
    end
    wait_result(16'h5A01, 1, 200000, record, found);
    check(found && record.header.flags == 8'(ResultAborted), $sformatf(
          "aborted search ended with status %0d", record.header.flags));
    axil.read(host.RegIrqStatus, value);
    check(value[13], "abort-done interrupt bit not set");

    // Refuse a capture on an owned region, and fail one result write
    $display("top_acq: capture refused on an owned region, result write error");
    axil.write(host.RegIrqStatus, 32'h3FFF);
    mem.add_error(1, Slverr, 2, ResultBase, 32'hFFFF_0000);
    host.push_command(cold_search(16'h5A02, 1));
    begin
      int waited = 0;
      do begin
        axil.read(host.region_reg(Region, 16'h0C), value);
        waited++;
      end while (value[1:0] != 2'(RegionOwned) && waited < 20000);
    end
    host.region_command(Region, 4, 1, RegionCmdSnapshot, 32'd0);
    axil.read(host.region_reg(Region, 16'h0C), value);
    check(value[8] && value[1:0] == 2'(RegionOwned), $sformatf(
          "capture on an owned region: REGION_STATUS %03h", value));
    axil.read(host.RegIrqStatus, value);
    check(value[11], "capture-refused interrupt bit not set");
    begin
      int waited = 0;
      do begin
        clocks(2000);
        axil.read(host.ring_reg(host.RingResult, 16'h18), value);
        waited += 2000;
      end while (!value[0] && waited < 1500000);
      check(value == 32'h5, $sformatf("result ring STATUS %08h after SLVERR, expected 5", value));
    end
    clocks(200000);
    host.restart_ring(host.RingResult);
    begin
      int waited = 0;
      do begin
        clocks(2000);
        axil.read(host.region_reg(Region, 16'h0C), value);
        waited += 2000;
      end while (value[1:0] != 2'(RegionValid) && waited < 1500000);
      check(value[1:0] == 2'(RegionValid), "region not released after the search");
    end
    clocks(20000);
    host.service(host.RingResult);
    foreach (host.received[host.RingResult][r])
    void'(result_board.check_header(host.received[host.RingResult][r]));
    begin
      bit [31:0] next_sequence;
      axil.read(host.ring_reg(host.RingResult, 16'h20), next_sequence);
      axil.read(host.ring_reg(host.RingResult, 16'h1C), value);
      result_board.check_drops(longint'(value), longint'(next_sequence));
    end
    check(value > 0, "result ring error dropped nothing");
    $display("top_acq: %0d result records, %0d dropped", host.received[host.RingResult].size(),
             value);

    // The refused capture left the samples in place
    host.push_command(capture_out(16'h0C03, 256));
    wait_result(16'h0C03, 1, 600000, record, found);
    check(found && record.header.flags == 8'(ResultOk), "capture-out after the refusal failed");
    check(compare_capture(256) == 0, "region changed after a refused capture");

    // Reset while the capture-out DMA runs
    $display("top_acq: reset during capture-out");
    mem.ready_percent = 25;
    mem.keep_after_reset = 1;
    host.push_command(capture_out(16'h0C04, 1024));
    begin
      int waited = 0;
      int first_burst;
      first_burst = mem.write_bursts;
      while (mem.write_bursts < first_burst + 30 && waited < 600000) begin
        clocks(10);
        waited += 10;
      end
    end
    check(u_harness.axi_if.wvalid || mem.outstanding() > 0, "no capture-out write in flight");
    reset_block(1);
    clocks(300);
    mem.keep_after_reset = 0;
    mem.ready_percent = 70;
    axil.expect_read(host.ring_reg(host.RingResult, 16'h10), 32'h0, '1, "PRODUCER after reset");
    start_rings();
    capture_region(ok);
    host.push_command(capture_out(16'h0C05, 128));
    wait_result(16'h0C05, 1, 600000, record, found);
    check(found && record.header.flags == 8'(ResultOk), "capture-out after the reset failed");
    check(compare_capture(128) == 0, "capture after the reset differs from the reference");

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_acq: %0d checks, %0d write and %0d read bursts, %0d error responses", checks,
             mem.write_bursts, mem.read_bursts, mem.error_responses);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
