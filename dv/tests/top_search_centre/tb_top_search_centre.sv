// Assisted one-bin grid centre top-level test

module tb_top_search_centre;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [63:0] FeSeed = 64'd7150;
  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [15:0] Generation = 16'd41;
  localparam bit [15:0] RegSearchVerify = 16'h0824;
  localparam bit [15:0] RegSearchFineActive = 16'h0904;
  localparam int Prn = 7;
  localparam real DopplerHz = 1500.0;
  localparam real DelayChips = 300.4;
  localparam real Cn0Dbhz = 53.0;
  localparam int CentreHz = 1500;
  localparam real CellTolerance = 1.0;

  bul_tb_harness #(.MaxCycles(64'd6_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_search_centre: %s", message);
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

  // List the bin Dopplers of a job from the grid rule of the scheduler's Grid planning
  function automatic void rule_dopplers(int centre_hz, int coarse_bins, int fine_steps, int step_hz,
                                        ref int dopplers[$]);
    int d0;
    d0 = centre_hz - 500 * (coarse_bins - 1) - (((fine_steps - 1) * step_hz) >>> 1);
    dopplers.delete();
    for (int k = 0; k < coarse_bins; k++)
    for (int j = 0; j < fine_steps; j++) dopplers.push_back(d0 + 1000 * k + step_hz * j);
  endfunction

  // Place one satellite and the one-bin assisted search of it
  function automatic void place();
    bul_sat sat;
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    sat = new(Prn, DelayChips, DopplerHz, Cn0Dbhz);
    sat.carrier_phase_cycles = 0.2;
    fe.add_sat(sat);
    scenario.region = 0;
    scenario.first_segment = 0;
    scenario.num_segments = 1;
    scenario.cfg = '0;
    scenario.cfg.threshold_factor = 16'h0600;
    scenario.cfg.verify_margin = 8'd16;
    scenario.cfg.verify_step_hz = 16'd100;
    scenario.cfg.verify_steps = 4'd2;
    foreach (scenario.assist[p]) scenario.assist[p] = '0;
    scenario.command = '0;
    scenario.command.opcode = CmdSearchAssisted;
    scenario.command.command_id = 16'hCE07;
    scenario.command.prn_mask = 32'h1 << (Prn - 1);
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
  endfunction

  // Point the PRN's assistance entry at the satellite's cell, once the region start is known
  function automatic void assist_entry();
    scenario.assist[Prn-1].enable = 1;
    scenario.assist[Prn-1].doppler_center_hz = 16'(CentreHz);
    scenario.assist[Prn-1].doppler_half_width_hz = 16'd0;
    scenario.assist[Prn-1].code_center =
        CellW'(int'($floor(scenario.expected_cell(0) + 0.5)) % 2048);
    scenario.assist[Prn-1].code_half_width = CellW'(40);
  endfunction

  // Write the threshold, margins, verification steps and the PRN's entry, leaving SEARCH_FINE
  // and the other fields at their reset values, then commit
  task automatic write_bank();
    axil.write(host.RegSearchThreshold, 32'(scenario.cfg.threshold_factor));
    axil.write(host.RegSearchMargin,
               32'(scenario.cfg.check_margin) | (32'(scenario.cfg.verify_margin) << 8));
    axil.write(RegSearchVerify,
               32'(scenario.cfg.verify_step_hz) | (32'(scenario.cfg.verify_steps) << 16));
    axil.write(
        16'h1000 + 16'((Prn - 1) * 16), {
        scenario.assist[Prn-1].doppler_half_width_hz, scenario.assist[Prn-1].doppler_center_hz});
    axil.write(16'h1004 + 16'((Prn - 1) * 16),
               (32'(scenario.assist[Prn-1].code_half_width) << 16)
               | 32'(scenario.assist[Prn-1].code_center));
    axil.write(16'h1008 + 16'((Prn - 1) * 16), 32'(scenario.assist[Prn-1].enable));
    axil.write(host.RegCommit, 32'(Generation));
  endtask

  // Check the search record against the rule and the truth
  function automatic void check_search(const ref result_record_t records[$], input string label);
    int rule[$];
    int search_count;
    real truth;
    rule_dopplers(CentreHz, 1, 1, 0, rule);
    truth = scenario.expected_cell(0);
    search_count = 0;
    foreach (records[r]) begin
      if (records[r].phase != 2'd0) continue;
      search_count++;
      $display(
          "top_search_centre: %s: search record PRN %0d, %0d Hz: peak %0d at cell %0d, floor %0d, threshold %0d, detected %0d, truth cell %0.2f",
          label, int'(records[r].prn) + 1, $signed(records[r].doppler_hz),
          records[r].peaks[0].peak.power, records[r].peaks[0].peak.code_cell, records[r].floor,
          records[r].threshold, records[r].detected, truth);
      check($signed(records[r].doppler_hz) == rule[0], $sformatf(
            "%s: search record at %0d Hz, the rule gives %0d Hz",
            label,
            $signed(
                records[r].doppler_hz
            ),
            rule[0]
            ));
      check(records[r].detected && 32'(records[r].peaks[0].peak.power) > records[r].threshold,
            $sformatf(
            "%s: peak %0d not over the threshold %0d",
            label,
            records[r].peaks[0].peak.power,
            records[r].threshold
            ));
      check(cell_distance(int'(records[r].peaks[0].peak.code_cell), truth) <= CellTolerance,
            $sformatf(
            "%s: peak at cell %0d, truth %0.2f", label, records[r].peaks[0].peak.code_cell, truth));
    end
    check(search_count == 1, $sformatf(
          "%s: %0d search records, expected exactly one", label, search_count));
  endfunction

  initial begin
    bit ok;
    bit [31:0] ms, time_tag, fine;
    result_record_t expected[$];
    result_record_t seen[$];
    u_harness.wait_selected();
    fe = new(u_harness.fe_if, FeSeed);
    ref_model = new();
    scenario = new(fe, ref_model);
    place();
    fe.start_gap = 400;
    $display("top_search_centre: PRN %0d at %0.0f dB-Hz and %0.0f Hz, assisted centre %0d Hz", Prn,
             Cn0Dbhz, DopplerHz, CentreHz);

    // Start the device and the host
    axil = new(u_harness.axil_if, 64'd91);
    mem = new(u_harness.axi_if, 64'd92);
    host = new(axil, mem, 64'd93);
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
    host.setup_ring(host.RingResult, ResultBase, 5);
    fork
      host.consume(host.RingResult);
    join_none

    // Snapshot one segment from the current ms + 2
    axil.read(host.RegMsCount, ms);
    scenario.start_ms = longint'(ms) + 2;
    assist_entry();
    $display("top_search_centre: capturing region %0d from ms %0d, code centre %0d",
             scenario.region, scenario.start_ms, scenario.assist[Prn-1].code_center);
    host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                        RegionCmdSnapshot, 32'(scenario.start_ms));
    host.wait_region(scenario.region, RegionValid,
                     int'(scenario.samples_needed() / 16368 + 2) * 98208, ok);
    check(ok, "region did not become valid");
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    check(time_tag == 32'(scenario.start_ms), $sformatf(
          "region time tag %0d, expected %0d", time_tag, scenario.start_ms));
    write_bank();

    // Predict the records
    ref_model.consume(fe.produced);
    check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
          "reference capture is short");
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, Generation,
                                 time_tag, expected);
    $display("top_search_centre: the reference model predicts %0d records", expected.size());
    check_search(expected, "reference");

    // Run the command and compare every record
    host.push_command(scenario.command);
    scenario.wait_last(host, 0, 3_000_000);
    check(host.received[host.RingResult].size() == expected.size(), $sformatf(
          "%0d records, expected %0d", host.received[host.RingResult].size(), expected.size()));
    foreach (host.received[host.RingResult][r]) begin
      result_record_t record;
      record = result_record_t'(host.received[host.RingResult][r]);
      seen.push_back(record);
      $display(
          "top_search_centre: record %0d phase %0d, %0d Hz, peak %0d at cell %0d, detected %0d", r,
          record.phase, $signed(record.doppler_hz), record.peaks[0].peak.power,
          record.peaks[0].peak.code_cell, record.detected);
      void'(result_board.check_header(host.received[host.RingResult][r]));
      if (r < expected.size())
        result_board.compare(host.received[host.RingResult][r], record_t'(expected[r]), $sformatf(
                             "record %0d", r));
    end
    check_search(seen, "device");

    // Check that the command ran with SEARCH_FINE at its reset value
    axil.read(RegSearchFineActive, fine);
    check(fine == 32'h0, $sformatf("active SEARCH_FINE %05h, expected the reset value 0", fine));

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_search_centre: %0d checks, %0d records matched", checks, result_board.matched);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
