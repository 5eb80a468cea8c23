// Search handoff top-level test

module tb_top_handoff;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int Prn = 7;
  localparam int Channel = 5;
  localparam int SpareChannel = 6;
  localparam int OtherChannel = 10;
  localparam bit [23:0] Pool = (24'h1 << Channel) | (24'h1 << SpareChannel);
  localparam int Region = 1;
  localparam int FirstSegment = 4;
  localparam int StartMs = 1;
  localparam int FineStepHz = 50;
  localparam int FineSteps = 15;
  localparam int AssistCenterHz = 1525;
  localparam int AssistHalfWidthHz = 500;
  localparam int TrackMs = 30;
  localparam int SetupWindow = 512;
  localparam int SampleClocks = 12;
  localparam int AfterCommitMs = 8;
  localparam int SettledMs = 8;
  localparam bit [31:0] CmdBase = 32'h0001_0000;
  localparam bit [31:0] ResultBase = 32'h0002_0000;
  localparam bit [15:0] CommandId = 16'h0D0F;
  localparam bit [15:0] GenChannels = 16'd2;
  localparam bit [15:0] GenSearch = 16'd3;
  localparam bit [15:0] GenDuring = 16'd4;
  localparam bit [15:0] GenBandwidth = 16'd5;

  // Search grid: the best bin is the nearest of 50 Hz steps or, with noise, a neighbour
  localparam real SearchDopplerTolerance = 1.5 * FineStepHz;
  localparam real SearchCellTolerance = 1.5;

  // Handoff code phase: half a code cell (0.25 chip) plus 0.05 chip for the peak in noise
  localparam real HandoffCodeTolerance = 0.30;

  // The 2 Hz DLL moves the code by a small part of its error in the run, so the
  // measured code phase keeps the handoff tolerance. The PLL limits before the commit match
  // top_track. The mean limit after the commit is the 99.73% point of the 8-record mean of the
  // narrowed loop, which keeps the phase error of the wider loop (dv/scripts/loop_transient.py).
  localparam real CodeTolerance = 0.30;
  localparam real DopplerTolerance = 12.0;
  localparam real DopplerMeanTolerance = 1.5;
  localparam real NarrowMeanTolerance = 2.4;

  bul_tb_harness #(.MaxCycles(64'd8_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_ref_model ref_model;
  bul_search_scenario scenario;
  bul_sat sat;
  bul_loop_settings_t settings;
  bul_loop_settings_t narrow_settings;
  bul_verified_t outcome;
  bit model_confirmed;

  // Handoff as seen in the pending bank
  bit [31:0] handoff_control;
  bit [31:0] handoff_start;
  bit [31:0] handoff_carrier;
  bit [31:0] handoff_code_rate;
  bit [31:0] handoff_code_chip;
  bit [31:0] handoff_code_frac;
  int handoff_assignment;
  longint region_tag;
  longint ms_before_command;
  longint ms_after_command;

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real wrap_chips(real value);
    return value - 1023.0 * $floor(value / 1023.0 + 0.5);
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge u_harness.clk);
  endtask

  task automatic read_ms(output longint ms);
    bit [31:0] value;
    axil.read(host.RegMsCount, value);
    ms = longint'(value);
  endtask

  // Commit loop banks to both pool channels with the channels disabled
  task automatic setup_channels();
    bit [31:0] value;
    longint commit_clock;
    int pool_channels[2];
    pool_channels = '{Channel, SpareChannel};
    foreach (pool_channels[i]) begin
      int channel;
      channel = pool_channels[i];
      env.write_loop(channel, settings);
      axil.write(host.chan_reg(16'h2000, channel, 16'h00), env.control_word(0, 0, 1, settings));
    end
    axil.write(host.RegCommit, 32'(GenChannels));
    commit_clock = u_harness.cycle;

    // Check the bank is not taken inside the setup window
    axil.read(host.chan_reg(16'h6000, Channel, 16'h34), value);
    env.check(u_harness.cycle < commit_clock + SetupWindow - 2 * SampleClocks,
              "the read of the active bank ended after the setup window");
    env.check(value[15:0] == 0, $sformatf(
              "channel %0d active generation %0d inside the setup window, expected 0",
              Channel,
              value[15:0]
              ));

    // Wait for the first DFE sample of the disabled channel after its due clock
    while (u_harness.cycle < commit_clock + SetupWindow + 3 * SampleClocks) clocks(1);
    axil.read(host.chan_reg(16'h6000, Channel, 16'h34), value);
    env.check(value[15:0] == GenChannels, $sformatf(
              "channel %0d active generation %0d after the setup window, expected %0d",
              Channel,
              value[15:0],
              GenChannels
              ));
    $display("top_handoff: pool channels %0d and %0d hold loop banks, disabled", Channel,
             SpareChannel);
  endtask

  // Write the search bank with the assistance for the satellite and commit it. The check and
  // verification fields keep their reset values, so the verification pass has one hypothesis.
  task automatic setup_search();
    int p;
    p = Prn - 1;
    scenario.cfg = '0;
    scenario.cfg.threshold_factor = 16'h0300;
    scenario.cfg.fine_step_hz = 16'(FineStepHz);
    scenario.cfg.fine_steps = FineSteps;
    scenario.cfg.handoff_pool = Pool;
    scenario.assist[p].enable = 1;
    scenario.assist[p].doppler_center_hz = 16'(AssistCenterHz);
    scenario.assist[p].doppler_half_width_hz = 16'(AssistHalfWidthHz);
    scenario.assist[p].code_center = CellW'(int'(scenario.expected_cell(0)));
    scenario.assist[p].code_half_width = CellW'(32);
    scenario.write_bank(host, GenSearch);
    $display("top_handoff: search bank committed, pool %06h, assistance at %0d Hz and cell %0d",
             Pool, AssistCenterHz, int'(scenario.expected_cell(0)));
  endtask

  // Commit to a pool channel and to a channel outside the pool while the command runs
  task automatic commit_during_command();
    bit [31:0] value;
    bit busy_seen;
    busy_seen = 0;
    for (int poll = 0; poll < 400 && !busy_seen; poll++) begin
      axil.read(host.RegSearchStatus, value);
      busy_seen = value[1];
      if (!busy_seen) clocks(500);
    end
    env.check(busy_seen, "SEARCH_STATUS never showed the command running");
    clocks(5000);
    axil.write(host.chan_reg(16'h2000, SpareChannel, 16'h30), 32'd2);
    axil.write(host.chan_reg(16'h2000, OtherChannel, 16'h30), 32'd3);
    axil.write(host.RegCommit, 32'(GenDuring));
    axil.read(host.RegSearchStatus, value);
    env.check(value[1], "the command ended before the commit, so the refusal was not exercised");
    axil.read(host.RegCommitRefused, value);
    env.check(value[23:0] == 24'h1 << SpareChannel, $sformatf(
              "COMMIT_REFUSED %06h after a commit to pool channel %0d, expected %06h",
              value[23:0],
              SpareChannel,
              24'h1 << SpareChannel
              ));
    axil.read(host.RegIrqStatus, value);
    env.check(value[12], "IRQ_STATUS bit 12 clear after a refused commit");
    axil.read(host.RegShadowDirty, value);
    env.check(value[SpareChannel] && !value[OtherChannel], $sformatf(
              "SHADOW_DIRTY %06h, expected channel %0d dirty and %0d clean",
              value[23:0],
              SpareChannel,
              OtherChannel
              ));
    axil.read(host.chan_reg(16'h4000, SpareChannel, 16'h34), value);
    env.check(value[15:0] == GenChannels, $sformatf(
              "refused channel %0d pending generation %0d, expected %0d",
              SpareChannel,
              value[15:0],
              GenChannels
              ));
    axil.read(host.chan_reg(16'h4000, OtherChannel, 16'h34), value);
    env.check(value[15:0] == GenDuring, $sformatf(
              "channel %0d outside the pool has pending generation %0d, expected %0d",
              OtherChannel,
              value[15:0],
              GenDuring
              ));
    axil.write(host.RegCommitRefused, 32'h00FF_FFFF);
    axil.write(host.RegIrqStatus, 32'h0000_1000);
    $display("top_handoff: generation %0d committed during the command, pool channel refused",
             GenDuring);
  endtask

  // Run the reference search on the captured region and keep its verification outcome
  task automatic predict_verification(command_t command);
    result_record_t expected[$];
    model_confirmed = 0;
    ref_model.search.run_command(command, scenario.cfg, scenario.assist, GenSearch, 32'(region_tag),
                                 expected);
    foreach (ref_model.search.verified[v])
      if (ref_model.search.verified[v].prn == Prn && ref_model.search.verified[v].confirmed) begin
        outcome = ref_model.search.verified[v];
        model_confirmed = 1;
      end
    env.check(model_confirmed, "the reference model does not confirm the satellite");
    if (model_confirmed)
      $display(
          "top_handoff: the reference verifies %0d Hz, refined to %0d Hz, cell %0d and %0d/16, tag %0d",
          outcome.doppler,
          outcome.refined_doppler,
          outcome.peak_cell,
          outcome.code_frac,
          outcome.time_tag
      );
  endtask

  // Run the assisted search with handoff and return the best bin
  task automatic run_search(output result_record_t best, output bit found);
    command_t command;
    int first;
    bit last_seen;
    real truth_doppler, truth_cell, cell_error;
    command = '0;
    command.opcode = CmdSearchAssisted;
    command.flags = 8'h01;
    command.command_id = CommandId;
    command.prn_mask = 32'h1 << (Prn - 1);
    command.search_region = RegionW'(Region);
    command.verify_region = RegionW'(Region);
    command.verify_enable = 1;
    command.search_start_ms = 0;
    command.search_length_ms = 6;
    command.k_ms = 6;
    command.n = 1;
    command.verify_start_ms = 6;
    command.verify_length_ms = 2;
    command.verify_k_ms = 1;
    command.verify_n = 2;
    predict_verification(command);
    first = host.received[host.RingResult].size();
    read_ms(ms_before_command);
    host.push_command(command);
    $display("top_handoff: assisted search with handoff issued at ms %0d", ms_before_command);
    commit_during_command();

    // Wait for the last record of the command
    last_seen = 0;
    for (int waited = 0; waited < 3000 && !last_seen; waited++) begin
      clocks(500);
      for (int r = first; r < host.received[host.RingResult].size(); r++) begin
        result_record_t record;
        record = result_record_t'(host.received[host.RingResult][r]);
        if (record.last_of_command) last_seen = 1;
      end
    end
    read_ms(ms_after_command);
    env.check(last_seen, "the search command wrote no last record");

    // Pick the detected bin with the largest peak, the earliest on a tie
    found = 0;
    best  = '0;
    for (int r = first; r < host.received[host.RingResult].size(); r++) begin
      result_record_t record;
      record = result_record_t'(host.received[host.RingResult][r]);
      env.check(record.header.flags == 8'(ResultOk) && record.command_id == CommandId, $sformatf(
                "result record %0d status %0d command %04h",
                r - first,
                record.header.flags,
                record.command_id
                ));
      if (record.detected && (!found || record.peaks[0].peak.power > best.peaks[0].peak.power)) begin
        best  = record;
        found = 1;
      end
    end
    $display("top_handoff: %0d result records by ms %0d",
             host.received[host.RingResult].size() - first, ms_after_command);
    env.check(found, "no bin of the search was detected");
    if (!found) return;

    // Compare the best bin with the truth at the middle of the span
    truth_doppler = env.truth_doppler(sat, (region_tag + 3) * FeSamplesPerMs);
    truth_cell = scenario.expected_cell(0);
    cell_error = real'(best.peaks[0].peak.code_cell) - truth_cell;
    if (cell_error > 1024.0) cell_error -= 2048.0;
    if (cell_error < -1024.0) cell_error += 2048.0;
    $display("top_handoff: best bin %0d Hz at cell %0d, truth %.1f Hz at cell %.2f",
             $signed(best.doppler_hz), best.peaks[0].peak.code_cell, truth_doppler, truth_cell);
    env.check(abs_real(real'($signed(best.doppler_hz)) - truth_doppler) <= SearchDopplerTolerance,
              $sformatf(
              "best bin %0d Hz is more than %.0f Hz from the truth %.1f Hz",
              $signed(
                  best.doppler_hz
              ),
              SearchDopplerTolerance,
              truth_doppler
              ));
    env.check(abs_real(cell_error) <= SearchCellTolerance, $sformatf(
              "best cell %0d is %.2f cells from the truth", best.peaks[0].peak.code_cell, cell_error
              ));
    env.check(int'(best.prn) == Prn - 1, $sformatf("best bin PRN field %0d", best.prn));
  endtask

  // Check the banks of the channel that took the detection
  task automatic check_handoff_banks();
    bit [31:0] value;
    bit [31:0] words[13];
    bit [31:0] loop_words[6];
    longint ts;
    bit [31:0] expected_carrier, expected_rate, expected_chip, expected_frac;
    real phase, truth_phase, doppler;
    for (int w = 0; w < 13; w++) axil.read(host.chan_reg(16'h4000, Channel, 16'(4 * w)), words[w]);
    handoff_control = words[0];
    handoff_start = words[2];
    handoff_carrier = words[3];
    handoff_code_rate = words[4];
    handoff_code_chip = words[5];
    handoff_code_frac = words[6];
    axil.read(host.chan_reg(16'h4000, Channel, 16'h34), value);
    $display(
        "top_handoff: pending bank of channel %0d: control %08h start %0d carrier %08h rate %08h chip %0d frac %08h generation %0d",
        Channel, words[0], words[2], words[3], words[4], words[5], words[6], value[15:0]);
    env.check(
        value[15:0] == GenDuring, $sformatf(
        "handoff pending generation %0d, expected the newest committed %0d", value[15:0], GenDuring
        ));
    env.check(words[0][0] && words[0][2] && words[0][12:8] == 5'(Prn - 1), $sformatf(
              "pending control %08h, expected enable, handoff and PRN field %0d", words[0], Prn - 1
              ));
    env.loop_words(settings, loop_words);
    env.check(words[0][25:16] == env.control_word(0, 0, 1, settings) >> 16, $sformatf(
              "pending control %08h lost the dump length, spacing or fallback", words[0]));
    for (int w = 0; w < 6; w++)
      env.check(
          words[7+w] == loop_words[w], $sformatf(
          "pending word %0d is %08h, expected the active %08h", 7 + w, words[7+w], loop_words[w]));

    // Recompute the handoff fields from the refined values of the reference model
    ts = longint'(handoff_start) / FeSamplesPerMs;
    env.check(longint'(handoff_start) % FeSamplesPerMs == 0, $sformatf(
              "start sample %0d is not a whole ms", handoff_start));
    env.check(ts >= ms_before_command + 4 && ts <= ms_after_command + 4, $sformatf(
              "start ms %0d outside %0d to %0d", ts, ms_before_command + 4, ms_after_command + 4));
    if (model_confirmed) begin
      bul_ref_search::handoff_fields(outcome, outcome.time_tag, 32'(ts), expected_carrier,
                                     expected_rate, expected_chip, expected_frac);
      env.check(handoff_carrier == expected_carrier, $sformatf(
                "handoff carrier_freq %08h, expected %08h for the refined %0d Hz",
                handoff_carrier,
                expected_carrier,
                outcome.refined_doppler
                ));
      env.check(handoff_code_rate == expected_rate, $sformatf(
                "handoff code_rate %08h, expected %08h", handoff_code_rate, expected_rate));
      env.check(handoff_code_chip == expected_chip && handoff_code_frac == expected_frac, $sformatf(
                "handoff code phase %0d + %08h, expected %0d + %08h",
                handoff_code_chip,
                handoff_code_frac,
                expected_chip,
                expected_frac
                ));
    end

    // Compare the handed-off start fields with the truth
    phase = real'(handoff_code_chip) + real'(handoff_code_frac) / 4294967296.0;
    truth_phase = env.truth_chips(sat, longint'(handoff_start)) - env.ReplicaCentre;
    doppler = real'($signed(handoff_carrier)) * env.DfeRate / 4294967296.0;
    $display("top_handoff: handoff code phase %.4f chip, truth %.4f; Doppler %.2f Hz, truth %.2f",
             phase, truth_phase - 1023.0 * $floor(truth_phase / 1023.0), doppler,
             env.truth_doppler(sat, longint'(handoff_start)));
    env.check(abs_real(wrap_chips(phase - truth_phase)) <= HandoffCodeTolerance, $sformatf(
              "handoff code phase %.4f chip off the truth, limit %.2f",
              wrap_chips(
                  phase - truth_phase
              ),
              HandoffCodeTolerance
              ));
    env.check(abs_real(doppler - env.truth_doppler(sat, longint'(handoff_start))
              ) <= SearchDopplerTolerance, $sformatf(
              "handoff Doppler %.2f Hz off the truth, limit %.0f",
              doppler - env.truth_doppler(
                  sat, longint'(handoff_start)
              ),
              SearchDopplerTolerance
              ));

    // Check the active bank once the disabled channel has taken the pending bank
    clocks(100);
    axil.read(host.chan_reg(16'h4000, Channel, 16'h38), value);
    env.check(!value[0], "handoff still pending on the disabled channel");
    axil.read(host.chan_reg(16'h6000, Channel, 16'h00), value);
    env.check(value == handoff_control, $sformatf(
              "active control %08h, expected the handoff %08h", value, handoff_control));
    axil.read(host.chan_reg(16'h6000, Channel, 16'h08), value);
    env.check(value == handoff_start, $sformatf(
              "active start sample %0d, expected %0d", value, handoff_start));
    axil.read(host.chan_reg(16'h6000, Channel, 16'h34), value);
    env.check(value[15:0] == GenDuring, $sformatf(
              "active generation %0d, expected %0d", value[15:0], GenDuring));

    // Check the shadow bank carries the satellite and start fields
    axil.read(host.chan_reg(16'h2000, Channel, 16'h00), value);
    env.check(
        value[0] && !value[2] && value[12:8] == 5'(Prn - 1), $sformatf(
        "shadow control %08h, expected enable, no handoff bit and PRN field %0d", value, Prn - 1));
    for (int w = 2; w <= 6; w++) begin
      axil.read(host.chan_reg(16'h2000, Channel, 16'(4 * w)), value);
      env.check(value == words[w], $sformatf(
                "shadow word %0d is %08h, the handoff wrote %08h", w, value, words[w]));
    end
    axil.read(host.RegShadowDirty, value);
    env.check(!value[Channel], $sformatf(
              "SHADOW_DIRTY %06h, the handoff must not mark channel %0d", value[23:0], Channel));
  endtask

  // Wait some ms and report the channel status
  task automatic track_ms(int ms);
    bit [31:0] value;
    for (int m = 1; m <= ms; m++) begin
      clocks(98208);
      if (m % 4 == 0 || m == ms) begin
        axil.read(16'h8000 + 16'(Channel * 16), value);
        $display("top_handoff: ms %0d, channel %0d mode %0d PLL lock %0d FLL lock %0d", m, Channel,
                 value[1:0], value[4], value[5]);
      end
    end
    clocks(4000);
  endtask

  // Check mode, lock, assignment and truth of the records in a sample window
  task automatic check_meas(string label, longint from_sample, longint to_sample, int min_records,
                            bit expect_fll_start, real mean_limit);
    bul_track_error_t errors_seen[$];
    meas_record_t records[$];
    real worst_code, worst_doppler, doppler_mean;
    int locked;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (record.channel != Channel) continue;
      if (longint'(record.sample_count) < from_sample || longint'(record.sample_count) > to_sample)
        continue;
      records.push_back(record);
    end
    env.check(records.size() >= min_records, $sformatf(
              "%s: %0d measurement records of channel %0d, expected at least %0d",
              label,
              records.size(),
              Channel,
              min_records
              ));
    if (records.size() == 0) return;
    if (expect_fll_start) begin
      handoff_assignment = int'(records[0].assignment);
      env.check(
          records[0].mode == TrackFll && int'(records[0].prn) == Prn - 1, $sformatf(
          "first record after the handoff: mode %0d PRN field %0d", records[0].mode, records[0].prn
          ));
      foreach (records[r])
      if (r == 0 || records[r].mode != records[r-1].mode
          || records[r].pll_lock != records[r-1].pll_lock)
        $display(
            "top_handoff: sample %0d: mode %0d, PLL lock %0d, FLL lock %0d, assignment %0d",
            records[r].sample_count,
            records[r].mode,
            records[r].pll_lock,
            records[r].fll_lock,
            records[r].assignment
        );
    end
    foreach (records[r])
      env.check(int'(records[r].assignment) == handoff_assignment, $sformatf(
                "%s: record at sample %0d has assignment %0d, expected %0d",
                label,
                records[r].sample_count,
                records[r].assignment,
                handoff_assignment
                ));

    // Check the settled tail against the truth
    worst_code = 0.0;
    worst_doppler = 0.0;
    doppler_mean = 0.0;
    locked = 0;
    foreach (records[r]) begin
      bul_track_error_t error_seen;
      if (longint'(records[r].sample_count) <= to_sample - SettledMs * FeSamplesPerMs) continue;
      error_seen = env.truth_error(records[r], sat);
      errors_seen.push_back(error_seen);
      if (records[r].mode == TrackPll && records[r].pll_lock) locked++;
      doppler_mean += error_seen.doppler_error_hz;
      if (abs_real(error_seen.code_error_chips) > worst_code)
        worst_code = abs_real(error_seen.code_error_chips);
      if (abs_real(error_seen.doppler_error_hz) > worst_doppler)
        worst_doppler = abs_real(error_seen.doppler_error_hz);
    end
    env.check(errors_seen.size() > 0, $sformatf("%s: no records in the settled window", label));
    if (errors_seen.size() == 0) return;
    doppler_mean /= real'(errors_seen.size());
    $display(
        "top_handoff: %s, last %0d ms: %0d of %0d records PLL locked, code error up to %.4f chip, Doppler error up to %.2f Hz (mean %.2f Hz)",
        label, SettledMs, locked, errors_seen.size(), worst_code, worst_doppler, doppler_mean);
    env.check(locked == errors_seen.size(), $sformatf(
              "%s: %0d of %0d settled records not in PLL mode with PLL lock",
              label,
              errors_seen.size() - locked,
              errors_seen.size()
              ));
    env.check(worst_code < CodeTolerance, $sformatf(
              "%s: code error %.4f chip, limit %.2f", label, worst_code, CodeTolerance));
    env.check(worst_doppler < DopplerTolerance, $sformatf(
              "%s: Doppler error %.2f Hz, limit %.1f", label, worst_doppler, DopplerTolerance));
    env.check(abs_real(doppler_mean) < mean_limit, $sformatf(
              "%s: mean Doppler error %.2f Hz, limit %.1f", label, doppler_mean, mean_limit));
  endtask

  // Check the dumps of the channel keep one assignment and carry the generations
  function automatic void check_dumps(longint commit_sample);
    int count;
    bit seen_new_generation;
    count = 0;
    seen_new_generation = 0;
    foreach (host.received[host.RingDump][r]) begin
      dump_record_t dump;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      if (dump.header.record_type != RecordDump) continue;
      if (dump.channel != Channel) continue;
      if (count == 0)
        env.check(dump.header.generation == GenDuring, $sformatf(
                  "first dump after the handoff has generation %0d, expected %0d",
                  dump.header.generation,
                  GenDuring
                  ));
      count++;
      env.check(int'(dump.assignment) == handoff_assignment && !dump.header.flags[0], $sformatf(
                "dump at sample %0d: assignment %0d stale %0d, expected assignment %0d live",
                dump.close_sample,
                dump.assignment,
                dump.header.flags[0],
                handoff_assignment
                ));
      if (longint'(dump.close_sample) > commit_sample && dump.header.generation == GenBandwidth)
        seen_new_generation = 1;
    end
    env.check(count > 0, "no dumps of the handed-off channel");
    env.check(
        seen_new_generation, $sformatf(
        "no dump of channel %0d carries generation %0d after the commit", Channel, GenBandwidth));
    $display("top_handoff: %0d dumps of channel %0d checked", count, Channel);
  endfunction

  // Commit narrower loops to the handed-off channel and check the banks
  task automatic commit_bandwidth(output longint commit_sample);
    bit [31:0] value;
    bit [31:0] words [6];
    env.write_loop(Channel, narrow_settings);
    env.sample_count(commit_sample);
    axil.write(host.RegCommit, 32'(GenBandwidth));
    axil.read(host.RegCommitRefused, value);
    env.check(value[23:0] == 0, $sformatf("COMMIT_REFUSED %06h after the command ended", value[23:0]
              ));
    axil.read(host.chan_reg(16'h4000, Channel, 16'h00), value);
    env.check(value == (handoff_control & ~32'h4), $sformatf(
              "pending control %08h after the bandwidth commit, expected %08h",
              value,
              handoff_control & ~32'h4
              ));
    for (int w = 2; w <= 6; w++) begin
      bit [31:0] field;
      axil.read(host.chan_reg(16'h4000, Channel, 16'(4 * w)), field);
      env.check(
          field == (w == 2 ? handoff_start : w == 3 ? handoff_carrier :
                          w == 4 ? handoff_code_rate : w == 5 ? handoff_code_chip :
                          handoff_code_frac),
          $sformatf("pending word %0d is %08h after the bandwidth commit", w, field));
    end
    env.loop_words(narrow_settings, words);
    axil.read(host.chan_reg(16'h4000, Channel, 16'h20), value);
    env.check(value == words[1], $sformatf(
              "pending PLL coefficients %08h, expected %08h", value, words[1]));
    axil.read(host.chan_reg(16'h4000, Channel, 16'h34), value);
    env.check(value[15:0] == GenBandwidth, $sformatf(
              "pending generation %0d, expected %0d", value[15:0], GenBandwidth));
    $display("top_handoff: committed PLL %.0f Hz and FLL %.0f Hz to channel %0d at sample %0d",
             narrow_settings.pll_hz, narrow_settings.fll_hz, Channel, commit_sample);
  endtask

  initial begin
    result_record_t best;
    bit found;
    bit ok;
    bit [31:0] value;
    longint now, commit_sample, end_sample;
    int total;
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd401);
    mem = new(u_harness.axi_if, 64'd402);
    host = new(axil, mem, 64'd403);
    fe = new(u_harness.fe_if, 64'd404);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_handoff", axil, host, fe, monitor);
    ref_model = new();
    scenario = new(fe, ref_model);
    sat = new(Prn, 311.37, 1537.0, 48.0);
    sat.doppler_rate_hz_s = 3.0;
    sat.carrier_phase_cycles = 0.3;
    fe.add_sat(sat);
    fe.truth_interval = 0;
    fe.start_gap = 400;
    settings = env.default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 46.0;
    settings.dll_hz = 2.0;
    settings.pll_lock_threshold = 6000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 1;
    narrow_settings = settings;
    narrow_settings.fll_hz = 10.0;
    narrow_settings.pll_hz = 30.0;
    axil.idle();
    fork
      mem.run();
      fe.run();
    join_none

    $display("top_handoff: PRN %0d at %.2f chip, %.1f Hz, %.1f Hz/s, %.0f dB-Hz", Prn,
             sat.code_delay_chips, sat.doppler_hz, sat.doppler_rate_hz_s, sat.cn0_dbhz);
    u_harness.reset(10);
    env.configure(1);
    host.setup_ring(host.RingCommand, CmdBase, 3);
    host.setup_ring(host.RingResult, ResultBase, 5);
    fork
      host.consume(host.RingResult);
    join_none
    setup_channels();

    // Capture one segment
    host.region_command(Region, FirstSegment, 1, RegionCmdSnapshot, 32'(StartMs));
    host.wait_region(Region, RegionValid, 12 * 98208, ok);
    env.check(ok, "region did not become valid");
    axil.read(host.region_reg(Region, 16'h10), value);
    region_tag = longint'(value);
    scenario.start_ms = region_tag;
    env.check(region_tag == StartMs, $sformatf(
              "region time tag %0d, expected %0d", region_tag, StartMs));
    $display("top_handoff: region %0d valid from ms %0d", Region, region_tag);

    // Give the reference search the same capture
    ref_model.configure_dfe(fe.three_bit, scenario.if_freq, scenario.requant_shift);
    ref_model.consume(fe.produced);
    env.check(ref_model.load_region(region_tag, 1), "reference capture is short");
    fe.keep_samples = 0;
    fe.produced.delete();

    // Search and hand off
    setup_search();
    run_search(best, found);
    if (found) check_handoff_banks();

    // Track from the start sample
    read_ms(now);
    $display("top_handoff: tracking from ms %0d, start ms %0d", now,
             longint'(handoff_start) / FeSamplesPerMs);
    track_ms(int'(longint'(handoff_start) / FeSamplesPerMs - now) + TrackMs);
    check_meas("after pull-in", longint'(handoff_start) - FeSamplesPerMs,
               longint'(handoff_start) + TrackMs * FeSamplesPerMs, TrackMs - 4, 1,
               DopplerMeanTolerance);
    axil.read(16'h8000 + 16'(Channel * 16), value);
    env.check(value[1:0] == 2'(TrackPll) && value[4], $sformatf(
              "CH_STATUS %08h, expected PLL mode with PLL lock", value));

    // Change the loop bandwidths and check the channel keeps its assignment
    axil.read(host.RegLockLost, value);
    $display("top_handoff: LOCK_LOST %06h before the bandwidth commit", value[23:0]);
    axil.write(host.RegLockLost, 32'h00FF_FFFF);
    commit_bandwidth(commit_sample);
    track_ms(AfterCommitMs);
    env.sample_count(end_sample);
    check_meas("after the bandwidth commit", commit_sample, end_sample, AfterCommitMs - 2, 0,
               NarrowMeanTolerance);
    axil.read(host.chan_reg(16'h6000, Channel, 16'h34), value);
    env.check(
        value[15:0] == GenBandwidth, $sformatf(
        "active generation %0d after the bandwidth commit, expected %0d", value[15:0], GenBandwidth
        ));
    axil.read(host.chan_reg(16'h6000, Channel, 16'h00), value);
    env.check(value == (handoff_control & ~32'h4), $sformatf(
              "active control %08h after the bandwidth commit", value));
    check_dumps(commit_sample);
    axil.read(16'h8000 + 16'(Channel * 16), value);
    env.check(value[1:0] == 2'(TrackPll) && value[4], $sformatf(
              "CH_STATUS %08h at the end, expected PLL mode with PLL lock", value));
    axil.read(host.RegLockLost, value);
    env.check(!value[Channel], $sformatf("LOCK_LOST %06h", value[23:0]));

    total = env.errors + axil.errors + mem.protocol_errors;
    $display("top_handoff: %0d checks, %0d errors", env.checks, total);
    if (total == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", total);
    $finish;
  end
endmodule
