// Verification with data-bit edges top-level test

module tb_top_verify_bits;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam int PrnA = 9;  // host bits over its verification span
  localparam int PrnB = 17;  // no host bits
  localparam int PrnC = 23;  // too few host bits for the long block
  localparam real DopplerA = 1372.0;
  localparam real DopplerB = -2097.0;
  localparam real DopplerC = 3040.0;
  localparam real Cn0 = 50.0;
  localparam int Channel = 5;
  localparam bit [15:0] GenChannels = 16'd3;
  localparam bit [15:0] GenShort = 16'd41;
  localparam bit [15:0] GenLong = 16'd42;
  localparam int VerifyStartMs = 3;
  localparam int ShortKMs = 4;
  localparam int LongKMs = 21;
  localparam real EdgeMs = 5.0;  // bit edges after the region start, mid-block at K = 4
  localparam real DopplerTolerance = 25.0;

  bul_tb_harness #(.MaxCycles(64'd8_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  bul_loop_settings_t settings;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_verify_bits: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Return the refined Doppler of a verification record
  function automatic int refined_hz(result_record_t record);
    return int'($signed(record.peaks[1].reserved));
  endfunction

  // Return a record's strongest peak over its floor in dB
  function automatic real peak_db(result_record_t record);
    return 10.0 * $log10(real'(record.peaks[0].peak.power) / real'(record.floor + 1));
  endfunction

  // Enable a PRN's assistance entry around a centre, one coarse bin and 64 cells
  function automatic void assist_prn(int prn, int sat_index, int center_hz);
    scenario.assist[prn-1].enable = 1;
    scenario.assist[prn-1].doppler_center_hz = 16'(center_hz);
    scenario.assist[prn-1].doppler_half_width_hz = 16'd500;
    scenario.assist[prn-1].code_center =
        CellW'(int'($floor(scenario.expected_cell(sat_index) + 0.5)) % 2048);
    scenario.assist[prn-1].code_half_width = CellW'(32);
  endfunction

  // Place three satellites with alternating bits whose edges fall 5 ms after the region start
  function automatic void place_scenario();
    bul_sat sat;
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    sat = new(PrnA, 212.4, DopplerA, Cn0);
    sat.carrier_phase_cycles = 0.15;
    fe.add_sat(sat);
    sat = new(PrnB, 517.9, DopplerB, Cn0);
    sat.carrier_phase_cycles = 0.55;
    fe.add_sat(sat);
    sat = new(PrnC, 833.2, DopplerC, Cn0);
    sat.carrier_phase_cycles = 0.8;
    fe.add_sat(sat);
    scenario.region = 1;
    scenario.first_segment = 4;
    scenario.num_segments = 3;
    scenario.start_ms = 2;
    scenario.same_bits(EdgeMs);

    // Search 1 kHz around each centre in 250 Hz bins, verify on 50 Hz steps at K = 4
    scenario.cfg = '0;
    scenario.cfg.threshold_factor = 16'd2358;  // exponential factor 9.21 for 10^-4 per cell, N = 1
    scenario.cfg.fine_steps = 4;
    scenario.cfg.fine_step_hz = 250;
    scenario.cfg.handoff_pool = 24'h1 << Channel;
    scenario.cfg.check_margin = 8'd24;
    scenario.cfg.verify_margin = 8'd80;  // 20 dB for verify_n = 1
    scenario.cfg.doppler_tolerance_hz = 16'd60;
    scenario.cfg.leak_margin = 8'd36;  // default, 9 dB
    scenario.cfg.max_candidates = 3'd1;
    scenario.cfg.verify_step_hz = 16'd50;
    scenario.cfg.verify_steps = 4'd4;
    foreach (scenario.assist[p]) scenario.assist[p] = '0;
    assist_prn(PrnA, 0, 1300);
    assist_prn(PrnB, 1, -2200);
    assist_prn(PrnC, 2, 3000);
    scenario.command = '0;
    scenario.command.opcode = CmdSearchAssisted;
    scenario.command.search_region = RegionW'(scenario.region);
    scenario.command.verify_region = RegionW'(scenario.region);
    scenario.command.verify_enable = 1;
    scenario.command.search_start_ms = 0;
    scenario.command.search_length_ms = 3;
    scenario.command.k_ms = 3;
    scenario.command.n = 1;
    scenario.command.verify_start_ms = 16'(VerifyStartMs);
    scenario.command.verify_n = 1;
  endfunction

  // Return where the first bit edge of a satellite after the verification span start falls,
  // as a share of the span's first block
  function automatic real edge_share(int sat_index, int k_ms);
    bul_sat sat;
    longint span_ms;
    real chips, edge_chips;
    sat = fe.sats[sat_index];
    span_ms = scenario.start_ms + VerifyStartMs;
    chips = scenario.code_chips_at(sat, span_ms, 0.0);
    edge_chips = 1023.0 * sat.data_offset_ms +
        20460.0 * $ceil((chips - 1023.0 * sat.data_offset_ms) / 20460.0);
    return scenario.acquisition_sample_of(sat, span_ms, edge_chips) / (2048.0 * real'(k_ms));
  endfunction

  // Give the pool channel a loop bank, disabled, so the handoff arms it
  task automatic setup_channel();
    bit [31:0] words[6];
    settings = bul_ref_track_env::default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 46.0;
    settings.dll_hz = 2.0;
    bul_ref_track_env::loop_words(settings, words);
    for (int w = 0; w < 6; w++)
      axil.write(host.chan_reg(16'h2000, Channel, 16'(16'h1C + 4 * w)), words[w]);
    axil.write(host.chan_reg(16'h2000, Channel, 16'h00), bul_ref_track_env::control_word(
               0, 0, 1, settings));
    axil.write(host.RegCommit, 32'(GenChannels));
  endtask

  // Run one command, compare every record with the reference model and return the records
  task automatic run_command(bit [15:0] generation, bit [31:0] time_tag,
                             output result_record_t seen[$]);
    result_record_t expected[$];
    int first;
    scenario.write_bank(host, generation);
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, generation,
                                 time_tag, expected);
    $display(
        "top_verify_bits: command %04h, verify_k_ms %0d, the reference model predicts %0d records",
        scenario.command.command_id, scenario.command.verify_k_ms, expected.size());
    first = host.received[host.RingResult].size();
    host.push_command(scenario.command);
    scenario.wait_last(host, first, 3_000_000);
    check(host.received[host.RingResult].size() == first + expected.size(), $sformatf(
          "command %04h: %0d records, expected %0d",
          scenario.command.command_id,
          host.received[host.RingResult].size() - first,
          expected.size()
          ));
    seen.delete();
    for (int r = first; r < host.received[host.RingResult].size(); r++) begin
      seen.push_back(result_record_t'(host.received[host.RingResult][r]));
      if (r - first < expected.size())
        result_board.compare(host.received[host.RingResult][r], record_t'(expected[r-first]),
                             $sformatf(
                             "command %04h record %0d", scenario.command.command_id, r - first));
    end
  endtask

  // Find the verification record of a PRN, or return 0
  function automatic bit verify_record(const ref result_record_t records[$], input int prn,
                                       output result_record_t record);
    foreach (records[r])
    if (records[r].phase == 2'd2 && int'(records[r].prn) == prn - 1) begin
      record = records[r];
      return 1;
    end
    record = '0;
    return 0;
  endfunction

  // Compare the handed-off active bank with the model's handoff and its Doppler with the truth
  task automatic check_handoff(bul_verified_t outcome);
    bit [31:0] words[7];
    bit [31:0] carrier, rate, chip, frac, ts;
    real doppler;
    for (int w = 0; w < 7; w++) axil.read(host.chan_reg(16'h6000, Channel, 16'(4 * w)), words[w]);
    check(words[0][0] && words[0][2] && words[0][12:8] == 5'(PrnA - 1), $sformatf(
          "active control %08h, expected enable, handoff and PRN field %0d", words[0], PrnA - 1));
    check(words[2] % 16368 == 0, $sformatf("start sample %0d is not a whole ms", words[2]));
    ts = words[2] / 16368;
    bul_ref_search::handoff_fields(outcome, outcome.time_tag, ts, carrier, rate, chip, frac);
    $display(
        "top_verify_bits: channel %0d active bank start %0d carrier %08h rate %08h chip %0d frac %08h",
        Channel, words[2], words[3], words[4], words[5], words[6]);
    $display("top_verify_bits: model handoff carrier %08h rate %08h chip %0d frac %08h", carrier,
             rate, chip, frac);
    check(words[3] == carrier && words[4] == rate && words[5] == chip && words[6] == frac,
          "handoff fields differ from the refined handoff of the reference model");
    doppler = real'($signed(words[3])) * 8.184e6 / 4294967296.0;
    $display("top_verify_bits: handoff Doppler %.2f Hz, truth %.2f Hz, error %.2f Hz", doppler,
             DopplerA, doppler - DopplerA);
    check(abs_real(doppler - DopplerA) <= DopplerTolerance, $sformatf(
          "handoff Doppler %.2f Hz is more than %.0f Hz from the truth", doppler, DopplerTolerance
          ));
  endtask

  // Predict the first command with PRN A's entry emptied and check that the split block
  // moves its refined Doppler more than the limit from the truth
  function automatic void without_bits(bit [31:0] time_tag);
    result_record_t expected[$];
    bul_databit_t kept;
    bit found;
    kept = scenario.databits[PrnA-1];
    ref_model.search.databits[PrnA-1].bit_count = 0;
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, GenShort,
                                 time_tag, expected);
    ref_model.search.databits[PrnA-1] = kept;
    found = 0;
    foreach (ref_model.search.verified[v])
    if (ref_model.search.verified[v].prn == PrnA) begin
      found = 1;
      $display(
          "top_verify_bits: reference model without PRN %0d bits: confirmed %0d, refined %0d Hz, error %.1f Hz",
          PrnA, ref_model.search.verified[v].confirmed,
          ref_model.search.verified[v].refined_doppler,
          real'(ref_model.search.verified[v].refined_doppler) - DopplerA);
      check(!ref_model.search.verified[v].confirmed || abs_real(
            real'(ref_model.search.verified[v].refined_doppler) - DopplerA) > DopplerTolerance,
            $sformatf(
            "without bits PRN %0d still refines within %.0f Hz, so the edge does not test the wipe-off",
            PrnA,
            DopplerTolerance
            ));
    end
    if (!found)
      $display("top_verify_bits: reference model without PRN %0d bits: not verified", PrnA);
  endfunction

  initial begin
    bit [31:0] time_tag;
    logic [63:0] words[$];
    result_record_t seen[$];
    result_record_t record;
    bul_verified_t outcome;
    bit confirmed, passed;
    bul_databit_t bits_a;
    real share;
    int refined;
    u_harness.wait_selected();
    fe = new(u_harness.fe_if, 64'd9417);
    ref_model = new();
    scenario = new(fe, ref_model);
    place_scenario();
    fe.start_gap = 400;

    // Check that every edge falls inside the middle half of the first K = 4 block
    foreach (fe.sats[s]) begin
      share = edge_share(s, ShortKMs);
      $display(
          "top_verify_bits: PRN %0d at %.0f Hz and %.0f dB-Hz, bit edge at %.1f %% of the first verification block",
          fe.sats[s].prn, fe.sats[s].doppler_hz, fe.sats[s].cn0_dbhz, 100.0 * share);
      check(share >= 0.25 && share <= 0.75, $sformatf(
            "PRN %0d bit edge at %.2f of the block, outside the middle half", fe.sats[s].prn, share
            ));
    end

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
    host.setup_ring(host.RingResult, ResultBase, 6);
    fork
      host.consume(host.RingResult);
    join_none
    setup_channel();

    // Fill the region by backdoor with the reference capture
    $display("top_verify_bits: filling the region by backdoor");
    host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                        RegionCmdSnapshot, u_harness.BackdoorParkMs);
    check(scenario.prepare(), "reference capture is short");
    for (int w = 0; w < 1024 * scenario.num_segments; w++)
    words.push_back(ref_model.region_word(scenario.start_ms, w));
    u_harness.backdoor_region(scenario.region, 32'(scenario.start_ms), words);
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    ref_model.consume(fe.produced);
    check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
          "reference capture is short");
    fe.keep_samples = 0;

    // Drop the satellites once the region holds them, because nothing later needs their
    // signal and each one costs the front-end model time on every sample
    foreach (fe.sats[s]) fe.sats[s].enable = 0;

    // Verify PRN A with its bits and PRN B without at K = 4, and hand off
    scenario.give_bits(0, scenario.start_ms + VerifyStartMs, 2);
    bits_a = scenario.databits[PrnA-1];
    $display("top_verify_bits: PRN %0d host bits from ms %0d sample %0d, %0d bits, signs %b", PrnA,
             $signed(bits_a.edge_ms), bits_a.edge_sample, bits_a.bit_count, bits_a.signs[1:0]);
    scenario.command.command_id = 16'h0B41;
    scenario.command.flags = 8'h01;
    scenario.command.prn_mask = (32'h1 << (PrnA - 1)) | (32'h1 << (PrnB - 1));
    scenario.command.verify_length_ms = 16'(ShortKMs);
    scenario.command.verify_k_ms = 8'(ShortKMs);
    run_command(GenShort, time_tag, seen);
    confirmed = 0;
    foreach (ref_model.search.verified[v])
    if (ref_model.search.verified[v].prn == PrnA) begin
      outcome   = ref_model.search.verified[v];
      confirmed = outcome.confirmed;
    end
    check(confirmed, $sformatf("the reference model does not confirm PRN %0d", PrnA));
    if (verify_record(seen, PrnA, record)) begin
      refined = refined_hz(record);
      $display(
          "top_verify_bits: PRN %0d status %0d, slot %0d at %0d Hz, peak %.2f dB over the floor",
          PrnA, record.header.flags, record.bin_slot, record.doppler_hz, peak_db(record));
      $display(
          "top_verify_bits: PRN %0d refined %0d Hz, truth %.0f Hz, error %.1f Hz (limit %.0f Hz)",
          PrnA, refined, DopplerA, real'(refined) - DopplerA, DopplerTolerance);
      check(record.header.flags == 8'(ResultOk) && record.detected, $sformatf(
            "PRN %0d is not confirmed (status %0d)", PrnA, record.header.flags));
      check(abs_real(real'(refined) - DopplerA) <= DopplerTolerance, $sformatf(
            "PRN %0d refined Doppler %0d Hz is more than %.0f Hz from the truth",
            PrnA,
            refined,
            DopplerTolerance
            ));
    end else begin
      check(0, $sformatf("no verification record of PRN %0d", PrnA));
    end

    // Report PRN B, whose block the edge splits, without a limit
    if (verify_record(seen, PrnB, record)) begin
      refined = refined_hz(record);
      $display(
          "top_verify_bits: PRN %0d without bits status %0d, slot %0d at %0d Hz, peak %.2f dB over the floor at cell %0d",
          PrnB, record.header.flags, record.bin_slot, record.doppler_hz, peak_db(record),
          record.peaks[0].peak.code_cell);
      $display(
          "top_verify_bits: PRN %0d refined %0d Hz, truth %.0f Hz, error %.1f Hz (not checked)",
          PrnB, refined, DopplerB, real'(refined) - DopplerB);
    end else begin
      $display("top_verify_bits: PRN %0d has no verification record", PrnB);
    end

    // Check the banks once the disabled channel has taken the handoff
    clocks(2000);
    if (confirmed) check_handoff(outcome);

    // Predict PRN A without its bits
    without_bits(time_tag);

    // Verify PRN A at K = 21 with bits over the span and refuse PRN C, whose one bit ends inside
    scenario.give_bits(2, scenario.start_ms + VerifyStartMs, 1);
    $display("top_verify_bits: PRN %0d host bits from ms %0d sample %0d, %0d bit", PrnC,
             $signed(scenario.databits[PrnC-1].edge_ms), scenario.databits[PrnC-1].edge_sample,
             scenario.databits[PrnC-1].bit_count);
    scenario.cfg.verify_step_hz = 16'd25;
    scenario.cfg.verify_steps = 4'd4;
    scenario.command.command_id = 16'h0B42;
    scenario.command.flags = 8'h00;
    scenario.command.prn_mask = (32'h1 << (PrnA - 1)) | (32'h1 << (PrnC - 1));
    scenario.command.verify_length_ms = 16'(LongKMs);
    scenario.command.verify_k_ms = 8'(LongKMs);
    run_command(GenLong, time_tag, seen);
    passed = 0;
    foreach (seen[r])
    if (seen[r].phase == 2'd1 && int'(seen[r].prn) == PrnC - 1 && seen[r].detected) passed = 1;
    check(passed, $sformatf("PRN %0d has no candidate that passed the check", PrnC));
    if (verify_record(seen, PrnC, record)) begin
      $display("top_verify_bits: PRN %0d verification status %0d, time tag %0d", PrnC,
               record.header.flags, record.time_tag_ms);
      check(record.header.flags == 8'(ResultDataBitsMissing) && !record.detected, $sformatf(
            "PRN %0d verification status %0d, expected %0d (data bits missing)",
            PrnC,
            record.header.flags,
            ResultDataBitsMissing
            ));
    end else begin
      check(0, $sformatf("no verification record of PRN %0d", PrnC));
    end
    if (verify_record(seen, PrnA, record)) begin
      refined = refined_hz(record);
      $display(
          "top_verify_bits: PRN %0d at K = %0d status %0d, slot %0d at %0d Hz, peak %.2f dB over the floor, refined %0d Hz, error %.1f Hz",
          PrnA, LongKMs, record.header.flags, record.bin_slot, record.doppler_hz, peak_db(record),
          refined, real'(refined) - DopplerA);
      check(record.header.flags == 8'(ResultOk) && record.detected, $sformatf(
            "PRN %0d at K = %0d is not confirmed (status %0d)", PrnA, LongKMs, record.header.flags
            ));
    end else begin
      check(0, $sformatf("no verification record of PRN %0d at K = %0d", PrnA, LongKMs));
    end

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_verify_bits: %0d checks, %0d records matched", checks, result_board.matched);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
