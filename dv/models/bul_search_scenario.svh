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
    bul_job_plan_t job;
    fd = $fopen({dir, "/capture.txt"}, "w");
    $fdisplay(fd, "%0d", ref_model.search.region_data.size());
    foreach (ref_model.search.region_data[p]) begin
      $fwrite(fd, "%h", ref_model.search.region_data[p]);
      if (p % 64 == 63) $fwrite(fd, "\n");
    end
    $fclose(fd);
    if ($test$plusargs("dump_fe")) begin
      fd = $fopen({dir, "/fe_samples.txt"}, "w");
      foreach (fe.produced[k]) $fwrite(fd, "%0d\n", fe.produced[k]);
      $fclose(fd);
    end
    job = bul_ref_search::plan(target_prn, command.opcode == CmdSearchAssisted, cfg,
                               assist[target_prn-1]);
    fd = $fopen({dir, "/grid.json"}, "w");
    $fwrite(fd, "{\"prn\": %0d, \"k_ms\": %0d, \"n\": %0d, \"start_ms\": %0d, \"dopplers\": [",
            target_prn, command.k_ms, command.n, command.search_start_ms);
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

  // Compare predicted records with the float search, return the error count
  function int check_against_float(const ref result_record_t records[$], input int float_doppler,
                                   input int float_cell, input string name);
    int best;
    int errors = 0;
    int cell_error;
    best = -1;
    foreach (records[r])
    if (best < 0 || real'(records[r].peaks[0].peak.power) / real'(records[r].floor + 1)
          > real'(records[best].peaks[0].peak.power) / real'(records[best].floor + 1))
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
