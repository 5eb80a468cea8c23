// Model self test

module tb_model_selftest;
  timeunit 1ns; timeprecision 1ps;

  import bul_pkg::*;
  import bul_dv_pkg::*;

  // ICD first ten chips in octal, PRN 1 to 32
  localparam int FirstTen[32] = '{
      'o1440,
      'o1620,
      'o1710,
      'o1744,
      'o1133,
      'o1455,
      'o1131,
      'o1454,
      'o1626,
      'o1504,
      'o1642,
      'o1750,
      'o1764,
      'o1772,
      'o1775,
      'o1776,
      'o1156,
      'o1467,
      'o1633,
      'o1715,
      'o1746,
      'o1763,
      'o1063,
      'o1706,
      'o1743,
      'o1761,
      'o1770,
      'o1774,
      'o1127,
      'o1453,
      'o1625,
      'o1712
  };

  string build_dir;
  int errors = 0;
  int checks = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("selftest: ERROR %s", message);
  endtask

  function automatic int open_file(string name);
    int fd;
    fd = $fopen({build_dir, "/", name}, "r");
    if (fd == 0) begin
      $display("selftest: ERROR cannot open %s/%s", build_dir, name);
      $display("TEST FAILED");
      $finish;
    end
    return fd;
  endfunction

  // Check the C/A generator against the ICD and the delay method
  task automatic check_ca();
    int fd;
    string line;
    int ones;
    fd = open_file("ca_codes.txt");
    for (int prn = 1; prn <= 32; prn++) begin
      void'($fgets(line, fd));
      checks++;
      if (bul_ca_code::first_ten(prn) != FirstTen[prn-1])
        fail(
            $sformatf(
            "PRN %0d first chips %o, expected %o", prn, bul_ca_code::first_ten(prn), FirstTen[prn-1]
            ));
      ones = 0;
      for (int n = 0; n < 1023; n++) begin
        ones += bul_ca_code::chip(prn, n);
        if (line.len() < 1023 || (line[n] == "1") != bul_ca_code::chip(prn, n)) begin
          fail($sformatf("PRN %0d chip %0d differs from the delay method", prn, n));
          break;
        end
      end
      if (ones != 512) fail($sformatf("PRN %0d has %0d ones", prn, ones));
    end
    $fclose(fd);
    $display("selftest: C/A codes of 32 PRNs checked");
  endtask

  // Check the FFT model against NumPy within the documented bounds
  task automatic check_fft();
    int fd, frames, inverse, m, exponent;
    bul_cplx_t x[2048];
    bul_cplx_t y[2048];
    real expected_re, expected_im, error, worst, sum_sq;
    fd = open_file("fft_frames.txt");
    void'($fscanf(fd, "%d", frames));
    for (int f = 0; f < frames; f++) begin
      void'($fscanf(fd, "%d %d", inverse, m));
      for (int n = 0; n < 2048; n++) void'($fscanf(fd, "%d %d", x[n].re, x[n].im));
      if (m > 0 && bul_ref_fft::mag_bits(x) != m)
        fail($sformatf("frame %0d mag_bits %0d, expected %0d", f, bul_ref_fft::mag_bits(x), m));
      bul_ref_fft::frame_natural(x, inverse[0], m, 0, y, exponent);
      worst  = 0.0;
      sum_sq = 0.0;
      for (int k = 0; k < 2048; k++) begin
        void'($fscanf(fd, "%f %f", expected_re, expected_im));
        error = real'(y[k].re) - expected_re;
        error = error < 0 ? -error : error;
        if (error > worst) worst = error;
        sum_sq += error * error;
        error = real'(y[k].im) - expected_im;
        error = error < 0 ? -error : error;
        if (error > worst) worst = error;
        sum_sq += error * error;
      end
      checks++;
      if (worst > 22.0 || $sqrt(sum_sq / 4096.0) > 1.0 || exponent != m - 3)
        fail($sformatf(
             "FFT frame %0d (inverse %0d, m %0d): worst %f rms %f exponent %0d",
             f,
             inverse,
             m,
             worst,
             $sqrt(
                 sum_sq / 4096.0
             ),
             exponent
             ));
      else
        $display(
            "selftest: FFT frame %0d inverse %0d m %0d worst %0.3f rms %0.3f",
            f,
            inverse,
            m,
            worst,
            $sqrt(
                sum_sq / 4096.0
            )
        );
    end
    $fclose(fd);
  endtask

  // Check the DFE and resampler models against the NumPy arithmetic
  task automatic check_dfe(string name);
    int fd, three_bit, shift, count, first_start, dfe_count, acq_count;
    longint if_freq;
    int codes[$];
    int expected_i[$], expected_q[$];
    int value, a, b;
    bul_ref_dfe dfe;
    bul_ref_resampler resampler;
    bul_acq_out_t acq;
    int dfe_index, acq_index, ms_ms, ms_j, ms_si, ms_sq, ms_code;
    int out_i, out_q, full_i, full_q;
    fd = open_file(name);
    void'($fscanf(fd, "%d %d %d %d %d", three_bit, if_freq, shift, count, first_start));
    repeat (count) begin
      void'($fscanf(fd, "%d", value));
      codes.push_back(value);
    end
    void'($fscanf(fd, "%d", dfe_count));
    repeat (dfe_count) begin
      void'($fscanf(fd, "%d %d", a, b));
      expected_i.push_back(a);
      expected_q.push_back(b);
    end
    void'($fscanf(fd, "%d", acq_count));
    dfe = new();
    dfe.three_bit = three_bit[0];
    dfe.if_freq = if_freq[31:0];
    dfe.requant_shift = shift;
    resampler = new();
    dfe_index = 0;
    acq_index = 0;
    foreach (codes[k]) begin
      if (dfe.push(3'(codes[k]), out_i, out_q, full_i, full_q)) begin
        checks++;
        if (out_i != expected_i[dfe_index] || out_q != expected_q[dfe_index])
          fail($sformatf(
               "%s DFE sample %0d is (%0d, %0d), expected (%0d, %0d)",
               name,
               dfe_index,
               out_i,
               out_q,
               expected_i[dfe_index],
               expected_q[dfe_index]
               ));
        if (resampler.push(
                out_i,
                out_q,
                dfe_index >= first_start && (dfe_index - first_start) % 8184 == 0,
                (dfe_index - first_start) / 8184,
                acq
            ) && acq_index < acq_count) begin
          void'($fscanf(fd, "%d %d %d %d %d", ms_ms, ms_j, ms_si, ms_sq, ms_code));
          checks++;
          if (acq.ms != ms_ms || acq.index != ms_j || acq.sum_i != ms_si || acq.sum_q != ms_sq
              || int'(acq.code) != ms_code || acq.block_start != (ms_j == 0))
            fail($sformatf(
                 "%s acquisition sample %0d: ms %0d j %0d sums %0d %0d code %0h, expected ms %0d j %0d sums %0d %0d code %0h",
                 name,
                 acq_index,
                 acq.ms,
                 acq.index,
                 acq.sum_i,
                 acq.sum_q,
                 acq.code,
                 ms_ms,
                 ms_j,
                 ms_si,
                 ms_sq,
                 ms_code
                 ));
          acq_index++;
        end
        dfe_index++;
      end
    end
    if (dfe_index != dfe_count || acq_index != acq_count)
      fail($sformatf(
           "%s produced %0d DFE and %0d acquisition samples, expected %0d and %0d",
           name,
           dfe_index,
           acq_index,
           dfe_count,
           acq_count
           ));
    $fclose(fd);
    $display("selftest: %s: %0d DFE and %0d acquisition samples checked", name, dfe_index,
             acq_index);
  endtask

  // Check the Gaussian source and repeatability of the seed
  task automatic check_rng();
    bul_dv_rng first, second;
    real sum, sum_sq, value;
    first = new(64'd99);
    second = new(64'd99);
    sum = 0;
    sum_sq = 0;
    for (int n = 0; n < 200000; n++) begin
      value = first.gauss();
      if (value != second.gauss()) begin
        fail("seeded generators diverge");
        break;
      end
      sum += value;
      sum_sq += value * value;
    end
    checks++;
    if (sum / 200000.0 > 0.01 || sum / 200000.0 < -0.01 || sum_sq / 200000.0 > 1.02
        || sum_sq / 200000.0 < 0.98)
      fail($sformatf("gauss mean %f power %f", sum / 200000.0, sum_sq / 200000.0));
    $display("selftest: Gaussian source mean %0.4f power %0.4f", sum / 200000.0, sum_sq / 200000.0);
  endtask

  // Search the scenario capture with the reference model and compare with NumPy
  task automatic check_search();
    bul_fe_model fe;
    bul_ref_model ref_model;
    bul_search_scenario scenario;
    result_record_t records[$];
    int float_doppler, float_cell, detected;
    real ratio;
    fe = new(null, 64'd2024);
    ref_model = new();
    scenario = new(fe, ref_model);
    scenario.default_scenario();
    if (!scenario.prepare()) begin
      fail("scenario capture is short");
      return;
    end
    if ($test$plusargs("gen_search")) begin
      scenario.write_files(build_dir);
      $display("selftest: wrote the search capture of %0d samples to %s",
               ref_model.search.region_data.size(), build_dir);
      $finish;
    end
    void'($value$plusargs("verbose=%d", ref_model.search.verbose));
    ref_model.search.run_command(scenario.command, scenario.cfg, scenario.assist, 16'h0005,
                                 32'(scenario.start_ms), records);
    detected = 0;
    foreach (records[r]) begin
      $display("selftest: bin %0d Doppler %0d Hz floor %0d peak %0d cell %0d detected %0d",
               records[r].bin_slot, $signed(records[r].doppler_hz), records[r].floor,
               records[r].peaks[0].peak.power, records[r].peaks[0].peak.code_cell,
               records[r].detected);
      detected += records[r].detected;
    end
    checks++;
    if (!scenario.read_float(build_dir, float_doppler, float_cell, ratio)) begin
      fail("no float search result");
      return;
    end
    errors += scenario.check_against_float(records, float_doppler, float_cell, "selftest");
    $display("selftest: truth cell of PRN %0d is %0.2f, %0d bins detected, %0d frames",
             scenario.target_prn, scenario.expected_cell(0), detected, ref_model.search.frames);
  endtask

  initial begin
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/test/model_selftest";
    if ($test$plusargs("gen_search")) check_search();
    $display("selftest: reading expected data from %s", build_dir);
    check_rng();
    check_ca();
    check_fft();
    check_dfe("dfe_3bit.txt");
    check_dfe("dfe_2bit.txt");
    check_search();
    $display("selftest: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
