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

class bul_ref_search;
  static const
  int
  MixCos[64] = '{
      63,
      63,
      62,
      60,
      58,
      56,
      52,
      49,
      45,
      40,
      35,
      30,
      24,
      18,
      12,
      6,
      0,
      -6,
      -12,
      -18,
      -24,
      -30,
      -35,
      -40,
      -45,
      -49,
      -52,
      -56,
      -58,
      -60,
      -62,
      -63,
      -63,
      -63,
      -62,
      -60,
      -58,
      -56,
      -52,
      -49,
      -45,
      -40,
      -35,
      -30,
      -24,
      -18,
      -12,
      -6,
      0,
      6,
      12,
      18,
      24,
      30,
      35,
      40,
      45,
      49,
      52,
      56,
      58,
      60,
      62,
      63
  };

  // Region contents from the oldest sample, {I sign, I mag, Q sign, Q mag}
  bit [3:0] region_data[$];

  // Code spectrum of the running job
  bul_cplx_t code_spectrum[2048];
  int code_exponent;
  int code_bits;

  // Accumulator of the running pass
  int nca_cells[2048];
  bit nca_saturated[32];

  int frames = 0;
  int verbose = 0;  // frames to describe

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

  // Inverse frame, power samples in FFT output order
  function void inverse(const ref bul_cplx_t spectrum[2048], input int spectrum_exponent,
                        input int spectrum_bits, input int rotate, ref int power[2048],
                        ref int time_index[2048]);
    bul_cplx_t product[2048];
    bul_cplx_t out[2048];
    int q, h, mag_bits, exponent_in, exponent;
    q = spectrum_bits + code_bits + 1;
    h = q > 13 ? q - 13 : 0;
    mag_bits = q < 13 ? q : 13;
    exponent_in = spectrum_exponent + code_exponent + h;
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
      product[n] = '{limit(re, 32767), limit(im, 32767)};
    end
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
      longint energy, scaled;
      int r;
      energy = longint'(out[p].re) * out[p].re + longint'(out[p].im) * out[p].im;
      r = 42 - 2 * exponent;
      if (r >= 1) scaled = (energy + (longint'(1) << (r - 1))) >>> r;
      else scaled = energy <<< (-r);
      if (scaled > 24'hFF_FFFF) scaled = 24'hFF_FFFF;
      power[p] = int'(scaled);
      time_index[p] = bul_ref_fft::bitrev11(p);
    end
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
    job.d0 = int'(center) - 500 * job.coarse_bins + (job.step_hz >> 1);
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
  function void accumulate(const ref int power[2048], const ref int time_index[2048],
                           input int slot, input int cell_offset, input bit first, input bit last,
                           input bul_job_plan_t job, output nca_bin_result_t result);
    int width;
    longint total;
    width = 1 << job.cells_log2;
    total = 0;
    result = '0;
    result.bin_slot = BinSlotW'(slot);
    if (first) nca_saturated[slot] = 0;
    for (int p = 0; p < 2048; p++) begin
      int code_cell, offset, address;
      longint value;
      code_cell = (time_index[p] + cell_offset) % 2048;
      offset = ((code_cell - job.window_start) % 2048 + 2048) % 2048;
      if (offset >= width) continue;
      address = slot * width + offset;
      value   = first ? longint'(power[p]) : longint'(nca_cells[address]) + power[p];
      if (value > 24'hFF_FFFF) begin
        value = 24'hFF_FFFF;
        nca_saturated[slot] = 1;
      end
      nca_cells[address] = int'(value);
      if (last) begin
        total += value;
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
    result.floor = 32'(total >>> job.cells_log2);
    result.saturated = nca_saturated[slot];
  endfunction

  // Predict the result records of a search command
  function void run_command(command_t command, search_cfg_t cfg, assist_entry_t assist[32],
                            bit [15:0] generation, bit [31:0] region_time_tag,
                            ref result_record_t records[$]);
    bit assisted;
    int k_ms, blocks;
    assisted = command.opcode == CmdSearchAssisted;
    k_ms = int'(command.k_ms);
    blocks = int'(command.n);
    for (int prn = 1; prn <= 32; prn++) begin
      bul_job_plan_t job;
      int fine_groups, coarse_groups;
      if (!command.prn_mask[prn-1]) continue;
      if (assisted && !assist[prn-1].enable) continue;
      job = plan(prn, assisted, cfg, assist[prn-1]);
      code(prn);
      fine_groups   = (job.fine_steps + job.fine_per_pass - 1) / job.fine_per_pass;
      coarse_groups = (job.coarse_bins + job.coarse_per_pass - 1) / job.coarse_per_pass;
      for (int g = 0; g < fine_groups; g++) begin
        for (int q = 0; q < coarse_groups; q++) begin
          int fine_count, coarse_count, middle;
          nca_bin_result_t results[32];
          fine_count = (job.fine_steps < (g + 1) * job.fine_per_pass ? job.fine_steps :
                        (g + 1) * job.fine_per_pass) - g * job.fine_per_pass;
          coarse_count = (job.coarse_bins < (q + 1) * job.coarse_per_pass ? job.coarse_bins :
                          (q + 1) * job.coarse_per_pass) - q * job.coarse_per_pass;
          middle = q * job.coarse_per_pass + (coarse_count - 1) / 2;
          for (int b = 0; b < blocks; b++) begin
            for (int u = 0; u < (fine_count + 1) / 2; u++) begin
              bul_cplx_t lane_a[2048];
              bul_cplx_t lane_b[2048];
              int bits[2];
              int j0;
              bit [31:0] drift;
              j0 = g * job.fine_per_pass + 2 * u;
              drift = -32'(e_of(doppler(job, middle, j0)));
              sum((int'(command.search_start_ms) + b * k_ms) * 2048, k_ms, fine_word(job, j0),
                  fine_word(job, j0) + job.fine_step_word, drift, 8'h00, 0, 0, lane_a, lane_b,
                  bits[0], bits[1]);
              for (int lane = 0; lane < 2 && 2 * u + lane < fine_count; lane++) begin
                bul_cplx_t spectrum[2048];
                int exponent, spectrum_bits, h, j;
                h = 2 * u + lane;
                j = j0 + lane;
                if (lane == 0) forward(lane_a, bits[0], spectrum, exponent, spectrum_bits);
                else forward(lane_b, bits[1], spectrum, exponent, spectrum_bits);
                for (int m = 0; m < coarse_count; m++) begin
                  int power[2048];
                  int time_index[2048];
                  int k, slot, cell_offset;
                  k = q * job.coarse_per_pass + m;
                  slot = h * coarse_count + m;
                  cell_offset = int'
                      (((longint'(b * k_ms) * e_of(doppler(job, k, j)) + (1 << 20)) >>> 21) & 2047);
                  inverse(spectrum, exponent, spectrum_bits, job.h0 - k, power, time_index);
                  accumulate(power, time_index, slot, cell_offset, b == 0, b == blocks - 1, job,
                             results[slot]);
                  if (b == blocks - 1) begin
                    result_record_t record;
                    record = '0;
                    record.header.flags = 8'(ResultOk);
                    record.header.record_type = RecordResult;
                    record.header.generation = generation;
                    record.command_id = command.command_id;
                    record.prn = PrnW'(prn - 1);
                    record.bin_slot = 8'(slot);
                    record.time_tag_ms = region_time_tag + 32'(command.search_start_ms);
                    record.doppler_hz = 32'(doppler(job, k, j));
                    record.floor = results[slot].floor;
                    record.threshold = 32'((longint'(results[slot].floor)
                                            * longint'(cfg.threshold_factor)) >>> 8);
                    for (int i = 0; i < 4; i++) record.peaks[i].peak = results[slot].peaks[i];
                    record.saturated = results[slot].saturated;
                    record.detected  = 32'(results[slot].peaks[0].power) > record.threshold;
                    records.push_back(record);
                  end
                end
              end
            end
          end
        end
      end
    end
    if (records.size() > 0) records[records.size()-1].last_of_command = 1;
  endfunction
endclass
