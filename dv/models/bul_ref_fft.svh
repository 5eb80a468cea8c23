// FFT reference model

typedef struct {
  int re;
  int im;
} bul_cplx_t;

class bul_ref_fft;
  static int cos_table[257];
  static int sin_table[257];
  static bit built = 0;

  static function void build();
    if (built) return;
    for (int i = 0; i <= 256; i++) begin
      cos_table[i] = int'($floor(32767.0 * $cos(6.283185307179586 * real'(i) / 2048.0) + 0.5));
      sin_table[i] = int'($floor(32767.0 * $sin(6.283185307179586 * real'(i) / 2048.0) + 0.5));
    end
    built = 1;
  endfunction

  static function int sat16(longint value);
    return value > 32767 ? 32767 : (value < -32768 ? -32768 : int'(value));
  endfunction

  // Divide by 2^s, round to nearest, ties to even
  static function longint rconv(longint value, int shift);
    longint b;
    b = (value >>> shift) & 1;
    return (value + (longint'(1) << (shift - 1)) - 1 + b) >>> shift;
  endfunction

  static function void twiddle(int e, output int c, output int s);
    int q, r, c0, s0;
    build();
    q = (e / 512) % 4;
    r = e % 512;
    if (r <= 256) begin
      c0 = cos_table[r];
      s0 = sin_table[r];
    end else begin
      c0 = sin_table[512-r];
      s0 = cos_table[512-r];
    end
    case (q)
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

  static function int bitrev11(int p);
    int r = 0;
    for (int b = 0; b < 11; b++) r |= ((p >> b) & 1) << (10 - b);
    return r;
  endfunction

  // Return the bits used by the largest component magnitude
  static function int mag_bits(const ref bul_cplx_t x[2048]);
    int largest = 0;
    int bits = 0;
    foreach (x[n]) begin
      if ((x[n].re < 0 ? -x[n].re : x[n].re) > largest) largest = x[n].re < 0 ? -x[n].re : x[n].re;
      if ((x[n].im < 0 ? -x[n].im : x[n].im) > largest) largest = x[n].im < 0 ? -x[n].im : x[n].im;
    end
    while (bits < 15 && (largest >> bits) != 0) bits++;
    return bits;
  endfunction

  // Transform one frame; out[p] is the p-th output sample, index bitrev11(p)
  static function void frame(const ref bul_cplx_t x_in[2048], input bit inverse, input int m,
                             input int exponent_in, ref bul_cplx_t out[2048],
                             output int exponent_out);
    longint re[2048];
    longint im[2048];
    longint t;
    int h;
    build();
    foreach (x_in[n]) begin
      re[n] = inverse ? x_in[n].im : x_in[n].re;
      im[n] = inverse ? x_in[n].re : x_in[n].im;
    end

    // Normalize
    h = 13 - m;
    foreach (re[n]) begin
      if (h >= 0) begin
        re[n] = sat16(re[n] <<< h);
        im[n] = sat16(im[n] <<< h);
      end else begin
        re[n] = rconv(re[n], -h);
        im[n] = rconv(im[n], -h);
      end
    end

    for (int stage = 1; stage <= 11; stage++) begin
      int d;
      d = 1 << (11 - stage);

      // Butterfly
      for (int n = 0; n < 2048; n++) begin
        if (((n >> (11 - stage)) & 1) == 0) begin
          longint ar, ai, br, bi;
          ar = re[n];
          ai = im[n];
          br = re[n+d];
          bi = im[n+d];
          re[n] = sat16(ar + br);
          im[n] = sat16(ai + bi);
          re[n+d] = sat16(ar - br);
          im[n+d] = sat16(ai - bi);
        end
      end

      if (stage == 11) break;
      if (stage % 2 == 1) begin
        // Halve and rotate by -j
        for (int n = 0; n < 2048; n++) begin
          re[n] = rconv(re[n], 1);
          im[n] = rconv(im[n], 1);
          if (((n >> (11 - stage)) & 1) == 1 && ((n >> (10 - stage)) & 1) == 1) begin
            t = re[n];
            re[n] = im[n];
            im[n] = -t;
          end
        end
      end else begin
        // Multiply by the twiddle factor
        int span, lambda;
        span   = 4 * d;
        lambda = 13 - stage;
        for (int n = 0; n < 2048; n++) begin
          int k1, k2, n3, e, c, s;
          longint new_re, new_im;
          k1 = (n >> (lambda - 1)) & 1;
          k2 = (n >> (lambda - 2)) & 1;
          n3 = n % (span / 4);
          e  = n3 * (k1 + 2 * k2) * (2048 / span);
          twiddle(e, c, s);
          new_re = sat16(rconv(re[n] * c + im[n] * s, 16));
          new_im = sat16(rconv(im[n] * c - re[n] * s, 16));
          re[n]  = new_re;
          im[n]  = new_im;
        end
      end
    end

    foreach (out[p]) begin
      out[p].re = int'(inverse ? im[p] : re[p]);
      out[p].im = int'(inverse ? re[p] : im[p]);
    end
    exponent_out = exponent_in + m - 3;
  endfunction

  // Transform and reorder so that out[k] holds index k
  static function void frame_natural(const ref bul_cplx_t x_in[2048], input bit inverse,
                                     input int m, input int exponent_in, ref bul_cplx_t out[2048],
                                     output int exponent_out);
    bul_cplx_t ordered[2048];
    frame(x_in, inverse, m, exponent_in, ordered, exponent_out);
    foreach (ordered[p]) out[bitrev11(p)] = ordered[p];
  endfunction
endclass
