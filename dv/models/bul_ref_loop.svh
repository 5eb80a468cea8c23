// Loop processor reference model

typedef struct {
  bit valid;
  bit [AssignW-1:0] assignment;
  int freq;
  int rate;
  int code;
  bit [15:0] prev_angle;
  bit prev_valid;
  int pll_metric;
  int fll_metric;
  int pll_count;
  int fll_count;
  bit pll_lock;
  bit fll_lock;
  track_mode_e mode;
  bit [31:0] carrier_word;
  bit [31:0] code_word;
  int cn0;
  int cn0_count;
  int cn0_length;
  longint signal_sum;
  longint unsigned power_sum;
  int prev_i;
  int prev_q;
  bit cn0_pair;
  int hist[20];
  int hist_total;
  int hist_max;
  int hist_bin;
  bit prev_one;
  bit bit_sync;
  int bit_edge;
  bit [31:0] bit_number;
  bit soft_armed;
  bit soft_split;
  int soft_length;
  int soft_i;
  int soft_q;
} bul_loop_state_t;

// Status a dump stages, shown from the first DFE sample after its apply sample
typedef struct {
  bit valid;
  bit [31:0] apply_sample;
  chan_status_t status;
} bul_staged_status_t;

// Discriminator and filter values of one processed dump, for diagnostics
typedef struct {
  int theta;
  int e_p;
  int d_f;
  int e_c;
  int mag_early;
  int mag_late;
} bul_loop_trace_t;

class bul_ref_loop;
  static const int Atan[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
  localparam int MetricStart = 16384;
  localparam int AidFactor = 43577;

  localparam int Cn0Count = 64;
  localparam int Cn0Scale = 19266;
  localparam int Cn0Offset = 3000;

  bul_loop_state_t state[NumChannels];
  bul_loop_trace_t trace[NumChannels];
  int lock_losses[NumChannels];
  bul_staged_status_t staged[NumChannels];
  chan_status_t shown[NumChannels];
  int estimates[NumChannels];

  function new();
    reset();
  endfunction

  function void reset();
    foreach (state[c]) begin
      state[c] = '{mode: TrackFll, default: 0};
      state[c].mode = TrackFll;
      lock_losses[c] = 0;
      estimates[c] = 0;
      staged[c] = '{valid: 0, apply_sample: '0, status: '0};
      shown[c] = '0;
      shown[c].mode = TrackFll;
    end
  endfunction

  // Return the status that the loop state of a channel gives now
  function chan_status_t status(int channel);
    chan_status_t value;
    value = '0;
    value.mode = state[channel].mode;
    value.pll_lock = state[channel].pll_lock;
    value.fll_lock = state[channel].fll_lock;
    value.cn0 = 16'(state[channel].cn0);
    value.bit_sync = state[channel].bit_sync;
    value.bit_edge_ms = 5'(state[channel].bit_edge);
    return value;
  endfunction

  // Stage a status with the apply sample of the dump that produced it
  function void stage(int channel, bit [31:0] apply_sample, chan_status_t value);
    staged[channel] = '{valid: 1, apply_sample: apply_sample, status: value};
  endfunction

  // Show the staged status of every channel whose apply sample lies before a sample
  function void show_staged(bit [31:0] sample_count);
    foreach (staged[c]) begin
      if (staged[c].valid && int'(sample_count - staged[c].apply_sample) > 0) begin
        shown[c] = staged[c].status;
        staged[c].valid = 0;
      end
    end
  endfunction

  // Return log2 of an unsigned integer in units of 1/256, by repeated squaring
  static function int lg(longint unsigned x);
    int e;
    longint unsigned y;
    int f;
    e = 63;
    while (e > 0 && !x[e]) e--;
    y = e >= 15 ? x >> (e - 15) : x << (15 - e);
    f = 0;
    for (int k = 1; k <= 8; k++) begin
      y = (y * y) >> 15;
      f = f << 1;
      if (y >= 65536) begin
        f = f | 1;
        y = y >> 1;
      end
    end
    return 256 * e + f;
  endfunction

  // Form a C/N0 estimate in 0.01 dB-Hz from the signal and power sums of the pairs
  static function int estimate(longint signal_sum, longint unsigned power_sum, int length);
    longint d, v;
    if (signal_sum <= 0) return 0;
    if (power_sum <= longint'(signal_sum)) return 65535;
    d = longint'(lg(longint'(signal_sum))) - longint'(lg(power_sum - longint'(signal_sum))) -
        longint'(lg(longint'(length)));
    v = ((d * Cn0Scale + 8192) >>> 14) + Cn0Offset;
    return v < 0 ? 0 : (v > 65535 ? 65535 : int'(v));
  endfunction

  // Clamp to the signed 32-bit range
  static function longint sat32(longint value);
    if (value > longint'(32'h7FFF_FFFF)) return longint'(32'h7FFF_FFFF);
    if (value < -longint'(33'h0_8000_0000)) return -longint'(33'h0_8000_0000);
    return value;
  endfunction

  // Scaled product floor((x * m + 2^(s-1)) / 2^s)
  static function longint sp(longint x, longint m, int s);
    return (x * m + (longint'(1) << (s - 1))) >>> s;
  endfunction

  static function int wrap27(longint value);
    return int'((value <<< 37) >>> 37);
  endfunction

  // Vector a correlator sum, angle in 2^-16 cycle and scaled magnitude
  static function void cordic(int i_sum, int q_sum, output bit [15:0] angle, output int magnitude);
    int x, y, x_next;
    bit [15:0] z;
    if (i_sum < 0) begin
      x = -i_sum;
      y = -q_sum;
      z = 16'h8000;
    end else begin
      x = i_sum;
      y = q_sum;
      z = 16'h0000;
    end
    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        x_next = wrap27(longint'(x) + longint'(y >>> i));
        y = wrap27(longint'(y) - longint'(x >>> i));
        z = z + 16'(Atan[i]);
      end else begin
        x_next = wrap27(longint'(x) - longint'(y >>> i));
        y = wrap27(longint'(y) + longint'(x >>> i));
        z = z - 16'(Atan[i]);
      end
      x = x_next;
    end
    angle = z;
    magnitude = x;
  endfunction

  // Map an angle modulo half a cycle into -16384 to 16383
  static function int fold(bit [15:0] angle);
    return int'($signed(angle[14:0]));
  endfunction

  static function int carrier_aid(longint word);
    return int'((sp(word, AidFactor, 16) + 512) >>> 10);
  endfunction

  // Step the debounce of one lock detector
  static function void debounce(bit in_range, int limit, ref bit lock, ref int count);
    if (in_range == lock) begin
      count = 0;
    end else begin
      count++;
      if (count >= limit) begin
        lock  = in_range;
        count = 0;
      end
    end
  endfunction

  // Initialize the loop state of a new assignment from the active bank
  function void start_assignment(int channel, bit [AssignW-1:0] assignment, chan_cfg_t bank);
    bul_loop_state_t s;
    longint difference;
    longint carrier;
    carrier = longint'(bank.carrier_freq);
    s = '{mode: TrackFll, default: 0};
    s.valid = 1;
    s.assignment = assignment;
    s.freq = int'(sat32(carrier * 256));
    s.rate = 0;
    difference = longint'(bank.code_rate) - (longint'(1) << 29) - longint'(carrier_aid(carrier));
    s.code = int'(sat32(difference * 65536));
    s.prev_valid = 0;
    s.pll_metric = MetricStart;
    s.fll_metric = MetricStart;
    s.mode = TrackFll;
    s.carrier_word = bank.carrier_freq;
    s.code_word = bank.code_rate;
    state[channel] = s;
  endfunction

  // Run the C/N0 estimator on a dump, return 1 when it publishes an estimate
  function bit estimator(ref bul_loop_state_t s, input dump_t dump, input int length,
                         input int phase, input chan_cfg_t bank);
    longint i, q, z, m, signal;
    int shift, edge_distance;

    // Clear the sums in FLL pull-in and skip a partial dump
    if (s.mode == TrackFll) begin
      s.signal_sum = 0;
      s.power_sum = 0;
      s.prev_i = 0;
      s.prev_q = 0;
      s.cn0_pair = 0;
      s.cn0_count = 0;
      s.cn0_length = 0;
      s.cn0 = 0;
      return 0;
    end
    i = longint'(int'($signed(dump.prompt.i)));
    q = longint'(int'($signed(dump.prompt.q)));
    if (dump.partial) begin
      s.cn0_pair = 0;
      return 0;
    end

    // Restart on a new dump length, or open a pair
    if (length != s.cn0_length) begin
      s.signal_sum = 0;
      s.power_sum = 0;
      s.cn0_count = 0;
      s.cn0_length = length;
      s.prev_i = int'(i);
      s.prev_q = int'(q);
      s.cn0_pair = 1;
      return 0;
    end
    if (!s.cn0_pair) begin
      s.prev_i   = int'(i);
      s.prev_q   = int'(q);
      s.cn0_pair = 1;
      return 0;
    end

    // Add the pair, with the sign of its product where bit sync puts it inside one bit
    z = i * longint'(s.prev_i) + q * longint'(s.prev_q);
    m = i * i + q * q + longint'(s.prev_i) * longint'(s.prev_i)
        + longint'(s.prev_q) * longint'(s.prev_q);
    edge_distance = ((phase - length - s.bit_edge) % 20 + 40) % 20;
    signal = s.bit_sync && edge_distance != 0 ? 2 * z : 2 * (z < 0 ? -z : z);
    shift = 7 - int'(bank.cn0_average);
    s.signal_sum = s.signal_sum - (s.signal_sum >>> shift) + signal;
    s.power_sum = s.power_sum - (s.power_sum >> shift) + longint'(unsigned'(m));
    s.prev_i = int'(i);
    s.prev_q = int'(q);
    s.cn0_count = s.cn0_count + 1 > Cn0Count ? Cn0Count : s.cn0_count + 1;
    if (s.cn0_count < (Cn0Count >> int'(bank.cn0_average))) return 0;
    s.cn0 = estimate(s.signal_sum, s.power_sum, s.cn0_length);
    return 1;
  endfunction

  // Count a prompt sign change in the bit-edge histogram and decide bit sync, and note the
  // length of every live dump
  static function void histogram(ref bul_loop_state_t s, input bit [15:0] theta,
                                 bit [15:0] prev_angle, bit prev_valid, int length, int phase,
                                 chan_cfg_t bank);
    bit [15:0] turn;
    int bin;
    turn = theta - prev_angle;
    if (!s.bit_sync && bank.bit_sync_min_count != 0 && prev_valid && length == 1 && s.prev_one
        && turn[15] != turn[14]) begin
      bin = (phase + 19) % 20;
      if (s.hist[bin] < 65535) s.hist[bin]++;
      if (s.hist_total < 65535) s.hist_total++;
      if (s.hist[bin] > s.hist_max) begin
        s.hist_max = s.hist[bin];
        s.hist_bin = bin;
      end
      if (s.hist_total >= int'(bank.bit_sync_min_count)) begin
        if (256 * s.hist_max >= int'(bank.bit_sync_threshold) * s.hist_total) begin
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
    s.prev_one = length == 1;
  endfunction

  // Add a dump to the soft bit, return 1 with a record when the dump ends one
  static function bit soft_bit(ref bul_loop_state_t s, input dump_t dump, int channel, int length,
                               int phase, output softbit_record_t record);
    int distance, span;
    bit written;
    record  = '0;
    written = 0;
    if (!s.bit_sync) return 0;
    distance = (phase - s.bit_edge + 20) % 20;
    span = distance == 0 ? 20 : distance;
    if (length > span) s.soft_armed = 0;
    if (!s.soft_armed) begin
      if (distance == 0) begin
        s.soft_armed = 1;
        s.soft_i = 0;
        s.soft_q = 0;
        s.soft_length = 0;
        s.soft_split = 0;
      end
    end else begin
      s.soft_i = s.soft_i + int'(dump.prompt.i);
      s.soft_q = s.soft_q + int'(dump.prompt.q);
      s.soft_length = s.soft_length + length;
      if (distance == 0 || dump.partial) begin
        record.header.generation = dump.generation;
        record.header.record_type = RecordSoftBit;
        record.header.flags = {5'b0, s.pll_lock, s.soft_split | dump.partial, 1'b0};
        record.epoch_count = dump.epoch_count;
        record.channel = 8'(channel);
        record.prn = 8'(dump.prn);
        record.assignment = dump.assignment;
        record.length_ms = 5'(s.soft_length);
        record.prompt = '{q: 32'(s.soft_q), i: 32'(s.soft_i)};
        record.close_sample = dump.close_sample;
        record.bit_number = s.bit_number;
        written = 1;
        s.soft_i = 0;
        s.soft_q = 0;
        s.soft_length = 0;
        s.soft_split = dump.partial;
      end
    end
    if (distance == 0) s.bit_number++;
    return written;
  endfunction

  // Process one dump, return 1 when an NCO update is sent. A dump that ends a soft bit
  // also returns the soft-bit record.
  function bit process(dump_t dump, int channel, chan_cfg_t bank, output dump_record_t record,
                       output nco_update_t update, output bit soft_valid,
                       output dump_record_t soft_record);
    bul_loop_state_t s;
    bit [15:0] theta;
    int mag_prompt, mag_early, mag_late;
    bit [15:0] unused_angle;
    int e_p, d_f, e_c, q, length, sum, diff, limit, phase, metric_shift;
    longint prop, cprop, v;
    longint carrier_word, code_word;
    bit pll, third, fll_metric_updated, published, lost, prev_valid_before;
    bit pll_lock_before, fll_lock_before;
    bit [15:0] prev_angle_before;
    bit [15:0] pll_k1, pll_k2, dll_k1, dll_k2, fll_k1, fll_k2;
    softbit_record_t bit_record;

    // Form the record
    record = '0;
    record.header.generation = dump.generation;
    record.header.record_type = RecordDump;
    record.header.flags = {6'b0, dump.partial, dump.superseded};
    record.epoch_count = dump.epoch_count;
    record.channel = 8'(channel);
    record.prn = 8'(dump.prn);
    record.assignment = dump.assignment;
    record.length_ms = dump.length_ms;
    record.very_early = '{q: 32'(signed'(dump.very_early.q)), i: 32'(signed'(dump.very_early.i))};
    record.early = '{q: 32'(signed'(dump.early.q)), i: 32'(signed'(dump.early.i))};
    record.prompt = '{q: 32'(signed'(dump.prompt.q)), i: 32'(signed'(dump.prompt.i))};
    record.late = '{q: 32'(signed'(dump.late.q)), i: 32'(signed'(dump.late.i))};
    record.very_late = '{q: 32'(signed'(dump.very_late.q)), i: 32'(signed'(dump.very_late.i))};
    record.close_sample = dump.close_sample;
    update = '0;
    soft_valid = 0;
    soft_record = '0;

    // Skip stale dumps, staging the reset status unless the channel is stopped
    if (dump.superseded) begin
      if (state[channel].mode != TrackStopped) begin
        chan_status_t reset_status;
        reset_status = '0;
        reset_status.mode = TrackFll;
        stage(channel, dump.close_sample[31:0] + 32'd2048, reset_status);
      end
      return 0;
    end

    // Start a new assignment
    if (!state[channel].valid || state[channel].assignment != dump.assignment)
      start_assignment(channel, dump.assignment, bank);
    else if (state[channel].mode == TrackStopped) return 0;
    s = state[channel];

    // Pick the coefficients of the mode
    pll_k1 = s.mode == TrackWeak ? bank.weak_pll_k1 : bank.pll_k1;
    pll_k2 = s.mode == TrackWeak ? bank.weak_pll_k2 : bank.pll_k2;
    dll_k1 = s.mode == TrackWeak ? bank.weak_dll_k1 : bank.dll_k1;
    dll_k2 = s.mode == TrackWeak ? bank.weak_dll_k2 : bank.dll_k2;
    fll_k1 = s.mode == TrackWeak ? 16'd0 : bank.fll_k1;
    fll_k2 = s.mode == TrackWeak ? 16'd0 : bank.fll_k2;

    // Run the discriminators
    cordic(int'(dump.prompt.i), int'(dump.prompt.q), theta, mag_prompt);
    cordic(int'(dump.early.i), int'(dump.early.q), unused_angle, mag_early);
    cordic(int'(dump.late.i), int'(dump.late.q), unused_angle, mag_late);
    e_p = fold(theta);
    d_f = s.prev_valid ? fold(theta - s.prev_angle) : 0;
    sum = mag_early + mag_late;
    diff = mag_early - mag_late;
    q = sum == 0 ? 0 : int'((longint'(diff < 0 ? -diff : diff) * 32768) / longint'(sum));
    q = diff >= 0 ? q : -q;
    e_c = q - (q >>> (int'(bank.spacing) + 1));
    length = int'(dump.length_ms);
    phase = int'(dump.epoch_phase);
    trace[channel] = '{
        theta: int'(theta),
        e_p: e_p,
        d_f: d_f,
        e_c: e_c,
        mag_early: mag_early,
        mag_late: mag_late
    };

    // Update the loop filters
    pll = s.mode == TrackPll || s.mode == TrackWeak;
    third = bank.pll_third_order;
    if (!pll || third) s.rate = int'(sat32(longint'(s.rate) + sp(d_f, fll_k2, 2)));
    if (pll && third) s.rate = int'(sat32(longint'(s.rate) + sp(e_p * length, bank.pll_k3, 9)));
    s.freq = int'(sat32(longint'(s.freq) + sp(d_f, fll_k1, 8)));
    if (pll) s.freq = int'(sat32(longint'(s.freq) + sp(e_p * length, pll_k2, 12)));
    if (!pll || third) s.freq = int'(sat32(longint'(s.freq) + sp(s.rate, length, 12)));
    prop = pll ? sp(e_p, pll_k1, 16) : 0;
    s.code = int'(sat32(longint'(s.code) + sp(e_c * length, dll_k2, 12)));
    cprop = sp(e_c, dll_k1, 2);

    // Form the NCO words
    carrier_word = longint'(s.freq >>> 8) + prop;
    v = sat32(longint'(s.code) + cprop);
    code_word = (longint'(1) << 29) + longint'(carrier_aid(carrier_word)) + (v >>> 16);
    s.carrier_word = 32'(carrier_word);
    s.code_word = 32'(code_word);

    // Update the lock detectors
    pll_lock_before = s.pll_lock;
    fll_lock_before = s.fll_lock;
    limit = bank.lock_count == 0 ? 1 : int'(bank.lock_count);
    metric_shift = 3 + (bank.lock_average > 5 ? 5 : int'(bank.lock_average));
    s.pll_metric = s.pll_metric + (((e_p < 0 ? -e_p : e_p) - s.pll_metric) >>> metric_shift);
    fll_metric_updated = s.prev_valid;
    if (fll_metric_updated)
      s.fll_metric = s.fll_metric + (((d_f < 0 ? -d_f : d_f) - s.fll_metric) >>> metric_shift);
    debounce(s.pll_metric < int'(bank.pll_lock_threshold), limit, s.pll_lock, s.pll_count);
    if (fll_metric_updated)
      debounce(s.fll_metric < int'(bank.fll_lock_threshold), limit, s.fll_lock, s.fll_count);
    prev_angle_before = s.prev_angle;
    prev_valid_before = s.prev_valid;
    s.prev_angle = theta;
    s.prev_valid = 1;

    // Estimate C/N0, count sign changes and form the soft bit
    published = estimator(s, dump, length, phase, bank);
    if (published) estimates[channel]++;
    histogram(s, theta, prev_angle_before, prev_valid_before, length, phase, bank);
    soft_valid = soft_bit(s, dump, channel, length, phase, bit_record);
    soft_record = dump_record_t'(bit_record);

    // Change the mode
    update.channel = ChanW'(channel);
    update.assignment = dump.assignment;
    update.stop = 0;
    update.apply_sample = dump.close_sample[31:0] + 32'd2048;
    update.carrier_freq = s.carrier_word;
    update.code_rate = s.code_word;
    lost = pll && ((pll_lock_before && !s.pll_lock) || (fll_lock_before && !s.fll_lock));
    if (s.mode == TrackFll) begin
      if (s.fll_lock) s.mode = TrackPll;
    end else if (lost) begin
      lock_losses[channel]++;
      if (bank.fallback_stop) begin
        s.mode = TrackStopped;
        update.stop = 1;
      end else begin
        s.mode = TrackFll;
        s.pll_lock = 0;
        s.fll_lock = 0;
        s.pll_count = 0;
        s.fll_count = 0;
        s.pll_metric = MetricStart;
        s.fll_metric = MetricStart;
      end
    end else if (s.mode == TrackPll) begin
      if (bank.weak_enable && s.bit_sync && published && s.cn0 < int'(bank.weak_enter_cn0))
        s.mode = TrackWeak;
    end else if (s.mode == TrackWeak) begin
      if (!bank.weak_enable || (published && s.cn0 > int'(bank.weak_exit_cn0))) s.mode = TrackPll;
    end
    update.weak_mode = s.mode == TrackWeak;
    update.bit_sync  = s.bit_sync;
    update.bit_edge  = 5'(s.bit_edge);
    state[channel]   = s;
    stage(channel, update.apply_sample, status(channel));
    return 1;
  endfunction
endclass
