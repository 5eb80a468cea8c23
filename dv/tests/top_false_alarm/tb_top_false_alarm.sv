// False-alarm top-level test

module tb_top_false_alarm;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam int Region = 2;
  localparam int StartMs = 2;

  bul_tb_harness #(.MaxCycles(64'd16_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_ring_scoreboard result_board;
  string build_dir;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_false_alarm: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  initial begin
    bit ok;
    bit [31:0] time_tag;
    int fd, factor, bins_low, bins_high, expected_count, seen_count, search_records;
    int k_ms, blocks, segments;
    command_t command;
    search_cfg_t cfg;
    assist_entry_t assist[32];
    result_record_t expected[$];
    u_harness.wait_selected();
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/test/top_false_alarm";

    // Take the coherent length and block count, K = 1 and N = 2 unless a variant sets them
    if (!$value$plusargs("k_ms=%d", k_ms)) k_ms = 1;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 2;
    segments = (k_ms * blocks + 4 + 7) / 8;
    fd = $fopen({build_dir, "/stats.json.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%d %d %d", factor, bins_low, bins_high) != 3) begin
      $display("ERROR top_false_alarm: no chi-square prediction in %s", build_dir);
      $display("TEST FAILED");
      $finish;
    end
    $fclose(fd);
    $display(
        "top_false_alarm: K = %0d ms, N = %0d, threshold factor %0d/256, %0d to %0d bins of 96 may alarm",
        k_ms, blocks, factor, bins_low, bins_high);

    fe = new(u_harness.fe_if, 64'd4242);
    fe.start_gap = 400;
    ref_model = new();
    ref_model.configure_dfe(1'b0, 32'h4000_0000, 5);
    axil = new(u_harness.axil_if, 64'd41);
    mem = new(u_harness.axi_if, 64'd42);
    host = new(axil, mem, 64'd43);
    result_board = new("result ring", RecordResult);
    axil.idle();
    fork
      mem.run();
      fe.run();
    join_none
    u_harness.reset();
    clocks(2);
    axil.max_delay = 0;
    axil.write(host.RegDfeControl, 32'h0000_0500);
    axil.max_delay = 3;
    check(fe.sample_index == 0, "front-end samples arrived before the DFE was configured");

    // Capture noise alone and search three PRNs cold over 32 kHz
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 7);
    fork
      host.consume(host.RingResult);
    join_none
    if ($test$plusargs("backdoor"))
      host.region_command(Region, 8, segments, RegionCmdSnapshot, u_harness.BackdoorParkMs);
    else host.region_command(Region, 8, segments, RegionCmdSnapshot, 32'(StartMs));
    cfg = '0;
    cfg.threshold_factor = 16'(factor);
    cfg.cold_range_hz = 16000;
    foreach (assist[p]) assist[p] = '0;
    axil.write(16'h0800, 32'(factor));
    axil.write(16'h0808, 32'd16000);
    axil.write(host.RegCommit, 32'd9);
    if ($test$plusargs("backdoor")) begin
      logic [63:0] words[$];
      words.delete();
      $display("top_false_alarm: filling the region by backdoor");
      while (fe.sample_index < (longint'(StartMs) + 8 * segments + 1) * 16368 + 64)
      void'(fe.next_sample());
      ref_model.consume(fe.produced);
      for (int w = 0; w < 1024 * segments; w++) words.push_back(ref_model.region_word(StartMs, w));
      u_harness.backdoor_region(Region, 32'(StartMs), words);
    end else begin
      host.wait_region(Region, RegionValid, 1500000 * segments, ok);
      check(ok, "region did not become valid");
    end
    axil.read(host.region_reg(Region, 16'h10), time_tag);
    ref_model.consume(fe.produced);
    check(ref_model.load_region(StartMs, segments), "reference capture is short");

    command = '0;
    command.opcode = CmdSearchCold;
    command.command_id = 16'h0FA1;
    command.prn_mask = 32'h0000_0E00;
    command.search_region = RegionW'(Region);
    command.verify_region = RegionW'(Region);
    command.verify_enable = 1;
    command.search_length_ms = 16'(k_ms * blocks);
    command.verify_start_ms = 16'(k_ms * blocks + 2);
    command.verify_length_ms = 2;
    command.k_ms = 8'(k_ms);
    command.n = 8'(blocks);
    command.verify_k_ms = 1;
    command.verify_n = 2;
    host.push_command(command);
    ref_model.search.run_command(command, cfg, assist, 16'd9, time_tag, expected);
    expected_count = 0;
    search_records = 0;
    foreach (expected[r])
    if (expected[r].phase == 2'd0) begin
      expected_count += expected[r].detected;
      search_records++;
    end
    $display("top_false_alarm: reference model predicts %0d records, %0d bins above threshold",
             expected.size(), expected_count);
    check(search_records == 96, "grid is not 96 bins");

    host.wait_records(host.RingResult, expected.size(), 3000000 + 250000 * k_ms * blocks);
    check(host.received[host.RingResult].size() == expected.size(), $sformatf(
          "%0d records, expected %0d", host.received[host.RingResult].size(), expected.size()));
    seen_count = 0;
    foreach (host.received[host.RingResult][r]) begin
      result_record_t seen;
      seen = result_record_t'(host.received[host.RingResult][r]);
      if (seen.phase == 2'd0) seen_count += seen.detected;
      void'(result_board.check_header(host.received[host.RingResult][r]));
      if (r < expected.size())
        result_board.compare(host.received[host.RingResult][r], record_t'(expected[r]), $sformatf(
                             "result record %0d", r));
    end

    // Compare the alarm counts with the specified window
    check(expected_count >= bins_low && expected_count <= bins_high, $sformatf(
          "reference model alarms in %0d bins, outside %0d to %0d",
          expected_count,
          bins_low,
          bins_high
          ));
    check(seen_count >= bins_low && seen_count <= bins_high, $sformatf(
          "block alarms in %0d bins, outside %0d to %0d", seen_count, bins_low, bins_high));
    $display("top_false_alarm: %0d of 96 bins alarmed, reference %0d, window %0d to %0d",
             seen_count, expected_count, bins_low, bins_high);

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_false_alarm: %0d checks, %0d records matched", checks, result_board.matched);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
