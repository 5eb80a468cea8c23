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
} bul_loop_state_t;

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

  bul_loop_state_t state[NumChannels];
  bul_loop_trace_t trace[NumChannels];
  int lock_losses[NumChannels];

  function new();
    reset();
  endfunction

  function void reset();
    foreach (state[c]) begin
      state[c] = '{mode: TrackFll, default: 0};
      state[c].mode = TrackFll;
      lock_losses[c] = 0;
    end
  endfunction

  function chan_status_t status(int channel);
    chan_status_t value;
    value.mode = state[channel].mode;
    value.pll_lock = state[channel].pll_lock;
    value.fll_lock = state[channel].fll_lock;
    value.cn0 = '0;
    return value;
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

  // Process one dump, return 1 when an NCO update is sent
  function bit process(dump_t dump, int channel, chan_cfg_t bank, output dump_record_t record,
                       output nco_update_t update);
    bul_loop_state_t s;
    bit [15:0] theta;
    int mag_prompt, mag_early, mag_late;
    bit [15:0] unused_angle;
    int e_p, d_f, e_c, q, length, sum, diff, limit;
    longint prop, cprop, v;
    longint carrier_word, code_word;
    bit pll, third, fll_metric_updated;
    bit pll_lock_before, fll_lock_before;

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

    // Skip stale dumps
    if (dump.superseded) return 0;

    // Start a new assignment
    if (!state[channel].valid || state[channel].assignment != dump.assignment)
      start_assignment(channel, dump.assignment, bank);
    else if (state[channel].mode == TrackStopped) return 0;
    s = state[channel];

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
    trace[channel] = '{
        theta: int'(theta),
        e_p: e_p,
        d_f: d_f,
        e_c: e_c,
        mag_early: mag_early,
        mag_late: mag_late
    };

    // Update the loop filters
    pll = s.mode == TrackPll;
    third = bank.pll_third_order;
    if (!pll || third) s.rate = int'(sat32(longint'(s.rate) + sp(d_f, bank.fll_k2, 2)));
    if (pll && third) s.rate = int'(sat32(longint'(s.rate) + sp(e_p * length, bank.pll_k3, 9)));
    s.freq = int'(sat32(longint'(s.freq) + sp(d_f, bank.fll_k1, 8)));
    if (pll) s.freq = int'(sat32(longint'(s.freq) + sp(e_p * length, bank.pll_k2, 12)));
    if (!pll || third) s.freq = int'(sat32(longint'(s.freq) + sp(s.rate, length, 12)));
    prop = pll ? sp(e_p, bank.pll_k1, 16) : 0;
    s.code = int'(sat32(longint'(s.code) + sp(e_c * length, bank.dll_k2, 12)));
    cprop = sp(e_c, bank.dll_k1, 2);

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
    s.pll_metric = s.pll_metric + (((e_p < 0 ? -e_p : e_p) - s.pll_metric) >>> 3);
    fll_metric_updated = s.prev_valid;
    if (fll_metric_updated)
      s.fll_metric = s.fll_metric + (((d_f < 0 ? -d_f : d_f) - s.fll_metric) >>> 3);
    debounce(s.pll_metric < int'(bank.pll_lock_threshold), limit, s.pll_lock, s.pll_count);
    if (fll_metric_updated)
      debounce(s.fll_metric < int'(bank.fll_lock_threshold), limit, s.fll_lock, s.fll_count);
    s.prev_angle = theta;
    s.prev_valid = 1;

    // Change the mode
    update.channel = ChanW'(channel);
    update.assignment = dump.assignment;
    update.stop = 0;
    update.apply_sample = dump.close_sample[31:0] + 32'd2048;
    update.carrier_freq = s.carrier_word;
    update.code_rate = s.code_word;
    if (s.mode == TrackFll) begin
      if (s.fll_lock) s.mode = TrackPll;
    end else if (s.mode == TrackPll) begin
      if ((pll_lock_before && !s.pll_lock) || (fll_lock_before && !s.fll_lock)) begin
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
      end
    end
    state[channel] = s;
    return 1;
  endfunction
endclass
