// Acquisition resampler reference model

typedef struct {
  int sum_i;
  int sum_q;
  bit [3:0] code;  // {sign_i, mag_i, sign_q, mag_q}, as acq_sample_t
  bit block_start;
  int index;  // sample number inside the block
  longint ms;
} bul_acq_out_t;

class bul_ref_resampler;
  local int counter;
  local int sum_i, sum_q;
  local int index;
  local longint block_ms;
  local bit started;
  local bit first_update_done;
  int threshold;
  int large_count;

  function new();
    reset();
  endfunction

  function void reset();
    counter = 0;
    sum_i = 0;
    sum_q = 0;
    index = 0;
    block_ms = 0;
    started = 0;
    first_update_done = 0;
    threshold = 4;
    large_count = 0;
  endfunction

  local function bit [1:0] quantize(int value);
    bit sign, magnitude;
    sign = value < 0;
    magnitude = (value < 0 ? -value : value) > threshold;
    if (magnitude && large_count < 8191) large_count++;
    return {sign, magnitude};
  endfunction

  // Take one DFE sample, return 1 with an acquisition sample
  function bit push(int dfe_i, int dfe_q, bit ms_start, longint ms_count, output bul_acq_out_t out);
    out = '{default: 0};
    if (ms_start) begin
      if (first_update_done) begin
        if (large_count >= 1536 && threshold < 27) threshold++;
        else if (large_count < 1024 && threshold > 0) threshold--;
      end
      first_update_done = 1;
      large_count = 0;
      counter = 0;
      sum_i = 0;
      sum_q = 0;
      index = 0;
      block_ms = ms_count;
      started = 1;
    end
    if (!started) return 0;
    sum_i += dfe_i;
    sum_q += dfe_q;
    if (counter + 256 >= 1023) begin
      counter = counter + 256 - 1023;
      out.sum_i = sum_i;
      out.sum_q = sum_q;
      out.code = {quantize(sum_i), quantize(sum_q)};
      out.block_start = index == 0;
      out.index = index;
      out.ms = block_ms;
      index++;
      sum_i = 0;
      sum_q = 0;
      return 1;
    end
    counter += 256;
    return 0;
  endfunction

  // Return the value of one 2-bit component
  static function int value(bit [1:0] component);
    return (component[0] ? 3 : 1) * (component[1] ? -1 : 1);
  endfunction
endclass
