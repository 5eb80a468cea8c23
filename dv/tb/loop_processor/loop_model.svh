// Loop processor reference model

typedef struct {
  bit valid;
  bit [7:0] assignment;
  bit prev_valid;
  track_mode_e mode;
  bit pll_lock;
  bit fll_lock;
  longint freq;
  longint rate;
  longint code;
  int unsigned prev_angle;
  int unsigned pll_metric;
  int unsigned fll_metric;
  int unsigned pll_count;
  int unsigned fll_count;
  longint carrier_word;
  longint unsigned code_word;
  int unsigned cn0;
  int unsigned cn0_count;
  int unsigned cn0_length;
  longint signal_sum;
  longint unsigned power_sum;
  longint prev_prompt_i;
  longint prev_prompt_q;
  bit cn0_pair;
  bit bit_sync;
  int unsigned bit_edge;
  int unsigned bit_number;
  int unsigned hist[20];
  int unsigned hist_total;
  int unsigned hist_max;
  int unsigned hist_bin;
  bit prev_one;
  bit soft_armed;
  bit soft_split;
  int unsigned soft_length;
  int soft_i;
  int soft_q;
} model_chan_t;

typedef struct {
  int unsigned channel;
  bit has_update;
  nco_update_t update;
  bit lost;
  dump_record_t record;
  bit live;
  model_chan_t state;
  bit has_soft;
  bit record_taken;
  softbit_record_t softbit;
  bit stage;
  chan_status_t status;
  bit published;
} model_result_t;

class loop_model;
  model_chan_t chan[NumChannels];

  static int angle_table[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

  function new();
    reset();
  endfunction

  function void reset();
    model_chan_t blank;
    blank.valid = 0;
    blank.assignment = 0;
    blank.prev_valid = 0;
    blank.mode = TrackFll;
    blank.pll_lock = 0;
    blank.fll_lock = 0;
    blank.freq = 0;
    blank.rate = 0;
    blank.code = 0;
    blank.prev_angle = 0;
    blank.pll_metric = 0;
    blank.fll_metric = 0;
    blank.pll_count = 0;
    blank.fll_count = 0;
    blank.carrier_word = 0;
    blank.code_word = 0;
    clear_tracking(blank);
    foreach (chan[c]) chan[c] = blank;
  endfunction

  // Estimator, histogram and soft-bit state of a new assignment
  static function void clear_tracking(inout model_chan_t s);
    s.cn0 = 0;
    s.cn0_count = 0;
    s.cn0_length = 0;
    s.signal_sum = 0;
    s.power_sum = 0;
    s.prev_prompt_i = 0;
    s.prev_prompt_q = 0;
    s.cn0_pair = 0;
    s.bit_sync = 0;
    s.bit_edge = 0;
    s.bit_number = 0;
    foreach (s.hist[b]) s.hist[b] = 0;
    s.hist_total = 0;
    s.hist_max = 0;
    s.hist_bin = 0;
    s.prev_one = 0;
    s.soft_armed = 0;
    s.soft_split = 0;
    s.soft_length = 0;
    s.soft_i = 0;
    s.soft_q = 0;
  endfunction

  // Base-2 logarithm in 1/256 by leading one and repeated squaring
  static function longint lg(longint unsigned x);
    int e;
    longint unsigned y;
    int f;
    e = 0;
    for (int b = 0; b < 64; b++) if (x[b]) e = b;
    y = (e >= 15) ? (x >> (e - 15)) : (x << (15 - e));
    f = 0;
    for (int k = 0; k < 8; k++) begin
      y = (y * y) >> 15;
      if (y >= 65536) begin
        f = 2 * f + 1;
        y = y >> 1;
      end else begin
        f = 2 * f;
      end
    end
    return 256 * e + f;
  endfunction

  // C/N0 step of one dump. The sums stay inside 56 bits, so a longint holds
  // them exactly.
  static function void estimate(inout model_chan_t s, input dump_t d, input bit locked,
                                input bit [1:0] average, output bit published);
    longint i, q, z, term;
    int forget, needed, distance;
    bit in_bit;
    published = 0;
    if (!locked) begin
      s.signal_sum = 0;
      s.power_sum = 0;
      s.prev_prompt_i = 0;
      s.prev_prompt_q = 0;
      s.cn0_pair = 0;
      s.cn0_count = 0;
      s.cn0_length = 0;
      s.cn0 = 0;
      return;
    end
    if (d.partial) begin
      s.cn0_pair = 0;
      return;
    end
    i = sext24(d.prompt.i);
    q = sext24(d.prompt.q);
    if (d.length_ms != s.cn0_length) begin
      s.signal_sum = 0;
      s.power_sum = 0;
      s.cn0_count = 0;
      s.cn0_length = d.length_ms;
      s.prev_prompt_i = i;
      s.prev_prompt_q = q;
      s.cn0_pair = 1;
      return;
    end
    if (!s.cn0_pair) begin
      s.prev_prompt_i = i;
      s.prev_prompt_q = q;
      s.cn0_pair = 1;
      return;
    end

    // Pair product, signed inside one data bit and its magnitude otherwise
    distance = int'(d.epoch_phase) - int'(d.length_ms) - int'(s.bit_edge);
    in_bit = s.bit_sync && ((distance % 20) != 0);
    z = i * s.prev_prompt_i + q * s.prev_prompt_q;
    term = 2 * ((in_bit || z >= 0) ? z : -z);
    forget = 7 - int'(average);
    needed = 64 >> average;
    s.signal_sum = s.signal_sum - (s.signal_sum >>> forget) + term;
    s.power_sum = s.power_sum - (s.power_sum >> forget) +
        longint'(i * i + q * q + s.prev_prompt_i * s.prev_prompt_i + s.prev_prompt_q * s.prev_prompt_q);
    s.prev_prompt_i = i;
    s.prev_prompt_q = q;
    s.cn0_count = (s.cn0_count >= 64) ? 64 : s.cn0_count + 1;
    if (s.cn0_count < needed) return;
    published = 1;
    if (s.signal_sum <= 0) begin
      s.cn0 = 0;
    end else if (longint'(s.power_sum) <= s.signal_sum) begin
      s.cn0 = 65535;
    end else begin
      longint dl, v;
      dl = lg(s.signal_sum) - lg(longint'(s.power_sum) - s.signal_sum) - lg(s.cn0_length);
      v = ((dl * 19266 + 8192) >>> 14) + 3000;
      s.cn0 = (v < 0) ? 0 : (v > 65535) ? 65535 : int'(v);
    end
  endfunction

  // Shift of the lock metric filters
  static function int metric_shift(bit [2:0] average);
    return 3 + ((average > 5) ? 5 : int'(average));
  endfunction

  // Rounded scaled product
  static function longint sp(longint x, longint m, int s);
    return (x * m + (longint'(1) <<< (s - 1))) >>> s;
  endfunction

  static function longint sat32(longint v);
    if (v > 64'sh7fff_ffff) return 64'sh7fff_ffff;
    if (v < -64'sh8000_0000) return -64'sh8000_0000;
    return v;
  endfunction

  static function longint fold(longint angle);
    longint v;
    v = angle & 16'h7fff;
    if (v >= 16384) v -= 32768;
    return v;
  endfunction

  static function void cordic(longint i, longint q, output longint angle, output longint magnitude);
    longint x, y, z, x_next;
    if (i < 0) begin
      x = -i;
      y = -q;
      z = 32768;
    end else begin
      x = i;
      y = q;
      z = 0;
    end
    for (int k = 0; k < 14; k++) begin
      if (y >= 0) begin
        x_next = x + (y >>> k);
        y = y - (x >>> k);
        z = z + angle_table[k];
      end else begin
        x_next = x - (y >>> k);
        y = y + (x >>> k);
        z = z - angle_table[k];
      end
      x = x_next;
    end
    angle = z & 16'hffff;
    magnitude = x;
  endfunction

  static function longint abs64(longint v);
    return (v < 0) ? -v : v;
  endfunction

  static function void debounce(bit in_lock, inout bit lock, inout int unsigned count,
                                input int unsigned needed);
    if (in_lock == lock) begin
      count = 0;
    end else begin
      count++;
      if (count >= needed) begin
        lock  = in_lock;
        count = 0;
      end
    end
  endfunction

  static function longint sext24(logic [CorrW-1:0] v);
    return longint'(signed'(v));
  endfunction

  static function dump_record_t make_record(dump_t d);
    dump_record_t r;
    r = '0;
    r.header.flags = {6'b0, d.partial, d.superseded};
    r.header.record_type = RecordDump;
    r.header.generation = d.generation;
    r.epoch_count = d.epoch_count;
    r.channel = 8'(d.channel);
    r.prn = 8'(d.prn);
    r.assignment = d.assignment;
    r.length_ms = d.length_ms;
    r.very_early.i = 32'(sext24(d.very_early.i));
    r.very_early.q = 32'(sext24(d.very_early.q));
    r.early.i = 32'(sext24(d.early.i));
    r.early.q = 32'(sext24(d.early.q));
    r.prompt.i = 32'(sext24(d.prompt.i));
    r.prompt.q = 32'(sext24(d.prompt.q));
    r.late.i = 32'(sext24(d.late.i));
    r.late.q = 32'(sext24(d.late.q));
    r.very_late.i = 32'(sext24(d.very_late.i));
    r.very_late.q = 32'(sext24(d.very_late.q));
    r.close_sample = d.close_sample;
    return r;
  endfunction

  // One dump through the processing order of the specification
  function model_result_t process(dump_t d, chan_cfg_t cfg);
    model_result_t res;
    model_chan_t s;
    bit new_assignment;
    bit pll;
    bit had_prev;
    bit old_pll_lock, old_fll_lock;
    longint theta, mag_e, mag_l, unused_angle;
    longint diff, sum, quotient, disc, e_c, e_p, d_f, length;
    longint prop, cprop, aid, v;
    int unsigned needed;
    bit sign_change;
    bit published;
    int unsigned phase;

    res.has_update = 0;
    res.update = '0;
    res.lost = 0;
    res.live = 0;
    res.channel = d.channel;
    res.record = make_record(d);
    res.has_soft = 0;
    res.record_taken = 0;
    res.softbit = '0;
    res.published = 0;
    s = chan[d.channel];
    res.state = s;
    res.stage = 0;
    res.status = '{mode: TrackFll, default: '0};
    if (d.superseded) begin
      res.stage = s.mode != TrackStopped;
      return res;
    end

    new_assignment = !s.valid || s.assignment != d.assignment;
    if (!new_assignment && s.mode == TrackStopped) return res;
    res.live = 1;

    if (new_assignment) begin
      longint aid0, offset;
      s.freq = sat32(longint'(cfg.carrier_freq) * 256);
      s.rate = 0;
      aid0 = (sp(longint'(cfg.carrier_freq), 43577, 16) + 512) >>> 10;
      offset = longint'(cfg.code_rate) - (longint'(1) << 29) - aid0;
      s.code = (offset > 32767) ? 64'sh7fff_ffff : (offset < -32768) ? -64'sh8000_0000 :
          offset * 65536;
      s.prev_valid = 0;
      s.prev_angle = 0;
      s.pll_metric = 16384;
      s.fll_metric = 16384;
      s.pll_count = 0;
      s.fll_count = 0;
      s.pll_lock = 0;
      s.fll_lock = 0;
      s.mode = TrackFll;
      s.assignment = d.assignment;
      s.valid = 1;
      clear_tracking(s);
    end

    // Weak-signal coefficients, without the FLL assistance
    if (s.mode == TrackWeak) begin
      cfg.fll_k1 = '0;
      cfg.fll_k2 = '0;
      cfg.pll_k1 = cfg.weak_pll_k1;
      cfg.pll_k2 = cfg.weak_pll_k2;
      cfg.dll_k1 = cfg.weak_dll_k1;
      cfg.dll_k2 = cfg.weak_dll_k2;
    end
    pll = (s.mode == TrackPll) || (s.mode == TrackWeak);
    had_prev = s.prev_valid;
    length = d.length_ms;

    // Discriminators
    cordic(sext24(d.prompt.i), sext24(d.prompt.q), theta, unused_angle);
    cordic(sext24(d.early.i), sext24(d.early.q), unused_angle, mag_e);
    cordic(sext24(d.late.i), sext24(d.late.q), unused_angle, mag_l);
    diff = mag_e - mag_l;
    sum = mag_e + mag_l;
    quotient = (sum == 0) ? 0 : (abs64(diff) * 32768) / sum;
    disc = (diff >= 0) ? quotient : -quotient;
    e_c = disc - (disc >>> (int'(cfg.spacing) + 1));
    e_p = fold(theta);
    d_f = had_prev ? fold((theta - s.prev_angle) & 16'hffff) : 0;

    // Loop filters
    if (!pll || cfg.pll_third_order) s.rate = sat32(s.rate + sp(d_f, cfg.fll_k2, 2));
    if (pll && cfg.pll_third_order) s.rate = sat32(s.rate + sp(e_p * length, cfg.pll_k3, 9));
    s.freq = sat32(s.freq + sp(d_f, cfg.fll_k1, 8));
    if (pll) s.freq = sat32(s.freq + sp(e_p * length, cfg.pll_k2, 12));
    if (!pll || cfg.pll_third_order) s.freq = sat32(s.freq + sp(s.rate, length, 12));
    prop = pll ? sp(e_p, cfg.pll_k1, 16) : 0;
    s.code = sat32(s.code + sp(e_c * length, cfg.dll_k2, 12));
    cprop = sp(e_c, cfg.dll_k1, 2);

    // NCO words
    s.carrier_word = (s.freq >>> 8) + prop;
    aid = (sp(s.carrier_word, 43577, 16) + 512) >>> 10;
    v = sat32(s.code + cprop);
    s.code_word = ((longint'(1) << 29) + aid + (v >>> 16)) & 32'hffff_ffff;

    // Lock detectors
    s.pll_metric = 16'(longint'(s.pll_metric) +
                       ((abs64(e_p) - longint'(s.pll_metric)) >>> metric_shift(cfg.lock_average)));
    if (had_prev) begin
      s.fll_metric = 16'(longint'(s.fll_metric) + ((abs64(d_f) - longint'(s.fll_metric)) >>>
                                                   metric_shift(cfg.lock_average)));
    end
    sign_change = had_prev && (((theta - s.prev_angle) & 16'hc000) == 16'h4000 ||
                               ((theta - s.prev_angle) & 16'hc000) == 16'h8000);
    s.prev_angle = int'(theta);
    s.prev_valid = 1;

    needed = (cfg.lock_count == 0) ? 1 : cfg.lock_count;
    old_pll_lock = s.pll_lock;
    old_fll_lock = s.fll_lock;
    debounce(s.pll_metric < cfg.pll_lock_threshold, s.pll_lock, s.pll_count, needed);
    if (had_prev) begin
      debounce(s.fll_metric < cfg.fll_lock_threshold, s.fll_lock, s.fll_count, needed);
    end
    res.lost = pll && ((old_pll_lock && !s.pll_lock) || (old_fll_lock && !s.fll_lock));

    // C/N0
    estimate(s, d, pll, cfg.cn0_average, published);
    res.published = published;

    // Bit-edge histogram
    phase = int'(d.epoch_phase);
    if (!s.bit_sync && cfg.bit_sync_min_count != 0 && had_prev && s.prev_one &&
        d.length_ms == 1 && sign_change) begin
      int unsigned bin;
      bin = (phase == 0) ? 19 : phase - 1;
      if (s.hist[bin] < 65535) s.hist[bin]++;
      if (s.hist_total < 65535) s.hist_total++;
      if (s.hist[bin] > s.hist_max) begin
        s.hist_max = s.hist[bin];
        s.hist_bin = bin;
      end
      if (s.hist_total >= cfg.bit_sync_min_count) begin
        if (256 * s.hist_max >= int'(cfg.bit_sync_threshold) * s.hist_total) begin
          s.bit_sync = 1;
          s.bit_edge = s.hist_bin;
        end else begin
          foreach (s.hist[k]) s.hist[k] = 0;
          s.hist_total = 0;
          s.hist_max   = 0;
          s.hist_bin   = 0;
        end
      end
    end
    s.prev_one = d.length_ms == 1;

    // Soft bit
    if (s.bit_sync) begin
      int unsigned distance, span;
      bit on_edge;
      distance = (phase + 20 - s.bit_edge) % 20;
      on_edge = distance == 0;
      span = on_edge ? 20 : distance;
      res.softbit.header.flags = {5'b0, s.pll_lock, s.soft_split || d.partial, 1'b0};
      res.softbit.header.record_type = RecordSoftBit;
      res.softbit.header.generation = d.generation;
      res.softbit.epoch_count = d.epoch_count;
      res.softbit.channel = 8'(d.channel);
      res.softbit.prn = 8'(d.prn);
      res.softbit.assignment = d.assignment;
      res.softbit.length_ms = 5'(s.soft_length + d.length_ms);
      res.softbit.prompt.i = 32'(s.soft_i + int'(sext24(d.prompt.i)));
      res.softbit.prompt.q = 32'(s.soft_q + int'(sext24(d.prompt.q)));
      res.softbit.close_sample = d.close_sample;
      res.softbit.bit_number = s.bit_number;
      if (!s.soft_armed || d.length_ms > span) begin
        s.soft_armed = on_edge;
        s.soft_i = 0;
        s.soft_q = 0;
        s.soft_length = 0;
        s.soft_split = 0;
      end else begin
        s.soft_i += int'(sext24(d.prompt.i));
        s.soft_q += int'(sext24(d.prompt.q));
        s.soft_length = (s.soft_length + d.length_ms) % 32;
        if (on_edge || d.partial) begin
          res.has_soft = 1;
          s.soft_i = 0;
          s.soft_q = 0;
          s.soft_length = 0;
          s.soft_split = d.partial;
        end
      end
      if (on_edge) s.bit_number++;
    end

    // Mode
    res.update.stop = 0;
    if (s.mode == TrackFll && s.fll_lock) begin
      s.mode = TrackPll;
    end else if (res.lost && cfg.fallback_stop) begin
      s.mode = TrackStopped;
      res.update.stop = 1;
    end else if (res.lost) begin
      s.mode = TrackFll;
      s.pll_lock = 0;
      s.fll_lock = 0;
      s.pll_count = 0;
      s.fll_count = 0;
      s.pll_metric = 16384;
      s.fll_metric = 16384;
    end else if (s.mode == TrackPll && cfg.weak_enable && s.bit_sync && published &&
                 s.cn0 < cfg.weak_enter_cn0) begin
      s.mode = TrackWeak;
    end else if (s.mode == TrackWeak && (!cfg.weak_enable ||
                                         (published && s.cn0 > cfg.weak_exit_cn0))) begin
      s.mode = TrackPll;
    end

    res.has_update = 1;
    res.update.channel = d.channel;
    res.update.assignment = d.assignment;
    res.update.apply_sample = d.close_sample[31:0] + 32'd2048;
    res.update.carrier_freq = 32'(s.carrier_word);
    res.update.code_rate = 32'(s.code_word);
    res.update.weak_mode = s.mode == TrackWeak;
    res.update.bit_sync = s.bit_sync;
    res.update.bit_edge = 5'(s.bit_edge);
    res.stage = 1;
    res.status.mode = s.mode;
    res.status.pll_lock = s.pll_lock;
    res.status.fll_lock = s.fll_lock;
    res.status.cn0 = 16'(s.cn0);
    res.status.bit_sync = s.bit_sync;
    res.status.bit_edge_ms = 5'(s.bit_edge);
    chan[d.channel] = s;
    res.state = s;
    return res;
  endfunction
endclass
