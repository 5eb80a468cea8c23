// Search datapath unit testbench

module tb_search_datapath;
  import bul_pkg::*;

  `include "fft_model.svh"

  localparam int Points = 2048;
  localparam int RegionMs = 24;
  localparam int RegionSamples = RegionMs * Points;
  localparam int WatchdogCycles = 2_000_000;
  localparam real SampleRate = 2.048e6;
  localparam real Pi = 3.141592653589793;

  // Signal of the capture
  localparam int SignalPrn = 7;
  localparam real SignalDelay = 700.4;
  localparam real SignalDoppler = 2300.0;
  localparam int BitEdgeSample = 2 * Points + 1000;

  logic clk;
  logic rst_n;
  logic abort;
  logic op_valid;
  logic op_ready;
  dp_op_t op;
  logic done_valid;
  dp_done_t done;
  logic idle;
  logic [1:0] read_req_valid;
  logic [1:0] read_req_ready;
  logic [1:0][RegionW-1:0] read_req_region;
  logic [1:0][BufferAddrW-1:0] read_req_offset;
  logic [1:0][BufferLenW-1:0] read_req_length;
  logic [1:0] read_valid;
  logic [1:0] read_ready;
  acq_sample_t [1:0] read_sample;
  logic [1:0] read_last;
  logic fft_in_valid;
  logic fft_in_first;
  fft_cplx_t fft_in_data;
  fft_tag_t fft_in_tag;
  logic fft_out_valid;
  logic fft_out_first;
  logic fft_out_last;
  logic [FftIndexW-1:0] fft_out_index;
  fft_cplx_t fft_out_data;
  fft_tag_t fft_out_tag;
  logic fft_busy;
  logic nca_valid;
  nca_sample_t nca_sample;
  logic [NcaW-1:0] leak_power;

  bul_search_datapath u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .abort_i          (abort),
      .op_valid_i       (op_valid),
      .op_ready_o       (op_ready),
      .op_i             (op),
      .done_valid_o     (done_valid),
      .done_o           (done),
      .idle_o           (idle),
      .read_req_valid_o (read_req_valid),
      .read_req_ready_i (read_req_ready),
      .read_req_region_o(read_req_region),
      .read_req_offset_o(read_req_offset),
      .read_req_length_o(read_req_length),
      .read_valid_i     (read_valid),
      .read_ready_o     (read_ready),
      .read_sample_i    (read_sample),
      .read_last_i      (read_last),
      .fft_in_valid_o   (fft_in_valid),
      .fft_in_first_o   (fft_in_first),
      .fft_in_data_o    (fft_in_data),
      .fft_in_tag_o     (fft_in_tag),
      .fft_out_valid_i  (fft_out_valid),
      .fft_out_first_i  (fft_out_first),
      .fft_out_last_i   (fft_out_last),
      .fft_out_index_i  (fft_out_index),
      .fft_out_data_i   (fft_out_data),
      .fft_out_tag_i    (fft_out_tag),
      .nca_valid_o      (nca_valid),
      .nca_sample_o     (nca_sample),
      .leak_power_o     (leak_power)
  );

  bul_fft u_fft (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (fft_in_valid),
      .in_first_i (fft_in_first),
      .in_data_i  (fft_in_data),
      .in_tag_i   (fft_in_tag),
      .out_valid_o(fft_out_valid),
      .out_first_o(fft_out_first),
      .out_last_o (fft_out_last),
      .out_index_o(fft_out_index),
      .out_data_o (fft_out_data),
      .out_tag_o  (fft_out_tag),
      .busy_o     (fft_busy)
  );

  // Accumulator on the power samples, checked against the samples it saw
  logic nca_pass_valid;
  logic nca_pass_ready;
  // Only the frames of the one pass reach the accumulator, which asserts on
  // samples outside a pass
  logic nca_feed;
  int nca_frames_fed = 0;
  nca_pass_t nca_pass;
  logic nca_result_valid;
  nca_bin_result_t nca_result;
  logic nca_pass_done;
  logic nca_idle;

  bul_nca u_nca (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .abort_i       (abort),
      .pass_valid_i  (nca_pass_valid),
      .pass_ready_o  (nca_pass_ready),
      .pass_i        (nca_pass),
      .in_valid_i    (nca_valid && nca_feed),
      .in_sample_i   (nca_sample),
      .result_valid_o(nca_result_valid),
      .result_ready_i(1'b1),
      .result_o      (nca_result),
      .pass_done_o   (nca_pass_done),
      .idle_o        (nca_idle)
  );

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  int errors = 0;

  // ---------------------------------------------------------------------------
  // Capture: one PRN with a data-bit edge, 2-bit quantized
  // ---------------------------------------------------------------------------
  acq_sample_t region_mem[RegionSamples];
  bit ca_code[NumPrns][1023];

  function automatic void make_codes();
    int taps[32][2] = '{
        '{2, 6},
        '{3, 7},
        '{4, 8},
        '{5, 9},
        '{1, 9},
        '{2, 10},
        '{1, 8},
        '{2, 9},
        '{3, 10},
        '{2, 3},
        '{3, 4},
        '{5, 6},
        '{6, 7},
        '{7, 8},
        '{8, 9},
        '{9, 10},
        '{1, 4},
        '{2, 5},
        '{3, 6},
        '{4, 7},
        '{5, 8},
        '{6, 9},
        '{1, 3},
        '{4, 6},
        '{5, 7},
        '{6, 8},
        '{7, 9},
        '{8, 10},
        '{1, 6},
        '{2, 7},
        '{3, 8},
        '{4, 9}
    };
    for (int p = 0; p < NumPrns; p++) begin
      bit g1 [11];
      bit g2 [11];
      bit f1;
      bit f2;
      for (int i = 1; i <= 10; i++) begin
        g1[i] = 1;
        g2[i] = 1;
      end
      for (int c = 0; c < 1023; c++) begin
        ca_code[p][c] = g1[10] ^ g2[taps[p][0]] ^ g2[taps[p][1]];
        f1 = g1[3] ^ g1[10];
        f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
        for (int i = 10; i > 1; i--) begin
          g1[i] = g1[i-1];
          g2[i] = g2[i-1];
        end
        g1[1] = f1;
        g2[1] = f2;
      end
    end
  endfunction

  // Check the first ten chips against the octal values of the interface specification
  function automatic void check_codes();
    int octal[4] = '{'o1440, 'o1620, 'o1710, 'o1744};
    for (int p = 0; p < 4; p++) begin
      int first = 0;
      for (int c = 0; c < 10; c++) first = (first << 1) | ca_code[p][c];
      if (first != octal[p]) begin
        $display("TEST FAILED: PRN %0d first chips %o", p + 1, first);
        errors++;
      end
    end
  endfunction

  function automatic real gaussian();
    real u1 = (real'($urandom_range(1, 1 << 30))) / real'(1 << 30);
    real u2 = (real'($urandom_range(0, 1 << 30))) / real'(1 << 30);
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic acq_component_t quantize(real value);
    acq_component_t c;
    c.sign = value < 0.0;
    c.mag  = (value < 0.0 ? -value : value) > 1.0;
    return c;
  endfunction

  function automatic void make_capture();
    real amplitude = 0.7;
    for (int n = 0; n < RegionSamples; n++) begin
      real chips = (real'(n) - SignalDelay) * 1023.0 / 2048.0;
      int  chip = int'($floor(chips)) % 1023;
      real value;
      real phase;
      if (chip < 0) chip += 1023;
      value = ca_code[SignalPrn-1][chip] ? -amplitude : amplitude;
      if (n >= BitEdgeSample) value = -value;
      phase = 2.0 * Pi * SignalDoppler * real'(n) / SampleRate + 0.3;
      region_mem[n].i = quantize(value * $cos(phase) + gaussian());
      region_mem[n].q = quantize(value * $sin(phase) + gaussian());
    end
  endfunction

  // Noiseless strong signal at zero Doppler, periodic in the region
  function automatic void make_clean_capture(real angle);
    for (int n = 0; n < RegionSamples; n++) begin
      real chips = (real'(n) - SignalDelay) * 1023.0 / 2048.0;
      int  chip = int'($floor(chips)) % 1023;
      real value;
      if (chip < 0) chip += 1023;
      value = ca_code[SignalPrn-1][chip] ? -2.0 : 2.0;
      region_mem[n].i = quantize(value * $cos(angle));
      region_mem[n].q = quantize(value * $sin(angle));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Capture buffer read ports
  // ---------------------------------------------------------------------------
  int port_queue_offset[2][$];
  int port_queue_length[2][$];
  int port_position[2];
  int port_left[2];
  bit port_stall = 1;

  for (genvar p = 0; p < 2; p++) begin : gen_port
    always @(posedge clk) begin
      if (!rst_n) begin
        read_req_ready[p] <= 1'b0;
        read_valid[p] <= 1'b0;
        port_left[p] = 0;
        port_queue_offset[p].delete();
        port_queue_length[p].delete();
      end else begin
        if (read_req_valid[p] && read_req_ready[p]) begin
          port_queue_offset[p].push_back(int'(read_req_offset[p]));
          port_queue_length[p].push_back(int'(read_req_length[p]));
          if (read_req_region[p] != RegionW'(1)) begin
            $display("TEST FAILED: read request for region %0d", read_req_region[p]);
            errors++;
          end
        end
        if (read_valid[p] && read_ready[p]) begin
          port_left[p]--;
          port_position[p]++;
        end
        if (port_left[p] == 0 && port_queue_offset[p].size() != 0) begin
          port_position[p] = port_queue_offset[p].pop_front();
          port_left[p] = port_queue_length[p].pop_front();
        end
        read_req_ready[p] <= port_queue_offset[p].size() == 0 && port_left[p] <= 64 &&
            $urandom_range(
            0, 3
        ) != 0;
        if (port_left[p] != 0 && !(port_stall && $urandom_range(0, 15) == 0)) begin
          read_valid[p]  <= 1'b1;
          read_sample[p] <= capture_sample(port_position[p]);
          read_last[p]   <= port_left[p] == 1;
        end else begin
          read_valid[p] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model, written from the unit document
  // ---------------------------------------------------------------------------
  fft_model fft = new();

  typedef struct {
    int re[Points];
    int im[Points];
  } block_t;

  block_t model_sum[2][2];
  int model_sum_max[2][2];
  block_t model_spectrum[2];
  int model_spectrum_exponent[2];
  int model_spectrum_bits[2];
  block_t model_code[2];
  int model_code_exponent[2];
  int model_code_bits[2];

  nca_sample_t expected_nca[$];
  fft_tag_t expected_tag[$];
  int nca_checked = 0;
  int tags_checked = 0;
  bit check_nca = 1;

  function automatic int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int bit_count(longint value);
    int count = 0;
    while (value > 0) begin
      count++;
      value = value >> 1;
    end
    return count;
  endfunction

  function automatic int bitrev11(int p);
    int r = 0;
    for (int b = 0; b < 11; b++) r |= ((p >> b) & 1) << (10 - b);
    return r;
  endfunction

  function automatic int table_value(int p);
    return int'($floor(60.0 * $cos(2.0 * Pi * real'(p) / 64.0) + 0.5));
  endfunction

  // Strongest input of the specification: every sample at full scale and in
  // phase with a 250 Hz NCO, whose phase repeats its quadrant in every block,
  // so every block adds the largest mixed value to the same cells
  localparam real FullScaleHz = 250.0;
  localparam int FullScaleMix = 252;
  bit full_scale_capture = 0;
  int full_scale_edge = 0;
  bit [7:0] full_scale_signs = '0;

  function automatic acq_sample_t capture_sample(int position);
    acq_sample_t x;
    int p;
    int period;
    bit negative;
    if (!full_scale_capture) return region_mem[position%RegionSamples];
    p = (position >> 7) & 63;
    period = position < full_scale_edge ? 0 : 1 + (position - full_scale_edge) / 40960;
    if (period > 7) period = 7;
    negative = full_scale_signs[period];
    x.i.mag  = 1'b1;
    x.q.mag  = 1'b1;
    x.i.sign = (table_value(p) < 0) ^ negative;
    x.q.sign = (table_value((p - 16) & 63) < 0) ^ negative;
    return x;
  endfunction

  function automatic int component(acq_component_t c);
    int v = c.mag ? 3 : 1;
    return c.sign ? -v : v;
  endfunction

  function automatic int saturate16(int v);
    if (v > 32767) return 32767;
    if (v < -32767) return -32767;
    return v;
  endfunction

  function automatic void model_sum_op(dp_op_t o);
    int total = int'(o.k_ms) * Points;
    int limit = total + total / 2 + 4;
    int contrib_re[2][];
    int contrib_im[2][];
    longint frac = 64'h8000_0000;
    longint drift = longint'(o.code_drift);
    int next_cell = 0;
    int last_cell = 0;
    int edge_position = int'(o.bit_edge_ms) * Points + int'(o.bit_edge_sample);
    int last_word;
    for (int l = 0; l < 2; l++) begin
      contrib_re[l] = new[limit];
      contrib_im[l] = new[limit];
      foreach (contrib_re[l][m]) begin
        contrib_re[l][m] = 0;
        contrib_im[l][m] = 0;
      end
      model_sum_max[l][o.sum_bank] = 0;
    end
    for (int n = 0; n < total; n++) begin
      acq_sample_t x = capture_sample(int'(o.start_offset) + n);
      int target;
      int period;
      bit dropped = 0;
      if (n == 0) begin
        target = 0;
      end else begin
        longint a = frac + drift;
        longint slip = a >>> 32;
        frac = a - (slip <<< 32);
        if (slip == 1) dropped = 1;
        target = slip == -1 ? next_cell + 1 : next_cell;
      end
      period = n < edge_position ? 0 : 1 + (n - edge_position) / 40960;
      if (period > 7) period = 7;
      for (int l = 0; l < 2; l++) begin
        longint freq = longint'(l == 0 ? o.fine_freq0 : o.fine_freq1);
        longint phase = (longint'(n) * freq) & 64'hFFFF_FFFF;
        int p = int'(phase >> 26);
        int c = table_value(p);
        int s = table_value((p - 16) & 63);
        int xi = component(x.i);
        int xq = component(x.q);
        int yre = xi * c + xq * s;
        int yim = xq * c - xi * s;
        if (o.data_signs[period]) begin
          yre = -yre;
          yim = -yim;
        end
        if (!dropped) begin
          contrib_re[l][target] = yre;
          contrib_im[l][target] = yim;
        end
      end
      if (!dropped) begin
        next_cell = target + 1;
        last_cell = target;
      end
    end
    last_word = last_cell / 2;
    for (int g = 0; g <= last_word; g++) begin
      for (int l = 0; l < 2; l++) begin
        for (int h = 0; h < 2; h++) begin
          int a = (g % 1024) * 2 + h;
          int m = 2 * g + h;
          if (g < 1024) begin
            model_sum[l][o.sum_bank].re[a] = contrib_re[l][m];
            model_sum[l][o.sum_bank].im[a] = contrib_im[l][m];
          end else begin
            model_sum[l][o.sum_bank].re[a] =
                saturate16(model_sum[l][o.sum_bank].re[a] + contrib_re[l][m]);
            model_sum[l][o.sum_bank].im[a] =
                saturate16(model_sum[l][o.sum_bank].im[a] + contrib_im[l][m]);
          end
          if (abs_int(model_sum[l][o.sum_bank].re[a]) > model_sum_max[l][o.sum_bank])
            model_sum_max[l][o.sum_bank] = abs_int(model_sum[l][o.sum_bank].re[a]);
          if (abs_int(model_sum[l][o.sum_bank].im[a]) > model_sum_max[l][o.sum_bank])
            model_sum_max[l][o.sum_bank] = abs_int(model_sum[l][o.sum_bank].im[a]);
        end
      end
    end
    for (int g = last_word + 1; g < 1024; g++) begin
      for (int l = 0; l < 2; l++) begin
        for (int h = 0; h < 2; h++) begin
          model_sum[l][o.sum_bank].re[2*g+h] = 0;
          model_sum[l][o.sum_bank].im[2*g+h] = 0;
        end
      end
    end
  endfunction

  // Run a forward frame of the model and keep the spectrum by index
  function automatic void model_forward(input block_t x, input int mag_bits, input int exponent,
                                        output block_t y, output int out_exponent,
                                        output int out_bits, input bit conjugate);
    int out_re[Points];
    int out_im[Points];
    int largest = 0;
    fft.transform(x.re, x.im, 0, mag_bits, out_re, out_im);
    for (int p = 0; p < Points; p++) begin
      int k = bitrev11(p);
      y.re[k] = out_re[p];
      y.im[k] = conjugate ? -out_im[p] : out_im[p];
      if (abs_int(y.re[k]) > largest) largest = abs_int(y.re[k]);
      if (abs_int(y.im[k]) > largest) largest = abs_int(y.im[k]);
    end
    out_exponent = exponent + mag_bits - 3;
    out_bits = bit_count(largest);
  endfunction

  function automatic void model_code_op(dp_op_t o);
    block_t   x;
    fft_tag_t t;
    for (int n = 0; n < Points; n++) begin
      x.re[n] = ca_code[o.prn][(n*1023)/2048] ? -1 : 1;
      x.im[n] = 0;
    end
    t = '0;
    t.mag_bits = 4'd1;
    expected_tag.push_back(t);
    model_forward(x, 1, 0, model_code[o.code_bank], model_code_exponent[o.code_bank],
                  model_code_bits[o.code_bank], 1);
  endfunction

  function automatic void model_forward_op(dp_op_t o);
    fft_tag_t t;
    int m = bit_count(model_sum_max[o.sum_lane][o.sum_bank]);
    t = '0;
    t.mag_bits = 4'(m);
    expected_tag.push_back(t);
    model_forward(model_sum[o.sum_lane][o.sum_bank], m, 0, model_spectrum[o.spectrum_bank],
                  model_spectrum_exponent[o.spectrum_bank], model_spectrum_bits[o.spectrum_bank],
                  0);
  endfunction

  // Replica frame at a start phase in 1/2,048 chip, stored unconjugated as a spectrum
  function automatic void model_replica_op(dp_op_t o);
    block_t   x;
    fft_tag_t t;
    for (int n = 0; n < Points; n++) begin
      int position = (int'(o.replica_phase) + 1023 * n) % 2095104;
      x.re[n] = ca_code[o.prn][position/2048] ? -1 : 1;
      x.im[n] = 0;
    end
    t = '0;
    t.mag_bits = 4'd1;
    expected_tag.push_back(t);
    model_forward(x, 1, 0, model_spectrum[o.spectrum_bank],
                  model_spectrum_exponent[o.spectrum_bank], model_spectrum_bits[o.spectrum_bank],
                  0);
  endfunction

  function automatic longint round_half_up(longint v, int h);
    if (h == 0) return v;
    return (v + (64'sd1 <<< (h - 1))) >>> h;
  endfunction

  int expected_leak[$];
  int leak_checked = 0;
  int product_bits_seen[16];

  // Power scale of a coherent length, from the formula of the datapath document
  localparam longint NoiseConstant = 200613;
  function automatic power_scale_t model_power_scale(int k);
    power_scale_t scale = '0;
    for (int s = 25; s < 64; s++) begin
      longint divisor = NoiseConstant * longint'(k);
      longint mult = ((64'sd1 <<< (s - 24)) + divisor) / (2 * divisor);
      if (mult >= 128) begin
        scale.mult  = 8'(mult);
        scale.shift = 6'(s);
        return scale;
      end
    end
    return scale;
  endfunction

  // Largest unclipped power and the clipped samples of each bin slot, from the model
  longint model_best_value[64];
  int model_clipped[64];
  longint model_old_scale_best[64];

  function automatic void model_inverse_op(dp_op_t o);
    int in_re[Points];
    int in_im[Points];
    int out_re[Points];
    int out_im[Points];
    int q = model_spectrum_bits[o.spectrum_bank] + model_code_bits[o.code_bank] + 1;
    int h = q > 14 ? q - 14 : 0;
    int largest = 0;
    int m;
    int e_in = model_spectrum_exponent[o.spectrum_bank] + model_code_exponent[o.code_bank] + h;
    int e;
    int r;
    int mult;
    fft_tag_t t;
    block_t s = model_spectrum[o.spectrum_bank];
    block_t c = model_code[o.code_bank];
    for (int n = 0; n < Points; n++) begin
      int j = (n - int'(o.rotate_bins) + Points) % Points;
      longint pre = longint'(s.re[j]) * c.re[n] - longint'(s.im[j]) * c.im[n];
      longint pim = longint'(s.re[j]) * c.im[n] + longint'(s.im[j]) * c.re[n];
      in_re[n] = int'(round_half_up(pre, h));
      in_im[n] = int'(round_half_up(pim, h));
      if (abs_int(in_re[n]) > largest) largest = abs_int(in_re[n]);
      if (abs_int(in_im[n]) > largest) largest = abs_int(in_im[n]);
    end
    if (largest > 16384) begin
      $display("TEST FAILED: model product %0d beyond the stored bound", largest);
      errors++;
    end
    m = bit_count(largest);
    e = e_in + m - 3;
    if (o.kind == DpOpLeak) begin
      mult = 128;
      r = 29 - 2 * e;
    end else begin
      mult = int'(o.power_scale.mult);
      r = int'(o.power_scale.shift) - 2 * e;
    end
    product_bits_seen[m]++;
    t = '0;
    t.inverse = 1'b1;
    t.mag_bits = 4'(m);
    t.exponent = 8'(e_in);
    expected_tag.push_back(t);
    fft.transform(in_re, in_im, 1, m, out_re, out_im);
    for (int p = 0; p < Points; p++) begin
      nca_sample_t x;
      longint power = longint'(out_re[p]) * out_re[p] + longint'(out_im[p]) * out_im[p];
      longint product = power * mult;
      longint scaled;
      longint old_scale;
      bit clipped;
      if (r >= 1) begin
        scaled = r >= 45 ? 0 : (product + (64'sd1 <<< (r - 1))) >>> r;
      end else begin
        scaled = -r >= 20 ? (product != 0 ? 64'sd1 <<< 40 : 0) : product <<< (-r);
      end
      clipped = scaled > 24'hFF_FFFF;
      if (clipped) scaled = 24'hFF_FFFF;

      // Keep the power on the fixed scale 2^(2e - 42) too, for the strong-input checks
      if (42 - 2 * e >= 0) old_scale = 42 - 2 * e > 62 ? 0 : power >>> (42 - 2 * e);
      else old_scale = 2 * e - 42 > 30 ? 64'sd1 <<< 62 : power <<< (2 * e - 42);
      if (o.kind == DpOpInverse) begin
        if (clipped) model_clipped[o.bin_slot]++;
        else if (scaled > model_best_value[o.bin_slot]) model_best_value[o.bin_slot] = scaled;
        if (old_scale > model_old_scale_best[o.bin_slot])
          model_old_scale_best[o.bin_slot] = old_scale;
      end
      if (o.kind == DpOpLeak) begin
        if ((bitrev11(p) + int'(o.cell_offset)) % Points == 0)
          expected_leak.push_back(int'(scaled));
        continue;
      end
      x.bin_slot = o.bin_slot;
      x.code_cell = 11'((bitrev11(p) + int'(o.cell_offset)) % Points);
      x.power = 24'(scaled);
      x.clipped = clipped;
      x.first_block = o.first_block;
      x.last_block = o.last_block;
      x.frame_last = p == Points - 1;
      x.power_scale = o.power_scale;
      x.generation = o.generation;
      expected_nca.push_back(x);
    end
  endfunction

  // Compare the sum memory with the model
  task automatic check_sum_bank(int bank);
    int bad = 0;
    for (int l = 0; l < 2; l++) begin
      for (int w = 0; w < 1024; w++) begin
        logic [63:0] word;
        case ({
          l[0], bank[0]
        })
          2'b00:   word = u_dut.u_sum_store.gen_lane[0].gen_bank[0].u_ram.mem_q[w];
          2'b01:   word = u_dut.u_sum_store.gen_lane[0].gen_bank[1].u_ram.mem_q[w];
          2'b10:   word = u_dut.u_sum_store.gen_lane[1].gen_bank[0].u_ram.mem_q[w];
          default: word = u_dut.u_sum_store.gen_lane[1].gen_bank[1].u_ram.mem_q[w];
        endcase
        for (int h = 0; h < 2; h++) begin
          int re = int'($signed(word[32*h+:16]));
          int im = int'($signed(word[32*h+16+:16]));
          if (re != model_sum[l][bank].re[2*w+h] || im != model_sum[l][bank].im[2*w+h]) begin
            if (bad < 5) begin
              $display("TEST FAILED: lane %0d bank %0d cell %0d got (%0d,%0d) expected (%0d,%0d)",
                       l, bank, 2 * w + h, re, im, model_sum[l][bank].re[2*w+h],
                       model_sum[l][bank].im[2*w+h]);
            end
            bad++;
          end
        end
      end
    end
    if (bad != 0) errors++;
    else $display("[%0d] sum bank %0d matches the model in both lanes", cycle, bank);
  endtask

  // Check the frame tags and every power sample
  always @(posedge clk) begin
    if (rst_n && fft_in_valid && fft_in_first) begin
      if (expected_tag.size() == 0) begin
        $display("TEST FAILED: unexpected FFT frame");
        errors++;
      end else begin
        fft_tag_t e;
        e = expected_tag.pop_front();
        if (fft_in_tag.inverse != e.inverse || fft_in_tag.mag_bits != e.mag_bits ||
            fft_in_tag.exponent != e.exponent) begin
          $display("TEST FAILED: frame tag inverse %0d mag %0d exp %0d, expected %0d %0d %0d",
                   fft_in_tag.inverse, fft_in_tag.mag_bits, int'(fft_in_tag.exponent), e.inverse,
                   e.mag_bits, int'(e.exponent));
          $display(
              "  datapath banks: spectrum bits %0d %0d exp %0d %0d, code bits %0d %0d exp %0d %0d",
              u_dut.spectrum_bits[0], u_dut.spectrum_bits[1], int'(u_dut.spectrum_exponent[0]),
              int'(u_dut.spectrum_exponent[1]), u_dut.code_bits[0], u_dut.code_bits[1],
              int'(u_dut.code_exponent[0]), int'(u_dut.code_exponent[1]));
          errors++;
        end
        tags_checked++;
      end
    end
    if (rst_n && nca_valid) begin
      if (!check_nca) begin
      end else if (expected_nca.size() == 0) begin
        $display("TEST FAILED: unexpected power sample");
        errors++;
      end else begin
        nca_sample_t e;
        e = expected_nca.pop_front();
        if (nca_sample !== e) begin
          if (errors < 20) begin
            $display("TEST FAILED: power sample cell %0d power %0d, expected cell %0d power %0d",
                     nca_sample.code_cell, nca_sample.power, e.code_cell, e.power);
          end
          errors++;
        end
        nca_checked++;
      end
    end
  end

  // Expected bin results from the power samples of the pass
  localparam int PassBins = 4;
  localparam int PassLog2 = 9;
  localparam int PassWindowStart = 545;
  localparam int PassFactor = 600;
  bit pass_collect = 0;
  assign nca_feed = pass_collect && nca_frames_fed < PassBins;
  always @(posedge clk) begin
    if (nca_valid && nca_feed && nca_sample.frame_last) nca_frames_fed <= nca_frames_fed + 1;
  end
  longint pass_sum[PassBins];
  peak_t pass_peaks[PassBins][4];
  nca_bin_result_t pass_results[$];
  int pass_done_seen = 0;
  power_scale_t pass_last_scale;
  logic [GenW-1:0] pass_last_generation;

  always @(posedge clk) begin
    if (rst_n && nca_valid && pass_collect && int'(nca_sample.bin_slot) < PassBins) begin
      int b;
      int v;
      int pos;
      b   = int'(nca_sample.bin_slot);
      v   = (int'(nca_sample.code_cell) - PassWindowStart + Points) % Points;
      pos = 4;
      // Every sample counts in the floor, in the window or not
      pass_sum[b] += nca_sample.power;
      if (v < (1 << PassLog2)) begin
        for (int i = 3; i >= 0; i--) if (nca_sample.power > pass_peaks[b][i].power) pos = i;
        if (pos < 4) begin
          for (int i = 3; i > pos; i--) pass_peaks[b][i] = pass_peaks[b][i-1];
          pass_peaks[b][pos] = '{code_cell: nca_sample.code_cell, power: nca_sample.power};
        end
      end
    end
    if (rst_n && nca_valid && nca_feed && nca_sample.frame_last) begin
      pass_last_scale = nca_sample.power_scale;
      pass_last_generation = nca_sample.generation;
    end
    if (rst_n && nca_result_valid) pass_results.push_back(nca_result);
    if (rst_n && nca_pass_done) pass_done_seen++;
  end

  task automatic check_pass_results();
    longint total = 0;
    longint floor_value;
    for (int b = 0; b < PassBins; b++) total += pass_sum[b];
    floor_value = total / longint'(PassBins * Points);
    if (pass_results.size() != PassBins || pass_done_seen != 1) begin
      $display("TEST FAILED: %0d bin results and %0d pass_done pulses from the accumulator",
               pass_results.size(), pass_done_seen);
      errors++;
      return;
    end
    foreach (pass_results[k]) begin
      nca_bin_result_t r = pass_results[k];
      int b = int'(r.bin_slot);
      bit ok = r.floor == 32'(floor_value) &&
          r.threshold == 32'((floor_value * PassFactor) >> 8) && !r.saturated &&
          r.power_scale == pass_last_scale && r.generation == pass_last_generation;
      for (int i = 0; i < 4; i++) ok &= r.peaks[i] == pass_peaks[b][i];
      $display("  accumulator bin %0d: floor %0d, threshold %0d, peak %0d at cell %0d", b, r.floor,
               r.threshold, r.peaks[0].power, r.peaks[0].code_cell);
      if (!ok) begin
        $display("TEST FAILED: accumulator result of bin %0d differs from its power samples", b);
        errors++;
      end
    end
  endtask

  // Find the strongest power sample of each bin and count the clipped ones
  int best_power[64];
  int best_cell[64];
  int seen_clipped[64];
  always @(posedge clk) begin
    if (rst_n && nca_valid && nca_sample.clipped) seen_clipped[nca_sample.bin_slot]++;
    if (rst_n && nca_valid && int'(nca_sample.power) > best_power[nca_sample.bin_slot]) begin
      best_power[nca_sample.bin_slot] = int'(nca_sample.power);
      best_cell[nca_sample.bin_slot]  = int'(nca_sample.code_cell);
    end
  end

  // Count the clocks in which both summing units run and a Sum waits for a Forward
  int both_units_busy = 0;
  int sum_held_by_forward = 0;
  always @(posedge clk) begin
    if (rst_n && u_dut.unit_busy == 2'b11) both_units_busy++;
    if (rst_n && u_dut.sum_full_q[0] &&
        u_dut.forward_pending_q[u_dut.sum_queue_q[0].sum_bank] != '0) begin
      sum_held_by_forward++;
    end
  end

  // Clock of the last accepted frame operation and of the next frame start
  int frame_accept_cycle = 0;
  int frame_start_cycle = 0;
  always @(posedge clk) begin
    if (rst_n && op_valid && op_ready && op.kind != DpOpSum) frame_accept_cycle <= cycle;
    if (rst_n && fft_in_valid && fft_in_first) frame_start_cycle <= cycle;
  end

  task automatic check_start_latency(string name, int expected);
    int latency = frame_start_cycle - frame_accept_cycle;
    $display("[%0d] %s on an idle frame engine: first FFT input %0d clocks after acceptance",
             cycle, name, latency);
    if (latency != expected) begin
      $display("TEST FAILED: %s start latency %0d, expected %0d", name, latency, expected);
      errors++;
    end
  endtask

  // No port takes or offers a transfer in reset
  int reset_checks = 0;
  always @(negedge clk) begin
    if (!rst_n && cycle > 0) begin
      reset_checks++;
      if (op_ready || read_req_valid != '0 || read_ready != '0 || fft_in_valid || nca_valid ||
          done_valid) begin
        $display("TEST FAILED: port active in reset at cycle %0d", cycle);
        errors++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------
  int done_count[8];
  int issued_count[8];
  int sum_done_bank[2];
  always @(posedge clk) begin
    if (rst_n && done_valid && done.kind == DpOpLeak) begin
      if (expected_leak.size() == 0) begin
        $display("TEST FAILED: unexpected leakage result");
        errors++;
      end else begin
        int e;
        e = expected_leak.pop_front();
        $display("  leakage power %0d, expected %0d", leak_power, e);
        if (int'(leak_power) != e) begin
          $display("TEST FAILED: leakage power %0d, expected %0d", leak_power, e);
          errors++;
        end
        leak_checked++;
      end
    end
    if (rst_n && done_valid) begin
      done_count[done.kind]++;
      if (done.kind == DpOpSum) sum_done_bank[done.sum_bank]++;
    end
  end

  task automatic issue(dp_op_t o);
    case (o.kind)
      DpOpSum: model_sum_op(o);
      DpOpCode: model_code_op(o);
      DpOpForward: model_forward_op(o);
      DpOpInverse: model_inverse_op(o);
      DpOpReplica: model_replica_op(o);
      DpOpLeak: model_inverse_op(o);
      default: ;
    endcase
    @(negedge clk);
    op = o;
    op_valid = 1'b1;
    #1;
    while (!op_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    op_valid = 1'b0;
    issued_count[o.kind]++;
  endtask

  task automatic wait_done(dp_op_kind_e kind, int count);
    int guard = 0;
    while (done_count[kind] < count) begin
      @(posedge clk);
      guard++;
      if (guard > 500000) begin
        $display("TEST FAILED: %s done %0d of %0d never came", kind.name(), done_count[kind],
                 count);
        $finish;
      end
    end
  endtask

  // Sums on the two ports can finish in either order, so wait per bank
  task automatic wait_sum_bank(int bank, int count);
    int guard = 0;
    while (sum_done_bank[bank] < count) begin
      @(posedge clk);
      guard++;
      if (guard > 500000) begin
        $display("TEST FAILED: Sum done on bank %0d never came", bank);
        $finish;
      end
    end
  endtask

  task automatic full_scale_sum(int k, int bank, int signs, int edge_ms, int edge_sample,
                                bit aligned = 1);
    int done_before = sum_done_bank[bank];
    $display("[%0d] full-scale Sum, K = %0d, data signs %b, first edge at %0d ms + %0d", cycle, k,
             signs[7:0], edge_ms, edge_sample);
    issue(sum_op(0, 0, k, bank, FullScaleHz, FullScaleHz, 0.0, signs, edge_ms, edge_sample));
    wait_sum_bank(bank, done_before + 1);
    check_sum_bank(bank);
    for (int l = 0; l < 2; l++) begin
      int out_of_phase = 0;
      // Count the cells whose real part is not K times the in-phase value
      for (int c = 0; c < Points; c++) begin
        int p = (c >> 7) & 63;
        int in_phase = 3 * (abs_int(table_value(p)) + abs_int(table_value((p - 16) & 63)));
        if (model_sum[l][bank].re[c] != k * in_phase) out_of_phase++;
      end
      $display(
          "[%0d]   lane %0d largest component %0d, unsaturated bound %0d, %0d cells out of phase",
          cycle, l, model_sum_max[l][bank], FullScaleMix * k, out_of_phase);
      if (aligned && (model_sum_max[l][bank] != FullScaleMix * k || out_of_phase != 0)) begin
        $display("TEST FAILED: full-scale sum of lane %0d is %0d, not %0d, or not in phase", l,
                 model_sum_max[l][bank], FullScaleMix * k);
        errors++;
      end
      if (!aligned && out_of_phase == 0) begin
        $display("TEST FAILED: an edge one sample early leaves lane %0d in phase", l);
        errors++;
      end
    end
  endtask

  // One sum, code, forward and inverse frame of the capture into bin slot slot
  task automatic strong_pass(int slot, int k);
    issue(sum_op(0, 0, k, 0, 0.0, 1000.0, 0.0, 0, 0, 0));
    wait_sum_bank(0, sum_done_bank[0] + 1);
    check_sum_bank(0);
    issue(frame_op(DpOpCode, 0, 0, 0, 0, 0, 0, 0));
    issue(frame_op(DpOpForward, 0, 0, 0, 0, 0, 0, 0));
    wait_done(DpOpForward, issued_count[DpOpForward]);
    issue(frame_op(DpOpInverse, 0, 0, 0, 0, 0, slot, 0));
    wait_all_done();
  endtask

  task automatic wait_all_done();
    for (int k = 0; k < 6; k++) wait_done(dp_op_kind_e'(k), issued_count[k]);
  endtask

  function automatic dp_op_t replica_op(int prn, int phase, int spectrum_bank);
    dp_op_t o = '0;
    o.kind = DpOpReplica;
    o.prn = 5'(prn - 1);
    o.replica_phase = ReplicaPhaseW'(phase);
    o.spectrum_bank = spectrum_bank[0];
    return o;
  endfunction

  function automatic dp_op_t leak_op(int prn, int spectrum_bank, int code_bank, int rotate,
                                     int peak_cell);
    dp_op_t o = '0;
    o.kind = DpOpLeak;
    o.prn = 5'(prn - 1);
    o.spectrum_bank = spectrum_bank[0];
    o.code_bank = code_bank[0];
    o.rotate_bins = 6'(rotate);
    o.cell_offset = 11'((Points - peak_cell) % Points);
    return o;
  endfunction

  function automatic dp_op_t sum_op(int port, int start, int k, int bank, real f0, real f1,
                                    real drift, int signs, int edge_ms, int edge_sample);
    dp_op_t o = '0;
    o.kind = DpOpSum;
    o.read_port = port[0];
    o.region = 2'd1;
    o.start_offset = 18'(start);
    o.k_ms = 8'(k);
    o.sum_bank = bank[0];
    o.fine_freq0 = 32'($rtoi(f0 / SampleRate * 4294967296.0));
    o.fine_freq1 = 32'($rtoi(f1 / SampleRate * 4294967296.0));
    o.code_drift = 32'($rtoi(drift * 4294967296.0));
    o.data_signs = 8'(signs);
    o.bit_edge_ms = 5'(edge_ms);
    o.bit_edge_sample = 11'(edge_sample);
    return o;
  endfunction

  int scale_k = 4;

  logic [GenW-1:0] frame_generation = 16'h5a00;

  function automatic dp_op_t frame_op(dp_op_kind_e kind, int lane, int sum_bank, int spectrum_bank,
                                      int code_bank, int rotate, int slot, int offset);
    dp_op_t o = '0;
    o.kind = kind;
    o.prn = 5'(SignalPrn - 1);
    o.sum_lane = lane[0];
    o.sum_bank = sum_bank[0];
    o.spectrum_bank = spectrum_bank[0];
    o.code_bank = code_bank[0];
    o.rotate_bins = 6'(rotate);
    o.bin_slot = 6'(slot);
    o.cell_offset = 11'(offset);
    o.first_block = 1'b1;
    o.last_block = 1'b1;
    if (kind == DpOpInverse) begin
      // Every inverse frame gets its own tag, so frames back to back show
      // whether each sample leaves with the tag of its own frame
      o.power_scale = model_power_scale(scale_k);
      o.generation = frame_generation;
      frame_generation = frame_generation + 16'd1;
    end
    return o;
  endfunction

  // Benchmark-shaped sequence: pairs of fine steps, two forward and six inverse frames each
  int busy_cycles = 0;
  int busy_window = 0;
  bit busy_measure = 0;
  always @(posedge clk) begin
    if (busy_measure) begin
      busy_window++;
      if (fft_in_valid) busy_cycles++;
    end
  end

  task automatic run_benchmark(int pairs);
    int sum_issued = 0;
    int forward_issued = 0;
    int hypothesis = 0;
    int base_bank[2] = '{sum_done_bank[0], sum_done_bank[1]};
    int base_forward = issued_count[DpOpForward];
    int start_cycle;
    $display("[%0d] benchmark sequence: %0d Sums of 4 ms, %0d frames", cycle, pairs, 8 * pairs);
    issue(sum_op(0, 0, 4, 0, 300.0, 425.0, 0.0, 0, 0, 0));
    issue(sum_op(1, 0, 4, 1, 550.0, 675.0, 0.0, 0, 0, 0));
    sum_issued = 2;
    wait_sum_bank(0, base_bank[0] + 1);
    busy_measure = 1;
    for (int p = 0; p < pairs; p++) begin
      wait_sum_bank(p % 2, base_bank[p%2] + p / 2 + 1);
      for (int l = 0; l < 2; l++) begin
        issue(frame_op(DpOpForward, l, p % 2, hypothesis % 2, 0, 0, 0, 0));
        forward_issued++;
        if (hypothesis > 0) begin
          wait_done(DpOpForward, base_forward + hypothesis);
          for (int r = -1; r <= 1; r++) begin
            issue(frame_op(DpOpInverse, 0, 0, (hypothesis - 1) % 2, 0, r, 0, 0));
          end
        end
        hypothesis++;
      end
      if (sum_issued < pairs) begin
        issue(sum_op(
              sum_issued % 2,
              4 * Points * (sum_issued / 2),
              4,
              sum_issued % 2,
              300.0 + 250.0 * (sum_issued % 2),
              425.0 + 250.0 * (sum_issued % 2),
              0.0,
              0,
              0,
              0
              ));
        sum_issued++;
      end
    end
    wait_done(DpOpForward, base_forward + hypothesis);
    for (int r = -1; r <= 1; r++) begin
      issue(frame_op(DpOpInverse, 0, 0, (hypothesis - 1) % 2, 0, r, 0, 0));
    end
    @(posedge clk);
    while (fft_in_valid) @(posedge clk);
    busy_measure = 0;
    wait_all_done();
    $display("[%0d] FFT input busy %0d of %0d cycles (%0.1f%%) from the first to the last frame",
             cycle, busy_cycles, busy_window, 100.0 * real'(busy_cycles) / real'(busy_window));
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int expected_cell;
    abort = 1'b0;
    nca_pass_valid = 1'b0;
    nca_pass = '0;
    foreach (pass_sum[b]) begin
      pass_sum[b] = 0;
      for (int i = 0; i < 4; i++) pass_peaks[b][i] = '0;
    end
    op_valid = 1'b0;
    op = '0;
    rst_n = 1'b0;
    make_codes();
    check_codes();
    make_capture();
    $display("[%0d] capture ready: PRN %0d, delay %0.1f samples, Doppler %0.0f Hz", cycle,
             SignalPrn, SignalDelay, SignalDoppler);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!idle) begin
      $display("TEST FAILED: not idle after reset");
      errors++;
    end

    // Code spectrum and two concurrent Sums, one per read port
    $display("[%0d] code frame and two Sums on both read ports", cycle);
    issue(frame_op(DpOpCode, 0, 0, 0, 0, 0, 0, 0));
    issue(sum_op(0, 0, 4, 0, 300.0, 425.0, 1.2 / 8192.0, 2, 2, 1000));
    issue(sum_op(1, 3 * Points, 1, 1, 1300.0, 2300.0, 2.6 / 2048.0, 0, 0, 0));
    wait_done(DpOpSum, 2);
    check_sum_bank(0);
    check_sum_bank(1);
    wait_done(DpOpCode, 1);

    // Forward frames of both lanes, then inverse frames around the signal bin
    $display("[%0d] forward and inverse frames", cycle);
    issue(frame_op(DpOpForward, 0, 0, 0, 0, 0, 0, 0));
    issue(frame_op(DpOpForward, 1, 1, 1, 0, 0, 0, 0));
    wait_done(DpOpForward, 2);
    @(negedge clk);
    nca_pass = '{
        num_bins: 7'(PassBins),
        cells_log2: 4'(PassLog2),
        window_start: 11'(PassWindowStart),
        threshold_factor: 16'(PassFactor)
    };
    nca_pass_valid = 1'b1;
    pass_collect = 1;
    @(negedge clk);
    nca_pass_valid = 1'b0;
    for (int r = -3; r <= 0; r++) begin
      issue(frame_op(DpOpInverse, 0, 0, 0, 0, r, r + 3, 100));
    end
    issue(frame_op(DpOpInverse, 0, 0, 1, 0, -1, 8, 0));
    wait_all_done();
    $display("[%0d] %0d power samples and %0d frame tags match the model", cycle, nca_checked,
             tags_checked);
    pass_collect = 0;
    repeat (2) @(posedge clk);
    while (!nca_idle) @(posedge clk);
    check_pass_results();
    if (pass_results.size() == PassBins && (pass_results[1].peaks[0].code_cell < 11'd800 ||
                                            pass_results[1].peaks[0].code_cell > 11'd802)) begin
      $display("TEST FAILED: accumulator peak of rotate -2 not at the signal cell");
      errors++;
    end

    // Expect the peak at rotate -2 (300 Hz - 2300 Hz) and the code delay plus the offset
    expected_cell = (701 + 100) % Points;
    for (int b = 0; b < 4; b++) begin
      $display("  rotate %0d: best power %0d at cell %0d", b - 3, best_power[b], best_cell[b]);
    end
    if (best_power[1] <= 4 * best_power[0] || best_power[1] <= 4 * best_power[3] ||
        (best_cell[1] - expected_cell) > 1 || (expected_cell - best_cell[1]) > 1) begin
      $display("TEST FAILED: peak not at rotate -2 and cell %0d", expected_cell);
      errors++;
    end

    // FFT busy on a benchmark-shaped sequence
    run_benchmark(6);
    if (busy_cycles * 10 < busy_window * 9) begin
      $display("TEST FAILED: FFT busy below 90%%");
      errors++;
    end

    // Abort in mid-traffic, then work again
    $display("[%0d] abort during a Sum and frames", cycle);
    check_nca = 0;
    issue(sum_op(0, 0, 8, 0, 300.0, 425.0, 0.0, 0, 0, 0));
    issue(frame_op(DpOpCode, 0, 0, 0, 1, 0, 0, 0));
    issue(frame_op(DpOpForward, 0, 1, 1, 0, 0, 0, 0));
    repeat (3000) @(posedge clk);
    if (!(u_dut.u_feed.feeding_q && u_dut.u_feed.kind_q == DpOpForward)) begin
      $display("TEST FAILED: abort does not meet a Forward frame");
      errors++;
    end
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    begin
      int waited;
      waited = 0;
      while (!idle) begin
        @(posedge clk);
        waited++;
        if (waited > 8192) begin
          $display("TEST FAILED: idle_o not high within 8,192 clocks of abort");
          errors++;
          break;
        end
      end
      $display("[%0d] idle %0d clocks after abort", cycle, waited);
    end
    expected_nca.delete();
    expected_tag.delete();
    repeat (5000) @(posedge clk);
    for (int k = 0; k < 8; k++) issued_count[k] = done_count[k];
    check_nca = 1;
    issue(frame_op(DpOpCode, 0, 0, 0, 0, 0, 0, 0));
    issue(sum_op(1, Points, 2, 1, 300.0, 425.0, -1.7 / 4096.0, 0, 0, 0));
    wait_done(DpOpSum, issued_count[DpOpSum]);
    check_sum_bank(1);
    issue(frame_op(DpOpForward, 0, 1, 0, 0, 0, 0, 0));
    wait_done(DpOpForward, issued_count[DpOpForward]);
    issue(frame_op(DpOpInverse, 0, 0, 0, 0, -2, 5, 7));
    wait_all_done();

    // Abort while an Inverse is fed, before the end of its first product macro,
    // and the next one has its products formed
    $display("[%0d] abort during an Inverse feed", cycle);
    check_nca = 0;
    issue(frame_op(DpOpInverse, 0, 0, 0, 0, -1, 5, 7));
    issue(frame_op(DpOpInverse, 0, 0, 0, 0, 0, 5, 7));
    issue(frame_op(DpOpInverse, 0, 0, 0, 0, 1, 5, 7));
    while (!(u_dut.u_feed.feeding_q && u_dut.u_feed.kind_q == DpOpInverse &&
             u_dut.u_feed.index_q == 11'd500)) begin
      @(posedge clk);
    end
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    begin
      int waited;
      waited = 0;
      while (!idle) begin
        @(posedge clk);
        waited++;
        if (waited > 8192) begin
          $display("TEST FAILED: idle_o not high within 8,192 clocks of abort");
          errors++;
          break;
        end
      end
      $display("[%0d] idle %0d clocks after abort", cycle, waited);
    end
    expected_nca.delete();
    expected_tag.delete();
    repeat (5000) @(posedge clk);
    for (int k = 0; k < 8; k++) issued_count[k] = done_count[k];
    check_nca = 1;
    issue(frame_op(DpOpCode, 0, 0, 0, 0, 0, 0, 0));
    issue(sum_op(1, Points, 2, 1, 300.0, 425.0, -1.7 / 4096.0, 0, 0, 0));
    wait_done(DpOpSum, issued_count[DpOpSum]);
    check_sum_bank(1);
    issue(frame_op(DpOpForward, 0, 1, 0, 0, 0, 0, 0));
    wait_done(DpOpForward, issued_count[DpOpForward]);
    issue(frame_op(DpOpInverse, 0, 0, 0, 0, -2, 5, 7));
    issue(frame_op(DpOpInverse, 0, 0, 0, 0, 2, 6, 7));
    wait_all_done();

    // A noiseless signal with components 3 and 1 at K = 128 stays below the
    // limit on its own scale, and would clip on the fixed scale 2^(2e - 42)
    $display("[%0d] strong input: noiseless signal, K = 128 ms on its own scale", cycle);
    make_clean_capture(0.3);
    port_stall = 0;
    scale_k = 128;
    strong_pass(10, 128);
    $display("  peak %0d, model %0d, %0d clipped, on the fixed scale %0d", best_power[10],
             model_best_value[10], model_clipped[10], model_old_scale_best[10]);
    if (model_clipped[10] != 0 || seen_clipped[10] != 0 || best_power[10] < (1 << 22) ||
        model_old_scale_best[10] <= 24'hFF_FFFF) begin
      $display("TEST FAILED: the strong input clipped on its scale or fits the fixed scale");
      errors++;
    end

    // Every component at magnitude 3 stays below the limit on the scale of
    // K = 128, and clips and flags it on the scale of K = 64
    $display("[%0d] strong input: every component at magnitude 3, K = 128 ms", cycle);
    make_clean_capture(0.785398);
    strong_pass(12, 128);
    $display("  peak %0d, %0d clipped samples, model %0d", best_power[12], seen_clipped[12],
             model_clipped[12]);
    if (model_clipped[12] != 0 || seen_clipped[12] != 0 || best_power[12] < (1 << 23)) begin
      $display("TEST FAILED: the full-scale input clipped on its own scale");
      errors++;
    end
    $display("[%0d] strong input: every component at magnitude 3, K = 128 ms on the scale of 64",
             cycle);
    scale_k = 64;
    strong_pass(11, 128);
    $display("  peak %0d, %0d clipped samples, model %0d", best_power[11], seen_clipped[11],
             model_clipped[11]);
    if (model_clipped[11] == 0 || seen_clipped[11] != model_clipped[11] ||
        best_power[11] != 24'hFF_FFFF) begin
      $display("TEST FAILED: the full-scale input did not clip and flag as the model does");
      errors++;
    end

    // Saturate the sums and the power with a noiseless signal over a span
    // longer than the buffer, which the testbench region repeats. K = 183 is
    // the first K whose sum of 180 per block passes 32,767. The scale of K = 64
    // makes the power clip as well.
    $display("[%0d] saturation: noiseless signal, K = 183 ms", cycle);
    make_clean_capture(0.3);
    issue(sum_op(0, 0, 183, 0, 0.0, 1000.0, 0.0, 0, 0, 0));
    wait_sum_bank(0, sum_done_bank[0] + 1);
    check_sum_bank(0);
    if (model_sum_max[0][0] != 32767) begin
      $display("TEST FAILED: the sums did not saturate");
      errors++;
    end
    issue(frame_op(DpOpCode, 0, 0, 0, 0, 0, 0, 0));
    issue(frame_op(DpOpForward, 0, 0, 0, 0, 0, 0, 0));
    wait_done(DpOpForward, issued_count[DpOpForward]);
    issue(frame_op(DpOpInverse, 0, 0, 0, 0, 0, 9, 0));
    wait_all_done();
    $display("  strongest power %0d at cell %0d", best_power[9], best_cell[9]);
    if (best_power[9] != 24'hFF_FFFF || seen_clipped[9] == 0) begin
      $display("TEST FAILED: the power did not saturate");
      errors++;
    end
    port_stall = 1;
    scale_k = 4;
    make_capture();

    // Leakage passes: a replica against its own code, then against another PRN's code
    $display("[%0d] leakage passes", cycle);
    begin
      int accepted_at;
      int leak_busy_start;
      int leak_busy_window;
      issue(frame_op(DpOpCode, 0, 0, 0, 1, 0, 0, 0));
      wait_done(DpOpCode, issued_count[DpOpCode]);
      leak_busy_start = busy_cycles;
      leak_busy_window = busy_window;
      busy_measure = 1;
      // PRN of the signal at 300 cells (chip 149.85), then PRN 26 at chip 0 with a fraction
      issue(replica_op(SignalPrn, 1023 * (Points - 300), 0));
      issue(replica_op(26, 1500, 1));
      wait_done(DpOpReplica, issued_count[DpOpReplica]);
      issue(leak_op(SignalPrn, 0, 1, 0, 300));
      issue(replica_op(26, 1023 * 2048 - 777, 0));
      issue(leak_op(SignalPrn, 1, 1, 0, 1000));
      wait_done(DpOpReplica, issued_count[DpOpReplica]);
      issue(leak_op(SignalPrn, 0, 1, 4, 300));
      issue(replica_op(5, 1023 * 1300 + 9, 1));
      wait_done(DpOpReplica, issued_count[DpOpReplica]);
      issue(leak_op(SignalPrn, 1, 1, -3, 1777));
      wait_all_done();
      busy_measure = 0;
      $display("  %0d leakage powers checked, FFT input busy %0d of %0d clocks", leak_checked,
               busy_cycles - leak_busy_start, busy_window - leak_busy_window);
      if (leak_checked != 4 || expected_leak.size() != 0) begin
        $display("TEST FAILED: leakage results missing");
        errors++;
      end
    end

    // Reset in mid-traffic, then an operation in the first clock after reset
    $display("[%0d] reset during a Sum", cycle);
    issue(sum_op(0, 0, 4, 1, 300.0, 425.0, 0.0, 0, 0, 0));
    repeat (2000) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    expected_nca.delete();
    expected_tag.delete();
    for (int k = 0; k < 8; k++) begin
      issued_count[k] = 0;
      done_count[k]   = 0;
    end
    sum_done_bank = '{0, 0};
    rst_n <= 1'b1;
    issue(sum_op(0, Points, 1, 1, 800.0, 425.0, 0.0, 1, 0, 0));
    issue(frame_op(DpOpCode, 0, 0, 0, 0, 0, 0, 0));
    wait_done(DpOpSum, 1);
    check_sum_bank(1);
    issue(frame_op(DpOpForward, 1, 1, 1, 0, 0, 0, 0));
    wait_done(DpOpForward, 1);
    check_start_latency("Forward", 10);
    issue(frame_op(DpOpInverse, 0, 0, 1, 0, 3, 2, 2047));
    wait_all_done();
    check_start_latency("Inverse", 2070);
    // Full-scale sums at K = 20 without data bits and at K = 128 with data
    // bits wiped off, neither of which may saturate
    full_scale_capture = 1;
    check_nca = 0;
    full_scale_edge = 0;
    full_scale_signs = '0;
    full_scale_sum(20, 0, 0, 0, 0);
    full_scale_edge  = 3 * Points + 517;
    full_scale_signs = 8'b1011_0110;
    full_scale_sum(128, 1, 8'b1011_0110, 3, 517);

    // Sign changes on the second and last sample of a ms and on a ms boundary,
    // then an edge one sample early, which must lose the full-scale sum
    full_scale_edge  = 1;
    full_scale_signs = 8'b0000_0001;
    full_scale_sum(1, 0, 8'b0000_0001, 0, 1);
    full_scale_edge  = 2047;
    full_scale_signs = 8'b0000_0010;
    full_scale_sum(3, 1, 8'b0000_0010, 0, 2047);
    full_scale_edge  = 2 * Points;
    full_scale_signs = 8'b0000_0101;
    full_scale_sum(3, 0, 8'b0000_0101, 2, 0);
    full_scale_edge  = 19 * Points + 2047;
    full_scale_signs = 8'b0000_0010;
    full_scale_sum(20, 1, 8'b0000_0010, 19, 2047);
    full_scale_edge  = 2 * Points;
    full_scale_signs = 8'b0000_0010;
    full_scale_sum(3, 0, 8'b0000_0010, 1, 2047, 0);
    full_scale_capture = 0;

    repeat (10) @(posedge clk);
    if (!idle) begin
      $display("TEST FAILED: not idle at the end");
      errors++;
    end

    $display("[%0d] %0d power samples and %0d frame tags checked", cycle, nca_checked,
             tags_checked);
    for (int b = 0; b < 16; b++) begin
      if (product_bits_seen[b] != 0) begin
        $display("[%0d] %0d inverse or leakage frames entered the FFT with mag_bits %0d", cycle,
                 product_bits_seen[b], b);
      end
    end
    $display("[%0d] both summing units busy for %0d clocks, a Sum held by a Forward for %0d",
             cycle, both_units_busy, sum_held_by_forward);
    if (both_units_busy == 0 || sum_held_by_forward == 0) begin
      $display("TEST FAILED: concurrent Sums or the Forward interlock not exercised");
      errors++;
    end
    if (reset_checks < 6) begin
      $display("TEST FAILED: reset outputs not checked");
      errors++;
    end
    if (nca_checked < 8 * Points) begin
      $display("TEST FAILED: too few power samples checked");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
