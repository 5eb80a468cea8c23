// Cross-correlation top-level test

module tb_top_xcorr;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam bit [63:0] FeSeed = 64'd2626;
  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam int Channel = 3;
  localparam bit [31:0] MeasBase = 32'h0003_0000;
  localparam real FeSamplesPerMs = 16368.0;
  localparam real DopplerToleranceHz = 500.0;
  localparam real CellTolerance = 3.0;
  localparam real ClearDelayChips = 150.3;  // leakage of PRN 1 at -25 dB near this cell
  localparam real ClearOffsetHz = 3000.0;
  localparam int ReassignPrn = 12;

  bul_tb_harness #(.MaxCycles(64'd40_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_ring_scoreboard result_board;
  string build_dir;
  bit [15:0] generation = 16'd20;
  real float_ratio_limit;
  real truth_hz;
  bit expect_truth;  // the weak satellite must be confirmed at its truth
  bit expect_rejected;  // a check record of the weak PRN must reject the false peak
  longint strongest_candidate;  // power of the weak PRN's first checked candidate
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR top_xcorr: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  function automatic real cell_distance(real a, real b);
    real distance;
    distance = a - b;
    distance -= 2048.0 * $floor((distance + 1024.0) / 2048.0);
    return distance < 0.0 ? -distance : distance;
  endfunction


  // Read the float search of the weak PRN: every bin's best cell, its leakage and the probe
  function automatic bit read_float(string name, output int dopplers[$], output int cells[$],
                                    output real ratios[$], output real leak_db[$],
                                    output real leak_ratios[$], output real probe_ratio_zero);
    int fd, index, doppler, cell_index;
    real ratio, level;
    string word, line;
    dopplers.delete();
    cells.delete();
    ratios.delete();
    leak_db.delete();
    leak_ratios.delete();
    probe_ratio_zero = -1.0;
    fd = $fopen({build_dir, "/", name}, "r");
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "bin %d %d %d %f", index, doppler, cell_index, ratio) == 4) begin
        dopplers.push_back(doppler);
        cells.push_back(cell_index);
        ratios.push_back(ratio);
      end
      if ($sscanf(
              line, "probe %d %d %d %f", index, doppler, cell_index, ratio
          ) == 4 && doppler == 0)
        probe_ratio_zero = ratio;
      if ($sscanf(line, "leak %d %d %d %f %f", index, doppler, cell_index, level, ratio) == 5) begin
        leak_db.push_back(level);
        leak_ratios.push_back(ratio);
      end
    end
    $fclose(fd);
    return dopplers.size() > 0 && leak_db.size() == dopplers.size();
  endfunction

  // Give the host the weak PRN's data bits over the region and the model the same table
  function automatic void give_bits(int count = 4, bit strong_too = 0);
    for (int i = strong_too ? 0 : 1; i < 2; i++) begin
      int prn;
      scenario.give_bits(i, scenario.start_ms, count);
      prn = fe.sats[i].prn;
      $display("top_xcorr: host bits of PRN %0d from ms %0d sample %0d: %0d bits, signs %08b", prn,
               $signed(scenario.databits[prn-1].edge_ms), scenario.databits[prn-1].edge_sample,
               scenario.databits[prn-1].bit_count, scenario.databits[prn-1].signs[7:0]);
    end
    ref_model.search.databits = scenario.databits;
  endfunction

  // Run the NumPy search of the region on one grid
  function automatic bit float_search(string grid, string out);
    int status;
    status = $system(
        $sformatf(
            "python3 dv/scripts/float_search.py --slip --capture %s/capture.txt --grid %s/%s --out %s/%s > %s/%s.log 2>&1",
            build_dir,
            build_dir,
            grid,
            build_dir,
            out,
            build_dir,
            out
        )
    );
    check(status == 0, $sformatf("float search of %s failed with status %0d", grid, status));
    return status == 0;
  endfunction

  // Write the region and search it in floating point: the weak PRN's grid with a probe at the
  // false peak and the strong satellite as the source of leakage, and with a probe at the truth
  task automatic run_float();
    scenario.write_capture(build_dir, "capture.txt");
    scenario.write_grid(build_dir, "grid_weak.json", scenario.weak_prn, scenario.cell_of(
                        scenario.weak_prn, scenario.false_peak_chips(), scenario.strong_doppler_hz),
                        0, 1);
    scenario.write_grid(build_dir, "grid_truth.json", scenario.weak_prn, scenario.cell_of(
                        scenario.weak_prn, scenario.weak_delay_chips, truth_hz), 0, 1);
    void'(float_search("grid_weak.json", "float_weak.txt"));
    void'(float_search("grid_truth.json", "float_truth.txt"));
  endtask

  // Read the float search's peak to mean near the truth in the truth's bin
  function automatic real truth_ratio();
    int fd, index, doppler, cell_index;
    real ratio, found;
    string line;
    found = -1.0;
    fd = $fopen({build_dir, "/float_truth.txt"}, "r");
    if (fd == 0) return found;
    while ($fgets(
        line, fd
    ) > 0)
    if ($sscanf(
            line, "probe %d %d %d %f", index, doppler, cell_index, ratio
        ) == 4 && real'(doppler) == truth_hz)
      found = ratio;
    $fclose(fd);
    return found;
  endfunction

  // Show what a plain float search of the weak PRN reports. With expect_false set, its best
  // peak must lie away from the truth and be explained by the strong satellite's leakage alone.
  task automatic check_float(string name, bit expect_false, bit expect_lead);
    int dopplers[$], cells[$];
    real ratios[$], leak_db[$], leak_ratios[$], probe_ratio;
    int  best;
    real truth_cell;
    bit ok, at_truth;
    string where;
    ok = read_float(name, dopplers, cells, ratios, leak_db, leak_ratios, probe_ratio);
    check(ok, $sformatf("float search result %s missing or incomplete", name));
    if (!ok) return;
    best = 0;
    foreach (ratios[b]) if (ratios[b] > ratios[best]) best = b;
    truth_cell = scenario.cell_of(scenario.weak_prn, scenario.weak_delay_chips, truth_hz);
    foreach (dopplers[b])
      $display(
          "top_xcorr: float PRN %0d %0d Hz: best cell %0d peak to mean %0.2f, leakage there %0.1f dB, leakage alone gives %0.2f",
          scenario.weak_prn,
          dopplers[b],
          cells[b],
          ratios[b],
          leak_db[b],
          leak_ratios[b]
      );
    $display("top_xcorr: float PRN %0d at 0 Hz within 1.5 cells of %0.1f (%0.2f chips): %0.2f",
             scenario.weak_prn, scenario.cell_of(scenario.weak_prn, scenario.false_peak_chips(),
                                                 scenario.strong_doppler_hz),
             scenario.false_peak_chips(), probe_ratio);
    at_truth = real'(dopplers[best]) == truth_hz &&
        cell_distance(real'(cells[best]), truth_cell) <= CellTolerance;
    where = at_truth ? "at the truth" : "away from the truth";
    $display(
        "top_xcorr: float search reports PRN %0d at %0d Hz cell %0d (%0.2f chips), peak to mean %0.2f against a threshold of %0.2f, %s",
        scenario.weak_prn, dopplers[best], cells[best], real'(cells[best]) * 1023.0 / 2048.0,
        ratios[best], float_ratio_limit, where);
    if (expect_lead)
      check(ratios[best] > float_ratio_limit && at_truth, $sformatf(
            "float search best peak of PRN %0d is not at its truth", scenario.weak_prn));
    if (!expect_false) return;
    check(ratios[best] > float_ratio_limit && !at_truth, $sformatf(
          "float search best peak of PRN %0d is not a false detection", scenario.weak_prn));
    check(leak_ratios[best] > float_ratio_limit, $sformatf(
          "leakage alone gives %0.2f at the float search's best peak, below the threshold",
          leak_ratios[best]
          ));
  endtask

  // Tell whether a record reports the weak PRN away from its truth. A report is a confirmed
  // verification record, which is what a handoff follows.
  function automatic bit false_report(result_record_t record);
    real truth_cell;
    if (int'(record.prn) != scenario.weak_prn - 1 || !record.detected) return 0;
    if (record.header.flags != 8'(ResultOk) || record.phase != 2'd2) return 0;
    truth_cell = scenario.cell_of(scenario.weak_prn, scenario.weak_delay_chips, truth_hz);
    return cell_distance(
        real'(record.peaks[0].peak.code_cell), truth_cell
    ) > CellTolerance || real'($signed(
        record.doppler_hz
    )) > truth_hz + DopplerToleranceHz || real'($signed(
        record.doppler_hz
    )) < truth_hz - DopplerToleranceHz;
  endfunction

  // Tell whether a record lies on the weak PRN's false peak at the strong satellite's Doppler
  function automatic bit on_false_peak(result_record_t record);
    real false_cell;
    if (int'(record.prn) != scenario.weak_prn - 1) return 0;
    false_cell = scenario.cell_of(scenario.weak_prn, scenario.false_peak_chips(),
                                  scenario.strong_doppler_hz);
    return cell_distance(
        real'(record.peaks[0].peak.code_cell), false_cell
    ) <= CellTolerance && real'($signed(
        record.doppler_hz
    )) <= scenario.strong_doppler_hz + DopplerToleranceHz && real'($signed(
        record.doppler_hz
    )) >= scenario.strong_doppler_hz - DopplerToleranceHz;
  endfunction

  // Tell whether a check record rejects a candidate of the weak PRN on the false peak
  function automatic bit rejects_false_peak(const ref result_record_t records[$]);
    foreach (records[r])
    if (records[r].phase == 2'd1 && on_false_peak(
            records[r]
        ) && records[r].header.flags == 8'(ResultCrossRejected))
      return 1;
    return 0;
  endfunction

  // Tell whether a candidate of the weak PRN on the false peak passes the check
  function automatic bit passes_false_peak(const ref result_record_t records[$]);
    foreach (records[r])
    if (records[r].phase == 2'd1 && on_false_peak(records[r]) && records[r].detected) return 1;
    return 0;
  endfunction

  // Say what became of the weak PRN's true peak in each phase
  function automatic void describe_truth(const ref result_record_t records[$], input string label);
    real truth_cell;
    int  near_peaks;
    truth_cell = scenario.cell_of(scenario.weak_prn, scenario.weak_delay_chips, truth_hz);
    near_peaks = 0;
    foreach (records[r]) begin
      result_record_t record;
      record = records[r];
      if (int'(record.prn) != scenario.weak_prn - 1) continue;
      if (real'($signed(
              record.doppler_hz
          )) > truth_hz + DopplerToleranceHz || real'($signed(
              record.doppler_hz
          )) < truth_hz - DopplerToleranceHz)
        continue;
      for (int i = 0; i < 4; i++) begin
        if (cell_distance(real'(record.peaks[i].peak.code_cell), truth_cell) > CellTolerance)
          continue;
        near_peaks++;
        $display(
            "top_xcorr: %s: true peak of PRN %0d in phase %0d at %0d Hz: peak %0d power %0d cell %0d, floor %0d threshold %0d, status %0d detected %0d",
            label, scenario.weak_prn, record.phase, $signed(record.doppler_hz), i,
            record.peaks[i].peak.power, record.peaks[i].peak.code_cell, record.floor,
            record.threshold, record.header.flags, record.detected);
      end
    end
    if (near_peaks == 0)
      $display(
          "top_xcorr: %s: the true peak of PRN %0d (%0.0f Hz, cell %0.1f) is among no record's four peaks",
          label,
          scenario.weak_prn,
          truth_hz,
          truth_cell
      );
  endfunction

  // Say whether the weak PRN is confirmed at its truth, and if not, how the float search sees it
  function automatic void report_truth(const ref result_record_t records[$], input string label);
    real truth_cell, ratio;
    bit found;
    truth_cell = scenario.cell_of(scenario.weak_prn, scenario.weak_delay_chips, truth_hz);
    found = 0;
    foreach (records[r])
    if (int'(records[r].prn) == scenario.weak_prn - 1 && records[r].phase == 2'd2 &&
        records[r].detected && !false_report(
            records[r]
        )) begin
      found = 1;
      $display(
          "top_xcorr: %s: PRN %0d detected at its truth: %0d Hz cell %0d, truth %0.0f Hz cell %0.1f",
          label, scenario.weak_prn, $signed(records[r].doppler_hz),
          records[r].peaks[0].peak.code_cell, truth_hz, truth_cell);
    end
    if (!found && !expect_rejected) begin
      ratio = truth_ratio();
      $display(
          "top_xcorr: %s: PRN %0d not detected; the float search gives peak to mean %0.2f within 1.5 cells of its truth (%0.0f Hz, cell %0.1f) against a threshold of %0.2f",
          label, scenario.weak_prn, ratio, truth_hz, truth_cell, float_ratio_limit);
    end
    if (expect_truth)
      check(found, $sformatf("%s: PRN %0d is not confirmed at its truth", label, scenario.weak_prn
            ));
  endfunction

  // Count the false reports among a command's records and say what became of the truth
  function automatic int summarize(const ref result_record_t records[$], input string label);
    int false_reports;
    string exhausted;
    false_reports = 0;
    foreach (records[r]) begin
      result_record_t record;
      record = records[r];
      if (record.phase != 2'd0 || record.detected)
        $display(
            "top_xcorr: %s: PRN %0d phase %0d status %0d %0d Hz detected %0d peak %0d cell %0d floor %0d",
            label,
            int'(record.prn) + 1,
            record.phase,
            record.header.flags,
            $signed(
                record.doppler_hz
            ),
            record.detected,
            record.peaks[0].peak.power,
            record.peaks[0].peak.code_cell,
            record.floor
        );
      exhausted = record.peaks[1][30] ? ", every rank rejected" : "";
      if (record.phase == 2'd1)
        $display(
            "top_xcorr: %s: PRN %0d check: log power %0d, largest leakage %0d from source %0d (power %0d, assignment %0d), %0d sources, margin %0d%s",
            label,
            int'(record.prn) + 1,
            bul_ref_search::lambda(
                longint'(record.peaks[0].peak.power)
            ),
            record.peaks[1][12:0],
            record.peaks[1][29:24],
            record.peaks[2][23:0],
            record.peaks[2][31:24],
            record.peaks[1][21:16],
            bul_ref_search::mu(
                int'(scenario.cfg.leak_margin)
            ),
            exhausted
        );
      if (false_report(record)) begin
        false_reports++;
        $display(
            "top_xcorr: %s: PRN %0d phase %0d reported at %0d Hz cell %0d, truth %0.0f Hz cell %0.1f",
            label, scenario.weak_prn, record.phase, $signed(record.doppler_hz),
            record.peaks[0].peak.code_cell, truth_hz, scenario.cell_of(
            scenario.weak_prn, scenario.weak_delay_chips, truth_hz));
      end
    end
    foreach (ref_model.search.verified[v])
    if (ref_model.search.verified[v].prn == scenario.weak_prn)
      $display(
          "top_xcorr: %s: PRN %0d verified at %0d Hz (refined %0d Hz) cell %0d and %0d/16, confirmed %0d",
          label,
          scenario.weak_prn,
          ref_model.search.verified[v].doppler,
          ref_model.search.verified[v].refined_doppler,
          ref_model.search.verified[v].peak_cell,
          ref_model.search.verified[v].code_frac,
          ref_model.search.verified[v].confirmed
      );
    return false_reports;
  endfunction

  // Run one command and compare every record with the reference model
  task automatic run_command(bit [31:0] time_tag, string label, bit expect_false, bit model_only);
    result_record_t expected[$];
    int first, false_predicted, false_seen;
    result_record_t seen_records[$];
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, generation + 1,
                                 time_tag, expected);
    $display(
        "top_xcorr: %s: reference model predicts %0d result records, %0d leakage frames, %0d channel measurements, %0d candidate-source measurements in %0d passes",
        label, expected.size(), ref_model.search.leak_frames, ref_model.search.measure_count,
        ref_model.search.source_measure_count, ref_model.search.source_measure_passes);
    if (ref_model.search.candidates[scenario.weak_prn-1].size() > 0)
      strongest_candidate = ref_model.search.candidates[scenario.weak_prn-1][0].power;
    false_predicted = summarize(expected, {label, " (reference)"});
    if (expect_false && expect_rejected)
      check(passes_false_peak(expected), $sformatf(
            "%s: the reference model rejects every candidate of PRN %0d on the false peak",
            label,
            scenario.weak_prn
            ));
    else if (expect_false)
      check(false_predicted > 0, $sformatf(
            "%s: the reference model reports no false peak of PRN %0d with the check disabled",
            label,
            scenario.weak_prn
            ));
    else
      check(false_predicted == 0, $sformatf(
            "%s: the reference model reports %0d false peaks of PRN %0d",
            label,
            false_predicted,
            scenario.weak_prn
            ));
    if (expect_rejected && !expect_false)
      check(rejects_false_peak(expected), $sformatf(
            "%s: the reference model rejects no candidate of PRN %0d on the false peak",
            label,
            scenario.weak_prn
            ));
    if (model_only) return;

    generation++;
    scenario.write_bank(host, generation);
    first = host.received[host.RingResult].size();
    host.push_command(scenario.command);
    scenario.wait_last(host, first, 20_000_000);
    check(host.received[host.RingResult].size() == first + expected.size(), $sformatf(
          "%s: %0d records, expected %0d",
          label,
          host.received[host.RingResult].size() - first,
          expected.size()
          ));
    for (int r = first; r < host.received[host.RingResult].size(); r++) begin
      void'(result_board.check_header(host.received[host.RingResult][r]));
      seen_records.push_back(result_record_t'(host.received[host.RingResult][r]));
      if (r - first < expected.size())
        result_board.compare(host.received[host.RingResult][r], record_t'(expected[r-first]),
                             $sformatf("%s record %0d", label, r - first));
    end
    false_seen = summarize(seen_records, label);
    if (!expect_false)
      check(false_seen == 0, $sformatf(
            "%s: %0d false reports of PRN %0d", label, false_seen, scenario.weak_prn));
    describe_truth(seen_records, label);
    report_truth(seen_records, label);
    if (expect_rejected && !expect_false)
      check(rejects_false_peak(seen_records), $sformatf(
            "%s: no check record rejects a candidate of PRN %0d on the false peak",
            label,
            scenario.weak_prn
            ));

    // Check that the false peak at the strong satellite's Doppler is never confirmed
    foreach (seen_records[r])
      if (!expect_false && seen_records[r].phase == 2'd2 && seen_records[r].detected)
        check(!on_false_peak(seen_records[r]), $sformatf(
              "%s: PRN %0d confirmed on the false peak at %0d Hz cell %0d",
              label,
              scenario.weak_prn,
              $signed(
                  seen_records[r].doppler_hz
              ),
              seen_records[r].peaks[0].peak.code_cell
              ));
  endtask

  // Put a channel on the strong satellite a few ms ahead, starting from the truth
  task automatic start_tracking();
    bul_loop_settings_t settings;
    bit [31:0] words[6];
    bit [31:0] ms;
    longint start;
    real phase, doppler;
    bul_sat sat;
    sat = fe.sats[0];
    settings = bul_ref_track_env::default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 46.0;
    settings.dll_hz = 2.0;
    settings.pll_lock_threshold = 6000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 1;
    bul_ref_track_env::loop_words(settings, words);
    for (int w = 0; w < 6; w++)
      axil.write(host.chan_reg(16'h2000, Channel, 16'(16'h1C + 4 * w)), words[w]);
    axil.read(host.RegMsCount, ms);
    start = (longint'(ms) + 3) * 16368;
    phase = fe.code_chips(sat, start - longint'(bul_ref_track_env::FilterDelay)) -
        bul_ref_track_env::ReplicaCentre;
    phase = phase - 1023.0 * $floor(phase / 1023.0);
    doppler = sat.doppler_hz;
    axil.write(host.chan_reg(16'h2000, Channel, 16'h08), 32'(start));
    axil.write(host.chan_reg(16'h2000, Channel, 16'h0C), 32'(longint'($floor(
               doppler / 8.184e6 * 4294967296.0 + 0.5))));
    axil.write(host.chan_reg(16'h2000, Channel, 16'h10), 32'(longint'($floor(
               536870912.0 * (1.0 + doppler / 1575.42e6) + 0.5))));
    axil.write(host.chan_reg(16'h2000, Channel, 16'h14), 32'(longint'($floor(phase))));
    axil.write(host.chan_reg(16'h2000, Channel, 16'h18), 32'(longint'((phase - $floor(phase
               )) * 4294967296.0)));
    axil.write(host.chan_reg(16'h2000, Channel, 16'h00), bul_ref_track_env::control_word(
               1, 0, scenario.strong_prn, settings));
    axil.write(host.RegCommit, 32'd2);
    $display("top_xcorr: channel %0d tracks PRN %0d from sample %0d", Channel, scenario.strong_prn,
             start);
  endtask

  // Wait until the tracking channel reaches PLL tracking
  task automatic wait_pll();
    bit [31:0] status, ms;
    int polls;
    polls = 0;
    do begin
      clocks(5_000);
      axil.read(16'h8000 + 16'(Channel * 16), status);
      polls++;
    end while (status[1:0] != 2'(TrackPll) && polls < 2000);
    axil.read(host.RegMsCount, ms);
    check(status[1:0] == 2'(TrackPll), $sformatf(
          "channel %0d is not in PLL tracking by ms %0d", Channel, ms));
    $display("top_xcorr: channel %0d in PLL tracking at ms %0d, C/N0 %0d", Channel, ms,
             status[31:16]);
  endtask

  // Place the snapshot 1 ms after the channel starts, so that the pull-in runs during the capture
  task automatic place_snapshot();
    bit [31:0] ms;
    axil.read(host.RegMsCount, ms);
    scenario.start_ms = longint'(ms) + 4;
  endtask

  // Reassign the tracking channel to another PRN and wait until its active bank holds it
  task automatic reassign_channel(int prn);
    bul_loop_settings_t settings;
    bit [31:0] control;
    int polls;
    settings = bul_ref_track_env::default_settings();
    axil.write(host.chan_reg(16'h2000, Channel, 16'h00), bul_ref_track_env::control_word(
               1, 0, prn, settings));
    axil.write(host.RegCommit, 32'd3);
    polls = 0;
    do begin
      clocks(2_000);
      axil.read(host.chan_reg(16'h6000, Channel, 16'h00), control);
      polls++;
    end while (control[12:8] != 5'(prn - 1) && polls < 100);
    check(control[12:8] == 5'(prn - 1), $sformatf(
          "channel %0d active bank holds PRN field %0d after the reassignment to PRN %0d",
          Channel,
          control[12:8],
          prn
          ));
    $display("top_xcorr: channel %0d reassigned to PRN %0d after the capture", Channel, prn);
  endtask

  // Give the model a latch of the strong satellite taken from the truth at the region's end, in
  // place of the block's latch, for runs of the model alone
  function automatic void truth_latch(bit [31:0] time_tag);
    bul_latch_entry_t entry;
    longint sample;
    real chips, doppler;
    sample = (longint'(time_tag) + 8 * longint'(scenario.num_segments)) * 16368;
    chips = fe.code_chips(fe.sats[0], sample - longint'(bul_ref_track_env::FilterDelay)) -
        bul_ref_track_env::ReplicaCentre;
    chips = chips - 1023.0 * $floor(chips / 1023.0);
    doppler = fe.sats[0].doppler_hz;
    entry.active = 1;
    entry.prn = scenario.strong_prn - 1;
    entry.assignment = 1;
    entry.sample = 32'(sample);
    entry.code_chip = int'($floor(chips));
    entry.code_frac_1024 = int'($floor((chips - $floor(chips)) * 1024.0));
    entry.carrier_freq = 32'(longint'($floor(doppler / 8.184e6 * 4294967296.0 + 0.5)));
    entry.code_rate = 32'(longint'($floor(536870912.0 * (1.0 + doppler / 1575.42e6) + 0.5)));
    entry.cn0 = 0;
    ref_model.search.latch[Channel] = entry;
    $display("top_xcorr: model alone, latch of PRN %0d from the truth: chip %0d + %0d/1024",
             scenario.strong_prn, entry.code_chip, entry.code_frac_1024);
  endfunction

  // Take the channel latch of the region from the measurement records of its epoch
  task automatic read_latch(bit [31:0] time_tag);
    bit found;
    meas_record_t record;
    bul_latch_entry_t entry;
    longint phase, truth, error;
    found = 0;
    for (int waited = 0; waited < 400 && !found; waited++) begin
      clocks(500);
      foreach (host.received[host.RingMeas][r]) begin
        meas_record_t candidate;
        candidate = meas_record_t'(host.received[host.RingMeas][r]);
        if (!found && int'(candidate.channel) == Channel) begin
          record = candidate;
          found  = 1;
        end
      end
    end
    check(found, "no measurement record of the region's channel latch");
    if (!found) return;
    check(record.mode == TrackPll, $sformatf(
          "channel %0d latched in mode %0d, not in PLL tracking", Channel, record.mode));
    entry.active = 1;
    entry.prn = int'(record.prn);
    entry.assignment = int'(record.assignment);
    entry.sample = record.sample_count[31:0];
    entry.code_chip = int'(record.code_phase_1024 >> 10);
    entry.code_frac_1024 = int'(record.code_phase_1024[9:0]);
    entry.carrier_freq = record.carrier_freq;
    entry.code_rate = record.code_rate;
    entry.cn0 = int'(record.cn0);
    ref_model.search.latch[Channel] = entry;

    // Compare the phase carried back to the time tag with the truth
    phase = bul_ref_search::latch_phase(entry, time_tag) - 511;
    truth = longint'($floor(
        2048.0 * (fe.code_chips(
            fe.sats[0], 2 * 8184 * longint'(time_tag) - 4
        ) - bul_ref_track_env::ReplicaCentre) + 0.5
    ));
    error = (phase - truth) % (1023 * 2048);
    if (error > 1023 * 1024) error -= 1023 * 2048;
    if (error < -1023 * 1024) error += 1023 * 2048;
    $display(
        "top_xcorr: latch of channel %0d at sample %0d: PRN %0d, assignment %0d, chip %0d + %0d/1024, C/N0 %0d, carried to ms %0d: %0.4f chip from the truth",
        Channel, entry.sample, entry.prn + 1, entry.assignment, entry.code_chip,
        entry.code_frac_1024, entry.cn0, time_tag, real'(error) / 2048.0);
    check(
        error <= 100 && error >= -100, $sformatf(
        "latched phase carried to the time tag is %0.4f chip from the truth", real'(error) / 2048.0
        ));
  endtask

  initial begin
    bit ok, swap, model_only, tracked, ring, clear, reassign, bits, backdoor, source_bits, offbin;
    int offbin_hz;
    real strong_dbhz, strong_hz;
    bit [31:0] time_tag;
    string paths, form;
    u_harness.wait_selected();
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/test/top_xcorr";
    if (!$value$plusargs("strong_dbhz=%f", strong_dbhz)) strong_dbhz = 50.0;
    if (!$value$plusargs("strong_hz=%f", strong_hz)) strong_hz = 0.0;
    swap = $test$plusargs("swap");
    model_only = $test$plusargs("model_only");
    tracked = $test$plusargs("tracked");
    ring = $test$plusargs("ring");
    clear = $test$plusargs("clear");
    reassign = $test$plusargs("reassign");
    bits = $test$plusargs("bits");
    source_bits = $test$plusargs("source_bits");
    offbin = $test$plusargs("offbin");
    if (!$value$plusargs("offbin_hz=%d", offbin_hz)) offbin_hz = 8;
    backdoor = $test$plusargs("backdoor") && !tracked;
    expect_truth = clear;
    expect_rejected = source_bits || offbin;

    // Place the requirements' case, or a direct weak satellite at an unrelated code phase
    fe = new(u_harness.fe_if, FeSeed + 64'(swap));
    ref_model = new();
    scenario = new(fe, ref_model);
    if (clear) begin
      scenario.weak_delay_chips = ClearDelayChips;
      scenario.weak_offset_hz = ClearOffsetHz;
      scenario.weak_dbhz = strong_dbhz - 10.0;
      scenario.weak_direct = 1;
    end
    scenario.xcorr_scenario(swap, strong_dbhz, strong_hz);
    if (bits) scenario.xcorr_bits_scenario();
    if (source_bits) scenario.xcorr_source_bits_scenario();
    if (offbin) scenario.xcorr_offbin_scenario(offbin_hz);
    truth_hz = strong_hz + scenario.weak_offset_hz;
    fe.start_gap = 400;
    float_ratio_limit = real'(scenario.cfg.threshold_factor) / 256.0;
    paths = scenario.weak_direct ? "" : " through echoes only";
    form = "";
    if (tracked) form = {form, ", strong satellite tracked"};
    if (reassign) form = {form, " and its channel reassigned after the capture"};
    if (ring) form = {form, ", ring region"};
    $display(
        "top_xcorr: PRN %0d at %0.1f dB-Hz, %0.0f Hz, 608.27 chips beside PRN %0d at %0.1f dB-Hz, %0.0f Hz, %0.2f chips%s, leak margin %0d%s",
        scenario.strong_prn, strong_dbhz, strong_hz, scenario.weak_prn, scenario.weak_dbhz,
        truth_hz, scenario.weak_delay_chips, paths, scenario.cfg.leak_margin, form);
    if (bits)
      $display(
          "top_xcorr: both satellites carry data bits, PRN %0d's edges 5 ms after PRN %0d's, one %0d ms block with host bits for PRN %0d only",
          scenario.strong_prn,
          scenario.weak_prn,
          scenario.long_k_ms,
          scenario.weak_prn
      );
    if (source_bits)
      $display(
          "top_xcorr: both satellites carry the same alternating bits with edges 8 ms into every 20 ms block, PRN %0d searched without host bits and PRN %0d with them",
          scenario.strong_prn,
          scenario.weak_prn
      );
    if (offbin)
      $display(
          "top_xcorr: both PRNs searched with host bits in one 100 ms block on 25 Hz bins, PRN %0d's nearest bin %0d Hz from its Doppler",
          scenario.strong_prn,
          offbin_hz
      );

    if (model_only) begin
      time_tag = 32'(scenario.start_ms);
      if (bits) scenario.cancel_strong_bits();
      check(scenario.prepare(), "reference capture is short");
      if (tracked) truth_latch(time_tag);
      if (bits) give_bits();
      if (source_bits) give_bits(4);
      if (offbin) give_bits(7, 1);
    end else begin
      axil = new(u_harness.axil_if, 64'd61);
      mem = new(u_harness.axi_if, 64'd62);
      host = new(axil, mem, 64'd63);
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
      host.setup_ring(host.RingCommand, CmdBase, 3);
      host.setup_ring(host.RingResult, ResultBase, 7);
      host.setup_ring(host.RingMeas, MeasBase, 6);
      fork
        host.consume(host.RingResult);
        host.consume(host.RingMeas);
      join_none
      if (tracked) start_tracking();

      // Capture a snapshot, or run a ring and freeze it
      if (ring) begin
        bit [31:0] ms;
        $display("top_xcorr: ring of %0d ms in region %0d", 8 * scenario.num_segments,
                 scenario.region);
        host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                            RegionCmdRing);
        // Freeze once the ring holds a whole region and the channel tracks in PLL
        wait_pll();
        do begin
          clocks(5000);
          axil.read(host.RegMsCount, ms);
        end while (ms < 8 * scenario.num_segments + 2);
        host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                            RegionCmdFreeze);
        $display("top_xcorr: ring frozen at ms %0d", ms);
        host.wait_region(scenario.region, RegionValid, 4 * 98208, ok);
      end else if (backdoor) begin
        logic [63:0] words[$];

        // Fill the region from the reference chain instead of capturing it
        check(scenario.prepare(), "reference capture is short");
        for (int w = 0; w < 1024 * scenario.num_segments; w++)
        words.push_back(ref_model.region_word(scenario.start_ms, w));
        host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                            RegionCmdSnapshot, u_harness.BackdoorParkMs);
        u_harness.backdoor_region(scenario.region, 32'(scenario.start_ms), words);
        $display("top_xcorr: %0d ms from ms %0d filled into region %0d by backdoor",
                 8 * scenario.num_segments, scenario.start_ms, scenario.region);
        host.wait_region(scenario.region, RegionValid, 98208, ok);
      end else begin
        if (tracked) place_snapshot();
        if (bits) scenario.cancel_strong_bits();
        $display("top_xcorr: capturing %0d ms in region %0d from ms %0d",
                 8 * scenario.num_segments, scenario.region, scenario.start_ms);
        host.region_command(scenario.region, scenario.first_segment, scenario.num_segments,
                            RegionCmdSnapshot, 32'(scenario.start_ms));
        host.wait_region(scenario.region, RegionValid,
                         int'(scenario.samples_needed() / 16368 + 2) * 98208, ok);
        if (tracked) wait_pll();
      end
      check(ok, "region did not become valid");
      axil.read(host.region_reg(scenario.region, 16'h10), time_tag);
      scenario.start_ms = longint'(time_tag);
      if (tracked) read_latch(time_tag);
      if (reassign) reassign_channel(ReassignPrn);
      if (bits) give_bits();
      if (source_bits) give_bits(4);
      if (offbin) give_bits(7, 1);
      if (!backdoor) begin
        ref_model.consume(fe.produced);
        check(ref_model.load_region(scenario.start_ms, scenario.num_segments),
              "reference capture is short");
      end
      fe.keep_samples = 0;
    end

    // Show that the earlier rule for a candidate source with another wipe-off reports the false
    // peak, then run the command under the block's rule
    if (source_bits || offbin) begin
      command_t command;
      command = scenario.command;
      ref_model.search.source_rule = source_bits ? bul_ref_search::SourceSearchPower :
          bul_ref_search::SourceOneDoppler;
      scenario.command.command_id[15:8] = 8'hEE;
      run_command(time_tag,
                  source_bits ? "model taking the strong PRN's own search power" :
                  "model measuring the strong PRN at its bin centre alone",
                  1, 1);
      ref_model.search.source_rule = bul_ref_search::SourceMeasured;
      scenario.command = command;
      run_command(time_tag, source_bits ? "source bits" : "off-bin source", 0, model_only);
    end else begin
      // Search the captured region in floating point. Without a tracked channel the requirements'
      // case must show its false peak there, and the direct weak satellite must lead at its truth.
      scenario.xcorr_command(ring, 1);
      run_float();
      check_float("float_weak.txt", !tracked && !clear, clear);

      // Search cold and with assistance, the weak PRN alone when the strong one is tracked. The
      // cold grid of 1 kHz bins holds the Dopplers only when the strong satellite is at 0 Hz. The
      // review cases run the assisted command alone.
      if (!ring && !reassign && !bits) begin
        scenario.xcorr_command(0, !tracked);
        run_command(time_tag, "cold", 0, model_only);
      end
      scenario.xcorr_command(1, !tracked);
      run_command(time_tag, "assisted", 0, model_only);
      if (!tracked && !clear) begin
        scenario.xcorr_command(0, 1);
        scenario.command.command_id[12] = 1'b1;
        scenario.cfg.check_margin = 8'd255;
        run_command(time_tag, "cold with no source qualifying", 1, model_only);
      end
    end

    // Show that the strong channel measured without the weak PRN's wipe-off would not qualify as
    // a source of the weak PRN's strongest candidate, while with it, it does
    if (bits) begin
      longint plain, wiped, candidate;
      plain = ref_model.search.measure(ref_model.search.latch[Channel], scenario.weak_prn, 0, 0,
                                       time_tag, scenario.long_k_ms, 1);
      wiped = ref_model.search.measure(ref_model.search.latch[Channel], scenario.weak_prn, 1, 0,
                                       time_tag, scenario.long_k_ms, 1);
      candidate = strongest_candidate;
      $display(
          "top_xcorr: PRN %0d measured %0d without PRN %0d's wipe-off and %0d with it, against the candidate's %0d and a check margin of %0d",
          scenario.strong_prn, plain, scenario.weak_prn, wiped, candidate, bul_ref_search::mu(
          int'(scenario.cfg.check_margin)));
      check(bul_ref_search::lambda(plain) - bul_ref_search::lambda(candidate) < bul_ref_search::mu(
            int'(scenario.cfg.check_margin)) && bul_ref_search::lambda(wiped
            ) - bul_ref_search::lambda(candidate) >= bul_ref_search::mu(
            int'(scenario.cfg.check_margin)),
            "the strong channel qualifies alike with and without the weak PRN's wipe-off");
    end

    // Show that a check of the channel's new PRN instead of the latched one reports the leakage
    if (reassign) begin
      bul_latch_entry_t kept;
      kept = ref_model.search.latch[Channel];
      ref_model.search.latch[Channel].prn = ReassignPrn - 1;
      scenario.xcorr_command(1, 0);
      run_command(time_tag, "assisted, model checking the channel's new PRN", 1, 1);
      ref_model.search.latch[Channel] = kept;
    end

    if (!model_only) begin
      region_state_e state;
      int owners;
      bit refused;
      host.region_status(scenario.region, state, owners, refused);
      check(state == RegionValid && owners == 0, $sformatf(
            "region state %0d owners %0d after the commands", state, owners));
      errors += axil.errors + mem.protocol_errors + result_board.errors;
      $display("top_xcorr: %0d records matched", result_board.matched);
    end
    errors += ref_model.errors;
    $display("top_xcorr: %0d checks, %0d reference frames", checks, ref_model.search.frames);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
