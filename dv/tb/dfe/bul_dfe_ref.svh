// DFE unit reference model

// Round half away from zero
function automatic longint dfe_rnd(longint value, int shift);
  if (shift == 0) return value;
  return (value + (longint'(1) <<< (shift - 1)) - ((value < 0) ? 1 : 0)) >>> shift;
endfunction

function automatic longint dfe_sat(longint value, longint limit);
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
endfunction

// One adaptive notch
class dfe_notch_model;
  static const
  int
  Atan[16] = '{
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

  int n;
  int e_i, e_q;  // e[n-1]
  int g_i, g_q;  // g[n]
  longint a_power, p_power;  // A[n], P[n]
  bit engaged;  // E[n]
  bit slewing;
  bit seen_enable;
  bit [31:0] seen_freq;
  bit [31:0] w;  // w[n+2] after an update
  longint step_prev;  // D[n] after a steering step
  int steer_g_i, steer_g_q;  // g[n] for the steering step
  bit steer_adapt;
  int steer_rate;
  int p_i, p_q;  // p[n+1] during a filter step
  int p_prev_i, p_prev_q;  // p[n] during a filter step
  longint slew_step;
  int out_i, out_q;

  // Noise-free copy of the filter on a test signal, with the same coefficients
  real shadow_in_i, shadow_in_q;
  real shadow_e_i, shadow_e_q;
  real shadow_out_i, shadow_out_q;

  function new();
    reset();
  endfunction

  function void reset();
    n = 0;
    e_i = 0;
    e_q = 0;
    g_i = 0;
    g_q = 0;
    a_power = 0;
    p_power = 0;
    engaged = 0;
    slewing = 0;
    seen_enable = 0;
    seen_freq = 0;
    w = 0;
    step_prev = 0;
    steer_g_i = 0;
    steer_g_q = 0;
    steer_adapt = 0;
    steer_rate = 0;
    p_i = 0;
    p_q = 0;
    p_prev_i = 0;
    p_prev_q = 0;
    slew_step = 0;
    shadow_in_i = 0.0;
    shadow_in_q = 0.0;
    shadow_e_i = 0.0;
    shadow_e_q = 0.0;
  endfunction

  static function void cis(bit [31:0] phase, output int c, output int s);
    bit [23:0] t;
    int u;
    longint x, y, z, xn, yn;
    t = phase[31:8];
    u = (int'(t[23:22]) + int'(t[21])) % 4;
    z = longint'(signed'(t[21:0]));
    x = 636751;
    y = 0;
    for (int i = 0; i < 16; i++) begin
      if (z >= 0) begin
        xn = x - (y >>> i);
        yn = y + (x >>> i);
        z  = z - Atan[i];
      end else begin
        xn = x + (y >>> i);
        yn = y - (x >>> i);
        z  = z + Atan[i];
      end
      x = xn;
      y = yn;
    end
    x = dfe_rnd(x, 4);
    y = dfe_rnd(y, 4);
    case (u)
      0: begin
        c = int'(x);
        s = int'(y);
      end
      1: begin
        c = int'(-y);
        s = int'(x);
      end
      2: begin
        c = int'(-x);
        s = int'(-y);
      end
      default: begin
        c = int'(y);
        s = int'(-x);
      end
    endcase
  endfunction

  // Form w[n+2] and p[n+2] from the bank of sample n + 1, after sample n
  function void update(notch_cfg_t cfg);
    bit [31:0] f;
    bit [31:0] previous_w;
    int signed d;
    int b;
    b = (int'(cfg.bandwidth_log2) > 12) ? 12 : int'(cfg.bandwidth_log2);
    f = cfg.freq;
    previous_w = w;
    slew_step = 0;
    if (!cfg.enable || !seen_enable) begin
      w = f;
      slewing = 0;
    end else if (slewing || f != seen_freq || !cfg.adapt) begin
      d = int'(f - w);
      if (d <= (1 << 14) && d >= -(1 << 14)) begin
        w = f;
        slewing = 0;
      end else begin
        w = (d < 0) ? w - (1 << 14) : w + (1 << 14);
        slewing = 1;
      end
      slew_step = longint'(signed'(w - previous_w));
      if (slew_step < 0) slew_step = -slew_step;
    end else if (engaged) begin
      w = w + 32'(step_prev);
    end else begin
      w = w + (32'd1 << (26 - 2 * b));
    end
    seen_enable = cfg.enable;
    seen_freq = f;
    p_prev_i = p_i;
    p_prev_q = p_q;
    cis(w, p_i, p_q);
  endfunction

  // Process DFE sample n with its bank entry, p holding p[n+1]
  function void filter(notch_cfg_t cfg, int x_i, int x_q);
    int b;
    int r;
    bit engaged_now;
    engaged_now = engaged;
    b = (int'(cfg.bandwidth_log2) > 12) ? 12 : int'(cfg.bandwidth_log2);
    r = int'(cfg.rate_log2);
    steer_g_i = g_i;
    steer_g_q = g_q;
    steer_adapt = cfg.enable && cfg.adapt;
    steer_rate = r;

    if (!cfg.enable) begin
      out_i = x_i;
      out_q = x_q;
      e_i = 0;
      e_q = 0;
      a_power = 0;
      p_power = 0;
      engaged = 0;
    end else begin
      int y_i, y_q;
      y_i = int'(dfe_sat(x_i + g_i, 2047));
      y_q = int'(dfe_sat(x_q + g_q, 2047));
      out_i = engaged ? y_i : x_i;
      out_q = engaged ? y_q : x_q;
      e_i = y_i - int'(dfe_rnd(y_i, b)) - x_i;
      e_q = y_q - int'(dfe_rnd(y_q, b)) - x_q;
      a_power = a_power - (a_power >> 10) + longint'(g_i) * g_i + longint'(g_q) * g_q;
      p_power = p_power - (p_power >> 10) + longint'(x_i) * x_i + longint'(x_q) * x_q;
      engaged = engaged ? (16 * a_power >= p_power) : (8 * a_power > p_power);
    end
    g_i = int'(dfe_rnd(longint'(p_i) * e_i - longint'(p_q) * e_q, 16));
    g_q = int'(dfe_rnd(longint'(p_i) * e_q + longint'(p_q) * e_i, 16));

    // Run the shadow filter with p[n] and the same output choice
    if (!cfg.enable) begin
      shadow_out_i = shadow_in_i;
      shadow_out_q = shadow_in_q;
      shadow_e_i   = 0.0;
      shadow_e_q   = 0.0;
    end else begin
      real y_i, y_q, radius;
      y_i = shadow_in_i + (real'(p_prev_i) * shadow_e_i - real'(p_prev_q) * shadow_e_q) / 65536.0;
      y_q = shadow_in_q + (real'(p_prev_i) * shadow_e_q + real'(p_prev_q) * shadow_e_i) / 65536.0;
      shadow_out_i = engaged_now ? y_i : shadow_in_i;
      shadow_out_q = engaged_now ? y_q : shadow_in_q;
      radius = 1.0 - 1.0 / real'(1 << b);
      shadow_e_i = radius * y_i - shadow_in_i;
      shadow_e_q = radius * y_q - shadow_in_q;
    end
    n++;
  endfunction

  // Form D[n] from the cascade output c[n], after both notches have filtered sample n
  function void steer(int c_i, int c_q);
    longint gradient;
    gradient  = longint'(c_i) * steer_g_q - longint'(c_q) * steer_g_i;
    step_prev = steer_adapt ? dfe_rnd(gradient, steer_rate) : 0;
  endfunction
endclass

// Whole DFE, one front-end sample at a time
class dfe_model;
  static const int Taps[11] = '{3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3};

  int cos_table[64];
  int sin_table[64];
  bit [31:0] phase;
  int line_i[11];
  int line_q[11];
  longint k;

  // Blanker
  bit large_history[$];
  int hold;
  bit [31:0] blanked_count;
  bit blanked;

  // AGC
  int running[8];
  int fill;
  int histogram[8];
  bit [15:0] window_count;
  bit window_done;
  int gain;

  // Notches and bank
  dfe_notch_model notch[2];
  notch_cfg_t [NumNotches-1:0] bank;
  bit [15:0] generation;

  // Outputs of the last DFE sample
  int filter_i, filter_q;
  int out_i, out_q;

  function new();
    for (int a = 0; a < 64; a++) begin
      cos_table[a] = round_real(127.0 * $cos(6.283185307179586 * real'(2 * a + 1) / 128.0));
      sin_table[a] = round_real(127.0 * $sin(6.283185307179586 * real'(2 * a + 1) / 128.0));
    end
    notch[0] = new();
    notch[1] = new();
    reset();
  endfunction

  static function int round_real(real value);
    return value >= 0.0 ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  function void reset();
    phase = 0;
    k = 0;
    foreach (line_i[j]) begin
      line_i[j] = 0;
      line_q[j] = 0;
    end
    large_history.delete();
    hold = 0;
    blanked_count = 0;
    foreach (running[c]) begin
      running[c]   = 0;
      histogram[c] = 0;
    end
    fill = 0;
    window_count = 0;
    gain = 0;
    notch[0].reset();
    notch[1].reset();
    bank[0] = '0;
    bank[1] = '0;
    generation = 0;
  endfunction

  // AGC gain update at the end of a window
  function void update_gain(dfe_cfg_t c, int samples);
    longint large_count, target, measured, distance;
    int s;
    large_count = histogram[3] + histogram[7];
    target = longint'(c.agc_target) * samples;
    measured = large_count <<< 16;
    distance = (measured > target) ? measured - target : target - measured;
    if (distance <= target / 8) s = 0;
    else if (distance <= target / 2) s = (c.agc_step != 0) ? 1 : 0;
    else s = int'(c.agc_step);
    if (!c.agc_enable || c.agc_hold) return;
    gain = (measured > target) ? gain - s : gain + s;
    if (gain < int'(c.agc_gain_min)) gain = int'(c.agc_gain_min);
    if (gain > int'(c.agc_gain_max)) gain = int'(c.agc_gain_max);
  endfunction

  // Read the pending bank in clock 12 of a DFE sample and move both notch frequencies
  function bit read_bank(bit apply_valid, notch_cfg_t [NumNotches-1:0] pending,
                         bit [15:0] pending_generation);
    if (apply_valid) begin
      bank = pending;
      generation = pending_generation;
    end
    notch[0].update(bank[0]);
    notch[1].update(bank[1]);
    return apply_valid;
  endfunction

  // Take front-end sample k; return 1 on odd k with a DFE sample
  function bit push(bit [2:0] raw, dfe_cfg_t c);
    int magnitude, x, v, bin, index, window, count, threshold;
    bit large_flag, detect;
    longint sum_i, sum_q;

    // Decode
    magnitude = c.three_bit ? int'(raw[1:0]) : int'(raw[1]);
    x = (2 * magnitude + 1) * (raw[2] ? -1 : 1);
    bin = c.three_bit ? int'(raw) : int'({raw[2], raw[1], raw[1]});
    large_flag = c.three_bit ? (raw[1:0] == 2'b11) : raw[1];

    // Blanker
    window = (c.blanker_window == 0) ? 1 : (c.blanker_window > 64) ? 64 : int'(c.blanker_window);
    count = int'(large_flag);
    for (int j = 0; j < window - 1 && j < large_history.size(); j++) begin
      count += int'(large_history[j]);
    end
    threshold = int'(c.blanker_threshold);
    detect = c.blanker_enable && threshold != 0 && count >= threshold;
    blanked = c.blanker_enable && (detect || hold > 0);
    if (!c.blanker_enable) hold = 0;
    else if (detect) hold = int'(c.blanker_hold);
    else if (hold > 0) hold--;
    large_history.push_front(large_flag);
    if (large_history.size() > 64) void'(large_history.pop_back());
    if (blanked) blanked_count++;

    // AGC
    window_done = 0;
    running[bin]++;
    if (fill + 1 >= int'(c.agc_window)) begin
      histogram = running;
      foreach (running[b]) running[b] = 0;
      window_count++;
      window_done = 1;
      update_gain(c, fill + 1);
      fill = 0;
    end else begin
      fill++;
    end

    // Mix into the filter line
    v = blanked ? 0 : x;
    index = int'(phase >> 26);
    phase = phase + c.if_freq;
    for (int j = 10; j > 0; j--) begin
      line_i[j] = line_i[j-1];
      line_q[j] = line_q[j-1];
    end
    line_i[0] = v * cos_table[index];
    line_q[0] = -v * sin_table[index];
    k++;
    if ((k % 2) == 1) return 1'b0;

    // Filter
    sum_i = 0;
    sum_q = 0;
    for (int j = 0; j < 11; j++) begin
      sum_i += Taps[j] * line_i[j];
      sum_q += Taps[j] * line_q[j];
    end
    filter_i = int'(dfe_rnd(sum_i, 9));
    filter_q = int'(dfe_rnd(sum_q, 9));

    // Notches with the bank of this DFE sample
    notch[0].filter(bank[0], filter_i, filter_q);
    notch[1].filter(bank[1], notch[0].out_i, notch[0].out_q);
    notch[0].steer(notch[1].out_i, notch[1].out_q);
    notch[1].steer(notch[1].out_i, notch[1].out_q);

    // Requantize
    out_i = int'(dfe_sat(dfe_rnd(notch[1].out_i, int'(c.requant_shift)), 7));
    out_q = int'(dfe_sat(dfe_rnd(notch[1].out_q, int'(c.requant_shift)), 7));
    return 1'b1;
  endfunction
endclass
