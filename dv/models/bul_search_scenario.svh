// Search scenario shared by the search tests

class bul_search_scenario;
  bul_fe_model fe;
  bul_ref_model ref_model;

  // Region and command
  int region = 1;
  int first_segment = 4;
  int num_segments = 1;
  longint start_ms = 2;
  command_t command;
  search_cfg_t cfg;
  assist_entry_t assist[32];
  int target_prn = 7;
  localparam bit [15:0] RegSearchCheck = 16'h0820;
  localparam bit [15:0] RegSearchVerify = 16'h0824;
  bit written[32];  // assistance entries left enabled in the block
  bul_databit_t databits[32];  // host data bits, written for a PRN that holds bits
  bit databits_written[32];  // data-bit entries left holding bits in the block
  int strong_prn = 1;  // cross-correlation case
  int weak_prn = 26;
  real strong_doppler_hz = 0.0;
  real weak_delay_chips = 604.03;  // weak satellite of the cross-correlation tests
  real weak_offset_hz = 4000.0;
  real weak_dbhz = 25.0;
  bit weak_direct = 0;  // set to receive the weak one directly instead of through echoes
  int long_k_ms = 0;  // one long block with host bits instead of 8 ms x 4, 0 for none
  bit [31:0] if_freq = 32'h4000_0000;
  int requant_shift = 5;

  function new(bul_fe_model fe, bul_ref_model ref_model);
    this.fe = fe;
    this.ref_model = ref_model;
    command = '0;
    cfg = '0;
    foreach (assist[p]) assist[p] = '0;
  endfunction

  // Two satellites in noise and an assisted search for the stronger one
  function void default_scenario();
    bul_sat sat;
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    sat = new(7, 300.4, 1390.0, 47.0);
    sat.carrier_phase_cycles = 0.3;
    sat.random_bits(fe.rng, 8);
    fe.add_sat(sat);
    sat = new(19, 811.7, -2300.0, 44.0);
    sat.doppler_rate_hz_s = 0.8;
    sat.add_echo(0.35, -6.0, 0.25);
    fe.add_sat(sat);

    // Add a weak carrier jammer and short pulses
    fe.jammer_jn_db = -10.0;
    fe.jammer_hz = 4.2e6;
    fe.pulse_period = 3 * 16368 + 17;
    fe.pulse_width = 6;
    fe.pulse_amplitude = 4.0;
    cfg.threshold_factor = 16'h0300;
    cfg.fine_step_hz = 250;
    cfg.fine_steps = 4;
    cfg.cold_range_hz = 3000;
    assist[6].enable = 1;
    assist[6].doppler_center_hz = 16'sd1000;
    assist[6].doppler_half_width_hz = 1500;
    assist[6].code_center = CellW'(expected_cell(0));
    assist[6].code_half_width = 40;
    command.opcode = CmdSearchAssisted;
    command.command_id = 16'h0A51;
    command.prn_mask = 32'h1 << (target_prn - 1);
    command.search_region = RegionW'(region);
    command.verify_region = RegionW'(region);
    command.verify_enable = 1;
    command.search_start_ms = 0;
    command.search_length_ms = 3;
    command.verify_start_ms = 4;
    command.verify_length_ms = 4;
    command.k_ms = 1;
    command.n = 3;
    command.verify_k_ms = 1;
    command.verify_n = 2;
  endfunction

  // Place the cross-correlation case of the requirements in a 48 ms region. The strong satellite
  // (PRN 1, or PRN 26 when swapped) is seen directly and through two echoes, the weak one only
  // through its echoes.
  function void xcorr_scenario(bit swap, real strong_dbhz = 50.0, real strong_hz = 0.0);
    bul_sat strong_sat, weak_sat;
    real echo_delay[$], echo_gain[$], echo_phase[$];
    strong_prn = swap ? 26 : 1;
    weak_prn = swap ? 1 : 26;
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    fe.sats.delete();
    fe.jammer_jn_db = -200.0;
    fe.pulse_period = 0;
    strong_doppler_hz = strong_hz;
    strong_sat = new(strong_prn, 608.27, strong_hz, strong_dbhz);
    strong_sat.carrier_phase_cycles = 0.15;
    strong_sat.add_echo(0.25, -9.0, 0.05);
    strong_sat.add_echo(0.9, -12.0, 0.1);
    fe.add_sat(strong_sat);
    weak_sat = new(weak_prn, weak_delay_chips, strong_hz + weak_offset_hz, weak_dbhz);
    weak_sat.carrier_phase_cycles = 0.6;
    echo_delay = '{0.0, 0.4, 1.1};
    echo_gain = '{0.0, -4.0, -9.0};
    echo_phase = '{0.0, 0.35, 0.8};
    if (!weak_direct) weak_sat.echoes_only(echo_delay, echo_gain, echo_phase);
    fe.add_sat(weak_sat);
    target_prn = weak_prn;

    // Search 32 ms and verify on the next 16 ms of the same region
    region = 1;
    first_segment = 4;
    num_segments = 6;
    cfg = '0;
    cfg.threshold_factor = 16'd1018;  // chi-square factor 3.98 for 10^-4 per cell, N = 4
    cfg.check_margin = 8'd24;
    cfg.verify_margin = 8'd30;
    cfg.doppler_tolerance_hz = 16'd60;
    cfg.leak_margin = 8'd36;  // default, 9 dB
    cfg.max_candidates = 3'd4;
    cfg.verify_step_hz = 16'd50;
    cfg.verify_steps = 4'd2;
    xcorr_command(0, 1);
  endfunction

  // Search both PRNs of the case, or the weak one alone, cold or with assistance
  function void xcorr_command(bit assisted, bit both_prns);
    foreach (assist[p]) assist[p] = '0;
    command = '0;
    command.opcode = assisted ? CmdSearchAssisted : CmdSearchCold;
    command.command_id = {4'hC, 3'd0, assisted, 6'd0, both_prns, strong_prn == 26};
    command.prn_mask = 32'h1 << (weak_prn - 1);
    if (both_prns) command.prn_mask |= 32'h1 << (strong_prn - 1);
    command.search_region = RegionW'(region);
    command.verify_region = RegionW'(region);
    command.verify_enable = 1;
    command.search_start_ms = 0;
    command.search_length_ms = 32;
    command.verify_start_ms = 32;
    command.verify_length_ms = 16;
    command.k_ms = 8;
    command.n = 4;
    command.verify_k_ms = 8;
    command.verify_n = 2;
    if (long_k_ms > 0) begin
      command.search_length_ms = 16'(long_k_ms);
      command.k_ms = 8'(long_k_ms);
      command.n = 1;
      command.verify_start_ms = 16'(long_k_ms);
      command.verify_length_ms = 20;
      command.verify_k_ms = 20;
      command.verify_n = 1;
    end

    // Search 1 kHz bins. A cold grid of coarse bins is centred between its two middle bins and
    // has no bin at 0 Hz, so the cold command takes one coarse bin with nine 1 kHz fine steps,
    // from -4 to +4 kHz.
    cfg.cold_range_hz = 0;
    cfg.fine_steps = assisted ? 1 : 9;
    cfg.fine_step_hz = assisted ? 0 : 1000;

    // Give both PRNs a 6 kHz window that holds both Dopplers, and the whole code period
    if (assisted)
      foreach (assist[p]) begin
        if (p != strong_prn - 1 && p != weak_prn - 1) continue;
        assist[p].enable = 1;
        assist[p].doppler_center_hz = 16'(int'(strong_doppler_hz) + 1500);
        assist[p].doppler_half_width_hz = 16'd3000;
        assist[p].code_center = CellW'(1024);
        assist[p].code_half_width = CellW'(1024);
      end
  endfunction

  // Give both satellites of the cross-correlation case data bits, the strong one's edges 5 ms
  // after the weak one's, and search one 40 ms block with the weak PRN's bits from the host
  function void xcorr_bits_scenario();
    long_k_ms = 40;
    num_segments = 8;
    cfg.threshold_factor = 16'd2358;  // exponential factor 9.21 for 10^-4 per cell, N = 1
    fe.sats[0].random_bits(fe.rng, 16);
    fe.sats[0].data_offset_ms = 5;
    fe.sats[1].random_bits(fe.rng, 16);
    fe.sats[1].data_offset_ms = 0;
    xcorr_command(0, 1);
  endfunction

  // Give both satellites of the cross-correlation case the same alternating data bits with
  // their edges edge_ms after the region start, so that the strong satellite's leakage through
  // the weak PRN's wipe-off keeps its whole amplitude
  function void same_bits(real edge_ms);
    foreach (fe.sats[i]) begin
      bul_sat sat;
      real chips;
      sat = fe.sats[i];
      sat.data_bits = '{1'b0, 1'b1};
      sat.data_enable = 1;
      chips = code_chips_at(sat, start_ms, 0.0) + 1023.0 * edge_ms;
      sat.data_offset_ms = int'($floor(chips / 1023.0 + 0.5)) % 20;
    end
  endfunction

  // Give both PRNs of the case a window of one coarse bin from center_hz and 64 cells around
  // a cell, and the fine grid of the command
  function void xcorr_window(int prn, int center_hz, real window_cell);
    assist[prn-1].enable = 1;
    assist[prn-1].doppler_center_hz = 16'(center_hz);
    assist[prn-1].doppler_half_width_hz = 16'd500;
    assist[prn-1].code_center = CellW'(int'($floor(window_cell + 0.5)) % 2048);
    assist[prn-1].code_half_width = CellW'(32);
  endfunction

  // Search the strong PRN without host bits and the weak one with them in 20 ms blocks, on a
  // grid of 125 Hz bins with one centred on the strong satellite's Doppler. The bits change 8 ms
  // into every block, so the strong PRN's own sums keep a fifth of their amplitude.
  function void xcorr_source_bits_scenario();
    num_segments = 8;
    same_bits(8.0);
    cfg.threshold_factor = 16'd1505;  // chi-square factor 5.88 for 10^-4 per cell, N = 2
    cfg.fine_steps = 8;
    cfg.fine_step_hz = 125;
    foreach (assist[p]) assist[p] = '0;
    command = '0;
    command.opcode = CmdSearchAssisted;
    command.command_id = 16'hC5B0;
    command.prn_mask = (32'h1 << (weak_prn - 1)) | (32'h1 << (strong_prn - 1));
    command.search_region = RegionW'(region);
    command.verify_region = RegionW'(region);
    command.verify_enable = 1;
    command.search_start_ms = 0;
    command.search_length_ms = 40;
    command.verify_start_ms = 40;
    command.verify_length_ms = 20;
    command.k_ms = 20;
    command.n = 2;
    command.verify_k_ms = 20;
    command.verify_n = 1;
    xcorr_window(strong_prn, int'(strong_doppler_hz) + 62, expected_cell(0));
    xcorr_window(weak_prn, int'(strong_doppler_hz) + 62, cell_of(
                 weak_prn, false_peak_chips(), strong_doppler_hz));
  endfunction

  // Search both PRNs with host bits in one 100 ms block, on 25 Hz bins. The weak PRN has a bin
  // on the strong satellite's Doppler, and the strong PRN's nearest bin is offset_hz away.
  function void xcorr_offbin_scenario(int offset_hz);
    first_segment = 0;
    num_segments  = 15;
    same_bits(10.0);
    cfg.threshold_factor = 16'd2358;  // exponential factor 9.21 for 10^-4 per cell, N = 1
    cfg.fine_steps = 4;
    cfg.fine_step_hz = 25;
    foreach (assist[p]) assist[p] = '0;
    command = '0;
    command.opcode = CmdSearchAssisted;
    command.command_id = 16'hC0FB;
    command.prn_mask = (32'h1 << (weak_prn - 1)) | (32'h1 << (strong_prn - 1));
    command.search_region = RegionW'(region);
    command.verify_region = RegionW'(region);
    command.verify_enable = 1;
    command.search_start_ms = 0;
    command.search_length_ms = 100;
    command.verify_start_ms = 100;
    command.verify_length_ms = 20;
    command.k_ms = 100;
    command.n = 1;
    command.verify_k_ms = 20;
    command.verify_n = 1;

    // Place bins at -42, -17, 8 and 33 Hz from the strong Doppler for the strong PRN and at
    // -50, -25, 0 and 25 Hz for the weak one, with 8 Hz as offset_hz
    xcorr_window(strong_prn, int'(strong_doppler_hz) - 13 + offset_hz, expected_cell(0));
    xcorr_window(weak_prn, int'(strong_doppler_hz) - 13, cell_of(
                 weak_prn, false_peak_chips(), strong_doppler_hz));
  endfunction

  // Set the strong satellite's bits over the first block of the span so that their sum cancels
  // without the weak PRN's wipe-off. The bit that holds the span start may already be on air,
  // so only the two after it are changed.
  function void cancel_strong_bits();
    bul_sat sat;
    longint first;
    int size, index;
    bit held;
    sat = fe.sats[0];
    size = sat.data_bits.size();
    first = longint
        '($floor((code_chips_at(sat, start_ms, 0.0) - 1023.0 * sat.data_offset_ms) / 20460.0));
    index = int'((first % size + size) % size);
    held = sat.data_bits[index];
    sat.data_bits[(index+1)%size] = !held;
    sat.data_bits[(index+2)%size] = held;
  endfunction

  // Place the benchmark search of the architecture: PRNs at 45 dB-Hz inside ±1.5 kHz and ±32 chip
  // windows, K = 4 ms and N = 24 over 96 ms, verified on the last 32 ms of the whole buffer. A
  // smaller run keeps the shape with fewer PRNs and blocks.
  function void benchmark_scenario(int prns, int blocks, int verify_blocks, int threshold_q88);
    int prn_list[8] = '{2, 5, 9, 12, 15, 19, 24, 30};
    fe.if_hz = 4.092e6;
    fe.three_bit = 0;
    fe.sats.delete();
    fe.jammer_jn_db = -200.0;
    fe.pulse_period = 0;
    region = 0;
    first_segment = 0;
    num_segments = (4 * (blocks + verify_blocks) + 7) / 8;
    cfg = '0;
    cfg.threshold_factor = 16'(threshold_q88);
    cfg.fine_steps = 8;
    cfg.fine_step_hz = 125;
    cfg.check_margin = 8'd24;
    cfg.verify_margin = 8'd40;
    cfg.doppler_tolerance_hz = 16'd60;
    cfg.leak_margin = 8'd36;  // default, 9 dB
    cfg.max_candidates = 3'd2;
    cfg.verify_step_hz = 16'd50;
    cfg.verify_steps = 4'd2;
    foreach (assist[p]) assist[p] = '0;
    command = '0;
    command.opcode = CmdSearchAssisted;
    command.command_id = 16'hB0B0;
    command.search_region = RegionW'(region);
    command.verify_region = RegionW'(region);
    command.verify_enable = 1;
    command.search_start_ms = 0;
    command.search_length_ms = 16'(4 * blocks);
    command.verify_start_ms = 16'(4 * blocks);
    command.verify_length_ms = 16'(4 * verify_blocks);
    command.k_ms = 4;
    command.n = 8'(blocks);
    command.verify_k_ms = 4;
    command.verify_n = 8'(verify_blocks);
    for (int i = 0; i < prns; i++) begin
      bul_sat sat;
      int prn;
      real cell_position;
      prn = prn_list[i];
      sat = new(prn, 37.3 + 121.7 * real'(i), -2700.0 + 731.0 * real'(i), 45.0);
      sat.carrier_phase_cycles = 0.11 * real'(i);
      fe.add_sat(sat);
      command.prn_mask |= 32'h1 << (prn - 1);
      cell_position = expected_cell(i);
      assist[prn-1].enable = 1;
      assist[prn-1].doppler_center_hz = 16'(int'(sat.doppler_hz) - 231 + 90 * i);
      assist[prn-1].doppler_half_width_hz = 16'd1500;
      assist[prn-1].code_center = CellW'((int'(cell_position) + 2048 + 9 - 3 * i) % 2048);
      assist[prn-1].code_half_width = CellW'(64);
    end
  endfunction

  // Place a short version of the cross-correlation case for the abort tests: a 16 ms region,
  // five 1 kHz bins from -2 to +2 kHz and a low threshold, so that the weak PRN has candidates
  // whose check runs leakage passes against the strong one
  function void abort_scenario();
    xcorr_scenario(0);
    num_segments = 2;
    cfg.threshold_factor = 16'd400;
    cfg.fine_steps = 5;
    command.command_id = 16'hAB00;
    command.search_length_ms = 8;
    command.verify_start_ms = 8;
    command.verify_length_ms = 8;
    command.k_ms = 2;
    command.n = 4;
    command.verify_k_ms = 2;
    command.verify_n = 4;
  endfunction

  // Code cell of a point at a given delay and Doppler at the first sample of the region
  function real cell_of(int prn, real delay_chips, real doppler_hz);
    bul_sat point;
    real dfe_sample, fe_sample, chips;
    point = new(prn, delay_chips, doppler_hz, 0.0);
    dfe_sample = 8184.0 * real'(start_ms) + 511.0 / 256.0;
    fe_sample = 2.0 * dfe_sample - 4.0;
    chips = fe.code_chips(point, longint'($floor(fe_sample))) +
        (fe_sample - $floor(fe_sample)) * 1.023e6 / 16.368e6;
    chips = chips - 1023.0 * $floor(chips / 1023.0);
    return ((1023.0 - chips) * 2048.0 / 1023.0) - 2048.0 * $floor((1023.0 - chips) / 1023.0);
  endfunction

  // Delay of the weak PRN's replica that meets the strong satellite's code on the false peak
  function real false_peak_chips();
    real chips;
    chips = strong_prn == 1 ? 608.27 + 523.78 : 608.27 - 523.78;
    return chips - 1023.0 * $floor(chips / 1023.0);
  endfunction

  // Write the whole search bank and the enabled assistance entries, then commit it
  task write_bank(bul_host_model host, bit [15:0] generation);
    host.axil.write(host.RegSearchThreshold, 32'(cfg.threshold_factor));
    host.axil.write(host.RegSearchFine, 32'(cfg.fine_step_hz) | (32'(cfg.fine_steps) << 16));
    host.axil.write(host.RegSearchColdRange, 32'(cfg.cold_range_hz));
    host.axil.write(host.RegSearchPool, 32'(cfg.handoff_pool));
    host.axil.write(host.RegSearchMargin, 32'(cfg.check_margin) | (32'(cfg.verify_margin) << 8));
    host.axil.write(RegSearchCheck,
                    32'(cfg.doppler_tolerance_hz) | (32'(cfg.leak_margin) << 16)
                    | (32'(cfg.max_candidates) << 24));
    host.axil.write(RegSearchVerify, 32'(cfg.verify_step_hz) | (32'(cfg.verify_steps) << 16));
    foreach (assist[p]) begin
      if (!assist[p].enable && !written[p]) continue;
      host.axil.write(16'h1000 + 16'(p * 16), {
                      assist[p].doppler_half_width_hz, assist[p].doppler_center_hz});
      host.axil.write(16'h1004 + 16'(p * 16),
                      (32'(assist[p].code_half_width) << 16) | 32'(assist[p].code_center));
      host.axil.write(16'h1008 + 16'(p * 16), 32'(assist[p].enable));
      written[p] = assist[p].enable;
    end
    foreach (databits[p]) begin
      if (databits[p].bit_count == 0 && !databits_written[p]) continue;
      host.axil.write(16'h1800 + 16'(p * 16), databits[p].edge_ms);
      host.axil.write(16'h1804 + 16'(p * 16),
                      (32'(databits[p].bit_count) << 16) | 32'(databits[p].edge_sample));
      host.axil.write(16'h1808 + 16'(p * 16), databits[p].signs);
      databits_written[p] = databits[p].bit_count != 0;
    end
    host.axil.write(host.RegCommit, 32'(generation));

    // Give the reference model the table that the commit makes active
    ref_model.search.databits = databits;
  endtask

  // Hand the host the data bits of a satellite, count bits from the one that holds the
  // receiver ms first_ms, with edge_shift_samples added to the true edge
  function void give_bits(int sat_index, longint first_ms, int count, int edge_shift_samples = 0);
    bul_sat sat;
    real chips, edge_chips, dfe_sample;
    longint bit_index, offset;
    sat = fe.sats[sat_index];

    // Find the data bit at the first sample of receiver ms first_ms
    chips = code_chips_at(sat, first_ms, 0.0);
    bit_index = longint'($floor((chips - 1023.0 * sat.data_offset_ms) / 20460.0));

    // Place the start of that bit on the acquisition samples of the receiver ms
    edge_chips = 1023.0 * sat.data_offset_ms + 20460.0 * real'(bit_index);
    dfe_sample = acquisition_sample_of(sat, first_ms, edge_chips);
    offset = longint'($floor(dfe_sample + 0.5)) + longint'(edge_shift_samples);
    databits[sat.prn-1].edge_ms = 32'(first_ms + offset / 2048 - (offset % 2048 < 0 ? 1 : 0));
    databits[sat.prn-1].edge_sample = int'(((offset % 2048) + 2048) % 2048);
    databits[sat.prn-1].bit_count = count;
    databits[sat.prn-1].signs = '0;
    for (int j = 0; j < count; j++) begin
      longint index;
      index = ((bit_index + j) % sat.data_bits.size() + sat.data_bits.size()) % sat.data_bits.size();
      databits[sat.prn-1].signs[j] = sat.data_bits[index];
    end
  endfunction

  // Received code phase of a satellite in chips at acquisition sample position of receiver ms ms
  function real code_chips_at(bul_sat sat, longint ms, real position);
    real dfe_sample, fe_sample;
    dfe_sample = 8184.0 * real'(ms) + (1023.0 * position + 511.0) / 256.0;
    fe_sample  = 2.0 * dfe_sample - 4.0;
    return fe.code_chips(
        sat, longint'($floor(fe_sample))
    ) + (fe_sample - $floor(
        fe_sample
    )) * 1.023e6 / 16.368e6;
  endfunction

  // Acquisition sample, counted from the start of receiver ms ms, at which the satellite's
  // received code phase reaches a given chip count
  function real acquisition_sample_of(bul_sat sat, longint ms, real target_chips);
    real low, high;
    low  = -2048.0 * 40.0;
    high = 2048.0 * 40.0;
    repeat (60) begin
      real middle;
      middle = 0.5 * (low + high);
      if (code_chips_at(sat, ms, middle) < target_chips) low = middle;
      else high = middle;
    end
    return 0.5 * (low + high);
  endfunction

  // Wait for the final record of the command whose records start at index first
  task wait_last(bul_host_model host, int first, int max_clocks);
    int waited;
    bit found;
    waited = 0;
    found  = 0;
    while (!found && waited < max_clocks) begin
      repeat (500) @(posedge host.axil.vif.clk);
      waited += 500;
      for (int r = first; r < host.received[host.RingResult].size(); r++) begin
        result_record_t record;
        record = result_record_t'(host.received[host.RingResult][r]);
        if (record.last_of_command) found = 1;
      end
    end
  endtask

  // Front-end samples up to the end of the region, with margin
  function longint samples_needed();
    return (start_ms + 8 * num_segments + 1) * 16368 + 64;
  endfunction

  // Truth code cell of a satellite at the first sample of the region
  function real expected_cell(int sat_index);
    real dfe_sample, fe_sample, chips;
    dfe_sample = 8184.0 * real'(start_ms) + 511.0 / 256.0;
    fe_sample = 2.0 * dfe_sample - 4.0;
    chips = fe.code_chips(fe.sats[sat_index], longint'($floor(fe_sample))) +
        (fe_sample - $floor(fe_sample)) * 1.023e6 / 16.368e6;
    chips = chips - 1023.0 * $floor(chips / 1023.0);
    return ((1023.0 - chips) * 2048.0 / 1023.0) - 2048.0 * $floor((1023.0 - chips) / 1023.0);
  endfunction

  // Produce the samples, run the reference chain and load the region
  function bit prepare();
    ref_model.configure_dfe(fe.three_bit, if_freq, requant_shift);
    while (fe.sample_index < samples_needed()) void'(fe.next_sample());
    ref_model.consume(fe.produced);
    return ref_model.load_region(start_ms, num_segments);
  endfunction

  // Write the capture and the grid for the float search
  function void write_files(string dir);
    int fd;
    write_capture(dir, "capture.txt");
    if ($test$plusargs("dump_fe")) begin
      fd = $fopen({dir, "/fe_samples.txt"}, "w");
      foreach (fe.produced[k]) $fwrite(fd, "%0d\n", fe.produced[k]);
      $fclose(fd);
    end
    write_grid(dir, "grid.json", target_prn);
  endfunction

  // Write the region as one hex digit per sample
  function void write_capture(string dir, string name);
    int fd;
    fd = $fopen({dir, "/", name}, "w");
    $fdisplay(fd, "%0d", ref_model.search.region_data.size());
    foreach (ref_model.search.region_data[p]) begin
      $fwrite(fd, "%h", ref_model.search.region_data[p]);
      if (p % 64 == 63) $fwrite(fd, "\n");
    end
    $fclose(fd);
  endfunction

  // Write the search grid of one PRN of the command for the float search
  function void write_grid(string dir, string name, int prn, real probe_cell = -1.0,
                           int source_index = -1, bit with_bits = 0);
    int fd;
    bul_job_plan_t job;
    job = bul_ref_search::plan(prn, command.opcode == CmdSearchAssisted, cfg, assist[prn-1]);
    fd  = $fopen({dir, "/", name}, "w");
    $fwrite(fd, "{\"prn\": %0d, \"k_ms\": %0d, \"n\": %0d, \"start_ms\": %0d, ", prn, command.k_ms,
            command.n, command.search_start_ms);
    if (probe_cell >= 0.0) $fwrite(fd, "\"probe_cell\": %0.3f, ", probe_cell);
    $fwrite(fd, "\"window_start\": %0d, \"cells\": %0d, ", job.window_start, 1 << job.cells_log2);

    // Give the host data bits on the capture's samples
    if (with_bits && databits[prn-1].bit_count > 0) begin
      $fwrite(fd, "\"bit_edge\": %0d, \"bit_signs\": [", 2048 * longint'($signed
              (databits[prn-1].edge_ms - 32'(start_ms))) + databits[prn-1].edge_sample);
      for (int j = 0; j < databits[prn-1].bit_count; j++)
      $fwrite(fd, "%s%0d", j == 0 ? "" : ", ", databits[prn-1].signs[j]);
      $fwrite(fd, "], ");
    end
    if (source_index >= 0) begin
      bul_sat sat;
      sat = fe.sats[source_index];
      $fwrite(fd, "\"source\": {\"prn\": %0d, \"delay_chips\": %0.4f, \"doppler_hz\": %0.3f, ",
              sat.prn, sat.code_delay_chips, sat.doppler_hz);
      $fwrite(fd, "\"region_ms\": %0d, \"paths\": [", start_ms);
      if (sat.direct_path) $fwrite(fd, "[0.0, 0.0, %0.4f]", sat.carrier_phase_cycles);
      foreach (sat.echo_delay_chips[e])
      $fwrite(
          fd,
          "%s[%0.4f, %0.4f, %0.4f]",
          (e == 0 && !sat.direct_path) ? "" : ", ",
          sat.echo_delay_chips[e],
          sat.echo_gain_db[e],
          sat.carrier_phase_cycles + sat.echo_phase_cycles[e]
      );
      $fwrite(fd, "]}, ");
    end
    $fwrite(fd, "\"dopplers\": [");
    for (int j = 0; j < job.fine_steps; j++)
    for (int k = 0; k < job.coarse_bins; k++)
    $fwrite(fd, "%s%0d", (j == 0 && k == 0) ? "" : ", ", bul_ref_search::doppler(job, k, j));
    $fwrite(fd, "]}\n");
    $fclose(fd);
  endfunction

  // Read the float search's best bin
  function bit read_float(string dir, output int doppler, output int code_cell, output real ratio);
    int fd;
    string word;
    int index;
    fd = $fopen({dir, "/float_search.txt"}, "r");
    if (fd == 0) return 0;
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%s", word) != 1) break;
      if (word == "best") begin
        void'($fscanf(fd, "%d %d %d %f", index, doppler, code_cell, ratio));
        $fclose(fd);
        return 1;
      end
      void'($fgets(word, fd));
    end
    $fclose(fd);
    return 0;
  endfunction

  // Read the float search's peak-to-mean ratio near the probe cell in one bin
  function bit read_probe(string path, int bin, output int code_cell, output real ratio);
    int fd, index, doppler;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%s", word) != 1) break;
      if (word == "probe") begin
        void'($fscanf(fd, "%d %d %d %f", index, doppler, code_cell, ratio));
        if (index == bin) begin
          $fclose(fd);
          return 1;
        end
        continue;
      end
      void'($fgets(word, fd));
    end
    $fclose(fd);
    return 0;
  endfunction

  // Compare predicted records with the float search, return the error count
  function int check_against_float(const ref result_record_t records[$], input int float_doppler,
                                   input int float_cell, input string name);
    int best;
    int errors = 0;
    int cell_error;
    best = -1;
    foreach (records[r])
    if (records[r].phase == 2'd0 && (best < 0 || real'(records[r].peaks[0].peak.power) / real'(records[r].floor + 1)
          > real'(records[best].peaks[0].peak.power) / real'(records[best].floor + 1)))
      best = r;
    if (best < 0) begin
      $display("%s: ERROR no result records", name);
      return 1;
    end
    cell_error = (int'(records[best].peaks[0].peak.code_cell) - float_cell + 3072) % 2048 - 1024;
    $display("%s: fixed-point best bin %0d Hz cell %0d, float best %0d Hz cell %0d", name,
             $signed(records[best].doppler_hz), records[best].peaks[0].peak.code_cell,
             float_doppler, float_cell);
    if ($signed(records[best].doppler_hz) != float_doppler) begin
      $display("%s: ERROR best Doppler bin differs from the float search", name);
      errors++;
    end
    if (cell_error > 1 || cell_error < -1) begin
      $display("%s: ERROR best code cell differs from the float search by %0d", name, cell_error);
      errors++;
    end
    if (!records[best].detected) begin
      $display("%s: ERROR strongest bin not detected", name);
      errors++;
    end
    return errors;
  endfunction
endclass
