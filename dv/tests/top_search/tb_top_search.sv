// Search top-level test

module tb_top_search;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [63:0] FeSeed = 64'd2024;
  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [31:0] CaptureBase = 32'h0010_0000;

  bul_tb_harness #(.MaxCycles(64'd9_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  string build_dir;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_search: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Write the search bank from the scenario and commit it
  task automatic write_search_bank(bit [15:0] generation);
    int p;
    axil.write(16'h0800, 32'(scenario.cfg.threshold_factor));
    axil.write(16'h0804, 32'(scenario.cfg.fine_step_hz) | (32'(scenario.cfg.fine_steps) << 16));
    axil.write(16'h0808, 32'(scenario.cfg.cold_range_hz));
    p = scenario.target_prn - 1;
    axil.write(16'h1000 + 16'(p * 16), {
               scenario.assist[p].doppler_half_width_hz, scenario.assist[p].doppler_center_hz});
    axil.write(
        16'h1004 + 16'(p * 16),
        (32'(scenario.assist[p].code_half_width) << 16) | 32'(scenario.assist[p].code_center));
    axil.write(16'h1008 + 16'(p * 16), 32'(scenario.assist[p].enable));
    axil.write(host.RegCommit, 32'(generation));
  endtask

  // Stream the region to host memory and compare it word by word
  task automatic check_capture_out();
    command_t command;
    result_record_t record;
    int words, mismatches;
    words = 1024 * scenario.num_segments;
    command = '0;
    command.opcode = CmdCaptureOut;
    command.command_id = 16'h0C01;
    command.search_region = RegionW'(scenario.region);
    command.capture_words = 32'(words);
    command.capture_address = 64'(CaptureBase);
    host.push_command(command);
    host.wait_records(host.RingResult, 1, 400000);
    check(host.received[host.RingResult].size() == 1, "no capture-out result record");
    if (host.received[host.RingResult].size() == 0) return;
    record = result_record_t'(host.received[host.RingResult][0]);
    check(
        record.header.flags == 8'(ResultOk) && record.last_of_command
          && record.command_id == 16'h0C01,
        $sformatf(
        "capture-out record status %0d command %04h", record.header.flags, record.command_id));
    mismatches = 0;
    for (int w = 0; w < words; w++) begin
      bit [63:0] expected, seen;
      expected = ref_model.region_word(scenario.start_ms, w);
      seen = mem.read_word(CaptureBase + 32'(w * 8));
      if (seen !== expected) begin
        mismatches++;
        if (mismatches <= 5)
          $display(
              "ERROR top_search: capture word %0d is %016h, expected %016h", w, seen, expected
          );
      end
    end
    check(mismatches == 0, $sformatf("%0d of %0d captured words differ", mismatches, words));
    $display("top_search: capture-out of %0d words compared, %0d differ", words, mismatches);
  endtask

  // Run the search and compare every record with the reference model
  task automatic check_search(bit [31:0] time_tag);
    result_record_t expected[$];
    int first;
    int float_doppler, float_cell;
    real ratio;
    first = host.received[host.RingResult].size();
    host.push_command(scenario.command);
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, 16'd5, time_tag,
                                 expected);
    $display("top_search: reference model predicts %0d result records", expected.size());
    host.wait_records(host.RingResult, first + expected.size(), 2000000);
    check(host.received[host.RingResult].size() == first + expected.size(), $sformatf(
          "%0d search records, expected %0d",
          host.received[host.RingResult].size() - first,
          expected.size()
          ));
    for (
        int r = 0; r < expected.size() && first + r < host.received[host.RingResult].size(); r++
    ) begin
      result_record_t seen;
      seen = result_record_t'(host.received[host.RingResult][first+r]);
      $display(
          "top_search: bin %0d %0d Hz floor %0d peak %0d at cell %0d, expected floor %0d peak %0d at %0d",
          seen.bin_slot, $signed(seen.doppler_hz), seen.floor, seen.peaks[0].peak.power,
          seen.peaks[0].peak.code_cell, expected[r].floor, expected[r].peaks[0].peak.power,
          expected[r].peaks[0].peak.code_cell);
      result_board.compare(host.received[host.RingResult][first+r], record_t'(expected[r]),
                           $sformatf("result record %0d", r));
    end

    // Compare the block and the reference prediction with NumPy and with the truth
    check(scenario.read_float(build_dir, float_doppler, float_cell, ratio),
          "float search result missing");
    begin
      result_record_t target_records[$];
      foreach (expected[r])
      if (int'(expected[r].prn) == scenario.target_prn - 1) target_records.push_back(expected[r]);
      errors += scenario.check_against_float(
          target_records, float_doppler, float_cell, "reference"
      );
    end
    begin
      result_record_t seen_records[$];
      for (int r = first; r < host.received[host.RingResult].size(); r++) begin
        result_record_t seen;
        seen = result_record_t'(host.received[host.RingResult][r]);
        if (int'(seen.prn) == scenario.target_prn - 1) seen_records.push_back(seen);
      end
      errors += scenario.check_against_float(seen_records, float_doppler, float_cell, "block");
    end
    begin
      real truth, distance;
      truth = scenario.expected_cell(0);
      distance = real'(float_cell) - truth;
      if (distance > 1024.0) distance -= 2048.0;
      if (distance < -1024.0) distance += 2048.0;
      check(distance <= 1.5 && distance >= -1.5, $sformatf(
            "float best cell %0d is %0.2f cells from the truth %0.2f", float_cell, distance, truth
            ));
    end
  endtask

  // Place a strong PRN 7 whose peak drifts across the code wrap during a 28 ms dwell. At
  // 19 kHz the code Doppler moves the peak by 0.59 cell by the last block, so only the last
  // block is accumulated with a cell offset of 1.
  function automatic void wrap_scenario();
    bul_sat sat;
    real start_cell;
    fe.sats.delete();
    fe.jammer_jn_db = -200.0;
    fe.pulse_period = 0;
    sat = new(7, 0.0, 19000.0, 50.0);
    fe.add_sat(sat);
    scenario.num_segments = 5;
    start_cell = scenario.expected_cell(0);
    sat.code_delay_chips = (0.25 - start_cell) * 1023.0 / 2048.0;
    if (sat.code_delay_chips < 0.0) sat.code_delay_chips += 1023.0;
    scenario.cfg.fine_steps = 1;
    scenario.cfg.fine_step_hz = 0;
    scenario.assist[6].doppler_center_hz = 16'sd19000;
    scenario.assist[6].doppler_half_width_hz = 0;
    scenario.assist[6].code_center = 0;
    scenario.assist[6].code_half_width = 32;
    scenario.command.command_id = 16'h0C0A;
    scenario.command.search_length_ms = 28;
    scenario.command.verify_start_ms = 28;
    scenario.command.verify_length_ms = 8;
    scenario.command.k_ms = 4;
    scenario.command.n = 7;
    scenario.command.verify_k_ms = 4;
    scenario.command.verify_n = 2;
    $display("top_search: PRN 7 at %0.1f Hz, cell %0.2f at the region start", sat.doppler_hz,
             scenario.expected_cell(0));
  endfunction

  // Check that the wrap stimulus accumulates only its last block with a cell offset of 1
  function automatic void check_wrap_offsets();
    longint code_doppler;
    int blocks, k_ms, last, earlier;
    code_doppler = bul_ref_search::e_of(19000);
    blocks = int'(scenario.command.n);
    k_ms = int'(scenario.command.k_ms);
    last = int'(((longint'((blocks - 1) * k_ms) * code_doppler + (1 << 20)) >>> 21) & 2047);
    earlier = int'(((longint'((blocks - 2) * k_ms) * code_doppler + (1 << 20)) >>> 21) & 2047);
    $display("top_search: cell offset %0d in block %0d and %0d in the last block", earlier,
             blocks - 2, last);
    check(last == 1 && earlier == 0,
          "the wrap stimulus does not move the peak by one cell in its last block");
  endfunction

  initial begin
    bit ok;
    bit [31:0] value;
    u_harness.wait_selected();
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/test/top_search";
    fe = new(u_harness.fe_if, FeSeed);
    ref_model = new();
    scenario = new(fe, ref_model);
    scenario.default_scenario();

    // Switch to 3-bit input and a cold search of two PRNs when asked
    if ($test$plusargs("three_bit")) fe.three_bit = 1;
    if ($test$plusargs("cold")) begin
      scenario.command.opcode = CmdSearchCold;
      scenario.command.command_id = 16'h0C07;
      scenario.command.prn_mask = (32'h1 << 6) | (32'h1 << 18);
      scenario.cfg.cold_range_hz = 3000;
      scenario.cfg.fine_steps = 2;
      scenario.cfg.fine_step_hz = 500;
    end
    if ($test$plusargs("wrap")) begin
      wrap_scenario();
      check_wrap_offsets();
    end
    fe.start_gap = 400;

    // Write the expected capture for the float search and stop
    if ($test$plusargs("gen_search")) begin
      void'(scenario.prepare());
      scenario.write_files(build_dir);
      $display("top_search: wrote the capture for the float search");
      $finish;
    end

    axil = new(u_harness.axil_if, 64'd21);
    mem = new(u_harness.axi_if, 64'd22);
    host = new(axil, mem, 64'd23);
    result_board = new("result ring", RecordResult);
    axil.idle();
    ref_model.configure_dfe(fe.three_bit, scenario.if_freq, scenario.requant_shift);
    fork
      mem.run();
      fe.run();
    join_none
    u_harness.reset();
    clocks(2);

    // Configure the DFE before the first sample arrives
    axil.max_delay = 0;
    axil.write(host.RegDfeControl, (32'(scenario.requant_shift) << 8) | 32'(fe.three_bit));
    axil.write(host.RegIfFreq, scenario.if_freq);
    axil.max_delay = 3;
    check(fe.sample_index == 0, "front-end samples arrived before the DFE was configured");
    $display("top_search: DFE configured, capturing region %0d from ms %0d", scenario.region,
             scenario.start_ms);
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 5);
    fork
      host.consume(host.RingResult);
    join_none
    if ($test$plusargs("backdoor")) begin
      logic [63:0] words[$];
      words.delete();
      $display("top_search: filling the region by backdoor");
      host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                          RegionCmdSnapshot, u_harness.BackdoorParkMs);
      write_search_bank(16'd5);
      check(scenario.prepare(), "reference capture is short");
      for (int w = 0; w < 1024 * scenario.num_segments; w++)
      words.push_back(ref_model.region_word(scenario.start_ms, w));
      u_harness.backdoor_region(scenario.region, 32'(scenario.start_ms), words);
    end else begin
      host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                          RegionCmdSnapshot, 32'(scenario.start_ms));
      write_search_bank(16'd5);
      host.wait_region(scenario.region, RegionValid,
                       int'(scenario.samples_needed() / 16368 + 2) * 98208, ok);
      check(ok, "region did not become valid");
    end
    axil.read(host.region_reg(scenario.region, 16'h10), value);
    check(value == 32'(scenario.start_ms), $sformatf(
          "region time tag %0d, expected %0d", value, scenario.start_ms));
    ref_model.consume(fe.produced);
    check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
          "reference capture is short");
    $display("top_search: region valid at ms %0d", ref_model.complete_ms());

    check_capture_out();
    check_search(value);

    // Check that the command released its regions
    begin
      region_state_e state;
      int owners;
      bit refused;
      host.region_status(scenario.region, state, owners, refused);
      check(state == RegionValid && owners == 0, $sformatf(
            "region state %0d owners %0d after the search", state, owners));
    end

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_search: %0d checks, %0d records matched, %0d reference frames", checks,
             result_board.matched, ref_model.search.frames);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
