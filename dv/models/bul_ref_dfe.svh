// DFE reference model

class bul_ref_dfe;
  static const int Taps[11] = '{3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3};

  bit three_bit = 0;
  bit [31:0] if_freq = '0;
  int requant_shift = 0;

  local int cos_table[64];
  local int sin_table[64];
  local bit [31:0] phase;
  local longint k;
  local int mixed_i[11];  // newest first
  local int mixed_q[11];

  function new();
    for (int a = 0; a < 64; a++) begin
      cos_table[a] = round_real(127.0 * $cos(6.283185307179586 * real'(2 * a + 1) / 128.0));
      sin_table[a] = round_real(127.0 * $sin(6.283185307179586 * real'(2 * a + 1) / 128.0));
    end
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

  function void reset();
    phase = '0;
    k = 0;
    foreach (mixed_i[j]) begin
      mixed_i[j] = 0;
      mixed_q[j] = 0;
    end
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

  // Take front-end sample k, return 1 with a DFE sample on odd k
  function bit push(bit [2:0] code, output int dfe_i, output int dfe_q, output int full_i,
                    output int full_q);
    int x;
    int a;
    longint sum_i, sum_q;
    x = decode(code, three_bit);
    a = int'(phase[31:26]);
    for (int j = 10; j > 0; j--) begin
      mixed_i[j] = mixed_i[j-1];
      mixed_q[j] = mixed_q[j-1];
    end
    mixed_i[0] = x * cos_table[a];
    mixed_q[0] = -x * sin_table[a];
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
    dfe_i  = clamp7(int'(rnd(full_i, requant_shift)));
    dfe_q  = clamp7(int'(rnd(full_q, requant_shift)));
    return 1;
  endfunction

  static function int clamp7(int value);
    return value > 7 ? 7 : (value < -7 ? -7 : value);
  endfunction
endclass
