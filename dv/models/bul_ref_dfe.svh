// DFE reference model

// A register value and the clock of the write that set it
typedef struct {
  longint clock;
  bit [31:0] value;
} bul_dfe_reg_change_t;

// A notch bank committed by the host
typedef struct {
  longint clock;
  notch_cfg_t bank[NumNotches];
  bit [GenW-1:0] generation;
} bul_notch_commit_t;

// A value of fe_gain_o and the first clock that shows it
typedef struct {
  longint clock;
  int gain;
} bul_gain_event_t;

// Status of the DFE after one front-end or DFE sample, with the clock of its strobe
typedef struct {
  longint clock;
  longint blanked_count;
  int window_count;
  int window_index;  // last completed window, -1 before the first
} bul_dfe_count_event_t;

typedef struct {
  longint clock;
  bit [31:0] found[NumNotches];
  bit [31:0] power[NumNotches];
  bit [GenW-1:0] generation;
} bul_notch_event_t;

// A register read, with the clock in which the block performs it
typedef struct {
  longint clock;
  bit [15:0] address;
  bit [31:0] data;
} bul_reg_read_t;

// State of one adaptive notch
typedef struct {
  int e_i, e_q;  // e[n-1]
  int g_i, g_q;  // g[n]
  bit [31:0] w_next;  // w[n+1]
  int p_i, p_q;  // p[n+1]
  longint a_sum;
  longint p_sum;
  bit engaged;
  bit slewing;
  bit seen_enable;
  bit [31:0] seen_freq;
} bul_notch_state_t;

class bul_ref_dfe;
  static const int Taps[11] = '{3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3};
  static const
  int
  CordicAngles[16] = '{
      2097152,
      1238021,
      654136,
      332050,
      166669,
      83416,
      41718,
      20860,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81
  };
  localparam int CordicStart = 636751;
  localparam int SlewStep = 1 << 14;

  // Fields used when the model is not driven from register writes
  bit three_bit = 0;
  bit [31:0] if_freq = '0;
  int requant_shift = 0;
  dfe_cfg_t cfg = '0;
  notch_cfg_t notch_bank[NumNotches];

  int errors = 0;

  // Status as the block reports it
  longint blanked_count = 0;
  int window_count = 0;
  int histogram[AgcCodes];
  int gain = 0;
  bit [GenW-1:0] notch_generation = '0;
  int histograms[$][AgcCodes];  // every completed window, by window count since reset
  bul_gain_event_t gain_events[$];
  bul_notch_state_t notch[NumNotches];
  bit [31:0] notch_found[NumNotches];
  bit [31:0] notch_power[NumNotches];
  local int notch_x_i[NumNotches];
  local int notch_x_q[NumNotches];
  local int notch_e_i[NumNotches];
  local int notch_e_q[NumNotches];
  longint applies = 0;
  longint engaged_samples[NumNotches];
  bul_dfe_count_event_t count_events[$];
  bul_notch_event_t notch_events[$];
  bit keep_events = 1;
  longint last_clock = -1;  // strobe clock of the last sample taken from the pins

  // Register values over time, for a model driven from the pins
  local bul_dfe_reg_change_t history[bit [15:0]][$];
  local bit [31:0] notch_shadow[NumNotches][2];
  local bit notch_dirty;
  local bul_notch_commit_t commits[$];
  local int control_seen;

  local int cos_table[64];
  local int sin_table[64];
  local bit [31:0] phase;
  local longint k;
  local longint n;
  local int mixed_i[11];  // newest first
  local int mixed_q[11];
  local bit large_flags[$];  // newest last, at most 64
  local int hold_count;
  local int window_fill;
  local int running[AgcCodes];
  local notch_cfg_t bank_now[NumNotches];

  function new();
    for (int a = 0; a < 64; a++) begin
      cos_table[a] = round_real(127.0 * $cos(6.283185307179586 * real'(2 * a + 1) / 128.0));
      sin_table[a] = round_real(127.0 * $sin(6.283185307179586 * real'(2 * a + 1) / 128.0));
    end
    for (int i = 0; i < 16; i++)
      if (CordicAngles[i] != round_real(
              16777216.0 * $atan(1.0 / real'(longint'(1) << i)) / 6.283185307179586
          ))
        error($sformatf("CORDIC angle %0d differs from round(2^24 atan(2^-i) / 2 pi)", i));
    foreach (notch_bank[i]) notch_bank[i] = '0;
    reset();
  endfunction

  static function int round_real(real value);
    return value >= 0.0 ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  // Round to nearest with halves away from zero
  static function longint rnd(longint value, int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) << (shift - 1)) - (value < 0 ? 1 : 0)) >>> shift;
  endfunction

  static function int sat(int value, int limit);
    return value > limit ? limit : (value < -limit ? -limit : value);
  endfunction

  // Clear the data path and status as a reset of the block does
  function void reset();
    phase = '0;
    k = 0;
    n = 0;
    foreach (mixed_i[j]) begin
      mixed_i[j] = 0;
      mixed_q[j] = 0;
    end
    large_flags.delete();
    hold_count  = 0;
    window_fill = 0;
    foreach (running[c]) running[c] = 0;
    foreach (histogram[c]) histogram[c] = 0;
    histograms.delete();
    blanked_count = 0;
    window_count = 0;
    gain = 0;
    gain_events.delete();
    notch_generation = '0;
    foreach (notch[i]) begin
      notch[i] = '{default: 0};
      notch_found[i] = '0;
      notch_power[i] = '0;
      bank_now[i] = '0;
      engaged_samples[i] = 0;
    end
    applies = 0;
    last_clock = -1;
    count_events.delete();
    notch_events.delete();
  endfunction

  function void error(string message);
    errors++;
    $display("ERROR ref_dfe: %s", message);
  endfunction

  // Bits that a write can set in each DFE register
  static function bit [31:0] writable(bit [15:0] address);
    case (address)
      16'h0100: return 32'h003F_0F07;
      16'h0104: return 32'hFFFF_FFFF;
      16'h0108, 16'h010C, 16'h0110, 16'h011C: return 32'h0000_FFFF;
      16'h0118: return 32'h00FF_FFFF;
      16'h0120: return 32'h010F_3F3F;
      default: return 32'h0;
    endcase
  endfunction

  static function bit [31:0] reset_value(bit [15:0] address);
    case (address)
      16'h0104: return 32'h4000_0000;
      16'h0120: return 32'h0000_3F00;
      default:  return 32'h0;
    endcase
  endfunction

  // Forget every register write and go back to the reset values
  function void reset_registers();
    history.delete();
    commits.delete();
    foreach (notch_shadow[i, j]) notch_shadow[i][j] = '0;
    notch_dirty  = 0;
    control_seen = 0;
  endfunction

  // Value of a register that the logic sees in a clock, after every write performed before it
  function bit [31:0] register(bit [15:0] address, longint clock);
    if (!history.exists(address)) return reset_value(address);
    for (int i = history[address].size() - 1; i >= 0; i--)
    if (history[address][i].clock < clock) return history[address][i].value;
    return reset_value(address);
  endfunction

  static function notch_cfg_t notch_words(bit [31:0] control, bit [31:0] freq);
    notch_cfg_t bank;
    bank.enable = control[0];
    bank.adapt = control[1];
    bank.bandwidth_log2 = control[11:8];
    bank.rate_log2 = control[19:16];
    bank.freq = freq;
    return bank;
  endfunction

  // Take a register write with the clock in which the block performs it
  function void write(longint clock, bit [15:0] address, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] mask, old_value;
    bul_dfe_reg_change_t change;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};

    // Commit the notch bank when it was written
    if (address == 16'h0008) begin
      bul_notch_commit_t commit;
      if (!notch_dirty) return;
      commit.clock = clock;
      commit.generation = data[15:0];
      foreach (commit.bank[i]) commit.bank[i] = notch_words(notch_shadow[i][0], notch_shadow[i][1]);
      commits.push_back(commit);
      notch_dirty = 0;
      return;
    end

    // Write the notch shadow bank
    if (address >= 16'h0160 && address < 16'h0170) begin
      int i, j;
      i = int'(address[3]);
      j = int'(address[2]);
      notch_shadow[i][j] = (notch_shadow[i][j] & ~mask) | (data & mask);
      if (j == 0) notch_shadow[i][j] &= 32'h000F_0F03;
      notch_dirty = 1;
      return;
    end

    if (writable(address) == 0) return;
    old_value = register(address, clock + 1);
    change.clock = clock;
    change.value = ((old_value & ~mask) | (data & mask)) & writable(address);
    history[address].push_back(change);
  endfunction

  // Direct fields of the DFE as seen in a clock
  function dfe_cfg_t cfg_at(longint clock);
    dfe_cfg_t value;
    bit [31:0] control, limits;
    if (clock < 0) return cfg;
    control = register(16'h0100, clock);
    limits = register(16'h0120, clock);
    value = '0;
    value.three_bit = control[0];
    value.agc_enable = control[1];
    value.blanker_enable = control[2];
    value.requant_shift = control[11:8];
    value.manual_gain = control[21:16];
    value.if_freq = register(16'h0104, clock);
    value.blanker_threshold = register(16'h0108, clock);
    value.blanker_window = register(16'h010C, clock);
    value.blanker_hold = register(16'h0110, clock);
    value.agc_window = register(16'h0118, clock);
    value.agc_target = register(16'h011C, clock);
    value.agc_gain_min = limits[5:0];
    value.agc_gain_max = limits[13:8];
    value.agc_step = limits[19:16];
    value.agc_hold = limits[24];
    return value;
  endfunction

  // Bank active for the DFE sample whose clock 0 is given
  function void take_bank(longint clock);
    int last;
    if (n == 0) return;
    if (clock < 0) begin
      bank_now = notch_bank;
      return;
    end
    last = -1;
    foreach (commits[i]) if (commits[i].clock < clock) last = i;
    if (last < 0) return;
    bank_now = commits[last].bank;
    notch_generation = commits[last].generation;
    applies++;
    for (int i = 0; i <= last; i++) void'(commits.pop_front());
  endfunction

  // Bank that will be active for a later DFE sample, without taking it
  function void peek_bank(longint clock, output notch_cfg_t bank[NumNotches]);
    bank = bank_now;
    if (clock < 0) begin
      bank = notch_bank;
      return;
    end
    foreach (commits[i]) if (commits[i].clock < clock) bank = commits[i].bank;
  endfunction

  // Bring fe_gain_o up to a clock while the AGC is off
  function void follow_manual(longint clock);
    while (control_seen < (history.exists(
        16'h0100
    ) ? history[16'h0100].size() : 0)) begin
      bul_dfe_reg_change_t change;
      change = history[16'h0100][control_seen];
      if (change.clock + 2 > clock) return;
      if (!change.value[1]) set_gain(change.clock + 2, int'(change.value[21:16]));
      control_seen++;
    end
  endfunction

  function void set_gain(longint clock, int value);
    if (value == gain) return;
    gain = value;
    gain_events.push_back('{clock: clock, gain: value});
  endfunction

  static function int decode(bit [2:0] code, bit three_bit);
    int magnitude;
    magnitude = three_bit ? 2 * int'(code[1:0]) + 1 : 2 * int'(code[1]) + 1;
    return code[2] ? -magnitude : magnitude;
  endfunction

  function int table_cos(int a);
    return cos_table[a];
  endfunction

  function int table_sin(int a);
    return sin_table[a];
  endfunction

  // Complex exponential of a notch frequency by the documented CORDIC
  static function void cis(bit [31:0] w, output int p_i, output int p_q);
    bit [23:0] t;
    int u, x, y, z, x_next, y_next, c, s;
    t = w[31:8];
    u = (int'(t[23:22]) + int'(t[21])) % 4;
    z = int'(signed'(t[21:0]));
    x = CordicStart;
    y = 0;
    for (int i = 0; i < 16; i++) begin
      if (z >= 0) begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = z - CordicAngles[i];
      end else begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = z + CordicAngles[i];
      end
      x = x_next;
      y = y_next;
    end
    c = int'(rnd(x, 4));
    s = int'(rnd(y, 4));
    case (u)
      0: begin
        p_i = c;
        p_q = s;
      end
      1: begin
        p_i = -s;
        p_q = c;
      end
      2: begin
        p_i = -c;
        p_q = -s;
      end
      default: begin
        p_i = s;
        p_q = -c;
      end
    endcase
  endfunction

  // Pass the blanker and the AGC counters, return 1 when the sample is blanked
  function bit blank_and_count(bit [2:0] code, longint clock);
    dfe_cfg_t c1;
    bit is_large, detect, blanked;
    int bin, window, count;
    c1 = cfg_at(clock < 0 ? -1 : clock + 1);
    is_large = three_bit ? code[1:0] == 2'd3 : code[1];
    bin = three_bit ? int'(code) : int'({code[2], code[1], code[1]});
    large_flags.push_back(is_large);
    if (large_flags.size() > 64) void'(large_flags.pop_front());

    // Count the large samples of the window
    window = int'(c1.blanker_window);
    if (window < 1) window = 1;
    if (window > 64) window = 64;
    count = 0;
    for (int j = 0; j < window && j < large_flags.size(); j++)
    count += int'(large_flags[large_flags.size()-1-j]);
    detect  = c1.blanker_enable && c1.blanker_threshold != 0 && count >= int'(c1.blanker_threshold);
    blanked = c1.blanker_enable && (detect || hold_count > 0);
    if (!c1.blanker_enable) hold_count = 0;
    else if (detect) hold_count = int'(c1.blanker_hold);
    else if (hold_count > 0) hold_count--;
    if (blanked) blanked_count++;

    // Count the bin, blanked or not, and close the window
    running[bin]++;
    if (longint'(window_fill) + 1 >= longint'(c1.agc_window)) begin
      int completed[AgcCodes];
      histogram = running;
      completed = running;
      if (keep_events && clock >= 0) histograms.push_back(completed);
      foreach (running[b]) running[b] = 0;
      window_count = (window_count + 1) % 65536;
      update_gain(window_fill + 1, clock);
      window_fill = 0;
    end else begin
      window_fill++;
    end
    if (keep_events && clock >= 0 && (blanked || window_fill == 0))
      count_events.push_back('{clock: clock, blanked_count: blanked_count,
                             window_count: window_count, window_index: histograms.size() - 1});
    return blanked;
  endfunction

  // Move the gain after a completed window
  function void update_gain(int counted, longint clock);
    dfe_cfg_t c2;
    longint largest, target, scaled, distance;
    int step, next;
    c2 = cfg_at(clock < 0 ? -1 : clock + 2);
    if (clock >= 0) follow_manual(clock + 7);
    if (!c2.agc_enable || c2.agc_hold) return;
    largest  = longint'(histogram[3]) + longint'(histogram[7]);
    target   = longint'(c2.agc_target) * longint'(counted);
    scaled   = largest << 16;
    distance = scaled > target ? scaled - target : target - scaled;
    if (distance <= target / 8) step = 0;
    else if (distance <= target / 2) step = c2.agc_step < 1 ? int'(c2.agc_step) : 1;
    else step = int'(c2.agc_step);
    next = scaled > target ? gain - step : gain + step;
    if (next < int'(c2.agc_gain_min)) next = int'(c2.agc_gain_min);
    if (next > int'(c2.agc_gain_max)) next = int'(c2.agc_gain_max);
    set_gain(clock < 0 ? -1 : clock + 7, next);
  endfunction

  // Run steps 1 and 2 of one notch on DFE sample n and keep g[n] for the gradient
  function void notch_output(int i, notch_cfg_t bank, int x_i, int x_q, output int out_i,
                             output int out_q);
    bul_notch_state_t s;
    int b, y_i, y_q;
    s = notch[i];
    b = int'(bank.bandwidth_log2) > 12 ? 12 : int'(bank.bandwidth_log2);
    notch_power[i] = 32'(s.a_sum >> 10);
    notch_x_i[i] = x_i;
    notch_x_q[i] = x_q;
    if (!bank.enable) begin
      out_i = x_i;
      out_q = x_q;
      notch_e_i[i] = 0;
      notch_e_q[i] = 0;
      return;
    end
    y_i = sat(x_i + s.g_i, 2047);
    y_q = sat(x_q + s.g_q, 2047);
    out_i = s.engaged ? y_i : x_i;
    out_q = s.engaged ? y_q : x_q;
    notch_e_i[i] = y_i - int'(rnd(y_i, b)) - x_i;
    notch_e_q[i] = y_q - int'(rnd(y_q, b)) - x_q;
  endfunction

  // Run steps 3 to 6 and the frequency update of one notch, with c the cascade output of
  // sample n; bank is B_n, next_bank is B_(n+1)
  function void notch_update(int i, notch_cfg_t bank, notch_cfg_t next_bank, int c_i, int c_q);
    bul_notch_state_t s;
    int rate, x_i, x_q, e_i, e_q, next_b;
    longint gradient, delta, a_next, p_next, t_i, t_q;
    bit engaged_next;
    bit [31:0] w_now, w_new, d;
    s = notch[i];
    rate = int'(bank.rate_log2);
    x_i = notch_x_i[i];
    x_q = notch_x_q[i];
    e_i = notch_e_i[i];
    e_q = notch_e_q[i];

    // Adapt on the cascade output
    if (!bank.enable) begin
      delta = 0;
      a_next = 0;
      p_next = 0;
      engaged_next = 0;
    end else begin
      gradient = longint'(c_i) * s.g_q - longint'(c_q) * s.g_i;
      delta = bank.adapt ? rnd(gradient, rate) : 0;
      a_next = s.a_sum - (s.a_sum >> 10) + longint'(s.g_i) * s.g_i + longint'(s.g_q) * s.g_q;
      p_next = s.p_sum - (s.p_sum >> 10) + longint'(x_i) * x_i + longint'(x_q) * x_q;
      engaged_next = s.engaged ? 16 * a_next >= p_next : 8 * a_next > p_next;
    end
    if (s.engaged) engaged_samples[i]++;

    // Form the next product with p[n+1]
    t_i = longint'(s.p_i) * e_i - longint'(s.p_q) * e_q;
    t_q = longint'(s.p_i) * e_q + longint'(s.p_q) * e_i;
    s.g_i = int'(rnd(t_i, 16));
    s.g_q = int'(rnd(t_q, 16));
    s.e_i = e_i;
    s.e_q = e_q;
    s.a_sum = a_next;
    s.p_sum = p_next;
    s.engaged = engaged_next;

    // Update the frequency for sample n + 2 from the bank of sample n + 1
    w_now = s.w_next;
    next_b = int'(next_bank.bandwidth_log2) > 12 ? 12 : int'(next_bank.bandwidth_log2);
    if (!next_bank.enable || !s.seen_enable) begin
      w_new = next_bank.freq;
      s.slewing = 0;
    end else if (s.slewing || next_bank.freq != s.seen_freq || !next_bank.adapt) begin
      d = next_bank.freq - w_now;
      if ($signed(d) <= SlewStep && $signed(d) >= -SlewStep) begin
        w_new = next_bank.freq;
        s.slewing = 0;
      end else begin
        w_new = $signed(d) > 0 ? w_now + SlewStep : w_now - SlewStep;
        s.slewing = 1;
      end
    end else if (engaged_next) begin
      w_new = w_now + 32'(delta);
    end else begin
      w_new = w_now + (32'd1 << (26 - 2 * next_b));
    end
    s.seen_enable = next_bank.enable;
    s.seen_freq = next_bank.freq;
    notch_found[i] = w_now;
    s.w_next = w_new;
    cis(w_new, s.p_i, s.p_q);
    notch[i] = s;
  endfunction

  // Take front-end sample k, return 1 with a DFE sample on odd k. A clock of zero or more
  // takes the configuration from the register writes, the clock being the one of the strobe.
  function bit push(bit [2:0] code, output int dfe_i, output int dfe_q, output int full_i,
                    output int full_q, input longint clock = -1);
    int x;
    int a;
    int value;
    longint sum_i, sum_q;
    dfe_cfg_t c0, c10;
    notch_cfg_t next_bank[NumNotches];
    int stage_i, stage_q;

    // Take the fields from the registers when driven from the pins
    if (clock >= 0) begin
      last_clock = clock;
      c0 = cfg_at(clock);
      three_bit = c0.three_bit;
      if_freq = c0.if_freq;
      requant_shift = int'(cfg_at(clock + 9).requant_shift);
      follow_manual(clock);
    end else begin
      cfg.three_bit = three_bit;
      cfg.if_freq = if_freq;
      cfg.requant_shift = 4'(requant_shift);
    end

    // Decode, blank and mix
    x = decode(code, three_bit);
    value = blank_and_count(code, clock) ? 0 : x;
    a = int'(phase[31:26]);
    for (int j = 10; j > 0; j--) begin
      mixed_i[j] = mixed_i[j-1];
      mixed_q[j] = mixed_q[j-1];
    end
    mixed_i[0] = value * cos_table[a];
    mixed_q[0] = -value * sin_table[a];
    phase += if_freq;
    k++;
    dfe_i  = 0;
    dfe_q  = 0;
    full_i = 0;
    full_q = 0;
    if ((k - 1) % 2 == 0) return 0;

    // Filter and decimate
    sum_i = 0;
    sum_q = 0;
    for (int j = 0; j < 11; j++) begin
      sum_i += longint'(Taps[j]) * mixed_i[j];
      sum_q += longint'(Taps[j]) * mixed_q[j];
    end
    full_i = int'(rnd(sum_i, 9));
    full_q = int'(rnd(sum_q, 9));

    // Run both notches with the bank of this sample and the next
    take_bank(clock);
    peek_bank(clock < 0 ? -1 : clock + 12, next_bank);
    stage_i = full_i;
    stage_q = full_q;
    for (int i = 0; i < NumNotches; i++)
    notch_output(i, bank_now[i], stage_i, stage_q, stage_i, stage_q);
    for (int i = 0; i < NumNotches; i++)
    notch_update(i, bank_now[i], next_bank[i], stage_i, stage_q);
    n++;
    if (keep_events && clock >= 0)
      notch_events.push_back('{clock: clock, found: notch_found, power: notch_power,
                             generation: notch_generation});

    dfe_i = clamp7(int'(rnd(stage_i, requant_shift)));
    dfe_q = clamp7(int'(rnd(stage_q, requant_shift)));
    return 1;
  endfunction

  static function int clamp7(int value);
    return value > 7 ? 7 : (value < -7 ? -7 : value);
  endfunction

  // Convert a notch frequency word to Hz
  static function real notch_hz(bit [31:0] word);
    return real'($signed(word)) * 8.184e6 / 4294967296.0;
  endfunction

  static function bit [31:0] notch_word(real hz);
    return 32'(longint'($floor(hz / 8.184e6 * 4294967296.0 + 0.5)));
  endfunction
endclass

// Log fe_gain_o and the register reads, labelled by clock like the tracking monitor
class bul_dfe_pin_monitor;
  virtual bul_fe_if vif;
  virtual bul_axil_if axil_vif;
  longint clock = 0;
  bul_gain_event_t events[$];
  bul_reg_read_t reads[$];
  local int last = 0;
  local bul_reg_read_t pending[$];

  function new(virtual bul_fe_if vif, virtual bul_axil_if axil_vif);
    this.vif = vif;
    this.axil_vif = axil_vif;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      clock++;
      if (vif.rst_n !== 1'b1) begin
        last = 0;
        pending.delete();
        continue;
      end
      if (vif.fe_gain !== 6'(last)) begin
        last = int'(vif.fe_gain);
        events.push_back('{clock: clock, gain: int'(vif.fe_gain)});
      end

      // Pair each read address with its data, the read being performed in the fourth clock
      // after the address handshake
      if (axil_vif.rvalid === 1'b1 && axil_vif.rready === 1'b1 && pending.size() > 0) begin
        bul_reg_read_t read;
        read = pending.pop_front();
        read.data = axil_vif.rdata;
        reads.push_back(read);
      end
      if (axil_vif.arvalid === 1'b1 && axil_vif.arready === 1'b1)
        pending.push_back('{clock: clock + 4, address: axil_vif.araddr, data: '0});
    end
  endtask

  // Compare the logged gain changes with the model, return the number of differences
  function int compare(bul_gain_event_t expected[$], string name, longint up_to = -1);
    int differences, seen_count, expected_count;
    differences = 0;
    seen_count = 0;
    expected_count = 0;
    foreach (events[i]) if (up_to < 0 || events[i].clock <= up_to) seen_count++;
    foreach (expected[i]) if (up_to < 0 || expected[i].clock <= up_to) expected_count++;
    if (seen_count != expected_count) begin
      differences++;
      $display("ERROR %s: %0d gain changes on fe_gain_o, the model has %0d", name, seen_count,
               expected_count);
    end
    for (int i = 0; i < seen_count && i < expected_count; i++) begin
      if (events[i] == expected[i]) continue;
      differences++;
      if (differences <= 5)
        $display(
            "ERROR %s: gain change %0d is %0d in clock %0d, the model has %0d in clock %0d",
            name,
            i,
            events[i].gain,
            events[i].clock,
            expected[i].gain,
            expected[i].clock
        );
    end
    return differences;
  endfunction
endclass
