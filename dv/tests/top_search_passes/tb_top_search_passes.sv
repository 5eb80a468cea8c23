// Search passes without gaps top-level test

module tb_top_search_passes;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [15:0] FirstGeneration = 16'd50;
  localparam bit [15:0] SecondGeneration = 16'd51;
  localparam int NumSats = 4;
  localparam int Prns[NumSats] = '{4, 5, 7, 11};
  localparam real Delays[NumSats] = '{100.3, 500.7, 733.1, 261.9};
  localparam real Dopplers[NumSats] = '{1280.0, -2220.0, 3030.0, -770.0};
  localparam bit ManyBins[NumSats] = '{1'b1, 1'b1, 1'b0, 1'b0};

  bul_tb_harness #(.MaxCycles(64'd20_000_000)) u_harness ();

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
      $display("ERROR top_search_passes: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Place four satellites, the first two searched in 6-bin passes of 256 cells and the last two
  // in one-bin passes of 2,048 cells, each 30 Hz above its bin at K = 1 ms
  function automatic void place();
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    scenario.region = 1;
    scenario.first_segment = 4;
    scenario.num_segments = 1;
    scenario.start_ms = 2;
    scenario.cfg = '0;
    scenario.cfg.threshold_factor = 16'd2358;  // 10^-4 per cell, N = 1
    scenario.cfg.fine_steps = 1;
    scenario.cfg.fine_step_hz = 500;
    scenario.cfg.check_margin = 8'd24;
    scenario.cfg.verify_margin = 8'd40;
    scenario.cfg.doppler_tolerance_hz = 16'd60;
    scenario.cfg.leak_margin = 8'd36;  // default, 9 dB
    scenario.cfg.max_candidates = 3'd2;
    scenario.cfg.verify_step_hz = 16'd100;
    scenario.cfg.verify_steps = 4'd2;
    foreach (scenario.assist[p]) scenario.assist[p] = '0;
    for (int i = 0; i < NumSats; i++) begin
      bul_sat sat;
      int p;
      p = Prns[i] - 1;
      sat = new(Prns[i], Delays[i], Dopplers[i], 47.0);
      sat.carrier_phase_cycles = 0.21 * real'(i);
      fe.add_sat(sat);
      scenario.assist[p].enable = 1;
      if (ManyBins[i]) begin
        // Six bins from centre - 2,500 Hz, the satellite in the fourth
        scenario.assist[p].doppler_center_hz = 16'(int'(Dopplers[i]) - 530);
        scenario.assist[p].doppler_half_width_hz = 16'd3000;
        scenario.assist[p].code_center = CellW'(int'(scenario.expected_cell(i)) % 2048);
        scenario.assist[p].code_half_width = CellW'(100);
      end else begin
        // One bin at the centre
        scenario.assist[p].doppler_center_hz = 16'(int'(Dopplers[i]) - 30);
        scenario.assist[p].doppler_half_width_hz = 16'd250;
        scenario.assist[p].code_center = CellW'(1024);
        scenario.assist[p].code_half_width = CellW'(1024);
      end
    end
  endfunction

  // Form a command over every PRN of the scenario at a coherent length, N = 1, verified on the
  // following block
  function automatic command_t search_command(bit [15:0] id, int k_ms, int start_ms);
    command_t command;
    command = '0;
    command.opcode = CmdSearchAssisted;
    command.command_id = id;
    for (int i = 0; i < NumSats; i++) command.prn_mask |= 32'h1 << (Prns[i] - 1);
    command.search_region = RegionW'(scenario.region);
    command.verify_region = RegionW'(scenario.region);
    command.verify_enable = 1;
    command.search_start_ms = 16'(start_ms);
    command.search_length_ms = 16'(k_ms);
    command.verify_start_ms = 16'(start_ms + k_ms);
    command.verify_length_ms = 16'(k_ms);
    command.k_ms = 8'(k_ms);
    command.n = 1;
    command.verify_k_ms = 8'(k_ms);
    command.verify_n = 1;
    return command;
  endfunction

  // Compare the records of one command with the prediction, and its generation and scale
  task automatic compare_command(string label, int first, int count,
                                 const ref result_record_t expected[$], input bit [15:0] generation,
                                 input int k_ms);
    power_scale_t scale;
    scale = bul_ref_search::power_scale(k_ms);
    check(count == expected.size(), $sformatf(
          "%s: %0d records, expected %0d", label, count, expected.size()));
    for (int r = 0; r < count && r < expected.size(); r++) begin
      result_record_t seen;
      seen = result_record_t'(host.received[host.RingResult][first+r]);
      void'(result_board.check_header(host.received[host.RingResult][first+r]));
      result_board.compare(host.received[host.RingResult][first+r], record_t'(expected[r]),
                           $sformatf("%s record %0d", label, r));
      check(seen.header.generation == generation, $sformatf(
            "%s record %0d: generation %0d, expected %0d",
            label,
            r,
            seen.header.generation,
            generation
            ));
      check(seen.power_scale == scale, $sformatf(
            "%s record %0d: power scale %h, expected %h for K = %0d ms",
            label,
            r,
            seen.power_scale,
            scale,
            k_ms
            ));
    end
  endtask

  initial begin
    bit [31:0] time_tag, produced, status;
    result_record_t expected_first[$], expected_second[$];
    command_t first_command, second_command;
    int search_records, many_bin_records;
    u_harness.wait_selected();
    fe = new(u_harness.fe_if, 64'd4242);
    ref_model = new();
    scenario = new(fe, ref_model);
    place();
    fe.start_gap = 400;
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

    // Fill the region by backdoor
    begin
      logic [63:0] words[$];
      host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                          RegionCmdSnapshot, u_harness.BackdoorParkMs);
      check(scenario.prepare(), "reference capture is short");
      for (int w = 0; w < 1024 * scenario.num_segments; w++)
      words.push_back(ref_model.region_word(scenario.start_ms, w));
      u_harness.backdoor_region(scenario.region, 32'(scenario.start_ms), words);
    end
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    fe.keep_samples = 0;

    // Predict the first command, K = 1 ms, under the first generation
    scenario.write_bank(host, FirstGeneration);
    first_command = search_command(16'hA501, 1, 0);
    ref_model.search.run_command(first_command, scenario.cfg, scenario.assist, FirstGeneration,
                                 time_tag, expected_first);
    search_records   = 0;
    many_bin_records = 0;
    foreach (expected_first[r]) begin
      search_records += expected_first[r].phase == 2'd0;
      many_bin_records += expected_first[r].phase == 2'd0 && expected_first[r].bin_slot > 0;
    end
    $display(
        "top_search_passes: K = 1 ms, N = 1: %0d records predicted, %0d search records, %0d of them from bins after the first of a pass",
        expected_first.size(), search_records, many_bin_records);
    check(many_bin_records > 0, "the first command has no pass of several bins");
    check(search_records > many_bin_records + 1,
          "the first command has fewer than two one-bin passes");

    // Start it, and commit a search bank of another threshold and fine grid once it has written
    // its first record. The second bank has two fine steps, since the step size alone does not
    // change a grid of one fine step.
    host.push_command(first_command);
    produced = 0;
    for (int waited = 0; waited < 2_000_000 && produced < 1; waited += 20) begin
      axil.read(host.ring_reg(host.RingResult, 16'h10), produced);
      clocks(20);
    end
    check(produced >= 1, "the first command wrote no record");
    scenario.cfg.threshold_factor = 16'd2600;
    scenario.cfg.fine_steps = 2;
    scenario.cfg.fine_step_hz = 250;
    scenario.write_bank(host, SecondGeneration);
    axil.read(host.ring_reg(host.RingResult, 16'h10), produced);
    axil.read(host.RegSearchStatus, status);
    $display("top_search_passes: COMMIT of generation %0d performed after %0d of %0d records",
             SecondGeneration, produced, expected_first.size());
    check(produced < 32'(expected_first.size()) && status[1], $sformatf(
          "the commit did not land while the first command ran (%0d records, status %h)",
          produced,
          status
          ));

    // Queue the second command, K = 2 ms, behind the running one
    second_command = search_command(16'hA502, 2, 2);
    host.push_command(second_command);
    ref_model.search.run_command(second_command, scenario.cfg, scenario.assist, SecondGeneration,
                                 time_tag, expected_second);
    $display("top_search_passes: K = 2 ms, N = 1: %0d records predicted", expected_second.size());

    // Wait for both and compare every record
    scenario.wait_last(host, 0, 3_000_000);
    scenario.wait_last(host, expected_first.size(), 3_000_000);
    clocks(2000);
    check(host.received[host.RingResult].size() == expected_first.size() + expected_second.size(),
          $sformatf(
          "%0d records, expected %0d",
          host.received[host.RingResult].size(),
          expected_first.size() + expected_second.size()
          ));
    compare_command("K = 1 ms", 0, expected_first.size(), expected_first, FirstGeneration, 1);
    compare_command("K = 2 ms", expected_first.size(),
                    host.received[host.RingResult].size() - expected_first.size(), expected_second,
                    SecondGeneration, 2);

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_search_passes: %0d checks, %0d records matched", checks, result_board.matched);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
