// Bit-exact FFT reference model

class fft_model;

  localparam int Points = 2048;
  localparam int Stages = 11;
  localparam int OctantEntries = 257;
  localparam longint MaxValue = 32767;
  localparam longint MinValue = -32768;

  int cos_table[OctantEntries];
  int sin_table[OctantEntries];
  int clip_count;
  longint largest;

  function new();
    real angle;
    for (int index = 0; index < OctantEntries; index++) begin
      angle = 2.0 * 3.141592653589793 * real'(index) / real'(Points);
      cos_table[index] = int'($floor(32767.0 * $cos(angle) + 0.5));
      sin_table[index] = int'($floor(32767.0 * $sin(angle) + 0.5));
    end
    clip_count = 0;
    largest = 0;
  endfunction

  // Clamp to 16 bits and count every clamp
  function longint sat(longint value);
    if (value > MaxValue) begin
      clip_count++;
      return MaxValue;
    end
    if (value < MinValue) begin
      clip_count++;
      return MinValue;
    end
    return value;
  endfunction

  // Divide by 2^shift, nearest, ties to even
  function longint round_shift(longint value, int shift);
    longint odd;
    odd = (value >>> shift) & 64'sd1;
    return (value + (64'sd1 <<< (shift - 1)) - 64'sd1 + odd) >>> shift;
  endfunction

  function void twiddle(int exponent, output longint c, output longint s);
    int quadrant;
    int rest;
    longint c0;
    longint s0;
    quadrant = (exponent >> 9) & 3;
    rest = exponent & 511;
    if (rest <= 256) begin
      c0 = cos_table[rest];
      s0 = sin_table[rest];
    end else begin
      c0 = sin_table[512-rest];
      s0 = cos_table[512-rest];
    end
    case (quadrant)
      0: begin
        c = c0;
        s = s0;
      end
      1: begin
        c = -s0;
        s = c0;
      end
      2: begin
        c = -c0;
        s = -s0;
      end
      default: begin
        c = s0;
        s = -c0;
      end
    endcase
  endfunction

  // Transform one frame; out_re/out_im are in output order (position p)
  function void transform(input int in_re[Points], input int in_im[Points], input bit inverse,
                          input int mag_bits, output int out_re[Points], output int out_im[Points]);
    longint re[Points];
    longint im[Points];
    longint a_re;
    longint a_im;
    longint b_re;
    longint b_im;
    longint c;
    longint s;
    longint t_re;
    int shift;
    int delay;
    int block;
    int block_log2;
    int k1;
    int k2;
    int n3;
    int exponent;

    // Swap and normalize
    shift = 13 - mag_bits;
    for (int n = 0; n < Points; n++) begin
      re[n] = inverse ? in_im[n] : in_re[n];
      im[n] = inverse ? in_re[n] : in_im[n];
      if (shift >= 0) begin
        re[n] = sat(re[n] * (64'sd1 <<< shift));
        im[n] = sat(im[n] * (64'sd1 <<< shift));
      end else begin
        re[n] = round_shift(re[n], -shift);
        im[n] = round_shift(im[n], -shift);
      end
    end

    for (int stage = 1; stage <= Stages; stage++) begin
      delay = 1 << (Stages - stage);

      // Butterflies
      for (int n = 0; n < Points; n++) begin
        if ((n & delay) == 0) begin
          a_re = re[n];
          a_im = im[n];
          b_re = re[n+delay];
          b_im = im[n+delay];
          re[n] = sat(a_re + b_re);
          im[n] = sat(a_im + b_im);
          re[n+delay] = sat(a_re - b_re);
          im[n+delay] = sat(a_im - b_im);
        end
      end
      for (int n = 0; n < Points; n++) begin
        if (re[n] > largest) largest = re[n];
        if (-re[n] > largest) largest = -re[n];
        if (im[n] > largest) largest = im[n];
        if (-im[n] > largest) largest = -im[n];
      end

      if (stage == Stages) begin
        break;
      end

      if (stage % 2 == 1) begin
        // Halve, then rotate by -j
        for (int n = 0; n < Points; n++) begin
          re[n] = round_shift(re[n], 1);
          im[n] = round_shift(im[n], 1);
          if (((n & delay) != 0) && ((n & (delay >> 1)) != 0)) begin
            t_re  = re[n];
            re[n] = im[n];
            im[n] = -t_re;
          end
        end
      end else begin
        // Twiddle with the halving built in
        block = 4 * delay;
        block_log2 = $clog2(block);
        for (int n = 0; n < Points; n++) begin
          k1 = (n >> (block_log2 - 1)) & 1;
          k2 = (n >> (block_log2 - 2)) & 1;
          n3 = n % (block / 4);
          exponent = n3 * (k1 + 2 * k2) * (Points / block);
          twiddle(exponent, c, s);
          t_re  = sat(round_shift(re[n] * c + im[n] * s, 16));
          im[n] = sat(round_shift(im[n] * c - re[n] * s, 16));
          re[n] = t_re;
        end
      end
    end

    // Swap back
    for (int p = 0; p < Points; p++) begin
      out_re[p] = int'(inverse ? im[p] : re[p]);
      out_im[p] = int'(inverse ? re[p] : im[p]);
    end
  endfunction

endclass
