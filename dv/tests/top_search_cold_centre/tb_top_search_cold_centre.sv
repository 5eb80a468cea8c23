// Cold grid centre top-level test

module tb_top_search_cold_centre;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [63:0] FeSeed = 64'd7250;
  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [15:0] Generation = 16'd42;
  localparam int StartMs = 2;
  localparam int ColdRangeHz = 2000;
  localparam real CellTolerance = 1.0;
  localparam int NumSats = 2;
  localparam int Prns[NumSats] = '{7, 19};
  localparam real DopplersHz[NumSats] = '{520.0, -1470.0};
  localparam real DelaysChips[NumSats] = '{300.4, 811.7};
  localparam real Cn0Dbhz = 50.0;

  bul_tb_harness #(.MaxCycles(64'd8_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  bit model_only;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_search_cold_centre: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Return the cyclic distance of a cell from a truth
  function automatic real cell_distance(int code_cell, real truth);
    real distance;
    distance = real'(code_cell) - truth;
    distance -= 2048.0 * $floor((distance + 1024.0) / 2048.0);
    return distance < 0.0 ? -distance : distance;
  endfunction

  // List the bin Dopplers of a cold job from the grid rule of the scheduler's Grid planning
  function automatic void rule_dopplers(int cold_range_hz, int fine_steps_field, int step_hz,
                                        ref int dopplers[$]);
    int coarse, coarse_bins, fine_steps, d0;
    coarse = (cold_range_hz + 999) / 1000;
    if (coarse > 16) coarse = 16;
    coarse_bins = coarse == 0 ? 1 : 2 * coarse;
    fine_steps = fine_steps_field == 0 ? 1 : fine_steps_field;
    d0 = -500 * (coarse_bins - 1) - (((fine_steps - 1) * step_hz) >>> 1);
    dopplers.delete();
    for (int k = 0; k < coarse_bins; k++)
    for (int j = 0; j < fine_steps; j++) dopplers.push_back(d0 + 1000 * k + step_hz * j);
  endfunction

  // Format a list of Dopplers in Hz
  function automatic string hz_list(const ref int values[$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, i == 0 ? "" : ", ", $sformatf("%0d", values[i])};
    return text;
  endfunction

  // Place two satellites and a short cold search of their PRNs
  function automatic void place();
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    scenario.region = 0;
    scenario.first_segment = 0;
    scenario.num_segments = 1;
    scenario.start_ms = StartMs;
    scenario.cfg = '0;
    scenario.cfg.threshold_factor = 16'd1505;  // chi-square factor 5.88 for 10^-4 per cell, N = 2
    scenario.cfg.fine_steps = 1;
    scenario.cfg.fine_step_hz = 0;
    scenario.cfg.cold_range_hz = 16'(ColdRangeHz);
    scenario.cfg.check_margin = 8'd24;
    scenario.cfg.verify_margin = 8'd16;
    scenario.cfg.doppler_tolerance_hz = 16'd60;
    scenario.cfg.leak_margin = 8'd36;
    scenario.cfg.max_candidates = 3'd1;
    scenario.cfg.verify_step_hz = 16'd100;
    scenario.cfg.verify_steps = 4'd2;
    foreach (scenario.assist[p]) scenario.assist[p] = '0;
    scenario.command = '0;
    scenario.command.opcode = CmdSearchCold;
    scenario.command.command_id = 16'hCC00;
    scenario.command.search_region = RegionW'(scenario.region);
    scenario.command.verify_region = RegionW'(scenario.region);
    scenario.command.verify_enable = 1;
    scenario.command.search_start_ms = 0;
    scenario.command.search_length_ms = 4;
    scenario.command.verify_start_ms = 4;
    scenario.command.verify_length_ms = 4;
    scenario.command.k_ms = 2;
    scenario.command.n = 2;
    scenario.command.verify_k_ms = 4;
    scenario.command.verify_n = 1;
    for (int i = 0; i < NumSats; i++) begin
      bul_sat sat;
      sat = new(Prns[i], DelaysChips[i], DopplersHz[i], Cn0Dbhz);
      sat.carrier_phase_cycles = 0.25 + 0.3 * real'(i);
      fe.add_sat(sat);
      scenario.command.prn_mask |= 32'h1 << (Prns[i] - 1);
    end
  endfunction

  // Fill the region by backdoor from the reference chain and return its time tag
  task automatic capture(output bit [31:0] time_tag);
    logic [63:0] words[$];
    axil = new(u_harness.axil_if, 64'd94);
    mem = new(u_harness.axi_if, 64'd95);
    host = new(axil, mem, 64'd96);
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
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 6);
    fork
      host.consume(host.RingResult);
    join_none
    host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                        RegionCmdSnapshot, u_harness.BackdoorParkMs);
    check(scenario.prepare(), "reference capture is short");
    for (int w = 0; w < 1024 * scenario.num_segments; w++)
      words.push_back(ref_model.region_word(scenario.start_ms, w));
    u_harness.backdoor_region(scenario.region, 32'(scenario.start_ms), words);
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    check(time_tag == 32'(scenario.start_ms), $sformatf(
          "backdoor region time tag %0d, expected %0d", time_tag, scenario.start_ms));
  endtask

  // Check the search records' Dopplers against the rule and their symmetry about 0 Hz, and that
  // each satellite is detected at its cell in the bin nearest its Doppler
  function automatic void check_grid(const ref result_record_t records[$], input string label);
    int rule[$];
    rule_dopplers(ColdRangeHz, 1, 0, rule);
    for (int i = 0; i < NumSats; i++) begin
      int  dopplers[$];
      int  nearest;
      real truth;
      bit  found;
      foreach (records[r])
      if (records[r].phase == 2'd0 && int'(records[r].prn) == Prns[i] - 1)
        dopplers.push_back($signed(records[r].doppler_hz));
      $display("top_search_cold_centre: %s: PRN %0d search records at %s Hz, the rule gives %s Hz",
               label, Prns[i], hz_list(dopplers), hz_list(rule));

      // Compare the set of Dopplers with the rule's bins
      check(dopplers.size() == rule.size(), $sformatf(
            "%s: PRN %0d has %0d search records, the rule gives %0d bins",
            label,
            Prns[i],
            dopplers.size(),
            rule.size()
            ));
      foreach (rule[b]) begin
        int hits[$];
        hits = dopplers.find_index with (item == rule[b]);
        check(hits.size() == 1, $sformatf(
              "%s: PRN %0d has %0d records at the rule's bin %0d Hz",
              label,
              Prns[i],
              hits.size(),
              rule[b]
              ));
      end

      // Check that the set is symmetric about 0 Hz
      foreach (dopplers[d]) begin
        int mirror[$];
        mirror = dopplers.find_index with (item == -dopplers[d]);
        check(mirror.size() == 1, $sformatf(
              "%s: PRN %0d bin %0d Hz has no mirror at %0d Hz",
              label,
              Prns[i],
              dopplers[d],
              -dopplers[d]
              ));
      end

      // Check the satellite in its nearest bin
      nearest = rule[0];
      foreach (rule[b])
      if ((real'(rule[b]) - DopplersHz[i]) ** 2 < (real'(nearest) - DopplersHz[i]) ** 2)
        nearest = rule[b];
      truth = scenario.expected_cell(i);
      found = 0;
      foreach (records[r]) begin
        if (records[r].phase != 2'd0 || int'(records[r].prn) != Prns[i] - 1 || $signed(
                records[r].doppler_hz
            ) != nearest)
          continue;
        found = 1;
        $display(
            "top_search_cold_centre: %s: PRN %0d bin %0d Hz: peak %0d at cell %0d, floor %0d, threshold %0d, truth cell %0.2f",
            label, Prns[i], nearest, records[r].peaks[0].peak.power,
            records[r].peaks[0].peak.code_cell, records[r].floor, records[r].threshold, truth);
        check(records[r].detected && cell_distance(int'(records[r].peaks[0].peak.code_cell), truth
              ) <= CellTolerance, $sformatf(
              "%s: PRN %0d bin %0d Hz does not detect the truth at cell %0.2f",
              label,
              Prns[i],
              nearest,
              truth
              ));
      end
      check(found, $sformatf("%s: no search record of PRN %0d at %0d Hz", label, Prns[i], nearest));
    end
  endfunction

  initial begin
    bit [31:0] time_tag;
    result_record_t expected[$];
    result_record_t seen[$];
    u_harness.wait_selected();
    model_only = $test$plusargs("model_only");
    fe = new(u_harness.fe_if, FeSeed);
    ref_model = new();
    scenario = new(fe, ref_model);
    place();
    fe.start_gap = 400;
    for (int i = 0; i < NumSats; i++)
    $display(
        "top_search_cold_centre: PRN %0d at %0.0f dB-Hz and %0.0f Hz, cell %0.2f",
        Prns[i],
        Cn0Dbhz,
        DopplersHz[i],
        scenario.expected_cell(
            i
        )
    );
    $display("top_search_cold_centre: cold search over %0d Hz, fine_steps %0d, fine_step_hz %0d",
             ColdRangeHz, scenario.cfg.fine_steps, scenario.cfg.fine_step_hz);
    if (model_only) begin
      check(scenario.prepare(), "reference capture is short");
      time_tag = 32'(StartMs);
    end else capture(time_tag);

    // Predict the records
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, Generation,
                                 time_tag, expected);
    $display("top_search_cold_centre: the reference model predicts %0d records", expected.size());
    check_grid(expected, "reference");

    // Run the command and compare every record
    if (!model_only) begin
      scenario.write_bank(host, Generation);
      host.push_command(scenario.command);
      scenario.wait_last(host, 0, 6_000_000);
      check(host.received[host.RingResult].size() == expected.size(), $sformatf(
            "%0d records, expected %0d", host.received[host.RingResult].size(), expected.size()));
      foreach (host.received[host.RingResult][r]) begin
        result_record_t record;
        record = result_record_t'(host.received[host.RingResult][r]);
        seen.push_back(record);
        $display(
            "top_search_cold_centre: record %0d PRN %0d phase %0d, %0d Hz, peak %0d at cell %0d, threshold %0d, detected %0d",
            r, int'(record.prn) + 1, record.phase, $signed(record.doppler_hz),
            record.peaks[0].peak.power, record.peaks[0].peak.code_cell, record.threshold,
            record.detected);
        void'(result_board.check_header(host.received[host.RingResult][r]));
        if (r < expected.size())
          result_board.compare(host.received[host.RingResult][r], record_t'(expected[r]), $sformatf(
                               "record %0d", r));
      end
      check_grid(seen, "device");
      errors += axil.errors + mem.protocol_errors + result_board.errors;
      $display("top_search_cold_centre: %0d records matched", result_board.matched);
    end

    errors += ref_model.errors;
    $display("top_search_cold_centre: %0d checks", checks);
    if (model_only) $display("TEST FAILED (%0d errors, the device was not run)", errors);
    else if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
