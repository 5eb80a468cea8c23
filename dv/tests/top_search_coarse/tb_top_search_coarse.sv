// Many coarse shifts over a long dwell top-level test

module tb_top_search_coarse;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam int StartMs = 2;
  localparam real CellTolerance = 1.0;
  localparam int NumSats = 2;
  localparam int Prns[NumSats] = '{7, 19};
  localparam real DopplersHz[NumSats] = '{7020.0, -6990.0};
  localparam real DelaysChips[NumSats] = '{211.4, 733.9};

  bul_tb_harness #(.MaxCycles(64'd20_000_000)) u_harness ();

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
      $display("ERROR top_search_coarse: %s", message);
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

  // Place two satellites far from the middle of their windows, each searched in one pass of 16
  // coarse shifts with a 64-cell window, K = 4 ms and N = 24, and verified on the last 32 ms
  function automatic void place();
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    scenario.region = 0;
    scenario.first_segment = 0;
    scenario.num_segments = 16;
    scenario.start_ms = StartMs;
    scenario.cfg = '0;
    scenario.cfg.threshold_factor = 16'd497;  // chi-square factor 1.94 for 10^-4 per cell, N = 24
    scenario.cfg.fine_steps = 1;
    scenario.cfg.check_margin = 8'd24;
    scenario.cfg.verify_margin = 8'd30;
    scenario.cfg.doppler_tolerance_hz = 16'd60;
    scenario.cfg.leak_margin = 8'd36;
    scenario.cfg.max_candidates = 3'd1;
    scenario.cfg.verify_step_hz = 16'd100;
    scenario.cfg.verify_steps = 4'd2;
    foreach (scenario.assist[p]) scenario.assist[p] = '0;
    scenario.command = '0;
    scenario.command.opcode = CmdSearchAssisted;
    scenario.command.command_id = 16'hC0A5;
    scenario.command.search_region = RegionW'(scenario.region);
    scenario.command.verify_region = RegionW'(scenario.region);
    scenario.command.verify_enable = 1;
    scenario.command.search_start_ms = 0;
    scenario.command.search_length_ms = 96;
    scenario.command.verify_start_ms = 96;
    scenario.command.verify_length_ms = 32;
    scenario.command.k_ms = 4;
    scenario.command.n = 24;
    scenario.command.verify_k_ms = 4;
    scenario.command.verify_n = 8;
    for (int i = 0; i < NumSats; i++) begin
      bul_sat sat;
      sat = new(Prns[i], DelaysChips[i], DopplersHz[i], 45.0);
      sat.carrier_phase_cycles = 0.3 * real'(i);
      fe.add_sat(sat);
      scenario.command.prn_mask |= 32'h1 << (Prns[i] - 1);
    end
    for (int i = 0; i < NumSats; i++) begin
      int prn;
      prn = Prns[i];
      scenario.assist[prn-1].enable = 1;
      // Sixteen bins from -8,000 to 7,000 Hz
      scenario.assist[prn-1].doppler_center_hz = -16'sd500;
      scenario.assist[prn-1].doppler_half_width_hz = 16'd8000;
      scenario.assist[prn-1].code_center =
          CellW'(int'($floor(scenario.expected_cell(i) + 0.5)) % 2048);
      scenario.assist[prn-1].code_half_width = CellW'(32);
    end
  endfunction

  // Fill the region by backdoor from the reference chain and return its time tag
  task automatic capture(output bit [31:0] time_tag);
    logic [63:0] words[$];
    axil = new(u_harness.axil_if, 64'd81);
    mem = new(u_harness.axi_if, 64'd82);
    host = new(axil, mem, 64'd83);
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
    host.setup_ring(host.RingResult, ResultBase, 7);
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

  // Check that each satellite's bin holds its peak at its cell at the region start, detected,
  // and that it is confirmed
  function automatic void check_truth(const ref result_record_t records[$], input string label);
    for (int i = 0; i < NumSats; i++) begin
      real truth;
      int  expected_bin;
      bit found, confirmed;
      truth = scenario.expected_cell(i);
      expected_bin = int'($floor(DopplersHz[i] / 1000.0)) * 1000;
      found = 0;
      confirmed = 0;
      foreach (records[r]) begin
        if (int'(records[r].prn) != Prns[i] - 1) continue;
        if (records[r].phase == 2'd0 && $signed(records[r].doppler_hz) == expected_bin) begin
          found = 1;
          $display(
              "top_search_coarse: %s: PRN %0d bin %0d Hz (slot %0d): peak %0d at cell %0d over floor %0d, truth cell %0.2f",
              label, Prns[i], expected_bin, records[r].bin_slot, records[r].peaks[0].peak.power,
              records[r].peaks[0].peak.code_cell, records[r].floor, truth);
          check(records[r].detected && cell_distance(int'(records[r].peaks[0].peak.code_cell), truth
                ) <= CellTolerance, $sformatf(
                "%s: PRN %0d bin %0d Hz does not detect the truth at cell %0.2f",
                label,
                Prns[i],
                expected_bin,
                truth
                ));
        end
        if (records[r].phase == 2'd2 && records[r].detected) confirmed = 1;
      end
      check(found, $sformatf(
            "%s: no search record of PRN %0d at %0d Hz", label, Prns[i], expected_bin));
      check(confirmed, $sformatf("%s: PRN %0d is not confirmed", label, Prns[i]));
    end
  endfunction

  initial begin
    bit [31:0] time_tag;
    result_record_t expected[$];
    int first;
    bit [15:0] generation;
    u_harness.wait_selected();
    model_only = $test$plusargs("model_only");
    fe = new(u_harness.fe_if, 64'd9090);
    ref_model = new();
    scenario = new(fe, ref_model);
    place();
    fe.start_gap = 400;
    for (int i = 0; i < NumSats; i++)
    $display(
        "top_search_coarse: PRN %0d at 45 dB-Hz and %0.0f Hz, cell %0.2f, window of 16 coarse shifts from -8,000 Hz",
        Prns[i],
        DopplersHz[i],
        scenario.expected_cell(
            i
        )
    );
    if (model_only) begin
      check(scenario.prepare(), "reference capture is short");
      time_tag = 32'(StartMs);
    end else capture(time_tag);
    generation = 16'd30;
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, generation,
                                 time_tag, expected);
    $display("top_search_coarse: the reference model predicts %0d records", expected.size());
    check_truth(expected, "reference");
    if (!model_only) begin
      scenario.write_bank(host, generation);
      first = host.received[host.RingResult].size();
      host.push_command(scenario.command);
      scenario.wait_last(host, first, 6_000_000);
      check(host.received[host.RingResult].size() == first + expected.size(), $sformatf(
            "%0d records, expected %0d",
            host.received[host.RingResult].size() - first,
            expected.size()
            ));
      for (int r = first; r < host.received[host.RingResult].size(); r++)
      if (r - first < expected.size())
        result_board.compare(host.received[host.RingResult][r], record_t'(expected[r-first]),
                             $sformatf("record %0d", r - first));
      errors += axil.errors + mem.protocol_errors + result_board.errors;
      $display("top_search_coarse: %0d records matched", result_board.matched);
    end
    errors += ref_model.errors;
    $display("top_search_coarse: %0d checks", checks);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
