// FFT load top-level test

module tb_top_fft_busy;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [63:0] FeSeed = 64'd9090;
  localparam bit [63:0] CaptureSeed = 64'd9191;
  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [31:0] MeasBase = 32'h0003_0000;
  localparam bit [15:0] Generation = 16'd31;
  localparam bit [15:0] TrackGeneration = 16'd2;
  localparam bit [15:0] StopGeneration = 16'd3;
  localparam real BusyTarget = 0.90;
  localparam int TrackedCount = 8;
  localparam int TrackedPrns[TrackedCount] = '{1, 3, 6, 10, 13, 17, 22, 27};
  localparam real TrackedDbhz = 54.0;
  localparam int FrameSamples = 2048;

  bul_tb_harness #(.MaxCycles(64'd80_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_fe_model capture_fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  string shape;
  string label;
  int errors = 0;
  int checks = 0;

  // FFT input counts over the command
  bit counting = 0;
  int frame_left = 0;
  longint fft_samples = 0;
  longint fft_valid_clocks = 0;
  longint fft_frames = 0;

  // Count the samples that the FFT takes. By its input rules a frame is the 2,048 clocks that
  // start at an in_first_i outside a frame, and in_valid_i counts only inside a frame.
  always @(posedge u_harness.clk) begin
    logic [1:0] fft_in;
    if (u_harness.selected) begin
      fft_in = u_harness.fft_input();
      if (!u_harness.rst_n) frame_left = 0;
      else begin
        if (frame_left == 0 && fft_in == 2'b11) begin
          frame_left = FrameSamples;
          if (counting) fft_frames++;
        end
        if (counting) begin
          fft_valid_clocks += longint'(fft_in[0]);
          if (frame_left > 0) fft_samples += longint'(fft_in[0]);
        end
        if (frame_left > 0) frame_left--;
      end
    end
  end

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_fft_busy: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  // Place an assisted search of one-bin passes: each PRN gets one Doppler bin of 250 Hz and all
  // 2,048 code cells, K = 2 ms and N blocks, verified on the next 2N ms
  function automatic void onebin_scenario(int prns, int blocks);
    int prn_list[8] = '{2, 5, 9, 12, 15, 19, 24, 30};
    bul_search_scenario s;
    s = scenario;
    s.benchmark_scenario(prns, 1, 1, 1018);
    s.num_segments = (4 * blocks + 7) / 8;
    // Chi-square factors for 10^-4 per cell
    s.cfg.threshold_factor = blocks == 1 ? 16'd2358 : 16'd1018;
    s.cfg.fine_steps = 1;
    s.cfg.fine_step_hz = 250;
    s.command.command_id = 16'(16'hB100 + blocks);
    s.command.search_length_ms = 16'(2 * blocks);
    s.command.verify_start_ms = 16'(2 * blocks);
    s.command.verify_length_ms = 16'(2 * blocks);
    s.command.k_ms = 2;
    s.command.n = 8'(blocks);
    s.command.verify_k_ms = 2;
    s.command.verify_n = 8'(blocks);

    // Put each bin within 20 Hz of its satellite
    for (int i = 0; i < prns; i++) begin
      int prn;
      prn = prn_list[i];
      s.assist[prn-1].doppler_center_hz = 16'(int'(s.fe.sats[i].doppler_hz) + 20 * (i % 3) - 20);
      s.assist[prn-1].doppler_half_width_hz = 16'd250;
      s.assist[prn-1].code_center = CellW'(1024);
      s.assist[prn-1].code_half_width = CellW'(1024);
    end
  endfunction

  // Bin of a job nearest a Doppler
  function automatic int nearest_bin(bul_job_plan_t job, real doppler_hz);
    int best;
    best = bul_ref_search::doppler(job, 0, 0);
    for (int k = 0; k < job.coarse_bins; k++)
    for (int j = 0; j < job.fine_steps; j++) begin
      int bin;
      bin = bul_ref_search::doppler(job, k, j);
      if ((real'(bin) - doppler_hz) ** 2 < (real'(best) - doppler_hz) ** 2) best = bin;
    end
    return best;
  endfunction

  // Add one strong satellite per searched PRN, 1 kHz from the bin that holds the searched one, so
  // that a channel tracking it qualifies as a source of that PRN's candidate. Each searched
  // satellite is moved to 10 Hz above its bin, so that its candidate lands in that bin.
  function automatic void add_tracked_sources();
    int prn_list[8] = '{2, 5, 9, 12, 15, 19, 24, 30};
    for (int i = 0; i < TrackedCount; i++) begin
      bul_job_plan_t job;
      bul_sat sat;
      int bin;
      job = bul_ref_search::plan(prn_list[i], 1, scenario.cfg, scenario.assist[prn_list[i]-1]);
      bin = nearest_bin(job, capture_fe.sats[i].doppler_hz);
      capture_fe.sats[i].doppler_hz = real'(bin) + 10.0;
      sat = new(
          TrackedPrns[i],
          211.9 + 97.3 * real'(i),
          real'(bin + (i % 2 == 0 ? 1000 : -1000)),
          TrackedDbhz
      );
      sat.carrier_phase_cycles = 0.37 + 0.07 * real'(i);
      capture_fe.add_sat(sat);
    end
    foreach (capture_fe.sats[s]) fe.add_sat(capture_fe.sats[s]);
  endfunction

  // Start the tracked channels a few ms ahead, from the truth
  task automatic start_tracking();
    bul_loop_settings_t settings;
    bit [31:0] words[6];
    bit [31:0] ms;
    longint start;
    settings = bul_ref_track_env::default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 46.0;
    settings.dll_hz = 2.0;
    settings.pll_lock_threshold = 6000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 1;
    bul_ref_track_env::loop_words(settings, words);

    // Average C/N0 over 16 dumps, so that it is published within a few ms of PLL tracking
    words[5] |= 32'd3 << 12;
    axil.read(host.RegMsCount, ms);
    start = (longint'(ms) + 3) * 16368;
    for (int c = 0; c < TrackedCount; c++) begin
      bul_sat sat;
      real phase;
      sat = capture_fe.sats[TrackedCount+c];
      for (int w = 0; w < 6; w++)
      axil.write(host.chan_reg(16'h2000, c, 16'(16'h1C + 4 * w)), words[w]);
      phase = fe.code_chips(sat, start - longint'(bul_ref_track_env::FilterDelay)) -
          bul_ref_track_env::ReplicaCentre;
      phase = phase - 1023.0 * $floor(phase / 1023.0);
      axil.write(host.chan_reg(16'h2000, c, 16'h08), 32'(start));
      axil.write(host.chan_reg(16'h2000, c, 16'h0C), 32'(longint'($floor(
                 sat.doppler_hz / 8.184e6 * 4294967296.0 + 0.5))));
      axil.write(host.chan_reg(16'h2000, c, 16'h10), 32'(longint'($floor(
                 536870912.0 * (1.0 + sat.doppler_hz / 1575.42e6) + 0.5))));
      axil.write(host.chan_reg(16'h2000, c, 16'h14), 32'(longint'($floor(phase))));
      axil.write(host.chan_reg(16'h2000, c, 16'h18), 32'(longint'((phase - $floor(phase
                 )) * 4294967296.0)));
      axil.write(host.chan_reg(16'h2000, c, 16'h00), bul_ref_track_env::control_word(
                 1, 0, sat.prn, settings));
    end
    axil.write(host.RegCommit, 32'(TrackGeneration));
    $display("top_fft_busy: channels 0 to %0d track PRNs %p from sample %0d", TrackedCount - 1,
             TrackedPrns, start);
  endtask

  // Wait until every tracked channel is in PLL tracking with its C/N0 published
  task automatic wait_pll();
    bit [31:0] status, ms;
    int polls, tracking;
    polls = 0;
    do begin
      clocks(5_000);
      tracking = 0;
      for (int c = 0; c < TrackedCount; c++) begin
        axil.read(16'h8000 + 16'(c * 16), status);
        tracking += status[1:0] == 2'(TrackPll) && status[31:16] != 0;
      end
      polls++;
    end while (tracking < TrackedCount && polls < 2000);
    axil.read(host.RegMsCount, ms);
    check(tracking == TrackedCount, $sformatf(
          "%0d of %0d channels in PLL tracking with a C/N0 by ms %0d", tracking, TrackedCount, ms));
    $display("top_fft_busy: %0d channels in PLL tracking with a C/N0 at ms %0d", tracking, ms);
  endtask

  // Take the channel latch of the region from the measurement records of its epoch
  task automatic read_latch();
    bit found [TrackedCount];
    int count;
    foreach (found[c]) found[c] = 0;
    count = 0;
    for (int waited = 0; waited < 400 && count < TrackedCount; waited++) begin
      clocks(500);
      foreach (host.received[host.RingMeas][r]) begin
        meas_record_t record;
        bul_latch_entry_t entry;
        int c;
        record = meas_record_t'(host.received[host.RingMeas][r]);
        c = int'(record.channel);
        if (c >= TrackedCount || found[c]) continue;
        found[c] = 1;
        count++;
        check(record.mode == TrackPll, $sformatf(
              "channel %0d latched in mode %0d, not in PLL tracking", c, record.mode));
        entry.active = 1;
        entry.prn = int'(record.prn);
        entry.assignment = int'(record.assignment);
        entry.sample = record.sample_count[31:0];
        entry.code_chip = int'(record.code_phase_1024 >> 10);
        entry.code_frac_1024 = int'(record.code_phase_1024[9:0]);
        entry.carrier_freq = record.carrier_freq;
        entry.code_rate = record.code_rate;
        entry.cn0 = int'(record.cn0);
        ref_model.search.latch[c] = entry;
        $display(
            "top_fft_busy: latch of channel %0d: PRN %0d, chip %0d, C/N0 %0d, Doppler word %0d", c,
            entry.prn + 1, entry.code_chip, entry.cn0, $signed(entry.carrier_freq));
      end
    end
    check(count == TrackedCount, $sformatf("%0d of %0d channels latched", count, TrackedCount));
  endtask

  // Disable the tracked channels, whose latch is all the check uses, to shorten the run
  task automatic stop_tracking();
    for (int c = 0; c < TrackedCount; c++) axil.write(host.chan_reg(16'h2000, c, 16'h00), 32'h0);
    axil.write(host.RegCommit, 32'(StopGeneration));
  endtask

  initial begin
    bit ok, full, tracked, backdoor;
    string verdict, fill;
    int prns, blocks, search_records;
    bit [31:0] time_tag, busy, active, produced;
    result_record_t expected[$];
    int confirmed;
    real ratio, input_ratio;
    u_harness.wait_selected();
    shape = "smoke";
    if ($test$plusargs("benchmark")) shape = "benchmark";
    void'($value$plusargs("shape=%s", shape));
    prns   = 8;
    blocks = 4;
    void'($value$plusargs("prns=%d", prns));
    void'($value$plusargs("n=%d", blocks));
    tracked = shape == "tracked";
    fe = new(u_harness.fe_if, FeSeed);
    ref_model = new();

    // Record the capture from a second front end with the same satellites when channels track
    // the live one, so that the region is filled without simulating its 128 ms
    if (tracked) begin
      capture_fe = new(u_harness.fe_if, CaptureSeed);
      scenario   = new(capture_fe, ref_model);
    end else scenario = new(fe, ref_model);

    // Place the shape. The threshold factors give 10^-4 per cell for N = 24 and N = 4.
    full = 1;
    case (shape)
      "smoke": begin
        full = 0;
        scenario.benchmark_scenario(2, 4, 2, 1018);
        label = "SMOKE RUN, 2 PRNs, 16 ms search and 8 ms verification span";
      end
      "benchmark": begin
        scenario.benchmark_scenario(8, 24, 8, 497);
        label = "benchmark command, 8 PRNs, 96 ms search and 32 ms verification span";
      end
      "tracked": begin
        scenario.benchmark_scenario(8, 24, 8, 497);
        add_tracked_sources();
        label = "benchmark command with 8 tracked channels as sources";
      end
      "onebin": begin
        full = !$test$plusargs("smoke") && prns == 8;
        onebin_scenario(prns, blocks);
        label = $sformatf("%0d PRNs in one-bin passes, K = 2 ms, N = %0d", prns, blocks);
        if (!full) label = {"SMOKE RUN, ", label};
      end
      default: begin
        $display("top_fft_busy: unknown shape %s", shape);
        $display("TEST FAILED");
        $finish;
      end
    endcase
    if (shape == "onebin") begin
      check(prns >= 1 && prns <= 8, $sformatf("%0d PRNs, the one-bin shape takes 1 to 8", prns));
      check(blocks == 1 || blocks == 4, $sformatf(
            "N = %0d, the one-bin shape has thresholds for N = 1 and 4", blocks));
    end
    scenario.start_ms = 2;
    fe.start_gap = 400;
    if (tracked) fe.keep_samples = 0;
    $display("top_fft_busy: %s", label);
    if (!full) $display("top_fft_busy: SMOKE RUN; the 90%% target is measured by make fft-busy");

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
    host.setup_ring(host.RingResult, ResultBase, 8);
    if (tracked) host.setup_ring(host.RingMeas, MeasBase, 5);
    fork
      host.consume(host.RingResult);
    join_none
    if (tracked) begin
      fork
        host.consume(host.RingMeas);
      join_none
      start_tracking();
      wait_pll();
    end

    // Capture the region, or fill it by backdoor
    $display("top_fft_busy: capturing %0d ms in region %0d from ms %0d", 8 * scenario.num_segments,
             scenario.region, scenario.start_ms);
    backdoor = $test$plusargs("backdoor") || tracked;
    if (backdoor) begin
      logic [63:0] words[$];
      words.delete();
      $display("top_fft_busy: filling the region by backdoor");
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
    if (tracked) begin
      read_latch();
      stop_tracking();
    end
    scenario.write_bank(host, Generation);
    axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
    ref_model.consume(scenario.fe.produced);
    check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
          "reference capture is short");
    scenario.fe.keep_samples = 0;
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, Generation,
                                 time_tag, expected);
    confirmed = 0;
    foreach (ref_model.search.verified[v]) confirmed += ref_model.search.verified[v].confirmed;
    $display(
        "top_fft_busy: reference model predicts %0d records, %0d candidates verified, %0d confirmed, %0d measurements, %0d leakage frames",
        expected.size(), ref_model.search.verified.size(), confirmed,
        ref_model.search.measure_count, ref_model.search.leak_frames);
    if (tracked)
      check(ref_model.search.measure_count == TrackedCount, $sformatf(
            "%0d tracked channels measured as sources, expected %0d",
            ref_model.search.measure_count,
            TrackedCount
            ));

    // Clear the counters, run the command and read them after its last search record and after
    // its last record
    search_records = 0;
    foreach (expected[r]) search_records += expected[r].phase == 2'd0;
    axil.write(host.RegPerfControl, 32'h1);
    counting = 1;
    host.push_command(scenario.command);
    produced = 0;
    for (int waited = 0; waited < 60_000_000 && produced < 32'(search_records); waited += 100) begin
      clocks(100);
      axil.read(host.ring_reg(host.RingResult, 16'h10), produced);
    end
    axil.read(host.RegPerfFftBusy, busy);
    axil.read(host.RegPerfSearchActive, active);
    $display(
        "top_fft_busy: %s: search phase, to the write of its last record (polled): input %0d, PERF_FFT_BUSY %0d, of %0d clocks, %0.2f%% and %0.2f%%",
        shape, fft_samples, busy, active,
        active == 0 ? 0.0 : 100.0 * real'(fft_samples) / real'(active),
        active == 0 ? 0.0 : 100.0 * real'(busy) / real'(active));
    scenario.wait_last(host, 0, 60_000_000);
    clocks(200);
    counting = 0;
    axil.read(host.RegPerfFftBusy, busy);
    axil.read(host.RegPerfSearchActive, active);
    check(host.received[host.RingResult].size() == expected.size(), $sformatf(
          "%0d records, expected %0d", host.received[host.RingResult].size(), expected.size()));
    foreach (host.received[host.RingResult][r]) begin
      void'(result_board.check_header(host.received[host.RingResult][r]));
      if (r < expected.size())
        result_board.compare(host.received[host.RingResult][r], record_t'(expected[r]), $sformatf(
                             "record %0d", r));
    end
    check(confirmed == prns_of(), $sformatf(
          "%0d of %0d satellites confirmed by the reference model", confirmed, prns_of()));

    // Check that the FFT took whole frames only, as its input rules require
    check(fft_frames > 0, "the FFT took no frame during the command");
    check(fft_samples == FrameSamples * fft_frames, $sformatf(
          "%0d samples taken in %0d frames, a frame missed samples", fft_samples, fft_frames));
    check(fft_valid_clocks == fft_samples, $sformatf(
          "in_valid_i high in %0d clocks, %0d of them inside a frame", fft_valid_clocks, fft_samples
          ));

    // Compare the FFT load with the target over the whole command, judged on the input samples
    ratio = active == 0 ? 0.0 : real'(busy) / real'(active);
    input_ratio = active == 0 ? 0.0 : real'(fft_samples) / real'(active);
    check(active > 0, "PERF_SEARCH_ACTIVE did not count");
    $display(
        "top_fft_busy: %s: %0d frames, input %0d and PERF_FFT_BUSY %0d of %0d clocks with the command active",
        shape, fft_frames, fft_samples, busy, active);
    if (full) begin
      verdict = input_ratio >= BusyTarget ? "pass" : "MISS";
      fill = backdoor ? "region filled by backdoor" : "region captured through the RTL";
      $display(
          "top_fft_busy: %s: input %0.2f%%, PERF_FFT_BUSY %0.2f%%, target %0.0f%% on the input: %s, %s",
          shape, 100.0 * input_ratio, 100.0 * ratio, 100.0 * BusyTarget, verdict, fill);
      check(input_ratio >= BusyTarget, $sformatf(
            "FFT input %0.2f%% over the %s command, target %0.0f%%",
            100.0 * input_ratio,
            shape,
            100.0 * BusyTarget
            ));
    end else
      $display(
          "top_fft_busy: SMOKE RUN: input %0.2f%%, PERF_FFT_BUSY %0.2f%%, a short command is not held to the target",
          100.0 * input_ratio,
          100.0 * ratio
      );

    errors += axil.errors + mem.protocol_errors + result_board.errors + ref_model.errors;
    $display("top_fft_busy: %0d checks, %0d records matched", checks, result_board.matched);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Satellites searched by the command
  function automatic int prns_of();
    return $countones(scenario.command.prn_mask);
  endfunction
endmodule
