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
    longint unsigned base_word;
    longint unsigned step_word;
  } pass_t;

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
      d0 = c - 500 * cc + (s >> 1);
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
    int sum_count = 0;
    int forward_count = 0;
    int n = int'(cmd.n);
    int k = int'(cmd.k_ms);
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
          op.region = cmd.search_region;
          op.start_offset = BufferAddrW'((int'(cmd.search_start_ms) + b * k) * 2048);
          op.k_ms = cmd.k_ms;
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
          frames.push_back(op);
        end
      end
    end
  endfunction

  // Expected handoff fields
  function automatic handoff_t expected_handoff(int channel, int prn, int hz, int code_cell,
                                                longint t0, longint tn);
    handoff_t h;
    longint   m = longint'(1023) <<< 32;
    longint   ts = tn + 4;
    longint   dr = scale(longint'(hz), 5717332, 24);
    longint   p0 = -((longint'(1023) * code_cell + 511) <<< 21);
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
