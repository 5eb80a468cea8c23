// Search scheduler reference plan

package tb_search_scheduler_ref;

  import bul_pkg::*;

  typedef struct {
    int prn;
    int job;
    int j0;
    int fine_count;
    int k0;
    int coarse_count;
    int d0;
    int h0;
    int step;
    int cells_log2;
    int window_start;
    bit job_last;
    bit verify;
    longint unsigned base_word;
    longint unsigned step_word;
  } pass_t;

  typedef struct {
    int power;
    int peak_cell;
    int slot;
    int doppler;
    longint floor;
    longint threshold;
    bit saturated;
  } cand_t;

  typedef struct {
    bit active;
    int prn;
    int assignment;
    longint sample_low;
    int code_phase;
    int carrier_freq;
    longint code_rate;
    int cn0;
  } latch_t;

  typedef struct {
    int prn;
    int doppler;
    int peak_cell;
    int code_frac;
  } detect_t;

  typedef struct {
    int prn;
    int slot;
    int doppler;
    int job;
    bit job_last_bin;
  } bin_t;

  typedef struct {
    int pass;
    int block;
    int hyp;
    int sum_bank;
  } hyp_t;

  // Power scale of a coherent length, from the formula of the datapath document
  function automatic power_scale_t power_scale_of(int k);
    power_scale_t result = '0;
    for (int s = 25; s < 64; s++) begin
      longint divisor = 64'd200613 * longint'(k);
      longint mult = ((longint'(1) <<< (s - 24)) + divisor) / (2 * divisor);
      if (mult >= 128) begin
        result.mult  = 8'(mult);
        result.shift = 6'(s);
        return result;
      end
    end
    return result;
  endfunction

  // Round the product of a Hz value and a constant
  function automatic longint scale(longint value, longint factor, int shift);
    return (value * factor + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int ceil_thousands(int value);
    int count = 0;
    while (count * 1000 < value) count++;
    return count;
  endfunction

  // Plan every pass of a search command from the grid rules
  function automatic void plan(input command_t cmd, input search_cfg_t cfg,
                               input assist_entry_t assist[NumPrns], output pass_t passes[$]);
    int job = 0;
    passes = {};
    for (int p = 0; p < NumPrns; p++) begin
      int f_total, s, c, cc, cells_log2, ws, bin_list, cp, fp, d0, h0;
      if (!cmd.prn_mask[p]) continue;
      if (cmd.opcode == CmdSearchAssisted && !assist[p].enable) continue;
      f_total = (cfg.fine_steps == 0) ? 1 : int'(cfg.fine_steps);
      s = int'(cfg.fine_step_hz);
      if (cmd.opcode == CmdSearchCold) begin
        c = 0;
        cc = 2 * ((ceil_thousands(int'(cfg.cold_range_hz)) > 16) ? 16 :
                  ceil_thousands(int'(cfg.cold_range_hz)));
        cells_log2 = 11;
        ws = 0;
      end else begin
        int w;
        c  = int'(assist[p].doppler_center_hz);
        cc = ceil_thousands(2 * int'(assist[p].doppler_half_width_hz));
        if (cc > 32) cc = 32;
        cells_log2 = 11;
        for (int l = 10; l >= 6; l--) begin
          if (2 * int'(assist[p].code_half_width) <= (1 << l)) cells_log2 = l;
        end
        w  = 1 << cells_log2;
        ws = (int'(assist[p].code_center) - w / 2 + 2048) % 2048;
      end
      if (cc == 0) cc = 1;
      bin_list = 2048 >> cells_log2;
      if (bin_list > 32) bin_list = 32;
      if (cc <= bin_list) begin
        cp = cc;
        fp = bin_list / cc;
        if (fp > f_total) fp = f_total;
        if (fp < f_total && fp >= 2) fp = fp & ~1;
      end else begin
        cp = bin_list;
        fp = 1;
      end
      d0 = c - 500 * (cc - 1) - (((f_total - 1) * s) >> 1);
      h0 = (cc - 1) / 2;
      for (int j0 = 0; j0 < f_total; j0 += fp) begin
        for (int k0 = 0; k0 < cc; k0 += cp) begin
          pass_t pass;
          pass.prn = p;
          pass.job = job;
          pass.j0 = j0;
          pass.fine_count = (f_total - j0 < fp) ? f_total - j0 : fp;
          pass.k0 = k0;
          pass.coarse_count = (cc - k0 < cp) ? cc - k0 : cp;
          pass.d0 = d0;
          pass.h0 = h0;
          pass.step = s;
          pass.cells_log2 = cells_log2;
          pass.window_start = ws;
          pass.job_last = (j0 + fp >= f_total) && (k0 + cp >= cc);
          pass.step_word = longint'(scale(longint'(s), 137438953, 16)) & 64'hffff_ffff;
          pass.base_word = longint'(scale(longint'(d0 + 1000 * h0), 137438953, 16)) & 64'hffff_ffff;
          passes.push_back(pass);
        end
      end
      job++;
    end
  endfunction

  function automatic int doppler(pass_t pass, int h, int m);
    return pass.d0 + 1000 * (pass.k0 + m) + pass.step * (pass.j0 + h);
  endfunction

  function automatic longint code_doppler(int hz);
    return scale(longint'(hz), 178667, 16);
  endfunction

  // Build the expected sum and frame streams
  function automatic void streams(input command_t cmd, input pass_t passes[$],
                                  output dp_op_t sums[$], output dp_op_t frames[$],
                                  output bin_t bin_list[$]);
    streams_of(cmd.search_region, int'(cmd.search_start_ms), int'(cmd.k_ms), int'(cmd.n), passes,
               sums, frames, bin_list);
  endfunction

  function automatic void streams_of(input logic [RegionW-1:0] region, input int start_ms,
                                     input int k, input int n, input pass_t passes[$],
                                     output dp_op_t sums[$], output dp_op_t frames[$],
                                     output bin_t bin_list[$]);
    int sum_count = 0;
    int forward_count = 0;
    hyp_t hyps[$];
    sums = {};
    frames = {};
    bin_list = {};
    foreach (passes[i]) begin
      pass_t pass = passes[i];
      for (int b = 0; b < n; b++) begin
        for (int u = 0; u < (pass.fine_count + 1) / 2; u++) begin
          dp_op_t op = '0;
          int j = pass.j0 + 2 * u;
          int ds = pass.d0 + 1000 * (pass.k0 + (pass.coarse_count - 1) / 2) + pass.step * j;
          longint unsigned word = (pass.base_word + longint'(j) * pass.step_word) & 64'hffff_ffff;
          op.kind = DpOpSum;
          op.read_port = sum_count[0];
          op.region = region;
          op.start_offset = BufferAddrW'((start_ms + b * k) * 2048);
          op.k_ms = 8'(k);
          op.sum_bank = sum_count[0];
          op.fine_freq0 = NcoW'(word);
          op.fine_freq1 = NcoW'(word + pass.step_word);
          op.code_drift = NcoW'(-code_doppler(ds));
          op.prn = PrnW'(pass.prn);
          sums.push_back(op);
          for (int h = 2 * u; h < 2 * u + 2 && h < pass.fine_count; h++) begin
            hyps.push_back('{pass: i, block: b, hyp: h, sum_bank: sum_count[0]});
          end
          sum_count++;
        end
      end
      for (int h = 0; h < pass.fine_count; h++) begin
        for (int m = 0; m < pass.coarse_count; m++) begin
          bin_list.push_back(
              '{prn: pass.prn, slot: h * pass.coarse_count + m, doppler: doppler(pass, h, m),
              job: pass.job,
              job_last_bin: pass.job_last && h == pass.fine_count - 1 && m == pass.coarse_count - 1
              });
        end
      end
    end

    // Forward of the next hypothesis before the inverse frames of this one
    for (int t = -1; t < hyps.size(); t++) begin
      if (t + 1 < hyps.size()) begin
        hyp_t   next = hyps[t+1];
        pass_t  np = passes[next.pass];
        dp_op_t op = '0;
        if (next.block == 0 && next.hyp == 0 && (next.pass == 0 ||
                                                  passes[next.pass-1].job != np.job)) begin
          op.kind = DpOpCode;
          op.prn = PrnW'(np.prn);
          op.code_bank = np.job[0];
          frames.push_back(op);
          op = '0;
        end
        op.kind = DpOpForward;
        op.sum_lane = next.hyp[0];
        op.sum_bank = next.sum_bank[0];
        op.spectrum_bank = forward_count[0];
        op.prn = PrnW'(np.prn);
        frames.push_back(op);
        forward_count++;
      end
      if (t >= 0) begin
        hyp_t  cur = hyps[t];
        pass_t cp = passes[cur.pass];
        for (int m = 0; m < cp.coarse_count; m++) begin
          dp_op_t op = '0;
          longint e = code_doppler(doppler(cp, cur.hyp, m));
          op.kind = DpOpInverse;
          op.spectrum_bank = t[0];
          op.code_bank = cp.job[0];
          op.prn = PrnW'(cp.prn);
          op.rotate_bins = 6'(cp.h0 - (cp.k0 + m));
          op.bin_slot = BinSlotW'(cur.hyp * cp.coarse_count + m);
          op.cell_offset = CellW'((longint'(cur.block * k) * e + (longint'(1) <<< 20)) >>> 21);
          op.first_block = (cur.block == 0);
          op.last_block = (cur.block == n - 1);
          op.power_scale = power_scale_of(k);
          frames.push_back(op);
        end
      end
    end
  endfunction


  // ---------------------------------------------------------------------------
  // Data bits
  // ---------------------------------------------------------------------------

  function automatic longint floor_div_long(longint a, longint b);
    longint q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
    return q;
  endfunction

  // Bits of block b of a span starting at receiver ms t, from the interface's bit grid
  function automatic void block_bits(input databit_entry_t e, input longint t, input int k,
                                     input int b, output bit covered, output logic [7:0] signs,
                                     output logic [4:0] edge_ms, output logic [10:0] edge_sample);
    int count = (e.bit_count > 32) ? 32 : int'(e.bit_count);
    longint gap = longint'($signed(32'(e.edge_ms - 32'(t))));
    longint d = 2048 * gap + longint'(e.edge_sample);
    longint s = 2048 * longint'(k) * b;
    longint j = floor_div_long(s - d, 40960);
    longint u = s - d - 40960 * j;
    longint last = floor_div_long(s + 2048 * longint'(k) - 1 - d, 40960);
    longint first_edge;
    covered = (count > 0) && (j >= 0) && (last <= count - 1);
    signs = '0;
    edge_ms = '0;
    edge_sample = '0;
    if (!covered) return;
    first_edge = (u == 0) ? 0 : 40960 - u;
    edge_ms = 5'(first_edge / 2048);
    edge_sample = 11'(first_edge % 2048);
    for (int p = 0; p < 8; p++) begin
      longint n = (u > 0) ? j + p : j + p - 1;
      if (n >= 0 && n < count && !(u == 0 && p == 0)) signs[p] = e.signs[n];
    end
  endfunction

  function automatic bit phase_covered(databit_entry_t e, longint t, int k, int n);
    bit covered;
    logic [7:0] signs;
    logic [4:0] edge_ms;
    logic [10:0] edge_sample;
    for (int b = 0; b < n; b++) begin
      block_bits(e, t, k, b, covered, signs, edge_ms, edge_sample);
      if (!covered) return 0;
    end
    return 1;
  endfunction

  // Fill the data-bit fields of the sums of a phase
  function automatic void apply_bits(ref dp_op_t sums[$], input databit_entry_t bits[NumPrns],
                                     input longint t, input int start_ms, input int k);
    foreach (sums[i]) begin
      bit covered;
      logic [7:0] signs;
      logic [4:0] edge_ms;
      logic [10:0] edge_sample;
      int b = (int'(sums[i].start_offset) / 2048 - start_ms) / k;
      block_bits(bits[sums[i].prn], t, k, b, covered, signs, edge_ms, edge_sample);
      sums[i].data_signs = signs;
      sums[i].bit_edge_ms = edge_ms;
      sums[i].bit_edge_sample = edge_sample;
    end
  endfunction

  function automatic result_record_t refusal_record(command_t cmd, int gen, int prn, int phase,
                                                    longint t);
    result_record_t r = '0;
    r.header.flags = ResultDataBitsMissing;
    r.header.record_type = RecordResult;
    r.header.generation = GenW'(gen);
    r.command_id = cmd.command_id;
    r.prn = PrnW'(prn);
    r.phase = 2'(phase);
    r.time_tag_ms = MsW'(t);
    return r;
  endfunction

  // Integer logarithm in 1/256 octave and the margin conversions
  function automatic int lambda(longint x);
    int e = 0;
    if (x <= 1) return 0;
    while ((longint'(1) << (e + 1)) <= x) e++;
    return 256 * e + int'(((x - (longint'(1) << e)) * 256) >> e);
  endfunction

  function automatic int mu(int m);
    return (m * 5443 + 128) >>> 8;
  endfunction

  function automatic int gamma_cn0(int n);
    return (n * 3483 + 2048) >>> 12;
  endfunction

  function automatic int floor_div(longint a, longint b);
    longint q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
    return int'(q);
  endfunction

  function automatic longint pos_mod(longint a, longint m);
    return ((a % m) + m) % m;
  endfunction

  // Offer the peaks of one bin to a job's candidate list
  function automatic void offer_bin(inout cand_t list[$], input nca_bin_result_t r, input int slot,
                                    input int doppler_hz);
    for (int p = 0; p < 4; p++) begin
      cand_t c;
      bit dominated = 0;
      cand_t kept[$];
      int at;
      c.power = int'(r.peaks[p].power);
      c.peak_cell = int'(r.peaks[p].code_cell);
      c.slot = slot;
      c.doppler = doppler_hz;
      c.floor = longint'(r.floor);
      c.threshold = longint'(r.threshold);
      c.saturated = r.saturated;
      if (longint'(c.power) <= c.threshold) continue;
      foreach (list[i]) begin
        int d = (list[i].peak_cell - c.peak_cell + 2048) % 2048;
        bit near = (d <= 2) || (d >= 2046);
        if (near && list[i].power >= c.power) dominated = 1;
        if (!near) kept.push_back(list[i]);
      end
      if (dominated) continue;
      at = kept.size();
      foreach (kept[i]) begin
        if (kept[i].power < c.power) begin
          at = i;
          break;
        end
      end
      kept.insert(at, c);
      if (kept.size() > 4) void'(kept.pop_back());
      list = kept;
    end
  endfunction

  // Check records whose largest leakage is below 0, alone or among several sources
  int negative_leak_records = 0;
  int negative_tie_records = 0;

  // Largest leakage as written in its 13-bit field
  function automatic int limit_leak(int value);
    if (value < 0) return 0;
    if (value > 8191) return 8191;
    return value;
  endfunction

  // Scripted leakage power of a leakage frame
  function automatic int leak_script(dp_op_t op);
    int unsigned h = (int'(op.prn) * 7919) ^ (int'(op.cell_offset) * 104729) ^ (int'($signed(
        op.rotate_bins
    )) * 31) ^ 32'h2f6b_1d35;
    int unsigned quiet = {26'(op.prn), 5'd0, op.code_bank};
    h = h * 1103515245 + 12345;
    quiet = (quiet ^ (quiet >> 16)) * 32'h85eb_ca6b;
    quiet = (quiet ^ (quiet >> 13)) * 32'hc2b2_ae35;
    quiet = quiet ^ (quiet >> 16);
    // Make every source of one candidate in four nearly silent, so largest leakages below 0 occur
    if (quiet % 4 == 0) return int'(h % 16);
    return int'((32'd1 << (12 + (h >> 8) % 11)) + (h % 4096));
  endfunction

  // Five leakage frames of one source, cells c - 2 to c + 2
  function automatic void push_leaks(input dp_op_t base, input int peak_cell, ref dp_op_t ops[$]);
    for (int d = -2; d <= 2; d++) begin
      dp_op_t op = base;
      op.cell_offset = CellW'(pos_mod(2048 - peak_cell - d, 2048));
      ops.push_back(op);
    end
  endfunction

  // Sources whose largest leakage lies beside the candidate's cell
  int beside_sources = 0;

  // Largest scripted leakage power over the five cells
  function automatic int leak_window(dp_op_t base, int peak_cell);
    int best = 0;
    int best_d = 0;
    for (int d = -2; d <= 2; d++) begin
      dp_op_t op = base;
      int x;
      op.cell_offset = CellW'(pos_mod(2048 - peak_cell - d, 2048));
      x = leak_script(op);
      if (d == -2 || x > best) begin
        best   = x;
        best_d = d;
      end
    end
    if (best_d != 0) beside_sources++;
    return best;
  endfunction

  // Replica phase of a tracked channel at the span start
  function automatic int tracked_phase(latch_t e, longint t0);
    longint ds = (t0 * 16368 - e.sample_low) & 64'hffff_ffff;
    longint dd;
    longint q;
    if (ds >= (longint'(1) << 31)) ds -= (longint'(1) << 32);
    dd = ds >>> 1;
    q  = 2 * longint'(e.code_phase) + ((dd * e.code_rate + (longint'(1) << 20)) >>> 21);
    return int'(pos_mod(q + 511, 2095104));
  endfunction

  // Measurements of tracked channels, and those whose power the C/N0 alone would have missed
  int measurements = 0;
  int low_estimate_sources = 0;
  int exhausted_records = 0;
  int own_set_measurements = 0;
  // Measurements that follow a first one after the candidate's code frame, where plain
  // alternation of code banks would refill the candidate's own bank
  int shared_bank_measurements = 0;

  // Whether a PRN's data-bit entry can cover any block of a span from receiver ms t
  function automatic bit usable_bits(databit_entry_t e, longint t);
    longint gap = longint'($signed(32'(32'(t) - e.edge_ms)));
    return e.bit_count != 0 && gap <= 4095 && gap >= -4096;
  endfunction

  // Operations of one measurement pass, and the largest peak within two cells of its cell
  function automatic void measure_expect(
      input latch_t e, input int ds, input int rp, input int p, input command_t cmd,
      input int code_bank, input int spectrum_bank, ref dp_op_t ops[$], ref dp_op_t msums[$],
      input nca_bin_result_t result, output int power);
    int k = int'(cmd.k_ms);
    int n = int'(cmd.n);
    int cm = int'(pos_mod(2048 - floor_div(longint'(rp) + 511, 1023), 2048));
    longint word = ((longint'(e.carrier_freq) * 1023 + 128) >>> 8) & 64'hffff_ffff;
    longint drift = code_doppler(ds);
    dp_op_t op;
    op = '0;
    op.kind = DpOpCode;
    op.prn = PrnW'(e.prn);
    op.code_bank = code_bank[0];
    ops.push_back(op);
    for (int t = 0; t <= n; t++) begin
      if (t < n) begin
        op = '0;
        op.kind = DpOpForward;
        op.sum_bank = t[0];
        op.spectrum_bank = 1'(spectrum_bank + t);
        op.prn = PrnW'(e.prn);
        ops.push_back(op);
      end
      if (t >= 1) begin
        int b = t - 1;
        op = '0;
        op.kind = DpOpInverse;
        op.spectrum_bank = 1'(spectrum_bank + b);
        op.code_bank = code_bank[0];
        op.prn = PrnW'(e.prn);
        op.cell_offset = CellW'((longint'(b * k) * drift + (longint'(1) <<< 20)) >>> 21);
        op.first_block = (b == 0);
        op.last_block = (b == n - 1);
        op.power_scale = power_scale_of(k);
        ops.push_back(op);
      end
    end
    for (int b = 0; b < n; b++) begin
      op = '0;
      op.kind = DpOpSum;
      op.read_port = b[0];
      op.region = cmd.search_region;
      op.start_offset = BufferAddrW'((int'(cmd.search_start_ms) + b * k) * 2048);
      op.k_ms = 8'(k);
      op.sum_bank = b[0];
      op.fine_freq0 = NcoW'(word);
      op.fine_freq1 = NcoW'(word);
      op.code_drift = NcoW'(-drift);
      op.prn = PrnW'(p);
      msums.push_back(op);
    end
    power = 0;
    for (int i = 0; i < 4; i++) begin
      int d = int'(pos_mod(int'(result.peaks[i].code_cell) - cm, 2048));
      if ((d <= 2 || d >= 2046) && int'(result.peaks[i].power) > power)
        power = int'(result.peaks[i].power);
    end
    measurements++;
  endfunction

  // Candidate sources measured with the candidate's wipe-off, their sub-bin passes, and the
  // largest sub-bin count seen
  int candidate_measurements = 0;
  int candidate_subbin_passes = 0;
  int largest_subbins = 0;

  // Largest spacing of adjacent bin centres, b = max(s, 1,000 - (F - 1) s) when F is above 1
  // and 1 kHz otherwise
  function automatic int grid_bin_hz(search_cfg_t cfg);
    int gap;
    if (cfg.fine_steps < 2) return 1000;
    gap = 1000 - (int'(cfg.fine_steps) - 1) * int'(cfg.fine_step_hz);
    return (gap > int'(cfg.fine_step_hz)) ? gap : int'(cfg.fine_step_hz);
  endfunction

  // Sub-bins of a candidate source, M = min(4, max(1, ceil(b K / 500)))
  function automatic int subbin_count(search_cfg_t cfg, int k);
    int m = (grid_bin_hz(cfg) * k + 499) / 500;
    if (m < 1) m = 1;
    if (m > 4) m = 4;
    return m;
  endfunction

  // Operations of a candidate source's measurement: one code frame, then one pass per
  // sub-bin, and the largest peak within two cells of its cell over the passes
  function automatic void measure_candidate_expect(
      input cand_t o, input int q, input int p, input command_t cmd, input search_cfg_t cfg,
      input int code_bank, input int spectrum_bank, ref dp_op_t ops[$], ref dp_op_t msums[$],
      input nca_bin_result_t results[$], inout int at, output int power, output bit clipped);
    int k = int'(cmd.k_ms);
    int n = int'(cmd.n);
    int m = subbin_count(cfg, k);
    longint h = (longint'(1) << 19) / k;
    longint center = (longint'(o.doppler) * 137438953 + (longint'(1) << 15)) >>> 16;
    longint drift = code_doppler(o.doppler);
    dp_op_t op;
    op = '0;
    op.kind = DpOpCode;
    op.prn = PrnW'(q);
    op.code_bank = code_bank[0];
    ops.push_back(op);
    power   = 0;
    clipped = 0;
    for (int i = 0; i < m; i++) begin
      longint word = (center + longint'(2 * i - m + 1) * h) & 64'hffff_ffff;
      int base = spectrum_bank + i * n;
      for (int t = 0; t <= n; t++) begin
        if (t < n) begin
          op = '0;
          op.kind = DpOpForward;
          op.sum_bank = t[0];
          op.spectrum_bank = 1'(base + t);
          op.prn = PrnW'(q);
          ops.push_back(op);
        end
        if (t >= 1) begin
          int b = t - 1;
          op = '0;
          op.kind = DpOpInverse;
          op.spectrum_bank = 1'(base + b);
          op.code_bank = code_bank[0];
          op.prn = PrnW'(q);
          op.cell_offset = CellW'((longint'(b * k) * drift + (longint'(1) <<< 20)) >>> 21);
          op.first_block = (b == 0);
          op.last_block = (b == n - 1);
          op.power_scale = power_scale_of(k);
          ops.push_back(op);
        end
      end
      for (int b = 0; b < n; b++) begin
        op = '0;
        op.kind = DpOpSum;
        op.read_port = b[0];
        op.region = cmd.search_region;
        op.start_offset = BufferAddrW'((int'(cmd.search_start_ms) + b * k) * 2048);
        op.k_ms = 8'(k);
        op.sum_bank = b[0];
        op.fine_freq0 = NcoW'(word);
        op.fine_freq1 = NcoW'(word);
        op.code_drift = NcoW'(-drift);
        op.prn = PrnW'(p);
        msums.push_back(op);
      end
      if (at >= results.size()) begin
        $display("measure_candidate_expect: measurement result %0d missing", at);
      end else begin
        for (int j = 0; j < 4; j++) begin
          int d = int'(pos_mod(int'(results[at].peaks[j].code_cell) - o.peak_cell, 2048));
          if ((d <= 2 || d >= 2046) && int'(results[at].peaks[j].power) > power)
            power = int'(results[at].peaks[j].power);
        end
        clipped |= results[at].saturated;
      end
      at++;
      candidate_subbin_passes++;
    end
    if (m > largest_subbins) largest_subbins = m;
    candidate_measurements++;
  endfunction

  // Expected check phase: operations, records and the candidates that pass. Measurement
  // results are taken from the accumulator's log from index at on.
  function automatic void check_expect(
      input cand_t cands[NumPrns][$], input int counts[NumPrns], input latch_t latch[NumChannels],
      input search_cfg_t cfg, input command_t cmd, input int gen, input longint t0,
      input databit_entry_t bits[NumPrns], input nca_bin_result_t results[$], inout int at,
      output dp_op_t ops[$], output dp_op_t msums[$], output result_record_t records[$],
      output bit pass_set[NumPrns], output cand_t chosen[NumPrns], input bit latch_missing = 1'b0);
    int code_bank = 0;
    int spectrum_bank = 0;
    int mu_check = mu(int'(cfg.check_margin));
    int mu_leak = mu(int'(cfg.leak_margin));
    bit empty_done[NumChannels];
    int empty_power[NumChannels];
    bit empty_saturated[NumChannels];
    bit other_empty_done[NumPrns];
    int other_empty_power[NumPrns];
    bit other_empty_saturated[NumPrns];
    int bin_hz = grid_bin_hz(cfg);
    int tol_tracked = int'(cfg.doppler_tolerance_hz) > (bin_hz + 1) / 2 ?
        int'(cfg.doppler_tolerance_hz) : (bin_hz + 1) / 2;
    int tol_candidate = int'(cfg.doppler_tolerance_hz) > bin_hz ?
        int'(cfg.doppler_tolerance_hz) : bin_hz;
    ops = {};
    msums = {};
    records = {};
    for (int ch = 0; ch < NumChannels; ch++) empty_done[ch] = 0;
    for (int q = 0; q < NumPrns; q++) other_empty_done[q] = 0;
    for (int p = 0; p < NumPrns; p++) pass_set[p] = 0;
    for (int p = 0; p < NumPrns; p++) begin
      bit own_set = usable_bits(bits[p], t0);
      bit own_done[NumChannels];
      int own_power[NumChannels];
      bit own_saturated[NumChannels];
      bit other_own_done[NumPrns];
      int other_own_power[NumPrns];
      bit other_own_saturated[NumPrns];
      for (int ch = 0; ch < NumChannels; ch++) own_done[ch] = 0;
      for (int q = 0; q < NumPrns; q++) other_own_done[q] = 0;
      for (int r = 0; r < counts[p]; r++) begin
        cand_t c = cands[p][r];
        bit saturated = c.saturated;
        int lc = lambda(longint'(c.power));
        int base = lambda(c.floor) + lambda(longint'(cmd.k_ms)) - 2548;
        int sources = 0;
        bit any = 0;
        int max_log = 0;
        int max_id = 0;
        bit rejected;
        dp_op_t pending;
        bit have_pending = 0;
        int pending_log = 0;
        int pending_id = 0;
        int pending_power = 0;
        int pending_assign = 0;
        int logs[$];
        int ids[$];
        int powers[$];
        int assigns[$];
        int max_power = 0;
        int max_assign = 0;
        dp_op_t leaks[$];
        bit code_done = 0;
        bit candidate_bank = 0;
        int after_code = 0;
        result_record_t rec;
        for (int s = 0; s < NumChannels + NumPrns; s++) begin
          int ls, ds, rp, sprn, sid, spower, sassign;
          longint delta;
          int kq, resid;
          bit in_range;
          bit doppler_ok;
          int tol = (s < NumChannels) ? tol_tracked : tol_candidate;
          if (s < NumChannels) begin
            latch_t e = latch[s];
            longint prod;
            int estimate;
            if (!e.active || e.prn == p) continue;
            estimate = base + gamma_cn0(e.cn0);
            prod = longint'(e.carrier_freq) * 8184000 + (longint'(1) << 31);
            ds = int'(prod >>> 32);
            rp = tracked_phase(e, t0);
            sprn = e.prn;
            sid = s;
            sassign = e.assignment;
            delta = longint'(ds) - longint'(c.doppler);
            in_range = (delta <= 17000) && (delta >= -17000);
            kq = in_range ? floor_div(delta + 500, 1000) : 0;
            resid = int'(delta) - 1000 * kq;
            doppler_ok = in_range && kq >= -16 && kq <= 15 && resid <= tol && resid >= -tol;
            if (!doppler_ok) continue;
            if (!(e.cn0 == 0 || estimate + 510 - lc >= mu_check)) continue;
            if (own_set ? !own_done[s] : !empty_done[s]) begin
              int power;
              bit clipped = 0;
              // The leakage frames of the previous source come first
              if (have_pending) begin
                push_leaks(pending, c.peak_cell, ops);
                leaks.push_back(pending);
                logs.push_back(pending_log);
                ids.push_back(pending_id);
                powers.push_back(pending_power);
                assigns.push_back(pending_assign);
                have_pending = 0;
              end
              if (at >= results.size()) begin
                $display("check_expect: measurement result %0d missing", at);
                power = 0;
              end else begin
                // After the candidate's code frame, measure in the other code bank
                measure_expect(e, ds, rp, p, cmd, code_done ? int'(!candidate_bank) : code_bank,
                               spectrum_bank, ops, msums, results[at], power);
                clipped = results[at].saturated;
              end
              at++;
              if (code_done) begin
                if (after_code > 0) shared_bank_measurements++;
                after_code++;
              end else begin
                code_bank++;
              end
              spectrum_bank += int'(cmd.n);
              if (own_set) begin
                own_done[s] = 1;
                own_power[s] = power;
                own_saturated[s] = clipped;
                own_set_measurements++;
              end else begin
                empty_done[s] = 1;
                empty_power[s] = power;
                empty_saturated[s] = clipped;
              end
            end
            spower = own_set ? own_power[s] : empty_power[s];
            saturated |= own_set ? own_saturated[s] : empty_saturated[s];
            ls = lambda(longint'(spower));
            if (ls - lc >= mu_check && estimate - lc < mu_check) low_estimate_sources++;
          end else begin
            int q = s - NumChannels;
            cand_t o;
            if (q == p || counts[q] == 0) continue;
            o = cands[q][0];
            ls = lambda(longint'(o.power));
            ds = o.doppler;
            rp = 1023 * ((2048 - o.peak_cell) % 2048);
            sprn = q;
            sid = 32 + q;
            spower = o.power;
            sassign = 0;
            delta = longint'(ds) - longint'(c.doppler);
            in_range = (delta <= 17000) && (delta >= -17000);
            kq = in_range ? floor_div(delta + 500, 1000) : 0;
            resid = int'(delta) - 1000 * kq;
            doppler_ok = in_range && kq >= -16 && kq <= 15 && resid <= tol && resid >= -tol;
            // A source summed with other data bits is measured with the candidate's
            if (doppler_ok && (own_set || usable_bits(bits[q], t0))) begin
              if (own_set ? !other_own_done[q] : !other_empty_done[q]) begin
                int power;
                bit clipped;
                if (have_pending) begin
                  push_leaks(pending, c.peak_cell, ops);
                  leaks.push_back(pending);
                  logs.push_back(pending_log);
                  ids.push_back(pending_id);
                  powers.push_back(pending_power);
                  assigns.push_back(pending_assign);
                  have_pending = 0;
                end
                measure_candidate_expect(o, q, p, cmd, cfg,
                                         code_done ? int'(!candidate_bank) : code_bank,
                                         spectrum_bank, ops, msums, results, at, power, clipped);
                if (code_done) begin
                  if (after_code > 0) shared_bank_measurements++;
                  after_code++;
                end else begin
                  code_bank++;
                end
                spectrum_bank += int'(cmd.n) * subbin_count(cfg, int'(cmd.k_ms));
                if (own_set) begin
                  other_own_done[q] = 1;
                  other_own_power[q] = power;
                  other_own_saturated[q] = clipped;
                end else begin
                  other_empty_done[q] = 1;
                  other_empty_power[q] = power;
                  other_empty_saturated[q] = clipped;
                end
              end
              spower = own_set ? other_own_power[q] : other_empty_power[q];
              saturated |= own_set ? other_own_saturated[q] : other_empty_saturated[q];
              ls = lambda(longint'(spower));
            end
          end
          delta = longint'(ds) - longint'(c.doppler);
          if ($test$plusargs("debug_check"))
            $display(
                "check prn %0d rank %0d: source %0d log %0d doppler %0d, candidate log %0d doppler %0d",
                p,
                r,
                sid,
                ls,
                ds,
                lc,
                c.doppler
            );
          in_range = (delta <= 17000) && (delta >= -17000);
          kq = in_range ? floor_div(delta + 500, 1000) : 0;
          resid = int'(delta) - 1000 * kq;
          if (!(in_range && kq >= -16 && kq <= 15 && resid <= tol && resid >= -tol &&
                ls - lc >= mu_check))
            continue;
          if (!code_done) begin
            dp_op_t op = '0;
            op.kind = DpOpCode;
            op.prn = PrnW'(p);
            op.code_bank = code_bank[0];
            ops.push_back(op);
            code_done = 1;
            candidate_bank = code_bank[0];
            code_bank++;
          end
          begin
            dp_op_t op = '0;
            op.kind = DpOpReplica;
            op.prn = PrnW'(sprn);
            op.replica_phase = 21'(rp);
            op.spectrum_bank = spectrum_bank[0];
            ops.push_back(op);
          end
          if (have_pending) begin
            push_leaks(pending, c.peak_cell, ops);
            leaks.push_back(pending);
            logs.push_back(pending_log);
            ids.push_back(pending_id);
            powers.push_back(pending_power);
            assigns.push_back(pending_assign);
          end
          pending = '0;
          pending.kind = DpOpLeak;
          pending.prn = PrnW'(p);
          pending.spectrum_bank = spectrum_bank[0];
          pending.code_bank = candidate_bank;
          pending.rotate_bins = 6'(kq);
          pending.cell_offset = CellW'((2048 - c.peak_cell) % 2048);
          pending_log = ls;
          pending_id = sid;
          pending_power = spower;
          pending_assign = sassign;
          have_pending = 1;
          spectrum_bank++;
        end
        if (have_pending) begin
          push_leaks(pending, c.peak_cell, ops);
          leaks.push_back(pending);
          logs.push_back(pending_log);
          ids.push_back(pending_id);
          powers.push_back(pending_power);
          assigns.push_back(pending_assign);
        end
        foreach (leaks[i]) begin
          int x = leak_window(leaks[i], c.peak_cell);
          int l = logs[i] + lambda(longint'(x)) - 5632;
          sources++;
          if (!any || l > max_log) begin
            max_log = l;
            max_id = ids[i];
            max_power = powers[i];
            max_assign = assigns[i];
          end
          any = 1;
        end
        rejected = any && (lc - max_log < mu_leak);
        if (any && max_log < 0) negative_leak_records++;
        if (any && max_log < 0 && sources > 1) negative_tie_records++;
        rec = '0;
        rec.header.flags = rejected ? ResultCrossRejected : ResultOk;
        rec.header.record_type = RecordResult;
        rec.header.generation = GenW'(gen);
        rec.command_id = cmd.command_id;
        rec.prn = PrnW'(p);
        rec.bin_slot = 8'(c.slot);
        rec.phase = 2'd1;
        rec.detected = !rejected;
        rec.saturated = saturated;
        rec.power_scale = power_scale_of(int'(cmd.k_ms));
        rec.time_tag_ms = MsW'(t0);
        rec.doppler_hz = 32'(c.doppler);
        rec.floor = 32'(c.floor);
        rec.threshold = 32'(c.threshold);
        rec.peaks[0].peak.code_cell = CellW'(c.peak_cell);
        rec.peaks[0].peak.power = NcaW'(c.power);
        rec.peaks[0].reserved = 29'(r);
        rec.peaks[1] = peak_word_t'({
          31'd0,
          latch_missing,
          any,
          rejected && r == counts[p] - 1,
          6'(max_id),
          2'd0,
          6'(sources),
          3'd0,
          13'(limit_leak(max_log))
        });
        rec.peaks[2] = any ? peak_word_t'({32'd0, 8'(max_assign), 24'(max_power)}) : '0;
        if (rejected && r == counts[p] - 1) exhausted_records++;
        records.push_back(rec);
        if (!rejected) begin
          pass_set[p] = 1;
          chosen[p]   = c;
          break;
        end
      end
    end
  endfunction

  // Plan the verification passes around the chosen candidates
  function automatic void plan_verify(input search_cfg_t cfg, input bit pass_set[NumPrns],
                                      input cand_t chosen[NumPrns], output pass_t passes[$]);
    int v = int'(cfg.verify_steps);
    int sv = int'(cfg.verify_step_hz);
    int job = 0;
    passes = {};
    for (int p = 0; p < NumPrns; p++) begin
      pass_t pass;
      if (!pass_set[p]) continue;
      pass.prn = p;
      pass.job = job;
      pass.j0 = 0;
      pass.fine_count = 2 * v + 1;
      pass.k0 = 0;
      pass.coarse_count = 1;
      pass.d0 = chosen[p].doppler - v * sv;
      pass.h0 = 0;
      pass.step = sv;
      pass.cells_log2 = 6;
      pass.window_start = (chosen[p].peak_cell - 32 + 2048) % 2048;
      pass.job_last = 1;
      pass.verify = 1;
      pass.step_word = longint'(scale(longint'(sv), 137438953, 16)) & 64'hffff_ffff;
      pass.base_word = longint'(scale(longint'(pass.d0), 137438953, 16)) & 64'hffff_ffff;
      passes.push_back(pass);
      job++;
    end
  endfunction

  // Quotient of the interpolations, min(8, floor(16 a / d))
  function automatic int interp(longint n, longint d);
    longint a = (n < 0) ? -n : n;
    longint q;
    if (d == 0) return 0;
    q = (16 * a) / d;
    if (q > 8) q = 8;
    return (n < 0) ? -int'(q) : int'(q);
  endfunction

  // Verification record of one job from its bin results
  function automatic void verify_expect(
      input pass_t pass, input int checked_cell, input nca_bin_result_t bin_results[$],
      input search_cfg_t cfg, input command_t cmd, input int gen, input longint tv,
      output result_record_t rec, output detect_t det, output bit confirmed);
    int v = int'(cfg.verify_steps);
    int best = 0;
    int df = 0;
    int dc = 0;
    longint p0, pm, pp, lm, lp;
    int peak_cell;
    int refined;
    for (int h = 1; h < bin_results.size(); h++) begin
      if (bin_results[h].peaks[0].power > bin_results[best].peaks[0].power) best = h;
    end
    p0 = longint'(bin_results[best].peaks[0].power);
    if (best > 0 && best < 2 * v) begin
      pm = longint'(bin_results[best-1].peaks[0].power);
      pp = longint'(bin_results[best+1].peaks[0].power);
      df = interp(pp - pm, 2 * (2 * p0 - pm - pp));
    end
    peak_cell = int'(bin_results[best].peaks[0].code_cell);
    lm = 0;
    lp = 0;
    for (int q = 3; q >= 1; q--) begin
      if (int'(bin_results[best].peaks[q].code_cell) == (peak_cell + 2047) % 2048)
        lm = longint'(bin_results[best].peaks[q].power);
      if (int'(bin_results[best].peaks[q].code_cell) == (peak_cell + 1) % 2048)
        lp = longint'(bin_results[best].peaks[q].power);
    end
    dc = interp(lp - lm, 2 * (2 * p0 - lm - lp));
    confirmed = lambda(p0) - lambda(longint'(bin_results[best].floor)) >=
        mu(int'(cfg.verify_margin));
    begin
      int distance = (peak_cell - checked_cell + 2048) % 2048;
      if (distance > 2 && distance < 2046) confirmed = 0;
    end
    refined = pass.d0 + pass.step * best + ((df * pass.step) >>> 4);
    rec = '0;
    rec.header.flags = confirmed ? ResultOk : ResultNotConfirmed;
    rec.header.record_type = RecordResult;
    rec.header.generation = GenW'(gen);
    rec.command_id = cmd.command_id;
    rec.prn = PrnW'(pass.prn);
    rec.bin_slot = 8'(best);
    rec.phase = 2'd2;
    rec.detected = confirmed;
    rec.saturated = bin_results[best].saturated;
    rec.power_scale = power_scale_of(int'(cmd.verify_k_ms));
    rec.time_tag_ms = MsW'(tv);
    rec.doppler_hz = 32'(pass.d0 + pass.step * best);
    rec.floor = bin_results[best].floor;
    rec.threshold = bin_results[best].threshold;
    for (int q = 0; q < 4; q++) rec.peaks[q].peak = bin_results[best].peaks[q];
    rec.peaks[0].reserved = 29'($unsigned(5'(dc)));
    rec.peaks[1].reserved = 29'(refined);
    det = '{prn: pass.prn, doppler: refined, peak_cell: peak_cell, code_frac: dc};
  endfunction

  // Expected handoff fields
  function automatic handoff_t expected_handoff(int channel, int prn, int hz, int code_cell,
                                                int code_frac, longint t0, longint tn);
    handoff_t h;
    longint   m = longint'(1023) <<< 32;
    longint   ts = tn + 4;
    longint   dr = scale(longint'(hz), 5717332, 24);
    longint   p0 = -((longint'(1023) * (16 * code_cell + code_frac) + 8176) <<< 17);
    longint   p;
    p0 = ((p0 % m) + m) % m;
    p = p0 + ((ts - t0) & 64'hffff_ffff) * 8184 * dr;
    p = ((p % m) + m) % m;
    h.channel = ChanW'(channel);
    h.prn = PrnW'(prn);
    h.start_sample = StartSampleW'(ts * 16368);
    h.carrier_freq = NcoW'(scale(longint'(hz), 34393326, 16));
    h.code_rate = NcoW'((longint'(1) <<< 29) + dr);
    h.code_chip = ChipW'(p >>> 32);
    h.code_frac = NcoW'(p);
    return h;
  endfunction

endpackage
