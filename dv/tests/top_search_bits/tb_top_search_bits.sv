// High-sensitivity search top-level test

module tb_top_search_bits;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam int Prn = 12;
  localparam int LongPrn = 21;
  localparam int StartMs = 2;
  localparam real PowerToleranceDb = 1.0;
  localparam real CellTolerance = 1.5;

  bul_tb_harness #(.MaxCycles(64'd24_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  string build_dir;
  string mode;
  bit model_only;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_search_bits: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Search one bin at the truth with a whole code period and a 20 ms block
  function automatic void place_search(real cn0, bit data);
    bul_sat sat;
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    sat = new(Prn, 402.6, 1200.0, cn0);
    sat.carrier_phase_cycles = 0.2;
    if (data) begin
      // Alternate the bits and end one 5 ms into the first block, which cancels half the
      // amplitude without wipe-off
      sat.data_bits = '{0, 1, 0, 1};
      sat.data_enable = 1;
      sat.data_offset_ms = StartMs + 5;
    end
    fe.add_sat(sat);
    scenario.target_prn = Prn;
    scenario.region = 1;
    scenario.first_segment = 4;
    scenario.num_segments = 3;
    scenario.start_ms = StartMs;
    scenario.cfg = '0;
    scenario.cfg.threshold_factor = 16'd2358;  // exponential factor 9.21 for 10^-4 per cell, N = 1
    scenario.cfg.fine_steps = 1;
    scenario.cfg.max_candidates = 3'd1;
    scenario.cfg.check_margin = 8'd24;
    scenario.cfg.leak_margin = 8'd24;
    scenario.cfg.verify_margin = 8'd30;
    scenario.cfg.verify_step_hz = 16'd25;
    scenario.cfg.verify_steps = 4'd2;
    foreach (scenario.assist[p]) scenario.assist[p] = '0;
    scenario.assist[Prn-1].enable = 1;
    scenario.assist[Prn-1].doppler_center_hz = 16'sd1200;
    scenario.assist[Prn-1].code_center = CellW'(int'(scenario.expected_cell(0)));
    scenario.assist[Prn-1].code_half_width = CellW'(1024);
    scenario.command = '0;
    scenario.command.opcode = CmdSearchAssisted;
    scenario.command.prn_mask = 32'h1 << (Prn - 1);
    scenario.command.search_region = RegionW'(scenario.region);
    scenario.command.verify_region = RegionW'(scenario.region);
    scenario.command.verify_enable = 1;
    scenario.command.search_length_ms = 20;
    scenario.command.k_ms = 20;
    scenario.command.n = 1;
    scenario.command.verify_start_ms = 20;
    scenario.command.verify_length_ms = 4;
    scenario.command.verify_k_ms = 4;
    scenario.command.verify_n = 1;
  endfunction

  // Fill the 128 ms buffer with one satellite of the strongest input, with data bits. Its code
  // Doppler carries the peak from cell 0.3 to about cell 1 over the span.
  function automatic void place_long();
    bul_sat sat;
    real start_cell;
    place_search(80.0, 0);
    fe.sats.delete();
    sat = new(LongPrn, 0.0, 5000.0, 80.0);
    sat.carrier_phase_cycles = 0.7;
    sat.random_bits(fe.rng, 8);
    sat.data_offset_ms = StartMs + 3;
    fe.add_sat(sat);
    scenario.target_prn = LongPrn;
    scenario.region = 0;
    scenario.first_segment = 0;
    scenario.num_segments = 16;
    start_cell = scenario.expected_cell(0);
    sat.code_delay_chips = (0.3 - start_cell) * 1023.0 / 2048.0;
    if (sat.code_delay_chips < 0.0) sat.code_delay_chips += 1023.0;
    scenario.assist[Prn-1] = '0;
    scenario.assist[LongPrn-1].enable = 1;
    scenario.assist[LongPrn-1].doppler_center_hz = 16'sd5000;
    scenario.assist[LongPrn-1].code_center = CellW'(0);
    scenario.assist[LongPrn-1].code_half_width = CellW'(1024);
    scenario.command.prn_mask = 32'h1 << (LongPrn - 1);
    scenario.command.search_region = RegionW'(scenario.region);
    scenario.command.verify_region = RegionW'(scenario.region);
    scenario.command.verify_start_ms = 120;
    scenario.command.verify_length_ms = 8;
    scenario.command.verify_k_ms = 8;
    scenario.command.verify_n = 1;
    long_command(0);
  endfunction

  // Search the 120 ms span in six 20 ms blocks, or in one block of 120 ms with the host bits
  function automatic void long_command(bit coherent);
    scenario.command.search_length_ms = 120;
    scenario.command.k_ms = coherent ? 8'd120 : 8'd20;
    scenario.command.n = coherent ? 8'd1 : 8'd6;
  endfunction

  // Return the search record's strongest peak over its floor in dB
  function automatic real peak_db(result_record_t record);
    return 10.0 * $log10(real'(record.peaks[0].peak.power) / real'(record.floor + 1));
  endfunction

  // Return the cyclic distance of a cell from the truth
  function automatic real cell_distance(int code_cell, real truth);
    real distance;
    distance = real'(code_cell) - truth;
    distance -= 2048.0 * $floor((distance + 1024.0) / 2048.0);
    return distance < 0.0 ? -distance : distance;
  endfunction

  // Run one command on the capture, compare its records and return its search record
  task automatic run_command(bit [15:0] command_id, bit [15:0] generation, bit [31:0] time_tag,
                             bit check_saturation, output result_record_t search_record);
    result_record_t expected[$];
    int first;
    scenario.command.command_id = command_id;
    if (model_only) ref_model.search.databits = scenario.databits;
    else scenario.write_bank(host, generation);
    ref_model.search.largest_sum = 0;
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, generation,
                                 time_tag, expected);

    // Take the reference model's search record when no block runs
    if (model_only) begin
      search_record = expected[0];
      $display(
          "top_search_bits: command %04h, reference model alone, %0d records, peak %0d at cell %0d over floor %0d (%0.2f dB), largest sum component %0d",
          command_id, expected.size(), search_record.peaks[0].peak.power,
          search_record.peaks[0].peak.code_cell, search_record.floor, peak_db(search_record),
          ref_model.search.largest_sum);
      return;
    end
    first = host.received[host.RingResult].size();
    host.push_command(scenario.command);
    scenario.wait_last(host, first, 3_000_000);
    check(host.received[host.RingResult].size() == first + expected.size(), $sformatf(
          "command %04h: %0d records, expected %0d",
          command_id,
          host.received[host.RingResult].size() - first,
          expected.size()
          ));
    search_record = '0;
    for (int r = first; r < host.received[host.RingResult].size(); r++) begin
      result_record_t seen;
      seen = result_record_t'(host.received[host.RingResult][r]);
      if (r - first < expected.size())
        result_board.compare(host.received[host.RingResult][r], record_t'(expected[r-first]),
                             $sformatf("command %04h record %0d", command_id, r - first));
      if (check_saturation)
        check(!seen.saturated, $sformatf("command %04h record %0d saturated", command_id, r - first
              ));
      if (r == first) search_record = seen;
    end
    foreach (expected[r])
      if (check_saturation)
        check(!expected[r].saturated, $sformatf(
              "command %04h: reference record %0d saturated", command_id, r));
    $display(
        "top_search_bits: command %04h, %0d records, peak %0d at cell %0d over floor %0d (%0.2f dB), largest sum component %0d",
        command_id, expected.size(), search_record.peaks[0].peak.power,
        search_record.peaks[0].peak.code_cell, search_record.floor, peak_db(search_record),
        ref_model.search.largest_sum);
  endtask

  // Compare a search record's peak with the float search of the same capture
  function automatic void check_float(result_record_t record, string file, string name, real truth,
                                      output real float_db);
    int  float_cell;
    real ratio;
    float_db = 0.0;
    if (!scenario.read_probe({build_dir, "/", file}, 0, float_cell, ratio)) begin
      check(0, $sformatf("%s: no float probe in %s", name, file));
      return;
    end
    float_db = 10.0 * $log10(ratio);
    $display(
        "top_search_bits: %s: peak %0.2f dB over the floor at cell %0d, float %0.2f dB at cell %0d",
        name, peak_db(record), record.peaks[0].peak.code_cell, float_db, float_cell);
    check(cell_distance(int'(record.peaks[0].peak.code_cell), truth) <= CellTolerance, $sformatf(
          "%s: peak cell %0d is not at the truth %0.2f", name, record.peaks[0].peak.code_cell, truth
          ));
    check(peak_db(record) - float_db <= PowerToleranceDb && float_db - peak_db(record
          ) <= PowerToleranceDb, $sformatf(
          "%s: peak %0.2f dB differs from the float search's %0.2f dB by more than %0.1f dB",
          name,
          peak_db(
              record
          ),
          float_db,
          PowerToleranceDb
          ));
  endfunction

  // Start the block and the host, capture the region and return its time tag
  task automatic capture(output bit [31:0] time_tag);
    bit ok;
    axil = new(u_harness.axil_if, 64'd51);
    mem = new(u_harness.axi_if, 64'd52);
    host = new(axil, mem, 64'd53);
    result_board = new("result ring", RecordResult);
    axil.idle();
    ref_model.configure_dfe(fe.three_bit, scenario.if_freq, scenario.requant_shift);
    fork
      mem.run();
      fe.run();
    join_none
    u_harness.reset();
    clocks(2);
    axil.max_delay = 0;
    axil.write(host.RegDfeControl, (32'(scenario.requant_shift) << 8) | 32'(fe.three_bit));
    axil.write(host.RegIfFreq, scenario.if_freq);
    axil.max_delay = 3;
    check(fe.sample_index == 0, "front-end samples arrived before the DFE was configured");
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 6);
    fork
      host.consume(host.RingResult);
    join_none

    // Capture the region and give the reference model its samples
    if ($test$plusargs("backdoor")) begin
      logic [63:0] words[$];
      words.delete();
      $display("top_search_bits: filling the region by backdoor");
      host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                          RegionCmdSnapshot, u_harness.BackdoorParkMs);
      check(scenario.prepare(), "reference capture is short");
      for (int w = 0; w < 1024 * scenario.num_segments; w++)
      words.push_back(ref_model.region_word(scenario.start_ms, w));
      u_harness.backdoor_region(scenario.region, 32'(scenario.start_ms), words);
    end else begin
      host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                          RegionCmdSnapshot, 32'(scenario.start_ms));
      host.wait_region(scenario.region, RegionValid,
                       int'(scenario.samples_needed() / 16368 + 2) * 98208, ok);
      check(ok, "region did not become valid");
    end
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    ref_model.consume(fe.produced);
    check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
          "reference capture is short");
    $display("top_search_bits: region valid at ms %0d", ref_model.complete_ms());
  endtask

  initial begin
    bit [31:0] time_tag;
    real truth;
    u_harness.wait_selected();
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/test/top_search_bits";
    if (!$value$plusargs("mode=%s", mode)) mode = "bits";
    model_only = $test$plusargs("model_only");
    fe = new(u_harness.fe_if, 64'd5150);
    ref_model = new();
    scenario = new(fe, ref_model);
    if (mode == "bits") place_search(42.0, 1);
    else if (mode == "strong") place_search(80.0, 0);
    else if (mode == "long") place_long();
    else begin
      $display("ERROR top_search_bits: unknown mode %s", mode);
      $display("TEST FAILED");
      $finish;
    end
    fe.start_gap = 400;
    truth = scenario.expected_cell(0);
    if (mode == "bits") scenario.give_bits(0, StartMs, 3);
    if (mode == "long") scenario.give_bits(0, StartMs, 8);
    $display("top_search_bits: mode %s, PRN %0d at %0.1f dB-Hz, cell %0.2f, K = %0d ms", mode,
             scenario.target_prn, fe.sats[0].cn0_dbhz, truth, scenario.command.k_ms);
    if (mode != "strong")
      $display(
          "top_search_bits: host bits from ms %0d sample %0d, signs %b",
          $signed(
              scenario.databits[scenario.target_prn-1].edge_ms
          ),
          scenario.databits[scenario.target_prn-1].edge_sample,
          scenario.databits[scenario.target_prn-1].signs[7:0]
      );

    // Write the capture and the grids for the float search and stop
    if ($test$plusargs("gen_search")) begin
      check(scenario.prepare(), "reference capture is short");
      scenario.write_capture(build_dir, "capture.txt");
      scenario.write_grid(build_dir, "grid.json", scenario.target_prn, truth);
      if (mode == "long") long_command(1);
      scenario.write_grid(build_dir, "grid_bits.json", scenario.target_prn, truth, -1, 1);
      $display("top_search_bits: wrote the capture for the float search");
      $finish;
    end

    // Run the reference model alone on the capture when asked
    if (model_only) begin
      check(scenario.prepare(), "reference capture is short");
      time_tag = 32'(StartMs);
    end else begin
      capture(time_tag);
    end


    if (mode == "bits") begin
      result_record_t plain, wiped, inverted;
      bul_databit_t given;
      real plain_db, wiped_db, float_plain_db, float_wiped_db;

      // Search without host bits, so the bit edge inside the block cancels part of the signal
      given = scenario.databits[Prn-1];
      scenario.databits[Prn-1].bit_count = 0;
      run_command(16'hB100, 16'd21, time_tag, 1, plain);
      check_float(plain, "float_plain.txt", "without host bits", truth, float_plain_db);

      // Search with the host bits, then with their polarity inverted
      scenario.databits[Prn-1] = given;
      run_command(16'hB101, 16'd22, time_tag, 1, wiped);
      check_float(wiped, "float_bits.txt", "with host bits", truth, float_wiped_db);
      scenario.databits[Prn-1].signs = ~given.signs;
      run_command(16'hB102, 16'd23, time_tag, 1, inverted);
      // Expect the same peak from either polarity, within the FFT's rounding, which is not
      // symmetric about zero
      check(inverted.peaks[0].peak.code_cell == wiped.peaks[0].peak.code_cell && peak_db(inverted
            ) - peak_db(wiped) <= 0.1 && peak_db(wiped) - peak_db(inverted) <= 0.1, $sformatf(
            "the peak with inverted bits (%0.2f dB, cell %0d) differs from the one with the bits",
            peak_db(
                inverted
            ),
            inverted.peaks[0].peak.code_cell
            ));

      // Compare the gain of the wipe-off with the float search's
      plain_db = peak_db(plain);
      wiped_db = peak_db(wiped);
      $display("top_search_bits: wipe-off gain %0.2f dB, float %0.2f dB", wiped_db - plain_db,
               float_wiped_db - float_plain_db);
      check(wiped_db - plain_db >= 3.0, "the host bits do not raise the peak by 3 dB");
      check(
          (wiped_db - plain_db) - (float_wiped_db - float_plain_db) <= PowerToleranceDb &&
                (float_wiped_db - float_plain_db) - (wiped_db - plain_db) <= PowerToleranceDb,
          "the wipe-off gain differs from the float search's");
      check(wiped.detected, "the search with host bits does not detect");
    end else if (mode == "long") begin
      result_record_t blocks, coherent, refused;
      real float_db;

      // Follow the code drift over six 20 ms blocks without host bits
      for (int b = 0; b < 6; b++)
      $display(
          "top_search_bits: block %0d cell offset %0d",
          b,
          int'(((longint'(b * 20) * bul_ref_search::e_of(
              5000
          ) + (1 << 20)) >>> 21) & 2047)
      );
      scenario.databits[LongPrn-1].bit_count = 0;
      long_command(0);
      run_command(16'hB300, 16'd25, time_tag, 1, blocks);
      check_float(blocks, "float_plain.txt", "six 20 ms blocks", truth, float_db);

      // Sum the 120 ms in one block with the host bits, the longest K in the buffer
      scenario.give_bits(0, StartMs, 8);
      long_command(1);
      run_command(16'hB301, 16'd26, time_tag, 1, coherent);
      check_float(coherent, "float_bits.txt", "one 120 ms block with host bits", truth, float_db);
      check(coherent.detected, "the 120 ms block with host bits does not detect");
      check(ref_model.search.largest_sum < 32767, $sformatf(
            "largest sum component %0d reaches the saturation", ref_model.search.largest_sum));

      // Give too few bits for the 120 ms block, which refuses the PRN with status 8
      scenario.databits[LongPrn-1].bit_count = 2;
      run_command(16'hB302, 16'd27, time_tag, 1, refused);
      check(refused.header.flags == 8'h08 && refused.last_of_command, $sformatf(
            "too few host bits give status %0d", refused.header.flags));
    end else begin
      result_record_t strongest;
      real float_db;

      // Search the strongest input at K = 20 and check that nothing clips
      run_command(16'hB200, 16'd24, time_tag, 1, strongest);
      check_float(strongest, "float_plain.txt", "strong input", truth, float_db);
      check(ref_model.search.largest_sum < 32767, $sformatf(
            "largest sum component %0d reaches the saturation", ref_model.search.largest_sum));
    end

    if (model_only) begin
      errors += ref_model.errors;
      $display("top_search_bits: %0d checks, reference model alone", checks);
    end else begin
      errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
      $display("top_search_bits: %0d checks, %0d records matched", checks, result_board.matched);
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
