// Seeded random source

class bul_dv_rng;
  local bit [63:0] state;
  local bit have_spare;
  local real spare;

  function new(bit [63:0] seed = 64'h1);
    reseed(seed);
  endfunction

  // Set the generator state, never zero
  function void reseed(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    have_spare = 0;
    repeat (4) void'(next64());
  endfunction

  // Advance a xorshift64* generator
  function bit [63:0] next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function bit [31:0] next32();
    bit [63:0] value;
    value = next64();
    return value[63:32];
  endfunction

  // Draw an integer from lo to hi inclusive
  function int range(int lo, int hi);
    bit [63:0] span;
    if (hi <= lo) return lo;
    span = 64'(hi - lo) + 1;
    return lo + int'(next64() % span);
  endfunction

  // Draw a uniform real in [0, 1)
  function real uniform();
    bit [63:0] value;
    value = next64() >> 11;
    return real'(value) / 9007199254740992.0;
  endfunction

  function bit chance(real probability);
    return uniform() < probability;
  endfunction

  // Draw a unit normal by Box-Muller
  function real gauss();
    real u1, u2, radius, angle;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    do u1 = uniform(); while (u1 <= 0.0);
    u2 = uniform();
    radius = $sqrt(-2.0 * $ln(u1));
    angle = 6.283185307179586 * u2;
    spare = radius * $sin(angle);
    have_spare = 1;
    return radius * $cos(angle);
  endfunction
endclass
