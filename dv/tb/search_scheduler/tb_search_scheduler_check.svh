// Check-phase cases: measured tracked sources, wipe-off sets, exhausted PRNs

  // Latched channels for the measurement cases, all at 0 Hz with a spread of C/N0 values
  function automatic void measured_latch(longint t0, output latch_t entries[NumChannels]);
    foreach (entries[ch]) entries[ch] = '{default: 0};
    for (int i = 0; i < 8; i++) begin
      int ch = 2 + 3 * i;
      entries[ch] = '{
          active: 1'b1,
          prn: 22 + i,
          assignment: 40 + i,
          sample_low: ((t0 + 5 + i) * 16368 + 97 * i) & 64'hffff_ffff,
          code_phase: 1024 * (100 + 113 * i) + 17 * i,
          carrier_freq: 0,
          code_rate: (longint'(1) << 29) + 40 * i,
          cn0: (i == 7) ? 0 : 2000 + 550 * i
      };
    end
  endfunction

  // Count check records whose largest leakage came from a channel with the scripted power
  task automatic measured_source_records(input int power, input latch_t entries[NumChannels],
                                         output int count);
    count = 0;
    foreach (records[i]) begin
      logic [63:0] word5 = records[i].peaks[1];
      logic [63:0] word6 = records[i].peaks[2];
      if (records[i].phase != 2'd1 || !word5[31] || word5[29:24] >= 6'd24) continue;
      if (int'(word6[23:0]) != power) fail($sformatf("check record %0d: source power %0d", i,
                                                      word6[23:0]));
      else if (int'(word6[31:24]) != entries[word5[29:24]].assignment)
        fail($sformatf("check record %0d: source assignment %0d", i, word6[31:24]));
      else count++;
    end
  endtask

  task automatic run_check_cases();
    search_cfg_t cfg_m;
    latch_t entries[NumChannels];
    longint clocks;
    command_t c;
    int measured_first;
    int low_before;
    int own_before;
    int found;

    // Tracked channels are measured in the capture, not judged by their C/N0
    $display("[%0d] measured tracked sources", cycle);
    cfg_m = cfg_a;
    cfg_m.doppler_tolerance_hz = 16'd500;
    cfg_m.check_margin = 8'd8;
    cfg_m.leak_margin = 8'd36;
    commit_bank(cfg_m, entries_a, 15);
    measured_latch(tags[0] + 2, entries);
    latch_region(0, entries);
    detect_percent = 60;
    measure_power = 4000000;
    measured_first = measurements;
    low_before = low_estimate_sources;
    c = search_command(80, CmdSearchCold, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0001_0014, 1'b1);
    run_search("measured sources", c, cfg_m, entries_a, 15, tags[0], clocks);
    measured_source_records(measure_power, entries, found);
    $display("[%0d] measured sources: %0d measurements, %0d sources the C/N0 alone would miss, %0d check records with a measured source",
             cycle, measurements - measured_first, low_estimate_sources - low_before, found);
    if (measurements - measured_first == 0) fail("measured sources: no channel measured");
    if (low_estimate_sources == low_before) fail("measured sources: no source with a low C/N0");
    if (found == 0) fail("measured sources: no check record with a measured source");

    // A measured channel that is too weak does not qualify, whatever its C/N0
    $display("[%0d] weak measured sources", cycle);
    measure_power = 40;
    measured_first = measurements;
    c = search_command(81, CmdSearchCold, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0001_0014, 1'b0);
    run_search("weak measured sources", c, cfg_m, entries_a, 15, tags[0], clocks);
    if (measurements - measured_first == 0) fail("weak measured sources: no channel measured");
    foreach (records[i])
      if (records[i].phase == 2'd1 && records[i].peaks[1][31] && records[i].peaks[1][29:24] < 6'd24)
        fail("weak measured sources: a channel qualified");

    // Three measured channels of one candidate: the later measurements must keep the
    // candidate's code spectrum for its leakage frames
    $display("[%0d] measurements after the candidate's code frame", cycle);
    begin
      int shared_before = shared_bank_measurements;
      int checks_before = leak_bank_checks;
      int errors_before = errors;
      measured_latch(tags[0] + 2, entries);
      foreach (entries[ch]) if (ch != 2 && ch != 5 && ch != 8) entries[ch].active = 1'b0;
      foreach (entries[ch]) entries[ch].cn0 = 0;
      latch_region(0, entries);
      measure_power = 4000000;
      measured_first = measurements;
      c = search_command(84, CmdSearchCold, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0001_0014, 1'b0);
      run_search("measurements after the code frame", c, cfg_m, entries_a, 15, tags[0], clocks);
      $display("[%0d] measurements after the code frame: %0d measurements, %0d after a first one past the code frame, %0d leakage frames checked against their code bank",
               cycle, measurements - measured_first, shared_bank_measurements - shared_before,
               leak_bank_checks - checks_before);
      if (measurements - measured_first < 3)
        fail("measurements after the code frame: fewer than three measurements");
      if (shared_bank_measurements == shared_before)
        fail("measurements after the code frame: no second measurement after the code frame");
      if (leak_bank_checks == checks_before)
        fail("measurements after the code frame: no leakage frame issued");
      if (errors == errors_before)
        $display("[%0d] measurements after the code frame: passed", cycle);
    end

    // With host bits each PRN has its own wipe-off set and its own measurements
    $display("[%0d] measured sources with data bits", cycle);
    measure_power = 4000000;
    cfg_m.fine_steps = 4'd1;
    cfg_m.cold_range_hz = 16'd500;
    cfg_m.handoff_pool = '0;
    commit_bank(cfg_m, entries_a, 16);
    measured_latch(tags[2] + 2, entries);
    latch_region(2, entries);
    foreach (databit_table[p]) databit_table[p] = '0;
    databit_table[2] = '{edge_ms: 32'd2995, edge_sample: 11'd700, bit_count: 6'd6,
                         signs: 32'hA5C3_1E69};
    databit_table[4] = '{edge_ms: 32'd3001, edge_sample: 11'd0, bit_count: 6'd32,
                         signs: 32'h0F0F_0F0F};
    detect_percent = 100;
    own_before = own_set_measurements;
    measured_first = measurements;
    c = search_command(82, CmdSearchCold, 2, 2, 40, 10, 4, 2, 100, 20, 32'h0000_0015, 1'b0);
    c.verify_k_ms = 8'd5;
    c.verify_n = 8'd4;
    run_search("measured sources with data bits", c, cfg_m, entries_a, 16, tags[2], clocks);
    $display("[%0d] measured sources with data bits: %0d measurements, %0d for a PRN's own bits",
             cycle, measurements - measured_first, own_set_measurements - own_before);
    if (own_set_measurements - own_before < 2)
      fail("measured sources with data bits: fewer than two own-set measurements");
    if (measurements - measured_first <= own_set_measurements - own_before)
      fail("measured sources with data bits: no measurement for the empty set");
    foreach (databit_table[p]) databit_table[p] = '0;

    // Abort while a measurement feeds its frames
    $display("[%0d] abort during a measurement", cycle);
    begin
      longint abort_at;
      int dones = done_count;
      int aborts = abort_done_count;
      clear_logs();
      c = search_command(83, CmdSearchCold, 2, 2, 40, 10, 4, 2, 100, 20, 32'h0000_0015, 1'b0);
      push_command(c);
      while (!(dut.u_check.measuring && feeding && feed_op.kind == DpOpInverse)) @(negedge clk);
      abort = 1'b1;
      abort_at = cycle;
      @(negedge clk);
      abort = 1'b0;
      while (abort_done_count == aborts) @(negedge clk);
      $display("[%0d] abort during a measurement done after %0d clocks", cycle, cycle - abort_at);
      if (cycle - abort_at > 8192) fail("abort during a measurement took more than 8,192 clocks");
      if (owned_total() != 0) fail("abort during a measurement: regions still owned");
      while (done_count == dones) @(negedge clk);
      if (records.size() == 0 || records[$] !== status_record(83, ResultAborted, 16))
        fail("abort during a measurement: last record is not the aborted record");
      repeat (4) @(posedge clk);
    end
    measure_power = -1;
    detect_percent = 30;
    commit_bank(cfg_b, entries_b, 4);
  endtask
