// Search engine reference model

// One accumulator pass of a job
typedef struct {
  int fine_group;
  int coarse_group;
  int fine_count;    // Fn
  int coarse_count;  // Cn
} bul_pass_plan_t;

// Grid of one PRN job
typedef struct {
  int prn;  // 1 to 32
  int fine_steps;  // F
  int step_hz;  // s
  int coarse_bins;  // C
  int cells_log2;
  int window_start;
  int pass_bins;  // B
  int coarse_per_pass;  // Cp
  int fine_per_pass;  // Fp
  int d0;
  int h0;
  bit [31:0] fine_base;  // Bf
  bit [31:0] fine_step_word;  // Sf
} bul_job_plan_t;

// Channel entry of a region's latch
typedef struct {
  bit active;
  int prn;  // PRN - 1
  int assignment;  // assignment count
  bit [31:0] sample;  // low 32 bits of the front-end sample count
  int code_chip;
  int code_frac_1024;
  bit [31:0] carrier_freq;
  bit [31:0] code_rate;
  int cn0;  // 0.01 dB-Hz
} bul_latch_entry_t;

// One entry of a PRN's candidate list
typedef struct {
  longint power;
  int code_cell;
  int doppler;
  int bin_slot;
  bit [31:0] floor;
  bit [31:0] threshold;
  bit saturated;  // flag of the candidate's search pass
} bul_candidate_t;

// Verification outcome of a candidate, for the handoff and the tests
typedef struct {
  int prn;  // 1 to 32
  bit confirmed;
  int peak_cell;  // c*
  int code_frac;  // delta c in 1/16 peak_cell
  int doppler;  // Dv(h*)
  int refined_doppler;  // Dr
  bit [31:0] time_tag;  // Tv
} bul_verified_t;

// Host data bits of one PRN, as the active data-bit table holds them
typedef struct {
  bit [31:0] edge_ms;  // receiver ms in which bit 0 starts
  int edge_sample;  // acquisition sample of that ms
  int bit_count;  // 0 to 32, 0 for no bits
  bit [31:0] signs;  // bit j negates data bit j
} bul_databit_t;

class bul_ref_search;
  static const
  int
  MixCos[64] = '{
      60,
      60,
      59,
      57,
      55,
      53,
      50,
      46,
      42,
      38,
      33,
      28,
      23,
      17,
      12,
      6,
      0,
      -6,
      -12,
      -17,
      -23,
      -28,
      -33,
      -38,
      -42,
      -46,
      -50,
      -53,
      -55,
      -57,
      -59,
      -60,
      -60,
      -60,
      -59,
      -57,
      -55,
      -53,
      -50,
      -46,
      -42,
      -38,
      -33,
      -28,
      -23,
      -17,
      -12,
      -6,
      0,
      6,
      12,
      17,
      23,
      28,
      33,
      38,
      42,
      46,
      50,
      53,
      55,
      57,
      59,
      60
  };

  // Region contents from the oldest sample, {I sign, I mag, Q sign, Q mag}
  bit [3:0] region_data[$];

  // Code spectrum of the running job
  bul_cplx_t code_spectrum[2048];
  int code_exponent;
  int code_bits;

  // Accumulator of the running pass
  int nca_cells[2048];
  bit pass_saturated;  // a kept power of the pass was clipped
  // Noise constant of the power scale, 2 x 3.5 x 3,582.375 x 2^3
  static const longint PowerNoiseConstant = 200613;

  int frames = 0;
  longint pass_total;  // sum of the powers of every sample of the running pass
  int verbose = 0;  // frames to describe

  // Channel latch of the search region, inactive unless a test sets it, and whether the block
  // gave the latch up for lack of DFE samples
  bul_latch_entry_t latch[24];
  bit latch_missing = 0;

  // Outcome of the last command
  bul_candidate_t candidates[32][$];
  bul_verified_t verified[$];
  int leak_frames = 0;
  int measure_count = 0;  // tracked-source measurements of the last command
  // Result status of a PRN without the data bits that its blocks need
  static const bit [7:0] StatusDataBitsMissing = 8'h08;
  // Active data-bit table as a command reads it at its start, no bits unless a test sets them
  bul_databit_t databits[32];
  // Largest component written to a sum block since the test cleared it
  int largest_sum = 0;

  static function int sin_table(int p);
    return MixCos[(p+48)%64];
  endfunction

  static function int bit_count(longint value);
    int bits = 0;
    if (value < 0) value = -value;
    while (value != 0) begin
      bits++;
      value = value >> 1;
    end
    return bits;
  endfunction

  static function int limit(longint value, longint bound);
    return value > bound ? int'(bound) : (value < -bound ? int'(-bound) : int'(value));
  endfunction

  static function int component(bit [1:0] sign_mag);
    return (sign_mag[0] ? 3 : 1) * (sign_mag[1] ? -1 : 1);
  endfunction

  static function longint e_of(longint doppler_hz);
    return (doppler_hz * 178667 + 32768) >>> 16;
  endfunction

  static function int largest_component(const ref bul_cplx_t x[2048]);
    int largest = 0;
    foreach (x[n]) begin
      if ((x[n].re < 0 ? -x[n].re : x[n].re) > largest) largest = x[n].re < 0 ? -x[n].re : x[n].re;
      if ((x[n].im < 0 ? -x[n].im : x[n].im) > largest) largest = x[n].im < 0 ? -x[n].im : x[n].im;
    end
    return largest;
  endfunction

  // Sum K blocks into both lanes of one sum bank
  function void sum(int start_offset, int k_ms, bit [31:0] fine0, bit [31:0] fine1,
                    bit [31:0] drift, bit [7:0] data_signs, int bit_edge_ms, int bit_edge_sample,
                    ref bul_cplx_t lane0[2048], ref bul_cplx_t lane1[2048], output int bits0,
                    output int bits1);
    int samples;
    bul_cplx_t contribution0[];
    bul_cplx_t contribution1[];
    bit present[];
    int last_cell;
    longint slip, previous_slip;
    int cell_index;
    int largest[2];
    longint edge_sample;
    samples = 2048 * k_ms;
    edge_sample = 2048 * bit_edge_ms + bit_edge_sample;
    contribution0 = new[2 * samples + 4];
    contribution1 = new[2 * samples + 4];
    present = new[2 * samples + 4];
    foreach (present[c]) begin
      present[c] = 0;
      contribution0[c] = '{0, 0};
      contribution1[c] = '{0, 0};
    end
    largest[0] = 0;
    largest[1] = 0;
    last_cell = -1;
    previous_slip = 0;
    for (int n = 0; n < samples; n++) begin
      bit [3:0] code;
      int xi, xq;
      int bit_period;
      slip = (longint'(n) * longint'($signed(drift)) + 64'sd2147483648) >>> 32;
      if (n > 0 && slip == previous_slip + 1) begin
        previous_slip = slip;
        continue;
      end
      previous_slip = slip;
      cell_index = n - int'(slip);
      code = region_data[(start_offset+n)%region_data.size()];
      xi = component(code[3:2]);
      xq = component(code[1:0]);
      bit_period = n < edge_sample ? 0 : ((n - edge_sample) / 40960 + 1 > 7 ? 7 : int'((n - edge_sample) / 40960) + 1);
      for (int lane = 0; lane < 2; lane++) begin
        bit [31:0] phase;
        int p, c, s;
        bul_cplx_t y;
        phase = 32'(n) * (lane == 0 ? fine0 : fine1);
        p = int'(phase[31:26]);
        c = MixCos[p];
        s = sin_table(p);
        y.re = xi * c + xq * s;
        y.im = xq * c - xi * s;
        if (data_signs[bit_period]) begin
          y.re = -y.re;
          y.im = -y.im;
        end
        if (lane == 0) contribution0[cell_index] = y;
        else contribution1[cell_index] = y;
      end
      present[cell_index] = 1;
      last_cell = cell_index;
    end

    // Write the words of every block in order
    for (int lane = 0; lane < 2; lane++) begin
      bul_cplx_t block[2048];
      int last_word;
      foreach (block[c]) block[c] = '{0, 0};
      last_word = last_cell / 2;
      for (int word = 0; word <= last_word || word <= 1023; word++) begin
        for (int half = 0; half < 2; half++) begin
          int global_cell, position;
          bul_cplx_t value;
          global_cell = 2 * word + half;
          position = global_cell % 2048;
          value = '{0, 0};
          if (word <= last_word && global_cell < present.size() && present[global_cell])
            value = lane == 0 ? contribution0[global_cell] : contribution1[global_cell];
          if (word >= 1024) begin
            value.re = limit(longint'(block[position].re) + value.re, 32767);
            value.im = limit(longint'(block[position].im) + value.im, 32767);
          end
          block[position] = value;
          if ((value.re < 0 ? -value.re : value.re) > largest[lane])
            largest[lane] = value.re < 0 ? -value.re : value.re;
          if ((value.im < 0 ? -value.im : value.im) > largest[lane])
            largest[lane] = value.im < 0 ? -value.im : value.im;
        end
      end
      if (lane == 0) lane0 = block;
      else lane1 = block;
    end
    bits0 = bit_count(largest[0]);
    bits1 = bit_count(largest[1]);
    if (largest[0] > largest_sum) largest_sum = largest[0];
    if (largest[1] > largest_sum) largest_sum = largest[1];
  endfunction

  // Compute the conjugated code spectrum of a PRN
  function void code(int prn);
    bul_cplx_t replica[2048];
    bul_cplx_t spectrum[2048];
    int exponent;
    foreach (replica[n]) replica[n] = '{bul_ca_code::value(prn, (1023 * n) / 2048), 0};
    bul_ref_fft::frame_natural(replica, 0, 1, 0, spectrum, exponent);
    foreach (spectrum[k]) code_spectrum[k] = '{spectrum[k].re, -spectrum[k].im};
    code_exponent = exponent;
    code_bits = bit_count(largest_component(code_spectrum));
    frames++;
  endfunction

  // Forward frame of a sum block
  function void forward(const ref bul_cplx_t block[2048], input int mag_bits,
                        ref bul_cplx_t spectrum[2048], output int exponent, output int bits);
    bul_ref_fft::frame_natural(block, 0, mag_bits, 0, spectrum, exponent);
    bits = bit_count(largest_component(spectrum));
    frames++;
    if (verbose > 0)
      $display(
          "ref search: forward input bits %0d, output exponent %0d bits %0d",
          mag_bits,
          exponent,
          bits
      );
  endfunction

  // Form the rounded products of an Inverse or Leak frame and tag the frame with the bit count
  // of its largest rounded component
  function void products(const ref bul_cplx_t spectrum[2048], input int spectrum_exponent,
                         input int spectrum_bits, input int rotate, ref bul_cplx_t product[2048],
                         output int q, output int h, output int mag_bits, output int exponent_in);
    int largest;
    q = spectrum_bits + code_bits + 1;
    h = q > 14 ? q - 14 : 0;
    exponent_in = spectrum_exponent + code_exponent + h;
    largest = 0;
    for (int n = 0; n < 2048; n++) begin
      bul_cplx_t a, b;
      longint re, im;
      a  = spectrum[((n-rotate)%2048+2048)%2048];
      b  = code_spectrum[n];
      re = longint'(a.re) * b.re - longint'(a.im) * b.im;
      im = longint'(a.re) * b.im + longint'(a.im) * b.re;
      if (h > 0) begin
        re = (re + (longint'(1) << (h - 1))) >>> h;
        im = (im + (longint'(1) << (h - 1))) >>> h;
      end
      product[n] = '{int'(re), int'(im)};
      if ((re < 0 ? -re : re) > largest) largest = int'(re < 0 ? -re : re);
      if ((im < 0 ? -im : im) > largest) largest = int'(im < 0 ? -im : im);
    end
    mag_bits = bit_count(largest);
  endfunction

  // Inverse frame, power samples in FFT output order
  function void inverse(const ref bul_cplx_t spectrum[2048], input int spectrum_exponent,
                        input int spectrum_bits, input int rotate, input power_scale_t scale,
                        ref int power[2048], ref bit clipped[2048], ref int time_index[2048]);
    bul_cplx_t product[2048];
    bul_cplx_t out[2048];
    int q, h, mag_bits, exponent_in, exponent;
    products(spectrum, spectrum_exponent, spectrum_bits, rotate, product, q, h, mag_bits,
             exponent_in);
    bul_ref_fft::frame(product, 1, mag_bits, exponent_in, out, exponent);
    frames++;
    if (verbose > 0) begin
      verbose--;
      $display(
          "ref search: inverse rotate %0d spectrum bits %0d exponent %0d, code bits %0d exponent %0d, q %0d h %0d, input exponent %0d, output exponent %0d",
          rotate, spectrum_bits, spectrum_exponent, code_bits, code_exponent, q, h, exponent_in,
          exponent);
    end
    for (int p = 0; p < 2048; p++) begin
      longint energy;
      energy = longint'(out[p].re) * out[p].re + longint'(out[p].im) * out[p].im;
      power[p] = scaled_power(energy, exponent, scale, clipped[p]);
      time_index[p] = bul_ref_fft::bitrev11(p);
    end
  endfunction

  // Power scale of a pass of K ms blocks: the smallest shift whose multiplier reaches 128
  static function power_scale_t power_scale(int k_ms);
    power_scale_t scale;
    longint divisor, mult;
    scale = '0;
    if (k_ms < 1 || k_ms > 128) return scale;
    divisor = PowerNoiseConstant * longint'(k_ms);
    for (int shift = 24; shift < 64; shift++) begin
      mult = ((longint'(1) << (shift - 24)) + divisor) / (2 * divisor);
      if (mult >= 128) begin
        scale.mult  = PowerMultW'(mult);
        scale.shift = PowerShiftW'(shift);
        break;
      end
    end
    return scale;
  endfunction

  // Scale the squared output of a frame with exponent e, rounding half up, and limit it to
  // 24 bits
  static function int scaled_power(longint energy, int exponent, power_scale_t scale,
                                   output bit clipped);
    longint product, value;
    int r;
    product = energy * longint'(scale.mult);
    r = int'(scale.shift) - 2 * exponent;
    if (r >= 1) value = (product + (longint'(1) << (r - 1))) >>> r;
    else if (product != 0 && -r > 24) value = longint'(1) << 24;
    else value = product <<< (-r);
    clipped = value > 24'hFF_FFFF;
    return clipped ? 24'hFF_FFFF : int'(value);
  endfunction

  // Plan the grid of one job
  static function bul_job_plan_t plan(int prn, bit assisted, search_cfg_t cfg,
                                      assist_entry_t entry);
    bul_job_plan_t job;
    int width;
    longint center;
    job.prn = prn;
    job.fine_steps = cfg.fine_steps == 0 ? 1 : int'(cfg.fine_steps);
    job.step_hz = int'(cfg.fine_step_hz);
    if (!assisted) begin
      int coarse;
      center = 0;
      job.cells_log2 = 11;
      job.window_start = 0;
      coarse = (int'(cfg.cold_range_hz) + 999) / 1000;
      if (coarse > 16) coarse = 16;
      job.coarse_bins = 2 * coarse == 0 ? 1 : 2 * coarse;
    end else begin
      int coarse;
      center = longint'(entry.doppler_center_hz);
      coarse = (2 * int'(entry.doppler_half_width_hz) + 999) / 1000;
      if (coarse > 32) coarse = 32;
      job.coarse_bins = coarse == 0 ? 1 : coarse;
      job.cells_log2  = 11;
      for (int bits = 6; bits <= 11; bits++)
      if ((1 << bits) >= 2 * int'(entry.code_half_width)) begin
        job.cells_log2 = bits;
        break;
      end
      job.window_start = ((int'(entry.code_center) - (1 << job.cells_log2) / 2) % 2048 + 2048) % 2048;
    end
    width = 1 << job.cells_log2;
    job.pass_bins = 2048 / width > 32 ? 32 : 2048 / width;
    if (job.coarse_bins <= job.pass_bins) begin
      job.coarse_per_pass = job.coarse_bins;
      job.fine_per_pass   = job.pass_bins / job.coarse_bins;
      if (job.fine_per_pass > job.fine_steps) job.fine_per_pass = job.fine_steps;
      if (job.fine_per_pass < job.fine_steps && job.fine_per_pass >= 2)
        job.fine_per_pass = job.fine_per_pass & ~1;
    end else begin
      job.coarse_per_pass = job.pass_bins;
      job.fine_per_pass   = 1;
    end

    // Centre the grid on c
    job.d0 = int'(center) - 500 * (job.coarse_bins - 1)
        - (((job.fine_steps - 1) * job.step_hz) >>> 1);
    job.h0 = (job.coarse_bins - 1) / 2;
    job.fine_step_word = 32'((longint'(job.step_hz) * 137438953 + 32768) >>> 16);
    job.fine_base = 32'((longint'(job.d0 + 1000 * job.h0) * 137438953 + 32768) >>> 16);
    return job;
  endfunction

  static function int doppler(bul_job_plan_t job, int k, int j);
    return job.d0 + 1000 * k + job.step_hz * j;
  endfunction

  static function bit [31:0] fine_word(bul_job_plan_t job, int j);
    return job.fine_base + 32'(j) * job.fine_step_word;
  endfunction

  // Accumulate one inverse frame into the pass
  function void accumulate(const ref int power[2048], const ref bit clipped[2048],
                           const ref int time_index[2048], input int slot, input int cell_offset,
                           input bit first, input bit last, input bul_job_plan_t job,
                           output nca_bin_result_t result);
    int width;
    longint total;
    width = 1 << job.cells_log2;
    total = 0;
    result = '0;
    result.bin_slot = BinSlotW'(slot);
    for (int p = 0; p < 2048; p++) begin
      int code_cell, offset, address;
      longint value;
      total += power[p];
      code_cell = (time_index[p] + cell_offset) % 2048;
      offset = ((code_cell - job.window_start) % 2048 + 2048) % 2048;
      if (offset >= width) continue;
      address = slot * width + offset;
      value   = first ? longint'(power[p]) : longint'(nca_cells[address]) + power[p];
      if (clipped[p]) pass_saturated = 1;
      if (value > 24'hFF_FFFF) begin
        value = 24'hFF_FFFF;
        pass_saturated = 1;
      end
      nca_cells[address] = int'(value);
      if (last) begin
        if (value > result.peaks[3].power) begin
          int place;
          place = 3;
          while (place > 0 && value > result.peaks[place-1].power) begin
            result.peaks[place] = result.peaks[place-1];
            place--;
          end
          result.peaks[place].power = NcaW'(value);
          result.peaks[place].code_cell = CellW'((job.window_start + offset) % 2048);
        end
      end
    end
    pass_total += total;
  endfunction

  // Integer logarithm in 1/256 octave
  static function longint lambda(longint x);
    int e;
    if (x <= 1) return 0;
    e = 0;
    while ((longint'(1) << (e + 1)) <= x) e++;
    return 256 * e + (((x - (longint'(1) << e)) * 256) >> e);
  endfunction

  static function longint mu(int margin_quarter_db);
    return (longint'(margin_quarter_db) * 5443 + 128) >> 8;
  endfunction

  static function longint gamma(int cn0);
    return (longint'(cn0) * 3483 + 2048) >> 12;
  endfunction

  static function int quotient(longint a, longint d);
    longint value;
    if (d == 0) return 0;
    value = (16 * a) / d;
    return value > 8 ? 8 : int'(value);
  endfunction

  static function int cyclic_distance(int a, int b);
    int distance;
    distance = a > b ? a - b : b - a;
    return distance < 2048 - distance ? distance : 2048 - distance;
  endfunction

  // Offer one peak to a PRN's candidate list
  static function void offer(ref bul_candidate_t list[$], input bul_candidate_t peak);
    int place;
    foreach (list[i])
    if (cyclic_distance(list[i].code_cell, peak.code_cell) <= 2 && list[i].power >= peak.power)
      return;
    for (int i = list.size() - 1; i >= 0; i--)
    if (cyclic_distance(list[i].code_cell, peak.code_cell) <= 2) list.delete(i);
    place = 0;
    while (place < list.size() && list[place].power >= peak.power) place++;
    list.insert(place, peak);
    if (list.size() > 4) list.delete(4);
  endfunction

  // Replica phase of a latched channel at the first DFE sample of ms T0, in 1/2048 chip
  static function longint latch_phase(bul_latch_entry_t entry, bit [31:0] t0);
    longint phi, delta, q, r;
    bit [31:0] difference;
    phi = 1024 * longint'(entry.code_chip) + longint'(entry.code_frac_1024);
    difference = t0 * 32'd16368 - entry.sample;
    delta = longint'($signed(difference)) >>> 1;
    q = 2 * phi + ((delta * longint'(entry.code_rate) + (longint'(1) << 20)) >>> 21);
    r = (q + 511) % (1023 * 2048);
    if (r < 0) r += 1023 * 2048;
    return r;
  endfunction

  // Spectrum of a replica started at phase R, stored as a Forward frame stores it
  function void replica(int prn, longint phase, ref bul_cplx_t spectrum[2048], output int exponent,
                        output int bits);
    bul_cplx_t samples[2048];
    foreach (samples[n])
    samples[n] = '{
        bul_ca_code::value(prn, int'(((phase + 1023 * longint'(n)) % 2095104) / 2048)),
        0
    };
    bul_ref_fft::frame_natural(samples, 0, 1, 0, spectrum, exponent);
    bits = bit_count(largest_component(spectrum));
    frames++;
  endfunction

  // Leakage power at one peak_cell of a Leak frame, on the scale of the leakage pass
  function longint leak(const ref bul_cplx_t spectrum[2048], input int spectrum_exponent,
                        input int spectrum_bits, input int rotate, input int peak_cell);
    bul_cplx_t product[2048];
    bul_cplx_t out[2048];
    int q, h, mag_bits, exponent_in, exponent, r;
    longint energy;
    products(spectrum, spectrum_exponent, spectrum_bits, rotate, product, q, h, mag_bits,
             exponent_in);
    bul_ref_fft::frame(product, 1, mag_bits, exponent_in, out, exponent);
    frames++;
    leak_frames++;
    energy = 0;
    for (int p = 0; p < 2048; p++)
    if (bul_ref_fft::bitrev11(p) == peak_cell)
      energy = longint'(out[p].re) * out[p].re + longint'(out[p].im) * out[p].im;
    r = 22 - 2 * exponent;
    if (r >= 1) energy = (energy + (longint'(1) << (r - 1))) >>> r;
    else energy = energy <<< (-r);
    return energy > 24'hFF_FFFF ? 24'hFF_FFFF : energy;
  endfunction

  // Measure a latched channel's power in the capture: one pass of one bin over the search span
  // at the channel's Doppler and code phase carried to T0, with the wipe-off of the candidate's
  // PRN when own_bits is set, and return the largest peak within two cells of that phase
  function longint measure(bul_latch_entry_t entry, int candidate_prn, bit own_bits, int start_ms,
                           bit [31:0] t0, int k_ms, int blocks);
    bul_job_plan_t job;
    nca_bin_result_t results[32];
    bul_databit_t kept;
    bit [31:0] words[$];
    int dopplers[$][$];
    int rotations[$];
    int drift_dopplers[$];
    int row[$];
    int carried_cell, doppler_source;
    longint best;
    carried_cell = int'((2048 - (latch_phase(entry, t0) + 511) / 1023) % 2048);
    doppler_source =
        int'((longint'($signed(entry.carrier_freq)) * 8184000 + (longint'(1) << 31)) >>> 32);
    job = '{default: 0};
    job.prn = entry.prn + 1;
    job.fine_steps = 1;
    job.cells_log2 = 6;
    job.window_start = (carried_cell + 2048 - 32) % 2048;
    words.push_back(32'((longint'($signed(entry.carrier_freq)) * 1023 + 128) >>> 8));
    words.push_back(words[0]);
    row.push_back(doppler_source);
    dopplers.push_back(row);
    rotations.push_back(0);
    drift_dopplers.push_back(doppler_source);

    // Lend the candidate PRN's data-bit entry, or none, to the source PRN for the pass
    kept = databits[job.prn-1];
    databits[job.prn-1] = own_bits ? databits[candidate_prn-1] : '{default: 0};
    code(job.prn);
    run_pass(start_ms, t0, k_ms, blocks, job, 1, 1, words, dopplers, rotations, drift_dopplers,
             results);
    databits[job.prn-1] = kept;

    // Take the largest of the four peaks near the carried phase
    best = 0;
    for (int i = 0; i < 4; i++)
    if (cyclic_distance(
            int'(results[0].peaks[i].code_cell), carried_cell
        ) <= 2 && longint'(results[0].peaks[i].power) > best)
      best = longint'(results[0].peaks[i].power);
    measure_count++;
    if (verbose > 0)
      $display(
          "ref search: measured channel PRN %0d at carried_cell %0d, %0d Hz, own bits %0d: %0d",
          job.prn,
          carried_cell,
          doppler_source,
          own_bits,
          best
      );
    return best;
  endfunction

  // Bin width of the search grid in Hz: the largest spacing between adjacent
  // bin centres, which includes the gap after the last fine bin of a coarse
  // index when the fine bins do not fill the kHz, or 1 kHz with one fine step
  static function int bin_width(search_cfg_t cfg);
    int step, gap;
    if (cfg.fine_steps <= 1) return 1000;
    step = int'(cfg.fine_step_hz);
    gap  = 1000 - (int'(cfg.fine_steps) - 1) * step;
    return gap > step ? gap : step;
  endfunction

  // Sub-bins of a candidate-source measurement, 500 / K Hz apart across a bin of b Hz or its
  // middle 2,000 / K Hz
  static function int sub_bins(int b, int k_ms);
    int count;
    count = (b * k_ms + 499) / 500;
    if (count < 1) count = 1;
    return count > 4 ? 4 : count;
  endfunction

  // Fine word of sub-bin i of M around the Doppler of a candidate source
  static function bit [31:0] sub_bin_word(int doppler_hz, int k_ms, int i, int count);
    longint half_step;
    half_step = (longint'(1) << 19) / longint'(k_ms);
    return 32'(((longint'(doppler_hz) * 137438953 + 32768) >>> 16)
               + longint'(2 * i - count + 1) * half_step);
  endfunction

  int source_measure_count  = 0;  // candidate-source measurements of the last command
  int source_measure_passes = 0;  // their passes

  // Power of a candidate source with another wipe-off set. Only SourceMeasured is the block's
  // rule; the others let a test show what an earlier rule would report.
  localparam int SourceMeasured = 0;
  localparam int SourceSearchPower = 1;  // its own search power
  localparam int SourceOneDoppler = 2;  // measured at its bin centre alone
  int source_rule = SourceMeasured;

  // Measure a candidate source of PRN s with cell cs and Doppler Ds in the capture: M passes of
  // one bin over the search span on the sub-bins around Ds, with the wipe-off of the candidate's
  // PRN when own_bits is set, and return the largest peak within two cells of cs. clipped tells
  // whether any of the passes saturated.
  function longint measure_source(int source_prn, int cs, int ds, int candidate_prn, bit own_bits,
                                  int start_ms, bit [31:0] t0, int k_ms, int blocks, int b,
                                  output bit clipped);
    bul_job_plan_t job;
    bul_databit_t kept;
    int count;
    longint best;
    count = source_rule == SourceOneDoppler ? 1 : sub_bins(b, k_ms);
    job = '{default: 0};
    job.prn = source_prn;
    job.fine_steps = 1;
    job.cells_log2 = 6;
    job.window_start = (cs + 2048 - 32) % 2048;
    kept = databits[source_prn-1];
    databits[source_prn-1] = own_bits ? databits[candidate_prn-1] : '{default: 0};
    code(source_prn);
    best = 0;
    clipped = 0;
    for (int i = 0; i < count; i++) begin
      nca_bin_result_t results[32];
      bit [31:0] words[$];
      int dopplers[$][$];
      int rotations[$];
      int drift_dopplers[$];
      int row[$];
      words.push_back(sub_bin_word(ds, k_ms, i, count));
      words.push_back(words[0]);
      row.push_back(ds);
      dopplers.push_back(row);
      rotations.push_back(0);
      drift_dopplers.push_back(ds);
      run_pass(start_ms, t0, k_ms, blocks, job, 1, 1, words, dopplers, rotations, drift_dopplers,
               results);
      if (pass_saturated) clipped = 1;
      for (int p = 0; p < 4; p++)
      if (cyclic_distance(
              int'(results[0].peaks[p].code_cell), cs
          ) <= 2 && longint'(results[0].peaks[p].power) > best)
        best = longint'(results[0].peaks[p].power);
      source_measure_passes++;
      if (verbose > 0)
        $display(
            "ref search: source PRN %0d sub-bin %0d of %0d, word %08h: peak %0d cell %0d",
            source_prn,
            i,
            count,
            words[0],
            results[0].peaks[0].power,
            results[0].peaks[0].code_cell
        );
    end
    databits[source_prn-1] = kept;
    source_measure_count++;
    if (verbose > 0)
      $display(
          "ref search: measured candidate source PRN %0d at cell %0d, %0d Hz, %0d sub-bins, own bits %0d: %0d",
          source_prn,
          cs,
          ds,
          count,
          own_bits,
          best
      );
    return best;
  endfunction

  // Derive the wipe-off fields of one summed block from the PRN's data bits. The block starts
  // block_sample samples after the first sample of a span at receiver ms span_tag. Return 1
  // when the bits cover the block, and zero fields otherwise.
  function bit block_bits(int prn, bit [31:0] span_tag, longint block_sample, int k_ms,
                          output bit [7:0] signs, output int edge_ms, output int edge_sample);
    bul_databit_t entry;
    longint first_edge, position, offset;
    int count, first_bit, last_bit, position_in_bit;
    entry = databits[prn-1];
    count = entry.bit_count > 32 ? 32 : entry.bit_count;
    signs = 8'h00;
    edge_ms = 0;
    edge_sample = 0;

    // Find the bits of the block's first and last samples
    first_edge = 2048 * longint'($signed(entry.edge_ms - span_tag)) + longint'(entry.edge_sample);
    position = block_sample - first_edge;
    if (position < 0) return 0;
    first_bit = int'(position / 40960);
    position_in_bit = int'(position % 40960);
    last_bit = int'((position + 2048 * longint'(k_ms) - 1) / 40960);
    if (last_bit > count - 1) return 0;

    // Give the first edge after the block's first sample and the signs from there
    offset = position_in_bit == 0 ? 0 : 40960 - position_in_bit;
    edge_ms = int'(offset / 2048);
    edge_sample = int'(offset % 2048);
    for (int p = 0; p < 8; p++) begin
      int n;
      n = position_in_bit > 0 ? first_bit + p : first_bit + p - 1;
      if (n < 0 || n > count - 1 || (position_in_bit == 0 && p == 0)) continue;
      signs[p] = entry.signs[n];
    end
    return 1;
  endfunction

  // Tell whether a PRN's wipe-off set is its own: it has bits with an edge within 4,095 ms of T0
  function bit own_set(int prn, bit [31:0] t0);
    return databits[prn-1].bit_count != 0 && $signed(databits[prn-1].edge_ms - t0) <= 4095 &&
        $signed(databits[prn-1].edge_ms - t0) >= -4095;
  endfunction

  // Tell whether every block of a span is covered by the PRN's data bits
  function bit span_covered(int prn, bit [31:0] span_tag, int k_ms, int blocks);
    bit [7:0] signs;
    int edge_ms, edge_sample;
    for (int b = 0; b < blocks; b++)
    if (!block_bits(prn, span_tag, 2048 * longint'(b * k_ms), k_ms, signs, edge_ms, edge_sample))
      return 0;
    return 1;
  endfunction

  // Record of a PRN that a phase does not search for lack of data bits
  static function result_record_t bits_missing_record(
      command_t command, bit [15:0] generation, int prn, bit [1:0] phase, bit [31:0] time_tag);
    result_record_t record;
    record = blank_record(command, generation);
    record.header.flags = StatusDataBitsMissing;
    record.prn = PrnW'(prn - 1);
    record.phase = phase;
    record.time_tag_ms = time_tag;
    return record;
  endfunction

  // Run the N blocks of one pass and return its bin results
  function void run_pass(int start_ms, bit [31:0] span_tag, int k_ms, int blocks,
                         bul_job_plan_t job, int fine_count, int coarse_count, bit [31:0] words[$],
                         int dopplers[$][$], int rotations[$], int drift_dopplers[$],
                         ref nca_bin_result_t results[32]);
    longint floor;
    power_scale_t scale;
    pass_total = 0;
    pass_saturated = 0;
    scale = power_scale(k_ms);
    for (int b = 0; b < blocks; b++) begin
      bit [7:0] signs;
      int edge_ms, edge_sample;

      // Wipe off the data bits of a covered block, leave any other block as it is
      void'(block_bits(
          job.prn, span_tag, 2048 * longint'(b * k_ms), k_ms, signs, edge_ms, edge_sample
      ));
      for (int u = 0; u < (fine_count + 1) / 2; u++) begin
        bul_cplx_t lane_a[2048];
        bul_cplx_t lane_b[2048];
        int bits[2];
        bit [31:0] drift;
        drift = -32'(e_of(drift_dopplers[u]));
        sum((start_ms + b * k_ms) * 2048, k_ms, words[2*u], words[2*u] + job.fine_step_word, drift,
            signs, edge_ms, edge_sample, lane_a, lane_b, bits[0], bits[1]);
        for (int lane = 0; lane < 2 && 2 * u + lane < fine_count; lane++) begin
          bul_cplx_t spectrum[2048];
          int exponent, spectrum_bits, h;
          h = 2 * u + lane;
          if (lane == 0) forward(lane_a, bits[0], spectrum, exponent, spectrum_bits);
          else forward(lane_b, bits[1], spectrum, exponent, spectrum_bits);
          for (int m = 0; m < coarse_count; m++) begin
            int power[2048];
            bit clipped[2048];
            int time_index[2048];
            int slot, cell_offset;
            slot = h * coarse_count + m;
            cell_offset =
                int'(((longint'(b * k_ms) * e_of(dopplers[h][m]) + (1 << 20)) >>> 21) & 2047);
            inverse(spectrum, exponent, spectrum_bits, rotations[m], scale, power, clipped,
                    time_index);
            accumulate(power, clipped, time_index, slot, cell_offset, b == 0, b == blocks - 1, job,
                       results[slot]);
          end
        end
      end
    end

    // Give every bin of the pass the floor and the saturated flag of the whole pass
    floor = pass_total / (longint'(fine_count * coarse_count) * 2048);
    if (floor > 24'hFF_FFFF) floor = 24'hFF_FFFF;
    for (int slot = 0; slot < fine_count * coarse_count; slot++) begin
      results[slot].floor = 32'(floor);
      results[slot].saturated = pass_saturated;
    end
  endfunction

  static function result_record_t blank_record(command_t command, bit [15:0] generation);
    result_record_t record;
    record = '0;
    record.header.flags = 8'(ResultOk);
    record.header.record_type = RecordResult;
    record.header.generation = generation;
    record.command_id = command.command_id;
    return record;
  endfunction

  // Predict the result records of a search command: search, check and verification phases
  function void run_command(command_t command, search_cfg_t cfg, assist_entry_t assist[32],
                            bit [15:0] generation, bit [31:0] region_time_tag,
                            ref result_record_t records[$]);
    bit assisted;
    int k_ms, blocks, first, refused, verify_first;
    bit [31:0] t0;
    assisted = command.opcode == CmdSearchAssisted;
    k_ms = int'(command.k_ms);
    blocks = int'(command.n);
    t0 = region_time_tag + 32'(command.search_start_ms);
    first = records.size();
    refused = 0;
    foreach (candidates[p]) candidates[p].delete();
    verified.delete();

    // Search phase
    for (int prn = 1; prn <= 32; prn++) begin
      bul_job_plan_t job;
      int fine_groups, coarse_groups;
      bul_candidate_t list[$];
      int count;
      if (!command.prn_mask[prn-1]) continue;
      if (assisted && !assist[prn-1].enable) continue;

      // Refuse a PRN whose long blocks lack data bits, ahead of every search record
      if (k_ms > 20 && !span_covered(prn, t0, k_ms, blocks)) begin
        records.insert(first + refused, bits_missing_record(command, generation, prn, 2'd0, t0));
        refused++;
        continue;
      end
      job = plan(prn, assisted, cfg, assist[prn-1]);
      code(prn);
      fine_groups   = (job.fine_steps + job.fine_per_pass - 1) / job.fine_per_pass;
      coarse_groups = (job.coarse_bins + job.coarse_per_pass - 1) / job.coarse_per_pass;
      for (int g = 0; g < fine_groups; g++) begin
        for (int q = 0; q < coarse_groups; q++) begin
          int fine_count, coarse_count, middle;
          nca_bin_result_t results[32];
          bit [31:0] words[$];
          int dopplers[$][$];
          int rotations[$];
          int drift_dopplers[$];
          fine_count = (job.fine_steps < (g + 1) * job.fine_per_pass ? job.fine_steps :
                        (g + 1) * job.fine_per_pass) - g * job.fine_per_pass;
          coarse_count = (job.coarse_bins < (q + 1) * job.coarse_per_pass ? job.coarse_bins :
                          (q + 1) * job.coarse_per_pass) - q * job.coarse_per_pass;
          middle = q * job.coarse_per_pass + (coarse_count - 1) / 2;
          for (int h = 0; h < fine_count; h++) begin
            int row[$];
            words.push_back(fine_word(job, g * job.fine_per_pass + h));
            for (int m = 0; m < coarse_count; m++)
            row.push_back(doppler(job, q * job.coarse_per_pass + m, g * job.fine_per_pass + h));
            dopplers.push_back(row);
            if (h % 2 == 0)
              drift_dopplers.push_back(doppler(job, middle, g * job.fine_per_pass + h));
          end
          words.push_back(fine_word(job, g * job.fine_per_pass + fine_count));
          for (int m = 0; m < coarse_count; m++)
          rotations.push_back(job.h0 - q * job.coarse_per_pass - m);
          run_pass(int'(command.search_start_ms), t0, k_ms, blocks, job, fine_count, coarse_count,
                   words, dopplers, rotations, drift_dopplers, results);
          for (int slot = 0; slot < fine_count * coarse_count; slot++) begin
            result_record_t record;
            record = blank_record(command, generation);
            record.prn = PrnW'(prn - 1);
            record.bin_slot = 8'(slot);
            record.time_tag_ms = t0;
            record.doppler_hz = 32'(dopplers[slot/coarse_count][slot%coarse_count]);
            record.floor = results[slot].floor;
            record.threshold = 32'((longint'(results[slot].floor)
                                    * longint'(cfg.threshold_factor)) >>> 8);
            for (int i = 0; i < 4; i++) record.peaks[i].peak = results[slot].peaks[i];
            record.saturated = results[slot].saturated;
            record.power_scale = power_scale(k_ms);
            record.detected = 32'(results[slot].peaks[0].power) > record.threshold;
            records.push_back(record);

            // Offer the bin's peaks to the candidate list
            for (int i = 0; i < 4; i++) begin
              bul_candidate_t peak;
              if (32'(results[slot].peaks[i].power) <= record.threshold) continue;
              peak.power = longint'(results[slot].peaks[i].power);
              peak.code_cell = int'(results[slot].peaks[i].code_cell);
              peak.doppler = $signed(record.doppler_hz);
              peak.bin_slot = slot;
              peak.floor = record.floor;
              peak.threshold = record.threshold;
              peak.saturated = record.saturated;
              offer(list, peak);
            end
          end
        end
      end
      count = cfg.max_candidates == 0 ? 1 : (cfg.max_candidates > 4 ? 4 : int'(cfg.max_candidates));
      for (int i = 0; i < count && i < list.size(); i++) candidates[prn-1].push_back(list[i]);
    end

    // Check phase
    measure_count = 0;
    source_measure_count = 0;
    source_measure_passes = 0;
    begin
      bul_candidate_t passed[32];
      bit has_passed[32];
      bit measured_empty[24];
      longint power_empty[24];
      bit clipped_empty[24];
      bit source_measured_empty[32];
      longint source_power_empty[32];
      bit source_clipped_empty[32];
      int width, tracked_tolerance, source_tolerance;

      // Widen the Doppler tolerance to the error of the search grid
      width = bin_width(cfg);
      tracked_tolerance = (width + 1) >> 1;
      if (int'(cfg.doppler_tolerance_hz) > tracked_tolerance)
        tracked_tolerance = int'(cfg.doppler_tolerance_hz);
      source_tolerance = width;
      if (int'(cfg.doppler_tolerance_hz) > source_tolerance)
        source_tolerance = int'(cfg.doppler_tolerance_hz);
      foreach (has_passed[p]) has_passed[p] = 0;
      foreach (measured_empty[c]) measured_empty[c] = 0;
      foreach (source_measured_empty[p]) source_measured_empty[p] = 0;
      for (int prn = 1; prn <= 32; prn++) begin
        bit measured_own[24];
        longint power_own[24];
        bit clipped_own[24];
        bit source_measured_own[32];
        longint source_power_own[32];
        bit source_clipped_own[32];
        bit own_bits;

        own_bits = own_set(prn, t0);
        foreach (measured_own[c]) measured_own[c] = 0;
        foreach (source_measured_own[p]) source_measured_own[p] = 0;
        for (int rank = 0; rank < candidates[prn-1].size(); rank++) begin
          bul_candidate_t candidate;
          result_record_t record;
          longint own, best, field, best_power;
          int sources, best_source, best_assignment;
          bit any, measure_clipped;
          candidate = candidates[prn-1][rank];
          measure_clipped = 0;
          own = lambda(candidate.power);
          sources = 0;
          best = 0;
          best_source = 0;
          best_power = 0;
          best_assignment = 0;
          any = 0;
          code(prn);

          // Test every stronger source and predict its leakage
          for (int s = 0; s < 24 + 32; s++) begin
            longint strength, phase, difference, leakage, power, estimate, source_power;
            int doppler_source, kq, source_prn;
            bul_cplx_t spectrum[2048];
            int exponent, spectrum_bits;
            if (s < 24) begin
              if (latch_missing || !latch[s].active || latch[s].prn == prn - 1) continue;
              doppler_source = int'((longint'($signed(latch[s].carrier_freq)) * 8184000 +
                                     (longint'(1) << 31)) >>> 32);
              phase = latch_phase(latch[s], t0);
              source_prn = latch[s].prn + 1;
            end else begin
              source_prn = s - 24 + 1;
              if (source_prn == prn || candidates[source_prn-1].size() == 0) continue;
              doppler_source = candidates[source_prn-1][0].doppler;
              phase = 1023 * longint'((2048 - candidates[source_prn-1][0].code_cell) % 2048);
            end
            difference = longint'(doppler_source) - longint'(candidate.doppler);
            kq = int'((difference + 500 - ((difference + 500) % 1000 + 1000) % 1000) / 1000);
            if (kq < -16 || kq > 15) continue;
            if ((difference - 1000 * kq > 0 ? difference - 1000 * kq : 1000 * kq - difference)
                > longint'(s < 24 ? tracked_tolerance : source_tolerance))
              continue;

            // Select a channel by its latched C/N0 with 6 dB allowed, then measure it once per
            // wipe-off set
            if (s < 24) begin
              estimate = lambda(longint'(candidate.floor)) + gamma(latch[s].cn0) + lambda(k_ms) -
                  2548;
              if (latch[s].cn0 != 0 && estimate + 510 - own < mu(int'(cfg.check_margin))) continue;
              if (own_bits && !measured_own[s]) begin
                power_own[s] =
                    measure(latch[s], prn, 1, int'(command.search_start_ms), t0, k_ms, blocks);
                measured_own[s] = 1;
                clipped_own[s] = pass_saturated;
                code(prn);
              end
              if (!own_bits && !measured_empty[s]) begin
                power_empty[s] =
                    measure(latch[s], prn, 0, int'(command.search_start_ms), t0, k_ms, blocks);
                measured_empty[s] = 1;
                clipped_empty[s] = pass_saturated;
                code(prn);
              end
              source_power = own_bits ? power_own[s] : power_empty[s];
              if (own_bits ? clipped_own[s] : clipped_empty[s]) measure_clipped = 1;
            end else if (!own_bits && !own_set(
                    source_prn, t0
                ) || source_rule == SourceSearchPower) begin
              source_power = candidates[source_prn-1][0].power;
            end else begin
              // Measure a candidate source with another wipe-off set on the sub-bins of its bin,
              // once per command for the empty set and once per PRN for the PRN's own set
              if (own_bits && !source_measured_own[source_prn-1]) begin
                source_power_own[source_prn-1] = measure_source(
                    source_prn,
                    candidates[source_prn-1][0].code_cell,
                    doppler_source,
                    prn,
                    1,
                    int'(command.search_start_ms),
                    t0,
                    k_ms,
                    blocks,
                    width,
                    source_clipped_own[source_prn-1]
                );
                source_measured_own[source_prn-1] = 1;
                code(prn);
              end
              if (!own_bits && !source_measured_empty[source_prn-1]) begin
                source_power_empty[source_prn-1] = measure_source(
                    source_prn,
                    candidates[source_prn-1][0].code_cell,
                    doppler_source,
                    prn,
                    0,
                    int'(command.search_start_ms),
                    t0,
                    k_ms,
                    blocks,
                    width,
                    source_clipped_empty[source_prn-1]
                );
                source_measured_empty[source_prn-1] = 1;
                code(prn);
              end
              source_power = own_bits ? source_power_own[source_prn-1] :
                  source_power_empty[source_prn-1];
              if (own_bits ? source_clipped_own[source_prn-1] : source_clipped_empty[source_prn-1])
                measure_clipped = 1;
            end
            strength = lambda(source_power);
            if (strength - own < mu(int'(cfg.check_margin))) continue;
            replica(source_prn, phase, spectrum, exponent, spectrum_bits);
            // Take the largest leakage over the five cells around the candidate
            power = 0;
            for (int d = -2; d <= 2; d++) begin
              longint cell_power;
              cell_power = leak(spectrum, exponent, spectrum_bits, kq,
                                (candidate.code_cell + d + 2048) % 2048);
              if (cell_power > power) power = cell_power;
            end
            leakage = strength + lambda(power) - 5632;
            if (verbose > 0)
              $display(
                  "ref search: PRN %0d rank %0d source %0d strength %0d own %0d kq %0d leak power %0d log %0d",
                  prn,
                  rank,
                  s,
                  strength,
                  own,
                  kq,
                  power,
                  leakage
              );
            if (!any || leakage > best) begin
              best = leakage;
              best_source = s < 24 ? s : 32 + source_prn - 1;
              best_power = source_power;
              best_assignment = s < 24 ? latch[s].assignment : 0;
            end
            any = 1;
            sources++;
          end

          // Write the check record
          record = blank_record(command, generation);
          record.prn = PrnW'(prn - 1);
          record.bin_slot = 8'(candidate.bin_slot);
          record.phase = 2'd1;
          record.time_tag_ms = t0;
          record.doppler_hz = 32'(candidate.doppler);
          record.floor = candidate.floor;
          record.threshold = candidate.threshold;
          record.peaks[0].peak.code_cell = CellW'(candidate.code_cell);
          record.peaks[0].peak.power = NcaW'(candidate.power);
          record.peaks[0].reserved[1:0] = 2'(rank);
          // Flag a clipped power of the candidate's pass or of a selected channel's measurement
          record.saturated = candidate.saturated || measure_clipped;
          record.power_scale = power_scale(k_ms);
          record.detected = !(any && own - best < mu(int'(cfg.leak_margin)));
          if (!record.detected) record.header.flags = 8'(ResultCrossRejected);
          // Limit the largest leakage in the record field only
          field = best < 0 ? 0 : (best > 8191 ? 8191 : best);
          record.peaks[1] = 64'(field[12:0]) | (64'(sources) << 16) | (64'(best_source) << 24)
              | (64'(!record.detected && rank == candidates[prn-1].size() - 1) << 30)
              | (64'(any) << 31) | (64'(latch_missing) << 32);
          record.peaks[2] = 64'(best_power[23:0]) | (64'(best_assignment[7:0]) << 24);
          records.push_back(record);
          if (record.detected) begin
            passed[prn-1] = candidate;
            has_passed[prn-1] = 1;
            break;
          end
        end
      end

      // Verification phase
      verify_first = records.size();
      refused = 0;
      for (int prn = 1; prn <= 32; prn++) begin
        bul_job_plan_t job;
        nca_bin_result_t results[32];
        bit [31:0] words[$];
        int dopplers[$][$];
        int rotations[$];
        int drift_dopplers[$];
        int steps, fine_count, best, delta_f, delta_c, refined, peak_cell, lower, upper;
        longint power_best, below, above, n, d;
        result_record_t record;
        bul_verified_t  outcome;
        if (!has_passed[prn-1]) continue;

        // Refuse the verification of a PRN whose long blocks lack data bits, ahead of every
        // verification record
        if (command.verify_k_ms > 20 && !span_covered(
                prn,
                verify_time_tag(
                    command, region_time_tag
                ),
                int'(command.verify_k_ms),
                int'(command.verify_n)
            )) begin
          records.insert(verify_first + refused, bits_missing_record(
                         command, generation, prn, 2'd2, verify_time_tag(command, region_time_tag)
                         ));
          refused++;
          continue;
        end
        steps = int'(cfg.verify_steps);
        fine_count = 2 * steps + 1;
        job = '{default: 0};
        job.prn = prn;
        job.fine_steps = fine_count;
        job.step_hz = int'(cfg.verify_step_hz);
        job.cells_log2 = 6;
        job.window_start = ((passed[prn-1].code_cell - 32) % 2048 + 2048) % 2048;
        job.fine_step_word = 32'((longint'(job.step_hz) * 137438953 + 32768) >>> 16);
        job.fine_base = 32'((longint'(passed[prn-1].doppler - steps * job.step_hz) * 137438953
                             + 32768) >>> 16);
        code(prn);
        for (int h = 0; h <= fine_count; h++) begin
          words.push_back(job.fine_base + 32'(h) * job.fine_step_word);
          if (h < fine_count) begin
            int row[$];
            row.push_back(passed[prn-1].doppler + job.step_hz * (h - steps));
            dopplers.push_back(row);
            if (h % 2 == 0) drift_dopplers.push_back(row[0]);
          end
        end
        rotations.push_back(0);
        run_pass(int'(command.verify_start_ms), verify_time_tag(command, region_time_tag),
                 int'(command.verify_k_ms), int'(command.verify_n), job, fine_count, 1, words,
                 dopplers, rotations, drift_dopplers, results);

        // Pick the strongest hypothesis and interpolate around it
        best = 0;
        for (int h = 1; h < fine_count; h++)
        if (results[h].peaks[0].power > results[best].peaks[0].power) best = h;
        power_best = longint'(results[best].peaks[0].power);
        delta_f = 0;
        if (best > 0 && best < 2 * steps) begin
          below = longint'(results[best-1].peaks[0].power);
          above = longint'(results[best+1].peaks[0].power);
          n = above - below;
          d = 2 * (2 * power_best - below - above);
          delta_f = n < 0 ? -quotient(-n, d) : quotient(n, d);
        end
        refined = dopplers[best][0] + int'((longint'(delta_f) * job.step_hz) >>> 4);
        peak_cell = int'(results[best].peaks[0].code_cell);
        below = 0;
        above = 0;
        lower = 0;
        upper = 0;
        for (int i = 1; i < 4; i++) begin
          if (!lower && int'(results[best].peaks[i].code_cell) == (peak_cell + 2047) % 2048) begin
            below = longint'(results[best].peaks[i].power);
            lower = 1;
          end
          if (!upper && int'(results[best].peaks[i].code_cell) == (peak_cell + 1) % 2048) begin
            above = longint'(results[best].peaks[i].power);
            upper = 1;
          end
        end
        n = above - below;
        d = 2 * (2 * power_best - below - above);
        delta_c = n < 0 ? -quotient(-n, d) : quotient(n, d);

        record = blank_record(command, generation);
        record.prn = PrnW'(prn - 1);
        record.bin_slot = 8'(best);
        record.phase = 2'd2;
        record.saturated = results[best].saturated;
        record.power_scale = power_scale(int'(command.verify_k_ms));
        record.time_tag_ms = verify_time_tag(command, region_time_tag);
        record.doppler_hz = 32'(dopplers[best][0]);
        record.floor = results[best].floor;
        record.threshold = 32'((longint'(results[best].floor) * longint'(cfg.threshold_factor))
                               >>> 8);
        for (int i = 0; i < 4; i++) record.peaks[i].peak = results[best].peaks[i];
        record.peaks[0].reserved[4:0] = 5'(delta_c);
        record.peaks[1].reserved = 29'(refined);
        // Confirm only a peak near the checked cell, because a peak elsewhere in the window
        // belongs to another signal
        record.detected = lambda(power_best) - lambda(longint'(results[best].floor)) >=
            mu(int'(cfg.verify_margin)) && cyclic_distance(peak_cell, passed[prn-1].code_cell) <= 2;
        if (!record.detected) record.header.flags = 8'(ResultNotConfirmed);
        records.push_back(record);
        outcome.prn = prn;
        outcome.confirmed = record.detected;
        outcome.peak_cell = peak_cell;
        outcome.code_frac = delta_c;
        outcome.doppler = dopplers[best][0];
        outcome.refined_doppler = refined;
        outcome.time_tag = record.time_tag_ms;
        verified.push_back(outcome);
      end
    end
    if (records.size() > first) records[records.size()-1].last_of_command = 1;
  endfunction

  // Handoff fields of a confirmed candidate for a start at receiver ms Ts
  static function void handoff_fields(bul_verified_t outcome, bit [31:0] t0, bit [31:0] ts,
                                      output bit [31:0] carrier_freq, output bit [31:0] code_rate,
                                      output bit [31:0] code_chip, output bit [31:0] code_frac);
    longint d, dr, p0, p, modulus;
    bit [31:0] elapsed;
    d = longint'(outcome.refined_doppler);
    carrier_freq = 32'((d * 34393326 + 32768) >>> 16);
    dr = (d * 5717332 + 64'sd8388608) >>> 24;
    code_rate = 32'(64'sd536870912 + dr);
    modulus = 1023 * 64'sd4294967296;
    p0 = -(1023 * (16 * longint'(outcome.peak_cell) + longint'(outcome.code_frac)) + 8176)
        * 64'sd131072;
    p0 = ((p0 % modulus) + modulus) % modulus;
    elapsed = ts - t0;
    p = p0 + longint'(elapsed) * 8184 * dr;
    p = ((p % modulus) + modulus) % modulus;
    code_chip = 32'(p >> 32);
    code_frac = 32'(p);
  endfunction

  // Time tag of the verification span, from the search region's tag or a separate one
  bit [31:0] verify_region_tag = 0;
  bit verify_region_separate = 0;

  function bit [31:0] verify_time_tag(command_t command, bit [31:0] region_time_tag);
    return (verify_region_separate ? verify_region_tag : region_time_tag)
        + 32'(command.verify_start_ms);
  endfunction
endclass
