// Channel latch behind a queued epoch top-level test

module tb_top_latch_queue;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [31:0] MeasBase = 32'h0003_0000;
  localparam int Channel = 3;
  localparam longint LatchBound = 128;
  localparam int StallClocks = 6_000;
  localparam int PhaseModulus = 1023 * 1024;

  bul_tb_harness #(.MaxCycles(64'd12_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  bit [15:0] generation = 16'd60;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_latch_queue: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Put a channel on the strong satellite from the truth, with every loop gain zero, so that its
  // NCO words never change and its code phase grows by exactly 1/16 chip per front-end sample.
  // Every other channel runs on the searched PRN, so that each epoch gives 24 records while
  // the check has the one source.
  task automatic start_channels();
    bul_loop_settings_t settings;
    bit [31:0] words[6];
    bit [31:0] ms;
    longint start;
    real phase;
    bul_sat sat;
    sat = fe.sats[0];
    settings = bul_ref_track_env::default_settings();
    settings.fll_hz = 0.0;
    settings.pll_hz = 0.0;
    settings.dll_hz = 0.0;
    settings.fll_lock_threshold = 0;
    settings.pll_lock_threshold = 0;
    settings.lock_count = 255;
    bul_ref_track_env::loop_words(settings, words);
    axil.read(host.RegMsCount, ms);
    start = (longint'(ms) + 2) * 16368;
    phase = fe.code_chips(sat, start - longint'(bul_ref_track_env::FilterDelay)) -
        bul_ref_track_env::ReplicaCentre;
    phase = phase - 1023.0 * $floor(phase / 1023.0);
    for (int c = 0; c < 24; c++) begin
      longint chip;
      chip = c == Channel ? longint'($floor(phase)) : longint'(37 * c + 11);
      for (int w = 0; w < 6; w++)
      axil.write(host.chan_reg(16'h2000, c, 16'(16'h1C + 4 * w)), words[w]);
      axil.write(host.chan_reg(16'h2000, c, 16'h08), 32'(start));
      axil.write(host.chan_reg(16'h2000, c, 16'h0C), 32'h0);
      axil.write(host.chan_reg(16'h2000, c, 16'h10), 32'd536870912);
      axil.write(host.chan_reg(16'h2000, c, 16'h14), 32'(chip));
      axil.write(host.chan_reg(16'h2000, c, 16'h18), 32'h0);
      axil.write(host.chan_reg(16'h2000, c, 16'h00), bul_ref_track_env::control_word(
                 1, 0, c == Channel ? scenario.strong_prn : scenario.weak_prn, settings));
    end
    axil.write(host.RegCommit, 32'd2);
    $display("top_latch_queue: channel %0d on PRN %0d from sample %0d at chip %0d, loop gains zero",
             Channel, scenario.strong_prn, start, longint'($floor(phase)));
  endtask

  // Find the channel's record of index k in the measurement ring
  function automatic bit find_record(int index, output meas_record_t record);
    int seen;
    seen = 0;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t candidate;
      candidate = meas_record_t'(host.received[host.RingMeas][r]);
      if (int'(candidate.channel) != Channel) continue;
      if (seen == index) begin
        record = candidate;
        return 1;
      end
      seen++;
    end
    return 0;
  endfunction

  // Request an epoch and read EPOCH_NUMBER before and after it
  task automatic request_epoch(output bit [31:0] count_before, output bit [31:0] count_after);
    axil.read(host.RegEpochNumber, count_before);
    axil.write(host.RegMeasRequest, 32'h1);
    clocks(40);
    axil.read(host.RegEpochNumber, count_after);
  endtask

  // Wait for the channel's record of index k
  task automatic wait_record(int index, output meas_record_t record, output bit found);
    found = 0;
    for (int waited = 0; waited < 400 && !found; waited++) begin
      clocks(500);
      found = find_record(index, record);
    end
  endtask

  initial begin
    bit ok;
    bit [31:0]
        ms, before_epoch, first_epoch, latch_epoch, last_epoch, dropped_before, dropped_after;
    bit [31:0] time_tag;
    longint valid_clock, epoch_clock, phase_step;
    meas_record_t first_record, last_record;
    bul_latch_entry_t entry;
    region_state_e state;
    int owners;
    bit refused, found;
    result_record_t expected[$];
    int first;
    u_harness.wait_selected();

    // Place the cross-correlation case in a 16 ms region and search the weak PRN alone
    fe = new(u_harness.fe_if, 64'd7117);
    ref_model = new();
    scenario = new(fe, ref_model);
    scenario.abort_scenario();
    scenario.command.command_id = 16'hF500;
    scenario.command.prn_mask = 32'h1 << (scenario.weak_prn - 1);
    fe.start_gap = 400;
    axil = new(u_harness.axil_if, 64'd71);
    mem = new(u_harness.axi_if, 64'd72);
    host = new(axil, mem, 64'd73);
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
    host.setup_ring(host.RingResult, ResultBase, 7);
    host.setup_ring(host.RingMeas, MeasBase, 7);
    fork
      host.consume(host.RingResult);
      host.consume(host.RingMeas);
    join_none
    start_channels();

    // Capture the region after the channel has started
    axil.read(host.RegMsCount, ms);
    scenario.start_ms = longint'(ms) + 4;
    $display("top_latch_queue: capturing %0d ms in region %0d from ms %0d",
             8 * scenario.num_segments, scenario.region, scenario.start_ms);
    host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                        RegionCmdSnapshot, 32'(scenario.start_ms));

    // Stall the memory in the last ms of the capture and request an epoch, whose records then
    // wait in the measurement ring's FIFO
    do begin
      clocks(2_000);
      axil.read(host.RegMsCount, ms);
    end while (longint'(ms) < scenario.start_ms + 8 * scenario.num_segments - 1);
    axil.read(host.ring_reg(host.RingMeas, 16'h24), dropped_before);
    mem.ready_percent = 0;
    request_epoch(before_epoch, first_epoch);
    check(first_epoch == before_epoch + 1, $sformatf(
          "EPOCH_NUMBER went from %0d to %0d on a requested epoch", before_epoch, first_epoch));
    $display("top_latch_queue: memory stalled, epoch requested at ms %0d, EPOCH_NUMBER %0d", ms,
             first_epoch);

    // Time the region's latch epoch from the region becoming valid
    axil.max_delay = 0;
    valid_clock = -1;
    do begin
      host.region_status(scenario.region, state, owners, refused);
      if (state == RegionValid) valid_clock = u_harness.cycle;
    end while (valid_clock < 0 && u_harness.cycle < 64'd20_000_000);
    epoch_clock = -1;
    do begin
      axil.read(host.RegEpochNumber, latch_epoch);
      if (latch_epoch != first_epoch) epoch_clock = u_harness.cycle;
    end while (epoch_clock < 0 && u_harness.cycle - valid_clock < 100_000);
    axil.max_delay = 3;
    check(valid_clock >= 0, "region did not become valid");
    check(epoch_clock >= 0, "no epoch after the region became valid while the memory stalled");
    check(latch_epoch == first_epoch + 1, $sformatf(
          "epoch %0d after the region became valid, expected %0d", latch_epoch, first_epoch + 1));
    check(epoch_clock - valid_clock <= LatchBound, $sformatf(
          "latch epoch seen %0d clocks after the region was seen valid, bound %0d",
          epoch_clock - valid_clock,
          LatchBound
          ));
    $display(
        "top_latch_queue: region seen valid at clock %0d, latch epoch %0d seen %0d clocks later",
        valid_clock, latch_epoch, epoch_clock - valid_clock);

    // Release the memory, then take a last epoch once the ring has drained. The ring drops the
    // latch epoch, whose records would have followed those still queued.
    clocks(StallClocks);
    mem.ready_percent = 70;
    wait_record(0, first_record, found);
    check(found, $sformatf("no record of channel %0d after the memory stall", Channel));
    clocks(20_000);
    axil.read(host.ring_reg(host.RingMeas, 16'h24), dropped_after);
    check(dropped_after == dropped_before + 1, $sformatf(
          "EPOCHS_DROPPED went from %0d to %0d over the latch epoch", dropped_before, dropped_after
          ));
    request_epoch(latch_epoch, last_epoch);
    wait_record(1, last_record, found);
    check(found, $sformatf("no record of channel %0d for the epoch after the latch", Channel));
    check(last_record.epoch_number == first_record.epoch_number + 2, $sformatf(
          "channel %0d records of epochs %0d and %0d around the latch epoch",
          Channel,
          first_record.epoch_number,
          last_record.epoch_number
          ));
    $display(
        "top_latch_queue: records of epochs %0d and %0d, the latch epoch between them dropped by the ring, EPOCHS_DROPPED %0d",
        first_record.epoch_number, last_record.epoch_number, dropped_after);

    // The channel's words stay put, so the latch must hold the first record's words and a code
    // phase that the first record carries at 1/16 chip per sample. The check carries the phase
    // to T0 at that same rate, so the first record gives the latch's carried phase exactly.
    phase_step = ((longint'(last_record.sample_count) - longint'(first_record.sample_count)) * 64)
        % PhaseModulus;
    check(
        first_record.mode == last_record.mode && first_record.cn0 == last_record.cn0 &&
              first_record.carrier_freq == last_record.carrier_freq &&
              first_record.code_rate == last_record.code_rate &&
              first_record.assignment == last_record.assignment &&
              first_record.prn == last_record.prn &&
              (longint'(first_record.code_phase_1024) + phase_step) % PhaseModulus ==
              longint'(last_record.code_phase_1024),
        "the channel's state is not constant between the epochs around the latch");
    $display(
        "top_latch_queue: channel %0d at epochs %0d and %0d: PRN %0d, mode %0d, C/N0 %0d, code phase %0d and %0d",
        Channel, first_record.epoch_number, last_record.epoch_number, int'(first_record.prn) + 1,
        first_record.mode, first_record.cn0, first_record.code_phase_1024,
        last_record.code_phase_1024);
    entry.active = 1;
    entry.prn = int'(first_record.prn);
    entry.assignment = int'(first_record.assignment);
    entry.sample = first_record.sample_count[31:0];
    entry.code_chip = int'(first_record.code_phase_1024 >> 10);
    entry.code_frac_1024 = int'(first_record.code_phase_1024[9:0]);
    entry.carrier_freq = first_record.carrier_freq;
    entry.code_rate = first_record.code_rate;
    entry.cn0 = int'(first_record.cn0);
    ref_model.search.latch[Channel] = entry;

    // Search the region and compare every record with the reference model
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    scenario.start_ms = longint'(time_tag);
    ref_model.consume(fe.produced);
    check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
          "reference capture is short");
    fe.keep_samples = 0;
    generation++;
    scenario.write_bank(host, generation);
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, generation,
                                 time_tag, expected);
    $display(
        "top_latch_queue: the reference model predicts %0d records, %0d channel measurements, %0d leakage frames",
        expected.size(), ref_model.search.measure_count, ref_model.search.leak_frames);
    check(ref_model.search.measure_count > 0, "the reference model measures no tracked channel");
    first = host.received[host.RingResult].size();
    host.push_command(scenario.command);
    scenario.wait_last(host, first, 4_000_000);
    check(
        host.received[host.RingResult].size() == first + expected.size(), $sformatf(
        "%0d records, expected %0d", host.received[host.RingResult].size() - first, expected.size()
        ));
    for (int r = first; r < host.received[host.RingResult].size(); r++) begin
      result_record_t record;
      record = result_record_t'(host.received[host.RingResult][r]);
      void'(result_board.check_header(host.received[host.RingResult][r]));
      if (r - first < expected.size())
        result_board.compare(host.received[host.RingResult][r], record_t'(expected[r-first]),
                             $sformatf("record %0d", r - first));
      $display("top_latch_queue: PRN %0d phase %0d status %0d %0d Hz cell %0d detected %0d",
               int'(record.prn) + 1, record.phase, record.header.flags, $signed(record.doppler_hz),
               record.peaks[0].peak.code_cell, record.detected);
    end
    host.region_status(scenario.region, state, owners, refused);
    check(state == RegionValid && owners == 0, $sformatf(
          "region state %0d owners %0d after the command", state, owners));

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_latch_queue: %0d checks, %0d records matched", checks, result_board.matched);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
