// DFE reference model

// A register value and the clock of the write that set it
typedef struct {
  longint clock;
  bit [31:0] value;
} bul_dfe_reg_change_t;

class bul_ref_dfe;
  static const int Taps[11] = '{3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3};

  bit three_bit = 0;
  bit [31:0] if_freq = '0;
  int requant_shift = 0;

  int errors = 0;

  // Register values over time, for a model driven from the pins
  local bul_dfe_reg_change_t history[bit [15:0]][$];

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
  endfunction

  // Value of a register that the logic sees in a clock, after every write performed before it
  function bit [31:0] register(bit [15:0] address, longint clock);
    if (!history.exists(address)) return reset_value(address);
    for (int i = history[address].size() - 1; i >= 0; i--)
    if (history[address][i].clock < clock) return history[address][i].value;
    return reset_value(address);
  endfunction

  // Take a register write with the clock in which the block performs it
  function void write(longint clock, bit [15:0] address, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] mask, old_value;
    bul_dfe_reg_change_t change;
    if (writable(address) == 0) return;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    old_value = register(address, clock + 1);
    change.clock = clock;
    change.value = ((old_value & ~mask) | (data & mask)) & writable(address);
    history[address].push_back(change);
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
                    output int full_q, input longint clock = -1);
    int x;
    int a;
    longint sum_i, sum_q;

    // Take the fields from the registers when driven from the pins
    if (clock >= 0) begin
      bit [31:0] control;
      control = register(16'h0100, clock);
      three_bit = control[0];
      if_freq = register(16'h0104, clock);
      requant_shift = int'(register(16'h0100, clock + 10) >> 8) & 15;
    end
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
