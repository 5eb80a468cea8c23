// Search power range top-level test

module tb_top_search_range;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam int StrongPrn = 12;
  localparam int DriftPrn = 21;
  localparam int StartMs = 2;
  localparam int RegionMs = 128;
  localparam real PowerToleranceDb = 1.0;
  localparam real CellTolerance = 1.5;
  localparam real DriftCn0 = 23.0;

  // One search of the test: K, N, the threshold factor for 10^-4 per cell at that N, whether
  // the host bits are written and whether the truth must be detected
  typedef struct {
    string name;
    int k_ms;
    int n;
    int threshold_q88;
    bit bits;
    bit must_detect;
  } search_case_t;

  bul_tb_harness #(.MaxCycles(64'd40_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  search_case_t cases[$];
  string build_dir;
  string mode;
  bit model_only;
  bit backdoor;
  bul_databit_t given_bits;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_search_range: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Search one bin of 2,048 cells at the satellite's Doppler over the whole 128 ms region
  function automatic void place_common(int prn, real doppler_hz, real cn0);
    bul_sat sat;
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    sat = new(prn, 402.6, doppler_hz, cn0);
    sat.carrier_phase_cycles = 0.2;
    sat.random_bits(fe.rng, 8);
    sat.data_offset_ms = StartMs + 7;
    fe.add_sat(sat);
    scenario.target_prn = prn;
    scenario.region = 0;
    scenario.first_segment = 0;
    scenario.num_segments = 16;
    scenario.start_ms = StartMs;
    scenario.cfg = '0;
    scenario.cfg.fine_steps = 1;
    scenario.cfg.max_candidates = 3'd1;
    scenario.cfg.check_margin = 8'd24;
    scenario.cfg.leak_margin = 8'd24;
    scenario.cfg.verify_margin = 8'd30;
    scenario.cfg.verify_step_hz = 16'd25;
    scenario.cfg.verify_steps = 4'd2;
    foreach (scenario.assist[p]) scenario.assist[p] = '0;
    scenario.assist[prn-1].enable = 1;
    scenario.assist[prn-1].doppler_center_hz = 16'(int'(doppler_hz));
    scenario.assist[prn-1].code_half_width = CellW'(1024);
    scenario.command = '0;
    scenario.command.opcode = CmdSearchAssisted;
    scenario.command.prn_mask = 32'h1 << (prn - 1);
    scenario.command.search_region = RegionW'(scenario.region);
    scenario.command.verify_region = RegionW'(scenario.region);
    scenario.command.verify_enable = 1;
  endfunction

  // Strongest 2-bit input at K = 1, 20 and 127 ms, each at N = 1 and the largest N
  function automatic void place_range();
    place_common(StrongPrn, 1200.0, 80.0);
    cases.push_back('{"K 1 N 1", 1, 1, 2358, 1, 1});
    cases.push_back('{"K 1 N 127", 1, 127, 349, 1, 1});
    cases.push_back('{"K 20 N 1", 20, 1, 2358, 1, 1});
    cases.push_back('{"K 20 N 6", 20, 6, 835, 1, 1});
    cases.push_back('{"K 127 N 1", 127, 1, 2358, 1, 1});
  endfunction

  // Weak satellite whose code Doppler carries its peak across the 1,023-chip wrap in 127 ms
  function automatic void place_drift(real cn0);
    bul_sat sat;
    real start_cell;
    place_common(DriftPrn, -9500.0, cn0);
    sat = fe.sats[0];
    start_cell = scenario.expected_cell(0);
    // Move the code so that the truth starts 0.8 cell before the wrap, at cell 2,047.2
    sat.code_delay_chips += (2047.2 - start_cell) * 1023.0 / 2048.0;
    sat.code_delay_chips -= 1023.0 * $floor(sat.code_delay_chips / 1023.0);
    cases.push_back('{"K 127 N 1 with host bits", 127, 1, 2358, 1, 1});
    cases.push_back('{"K 20 N 6 without host bits", 20, 6, 835, 0, 0});
    cases.push_back('{"K 1 N 127 without host bits", 1, 127, 349, 0, 0});
  endfunction

  // Set the command of one case, the verification span takes the last ms of the region
  function automatic void set_case(search_case_t search);
    scenario.command.search_start_ms = 0;
    scenario.command.search_length_ms = 16'(search.k_ms * search.n);
    scenario.command.k_ms = 8'(search.k_ms);
    scenario.command.n = 8'(search.n);
    scenario.command.verify_start_ms = 16'(RegionMs - 1);
    scenario.command.verify_length_ms = 1;
    scenario.command.verify_k_ms = 1;
    scenario.command.verify_n = 1;
    scenario.cfg.threshold_factor = 16'(search.threshold_q88);
    scenario.databits[scenario.target_prn-1] = given_bits;
    if (!search.bits) scenario.databits[scenario.target_prn-1].bit_count = 0;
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

  // Return the truth code cell at a given ms of the region
  function automatic real cell_at(int ms);
    real position;
    longint start;
    start = scenario.start_ms;
    scenario.start_ms = start + ms;
    position = scenario.expected_cell(0);
    scenario.start_ms = start;
    return position;
  endfunction

  // Run one command on the capture, compare its records and return its search record
  task automatic run_command(bit [15:0] command_id, bit [15:0] generation, bit [31:0] time_tag,
                             output result_record_t search_record);
    result_record_t expected[$];
    int first;
    scenario.command.command_id = command_id;
    if (model_only) ref_model.search.databits = scenario.databits;
    else scenario.write_bank(host, generation);
    ref_model.search.largest_sum = 0;
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, generation,
                                 time_tag, expected);
    foreach (expected[r])
      check(!expected[r].saturated, $sformatf(
            "command %04h: reference record %0d saturated", command_id, r));

    // Take the reference model's search record when no block runs
    if (model_only) begin
      search_record = expected[0];
      $display(
          "top_search_range: command %04h, reference model alone, %0d records, peak %0d at cell %0d over floor %0d (%0.2f dB)",
          command_id, expected.size(), search_record.peaks[0].peak.power,
          search_record.peaks[0].peak.code_cell, search_record.floor, peak_db(search_record));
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
      check(!seen.saturated, $sformatf("command %04h record %0d saturated", command_id, r - first));
      if (r == first) search_record = seen;
    end
    $display(
        "top_search_range: command %04h, %0d records, peak %0d at cell %0d over floor %0d (%0.2f dB), largest sum component %0d",
        command_id, expected.size(), search_record.peaks[0].peak.power,
        search_record.peaks[0].peak.code_cell, search_record.floor, peak_db(search_record),
        ref_model.search.largest_sum);
  endtask

  // Compare a search record's peak with the float search of the same capture
  function automatic void check_float(result_record_t record, search_case_t search, int index,
                                      real truth);
    int float_cell;
    real ratio, float_db;
    string file;
    file = $sformatf("%s/float_%0d.txt", build_dir, index);
    if (!scenario.read_probe(file, 0, float_cell, ratio)) begin
      check(0, $sformatf("%s: no float probe in %s", search.name, file));
      return;
    end
    float_db = 10.0 * $log10(ratio);
    $display(
        "top_search_range: %s: peak %0.2f dB over the floor at cell %0d, float %0.2f dB at cell %0d, truth %0.2f",
        search.name, peak_db(record), record.peaks[0].peak.code_cell, float_db, float_cell, truth);
    // Require a comparison case to miss the truth, in the float search and in the block
    if (!search.must_detect) begin
      check(ratio < real'(search.threshold_q88) / 256.0, $sformatf(
            "%s: the float search reaches the threshold at the truth (%0.2f dB)",
            search.name,
            float_db
            ));
      for (int i = 0; i < 4; i++)
      check(!(cell_distance(int'(record.peaks[i].peak.code_cell), truth
            ) <= CellTolerance && 32'(record.peaks[i].peak.power) > record.threshold), $sformatf(
            "%s: peak %0d at cell %0d is above the threshold at the truth",
            search.name,
            i,
            record.peaks[i].peak.code_cell
            ));
      return;
    end
    check(record.detected, $sformatf("%s: the search does not detect", search.name));
    check(cell_distance(int'(record.peaks[0].peak.code_cell), truth) <= CellTolerance, $sformatf(
          "%s: peak cell %0d is not at the truth %0.2f",
          search.name,
          record.peaks[0].peak.code_cell,
          truth
          ));
    check(peak_db(record) - float_db <= PowerToleranceDb && float_db - peak_db(record
          ) <= PowerToleranceDb, $sformatf(
          "%s: peak %0.2f dB differs from the float search's %0.2f dB by more than %0.1f dB",
          search.name,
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
    axil = new(u_harness.axil_if, 64'd61);
    mem = new(u_harness.axi_if, 64'd62);
    host = new(axil, mem, 64'd63);
    result_board = new("result ring", RecordResult);
    axil.idle();
    ref_model.configure_dfe(fe.three_bit, scenario.if_freq, scenario.requant_shift);
    // Keep the front end running with a backdoor fill too, because the channel latch that
    // ends the fill waits for a measurement epoch of the time base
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

    // Fill the region from the reference capture of the same stimulus when asked
    if (backdoor) begin
      logic [63:0] words[$];
      host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                          RegionCmdSnapshot, u_harness.BackdoorParkMs);
      check(scenario.prepare(), "reference capture is short");
      for (int w = 0; w < 1024 * scenario.num_segments; w++)
      words.push_back(ref_model.region_word(scenario.start_ms, w));
      u_harness.backdoor_region(scenario.region, 32'(scenario.start_ms), words);
      axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
      check(time_tag == 32'(scenario.start_ms), $sformatf(
            "backdoor region time tag %0d, expected %0d", time_tag, scenario.start_ms));
      $display("top_search_range: region filled by backdoor, %0d words", words.size());
      return;
    end

    // Capture the region and give the reference model its samples
    host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                        RegionCmdSnapshot, 32'(scenario.start_ms));
    host.wait_region(scenario.region, RegionValid,
                     int'(scenario.samples_needed() / 16368 + 2) * 98208, ok);
    check(ok, "region did not become valid");
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    ref_model.consume(fe.produced);
    check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
          "reference capture is short");
    $display("top_search_range: region valid at ms %0d", ref_model.complete_ms());
  endtask

  initial begin
    bit [31:0] time_tag;
    real truth, end_cell, cn0;
    u_harness.wait_selected();
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/test/top_search_range";
    if (!$value$plusargs("mode=%s", mode)) mode = "range";
    if (!$value$plusargs("cn0=%f", cn0)) cn0 = DriftCn0;
    model_only = $test$plusargs("model_only");
    backdoor = $test$plusargs("backdoor");
    fe = new(u_harness.fe_if, 64'd6160);
    ref_model = new();
    scenario = new(fe, ref_model);
    if (mode == "range") place_range();
    else if (mode == "drift") place_drift(cn0);
    else begin
      $display("ERROR top_search_range: unknown mode %s", mode);
      $display("TEST FAILED");
      $finish;
    end
    fe.start_gap = 400;
    truth = scenario.expected_cell(0);
    end_cell = cell_at(RegionMs - 1);
    scenario.assist[scenario.target_prn-1].code_center = CellW'(int'(truth + 0.5) % 2048);
    scenario.give_bits(0, StartMs, 8);
    given_bits = scenario.databits[scenario.target_prn-1];
    $display(
        "top_search_range: mode %s, PRN %0d at %0.1f dB-Hz and %0.0f Hz, cell %0.2f at the region start, %0.2f after 127 ms",
        mode, scenario.target_prn, fe.sats[0].cn0_dbhz, fe.sats[0].doppler_hz, truth, end_cell);
    $display("top_search_range: host bits from ms %0d sample %0d, signs %b",
             $signed(given_bits.edge_ms), given_bits.edge_sample, given_bits.signs[7:0]);

    // Check that the drift carries the truth across the wrap from cell 2,047 to cell 0
    if (mode == "drift")
      check(truth > 2046.0 && end_cell < 2.0 && end_cell > 0.0, $sformatf(
            "the truth moves from cell %0.2f to %0.2f and does not cross the wrap", truth, end_cell
            ));

    // Write the capture and one grid per case for the float search and stop
    if ($test$plusargs("gen_search")) begin
      check(scenario.prepare(), "reference capture is short");
      scenario.write_capture(build_dir, "capture.txt");
      foreach (cases[c]) begin
        set_case(cases[c]);
        scenario.write_grid(build_dir, $sformatf("grid_%0d.json", c), scenario.target_prn, truth,
                            -1, cases[c].bits);
      end
      $display("top_search_range: wrote the capture and %0d grids for the float search",
               cases.size());
      $finish;
    end

    // Run the reference model alone on the capture when asked
    if (model_only) begin
      check(scenario.prepare(), "reference capture is short");
      time_tag = 32'(StartMs);
    end else begin
      capture(time_tag);
    end

    // Search every case and compare with the model and the float search
    foreach (cases[c]) begin
      result_record_t record;
      set_case(cases[c]);
      $display("top_search_range: %s, span %0d ms, host bits %0d", cases[c].name,
               cases[c].k_ms * cases[c].n, cases[c].bits);
      run_command(16'(16'hC300 + c), 16'(40 + c), time_tag, record);
      check_float(record, cases[c], c, truth);
    end

    if (model_only) begin
      errors += ref_model.errors;
      $display("top_search_range: %0d checks, reference model alone", checks);
    end else begin
      errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
      $display("top_search_range: %0d checks, %0d records matched", checks, result_board.matched);
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
