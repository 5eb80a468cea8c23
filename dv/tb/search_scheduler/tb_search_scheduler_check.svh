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

  // Latch store reads while no check waits for one, and the longest latch from request to store
  int stray_latch_reads = 0;
  int latch_clocks_worst = 0;
  longint latch_asked_at = -1;

  always @(posedge clk) begin
    if (rst_n && dut.u_latch.read_done_o &&
        !(dut.u_check.state_q == bul_search_scheduler_pkg::CheckSource &&
          dut.u_check.read_pending_q))
      stray_latch_reads <= stray_latch_reads + 1;
    if (rst_n && latch_request) latch_asked_at <= cycle;
    if (rst_n && latch_asked_at >= 0 && dut.u_latch.state_q == dut.u_latch.LatchCopy &&
        dut.u_latch.channel_q == ChanW'(NumChannels - 1) &&
        dut.u_latch.word_q == 2'(bul_search_scheduler_pkg::TableWords - 1)) begin
      if (int'(cycle - latch_asked_at) > latch_clocks_worst)
        latch_clocks_worst <= int'(cycle - latch_asked_at);
      latch_asked_at <= -1;
    end
  end

  // Give the lanes' entries for a latch request that the scheduler made on its own, after
  // waiting for the request unless it has been seen already
  task automatic serve_latch(int region, latch_t entries[NumChannels], bit requested = 1'b0);
    if (!requested) while (!latch_request) @(negedge clk);
    wait_latch_epoch();
    for (int slot = 0; slot < SlotsPerLane; slot++) begin
      for (int l = 0; l < NumLanes; l++) begin
        int ch = l * SlotsPerLane + slot;
        meas_entry[l] = '0;
        meas_entry[l].active = entries[ch].active;
        meas_entry[l].channel = ChanW'(ch);
        meas_entry[l].prn = PrnW'(entries[ch].prn);
        meas_entry[l].assignment = AssignW'(entries[ch].assignment);
        meas_entry[l].sample_count = SampleCountW'(entries[ch].sample_low);
        meas_entry[l].code_chip = ChipW'(entries[ch].code_phase >> 10);
        meas_entry[l].code_frac_1024 = 10'(entries[ch].code_phase);
        meas_entry[l].carrier_freq = NcoW'(entries[ch].carrier_freq);
        meas_entry[l].code_rate = NcoW'(entries[ch].code_rate);
        chan_status[ch].cn0 = 16'(entries[ch].cn0);
      end
      meas_valid = '1;
      @(negedge clk);
    end
    meas_valid = '0;
    latch_model[region] = entries;
    latch_missing_model[region] = 1'b0;
  endtask

  task automatic run_latch_cases();
    search_cfg_t cfg_m;
    latch_t entries[NumChannels];
    latch_t other[NumChannels];
    longint clocks;
    command_t c;
    int found;

    cfg_m = cfg_a;
    cfg_m.doppler_tolerance_hz = 16'd500;
    cfg_m.check_margin = 8'd8;
    cfg_m.leak_margin = 8'd36;
    commit_bank(cfg_m, entries_a, 17);
    measured_latch(tags[0] + 2, entries);
    latch_region(0, entries);
    measured_latch(tags[0] + 7, other);
    foreach (other[ch]) other[ch].prn = (other[ch].prn + 3) % NumPrns;
    detect_percent = 60;
    measure_power  = 4000000;

    // A latch of another region that starts while the check asks for a read goes first,
    // and the read then returns the search region's own entries
    $display("[%0d] latch of another region during a latch read", cycle);
    begin
      int stray_before = stray_latch_reads;
      c = search_command(90, CmdSearchCold, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0001_0014, 1'b0);
      fork
        run_search("latch during a read", c, cfg_m, entries_a, 17, tags[0], clocks);
        begin
          while (!dut.u_check.latch_read_valid_o) @(negedge clk);
          capture_done[3] = 1'b1;
          @(negedge clk);
          capture_done[3] = 1'b0;
          if (!(dut.u_latch.pending_q[3] && dut.u_latch.read_request_q))
            fail("latch during a read: the latch and the read are not both waiting");
          serve_latch(3, other);
        end
      join
      if (stray_latch_reads != stray_before) fail("latch during a read: a read answered no one");
    end

    // An abort while the check waits on a latch read leaves no read in the latch store
    $display("[%0d] abort during a latch read", cycle);
    begin
      longint abort_at;
      int dones = done_count;
      int aborts = abort_done_count;
      int stray_before = stray_latch_reads;
      clear_logs();
      c = search_command(91, CmdSearchCold, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0001_0014, 1'b0);
      push_command(c);
      while (!dut.u_check.latch_read_valid_o) @(negedge clk);
      capture_done[3] = 1'b1;
      @(negedge clk);
      capture_done[3] = 1'b0;
      while (!latch_request) @(negedge clk);
      fork
        serve_latch(3, other, 1'b1);
        begin
          @(negedge clk);
          if (!(dut.u_check.state_q == bul_search_scheduler_pkg::CheckSource &&
                dut.u_check.read_pending_q && dut.u_latch.read_request_q))
            fail("abort during a latch read: the check does not wait on the read");
          abort = 1'b1;
          abort_at = cycle;
          @(negedge clk);
          abort = 1'b0;
          while (abort_done_count == aborts && cycle - abort_at < 20000) @(negedge clk);
        end
      join
      $display("[%0d] abort during a latch read done after %0d clocks", cycle, cycle - abort_at);
      if (abort_done_count == aborts || cycle - abort_at > 8192)
        fail("abort during a latch read took more than 8,192 clocks");
      if (owned_total() != 0) fail("abort during a latch read: regions still owned");
      if (dut.u_latch.read_request_q || dut.u_latch.state_q == dut.u_latch.LatchRead)
        fail("abort during a latch read: the read is still in the latch store");
      while (done_count == dones) @(negedge clk);
      if (records.size() == 0 || records[$] !== status_record(91, ResultAborted, 17))
        fail("abort during a latch read: last record is not the aborted record");
      repeat (300) @(negedge clk);
      if (stray_latch_reads != stray_before)
        fail("abort during a latch read: the latch store answered a read after the abort");

      // The next command on the same region reads its own entries
      c = search_command(92, CmdSearchCold, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0001_0014, 1'b0);
      run_search("after a latch read abort", c, cfg_m, entries_a, 17, tags[0], clocks);
      measured_source_records(measure_power, entries, found);
      if (found == 0) fail("after a latch read abort: no check record with a measured source");
      if (stray_latch_reads != stray_before) fail("after a latch read abort: a read answered no one");
    end
    $display("[%0d] latches stored at most %0d clocks after their request", cycle,
             latch_clocks_worst);
    if (latch_clocks_worst == 0 || latch_clocks_worst > 128)
      fail($sformatf("latch stored %0d clocks after its request, bound 128", latch_clocks_worst));

    // With the front end stopped no epoch can serve the latch, which is given up after
    // 1,024 clocks, and the check runs without tracked sources and says so
    $display("[%0d] latch given up without DFE samples", cycle);
    begin
      longint asked_at;
      int missing_records = 0;
      strobes_on = 1'b0;
      capture_done[0] = 1'b1;
      @(negedge clk);
      capture_done[0] = 1'b0;
      while (!latch_request) @(negedge clk);
      asked_at = cycle;
      while (dut.u_latch.state_q != dut.u_latch.LatchIdle && cycle - asked_at < 5000)
        @(negedge clk);
      $display("[%0d] latch given up %0d clocks after its request", cycle, cycle - asked_at);
      if (cycle - asked_at < 1000 || cycle - asked_at > 1100)
        fail("latch given up: not given up after 1,024 clocks");
      foreach (latch_model[0][ch]) latch_model[0][ch] = '{default: 0};
      latch_missing_model[0] = 1'b1;
      strobes_on = 1'b1;
      c = search_command(96, CmdSearchCold, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0001_0014, 1'b0);
      run_search("latch given up", c, cfg_m, entries_a, 17, tags[0], clocks);
      foreach (records[i])
        if (records[i].phase == 2'd1) begin
          if (records[i].peaks[1][32]) missing_records++;
          if (records[i].peaks[1][31] && records[i].peaks[1][29:24] < 6'd24)
            fail("latch given up: a channel was checked");
        end
      $display("[%0d] latch given up: %0d check records flag the missing latch", cycle,
               missing_records);
      if (missing_records == 0) fail("latch given up: no check record flags the missing latch");
      latch_region(0, entries);
    end

    // The Doppler test allows half a bin for a tracked channel, whatever the tolerance: a
    // channel at 700 Hz is 200 Hz from the nearest bin of the 1 kHz grid at -500 and 500 Hz
    $display("[%0d] grid tolerance of the Doppler test", cycle);
    begin
      search_cfg_t cfg_g;
      int grid_sources = 0;
      cfg_g = cfg_m;
      cfg_g.doppler_tolerance_hz = 16'd0;
      commit_bank(cfg_g, entries_a, 18);
      foreach (entries[ch]) entries[ch] = '{default: 0};
      entries[6] = '{
          active: 1'b1,
          prn: 29,
          assignment: 5,
          sample_low: ((tags[0] + 9) * 16368) & 64'hffff_ffff,
          code_phase: 1024 * 300,
          carrier_freq: 367367,
          code_rate: longint'(1) << 29,
          cn0: 0
      };
      latch_region(0, entries);
      c = search_command(93, CmdSearchCold, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0001_0014, 1'b0);
      run_search("grid tolerance", c, cfg_g, entries_a, 18, tags[0], clocks);
      foreach (records[i])
      if (records[i].phase == 2'd1 && records[i].peaks[1][31] && records[i].peaks[1][29:24] == 6'd6)
        grid_sources++;
      $display("[%0d] grid tolerance: %0d check records with the 700 Hz channel as a source", cycle,
               grid_sources);
      if (grid_sources == 0) fail("grid tolerance: the channel never passed the Doppler test");
    end

    // A 200 Hz step with F = 2 leaves an 800 Hz gap between bin pairs, so the Doppler test
    // allows half the gap. The window centred on -300 Hz has its bins at -400 and -200 Hz, a
    // channel at -600 Hz is 200 Hz below the first, and one at 0 Hz is 200 Hz above the second.
    $display("[%0d] gap tolerance of the Doppler test", cycle);
    begin
      search_cfg_t cfg_q;
      assist_entry_t entries_q[NumPrns];
      int gap_sources = 0;
      int detect_before = detect_percent;
      int measure_before = measure_power;
      cfg_q = cfg_m;
      cfg_q.fine_steps = 4'd2;
      cfg_q.fine_step_hz = 16'd200;
      cfg_q.doppler_tolerance_hz = 16'd0;
      cfg_q.handoff_pool = '0;
      foreach (entries_q[p]) entries_q[p] = '0;
      entries_q[25].enable = 1'b1;
      entries_q[25].doppler_center_hz = -16'sd300;
      entries_q[25].doppler_half_width_hz = 16'd0;
      entries_q[25].code_center = 11'd700;
      entries_q[25].code_half_width = 11'd20;
      commit_bank(cfg_q, entries_q, 21);
      foreach (entries[ch]) entries[ch] = '{default: 0};
      entries[9] = '{
          active: 1'b1,
          prn: 1,
          assignment: 12,
          sample_low: ((tags[2] + 7) * 16368) & 64'hffff_ffff,
          code_phase: 1024 * 500,
          carrier_freq: 0,
          code_rate: longint'(1) << 29,
          cn0: 0
      };
      entries[14] = '{
          active: 1'b1,
          prn: 5,
          assignment: 30,
          sample_low: ((tags[2] + 4) * 16368) & 64'hffff_ffff,
          code_phase: 1024 * 200,
          carrier_freq: -314882,
          code_rate: longint'(1) << 29,
          cn0: 0
      };
      latch_region(2, entries);
      detect_percent = 100;
      measure_power = 4000000;
      c = search_command(97, CmdSearchAssisted, 2, 0, 20, 1, 3, 0, 0, 8, 32'h0200_0000, 1'b0);
      run_search("gap tolerance", c, cfg_q, entries_q, 21, tags[2], clocks);
      foreach (records[i])
      if (records[i].phase == 2'd1 && records[i].peaks[1][31] &&
          (records[i].peaks[1][29:24] == 6'd9 || records[i].peaks[1][29:24] == 6'd14))
        gap_sources++;
      $display("[%0d] gap tolerance: %0d check records with a channel in the gap as a source",
               cycle, gap_sources);
      if (gap_sources == 0) fail("gap tolerance: no channel in the gap passed the Doppler test");
      measure_power  = measure_before;
      detect_percent = detect_before;
    end

    // A candidate source with other data bits is measured on sub-bins 1/(2K) apart across
    // the middle 20 Hz of its 25 Hz bin, four of them at K = 100 ms
    $display("[%0d] candidate source measured on fine bins", cycle);
    begin
      search_cfg_t cfg_f;
      assist_entry_t entries_f[NumPrns];
      int measured_before = candidate_measurements;
      int passes_before = candidate_subbin_passes;
      int candidate_sources = 0;
      cfg_f = cfg_m;
      cfg_f.fine_steps = 4'd2;
      cfg_f.fine_step_hz = 16'd25;
      cfg_f.doppler_tolerance_hz = 16'd0;
      cfg_f.handoff_pool = '0;
      foreach (entries_f[p]) entries_f[p] = '0;
      for (int p = 0; p < 4; p++) begin
        entries_f[p].enable = 1'b1;
        entries_f[p].doppler_center_hz = 16'sd2500;
        entries_f[p].doppler_half_width_hz = 16'd0;
        entries_f[p].code_center = 11'(300 + 400 * p);
        entries_f[p].code_half_width = 11'd20;
      end
      commit_bank(cfg_f, entries_f, 19);
      // No channel tracks, so every qualifying source is another PRN's candidate
      foreach (other[ch]) other[ch].active = 1'b0;
      latch_region(2, other);
      foreach (databit_table[p]) databit_table[p] = '0;
      databit_table[0] = '{
          edge_ms: 32'd2990,
          edge_sample: 11'd300,
          bit_count: 6'd32,
          signs: 32'h9C3A_51E7
      };
      databit_table[2] = '{
          edge_ms: 32'd2985,
          edge_sample: 11'd0,
          bit_count: 6'd32,
          signs: 32'h0F0F_0F0F
      };
      detect_percent = 100;
      c = search_command(94, CmdSearchAssisted, 2, 0, 100, 100, 1, 0, 0, 32, 32'h0000_0005, 1'b0);
      c.verify_k_ms = 8'd4;
      c.verify_n = 8'd8;
      run_search("candidate source on fine bins", c, cfg_f, entries_f, 19, tags[2], clocks);
      foreach (records[i])
      if (records[i].phase == 2'd1 && records[i].peaks[1][31] && records[i].peaks[1][29:24] >= 6'd32)
        candidate_sources++;
      $display(
          "[%0d] fine bins: %0d measured candidate sources, %0d sub-bin passes, at most %0d sub-bins, %0d check records with a candidate source",
          cycle, candidate_measurements - measured_before, candidate_subbin_passes - passes_before,
          largest_subbins, candidate_sources);
      if (candidate_measurements == measured_before) fail("fine bins: no candidate source measured");
      if (largest_subbins != 4) fail("fine bins: a 25 Hz bin at K = 100 ms did not give 4 sub-bins");
      if (candidate_sources == 0) fail("fine bins: no candidate source qualified");
      foreach (databit_table[p]) databit_table[p] = '0;
    end

    // An abort withdraws a handoff that the host interface does not take
    $display("[%0d] abort with a handoff on the port", cycle);
    begin
      search_cfg_t cfg_h;
      longint abort_at;
      int aborts = abort_done_count;
      int dones = done_count;
      int handoffs_before;
      cfg_h = cfg_a;
      cfg_h.check_margin = 8'd255;
      cfg_h.verify_margin = 8'd0;
      commit_bank(cfg_h, entries_a, 20);
      detect_percent = 100;
      measure_power  = -1;
      clear_logs();
      handoff_hold = 1'b1;
      handoffs_before = handoffs.size();
      c = search_command(95, CmdSearchCold, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0000_0f0f, 1'b1);
      push_command(c);
      while (!handoff_valid && done_count == dones) @(negedge clk);
      if (!handoff_valid) begin
        fail("abort with a handoff: no handoff offered");
      end else begin
        repeat (200) @(negedge clk);
        abort = 1'b1;
        abort_at = cycle;
        @(negedge clk);
        abort = 1'b0;
        @(negedge clk);
        if (handoff_valid) fail("abort with a handoff: handoff still offered after the clear");
        while (abort_done_count == aborts && cycle - abort_at < 20000) @(negedge clk);
        $display("[%0d] abort with a handoff done after %0d clocks", cycle, cycle - abort_at);
        if (abort_done_count == aborts || cycle - abort_at > 8192)
          fail("abort with a handoff took more than 8,192 clocks");
      end
      handoff_hold = 1'b0;
      while (done_count == dones) @(negedge clk);
      if (records.size() == 0 || records[$] !== status_record(95, ResultAborted, 20))
        fail("abort with a handoff: last record is not the aborted record");
      if (handoffs.size() != handoffs_before) fail("abort with a handoff: a handoff was made");
      repeat (4) @(posedge clk);
    end
    measure_power  = -1;
    detect_percent = 30;
    commit_bank(cfg_b, entries_b, 4);
  endtask
