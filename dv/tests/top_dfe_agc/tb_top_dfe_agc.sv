// AGC settling top-level test

module tb_top_dfe_agc;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int NumCases = 7;
  localparam int RunMs = 3;
  localparam int WindowSamples = 1024;
  localparam int StartGain = 32;
  localparam int GainTolerance = 2;
  localparam real HoldStepDb = 6.0;

  // Input mode, input level at the reference code, gain limit and whether the hold is exercised
  localparam bit CaseThreeBit[NumCases] = '{0, 0, 0, 1, 1, 1, 0};
  localparam real CaseLevelDb[NumCases] = '{12.0, 0.0, -12.0, 12.0, 0.0, -12.0, -12.0};
  localparam int CaseGainMax[NumCases] = '{63, 63, 63, 63, 63, 63, 25};
  localparam bit CaseHold[NumCases] = '{0, 1, 0, 0, 1, 0, 0};

  bul_tb_harness #(.MaxCycles(64'd12_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_dfe_pin_monitor pins;
  bul_dfe_env dfe_env;

  function automatic int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  // Gain code at which noise gives the target share of largest codes, from the gain law
  function automatic real ideal_gain(bit three_bit, real level_db, real target_share);
    real ratio, low, high, middle;

    // Find the threshold over sigma whose two-sided tail holds the target share
    low  = 0.0;
    high = 5.0;
    repeat (60) begin
      middle = 0.5 * (low + high);
      if (erfc_share(middle) > target_share) low = middle;
      else high = middle;
    end
    ratio = (three_bit ? 3.0 : 1.0) * fe.threshold / middle;
    return real'(fe.gain_reference) + 20.0 * $log10(ratio) - level_db;
  endfunction

  // Share of a unit normal beyond plus or minus x
  function automatic real erfc_share(real x);
    real t, y;
    t = 1.0 / (1.0 + 0.2316419 * x);
    y = 0.3989422804014327 * $exp(-x * x / 2.0) * t *
        (0.319381530 +
         t * (-0.356563782 + t * (1.781477937 + t * (-1.821255978 + t * 1.330274429))));
    return 2.0 * y;
  endfunction

  // Last gain code on the pin
  function automatic int pin_gain();
    return pins.events.size() > 0 ? pins.events[$].gain : 0;
  endfunction

  initial begin
    bul_dfe_settings_t settings;
    real ideal;
    int gain_seen, before_hold;
    bit [31:0] value;
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd641);
    mem = new(u_harness.axi_if, 64'd642);
    host = new(axil, mem, 64'd643);
    fe = new(u_harness.fe_if, 64'd644);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    pins = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_dfe_agc", axil, host, fe, monitor);
    dfe_env = new(env, pins);

    // Noise only, behind the gain law
    fe.gain_law = 1;
    fe.keep_samples = 0;
    fe.truth_interval = 0;
    fe.start_gap = 3000;
    axil.idle();
    fork
      mem.run();
      fe.run();
      monitor.run();
      pins.run();
    join_none

    for (int c = 0; c < NumCases; c++) begin
      fe.three_bit = CaseThreeBit[c];
      fe.input_level_db = CaseLevelDb[c];
      u_harness.reset(10);
      pins.events.delete();
      pins.reads.delete();
      dfe_env.reads_checked = 0;
      dfe_env.histograms_checked = 0;
      axil.max_delay = 0;
      settings = bul_dfe_env::default_settings();
      settings.three_bit = CaseThreeBit[c];
      settings.agc_enable = 1;
      settings.manual_gain = StartGain;
      settings.agc_window = WindowSamples;
      settings.gain_max = CaseGainMax[c];
      settings.step = 4;
      dfe_env.write_dfe(settings);
      axil.max_delay = 3;
      dfe_env.start_rings(1);
      ideal = ideal_gain(CaseThreeBit[c], CaseLevelDb[c], real'(settings.agc_target) / 65536.0);
      if (ideal > real'(CaseGainMax[c])) ideal = real'(CaseGainMax[c]);
      $display("top_dfe_agc: case %0d, %0d-bit input at %.0f dB, gain limit %0d, ideal code %.2f",
               c, CaseThreeBit[c] ? 3 : 2, CaseLevelDb[c], CaseGainMax[c], ideal);
      for (int m = 0; m < RunMs; m++) begin
        env.run_ms(1, RunMs);
        dfe_env.check_histogram();
      end
      gain_seen = pin_gain();
      $display("top_dfe_agc: case %0d settled at code %0d after %0d gain changes", c, gain_seen,
               pins.events.size());
      env.check(
          abs_int(gain_seen - int'($floor(ideal + 0.5))) <= GainTolerance, $sformatf(
          "case %0d: gain code %0d, ideal %.2f, tolerance %0d", c, gain_seen, ideal, GainTolerance
          ));

      // Hold the gain, raise the input, then release the hold
      if (CaseHold[c]) begin
        before_hold = gain_seen;
        axil.write(16'h0120,
                   32'(settings.gain_min) | (32'(settings.gain_max) << 8)
                   | (32'(settings.step) << 16) | (32'h1 << 24));
        fe.input_level_db = CaseLevelDb[c] + HoldStepDb;
        env.run_ms(1, 1);
        dfe_env.check_histogram();
        env.check(pin_gain() == before_hold, $sformatf(
                  "case %0d: the gain moved from %0d to %0d while held", c, before_hold, pin_gain()
                  ));
        axil.write(
            16'h0120,
            32'(settings.gain_min) | (32'(settings.gain_max) << 8) | (32'(settings.step) << 16));
        env.run_ms(1, 1);
        $display("top_dfe_agc: case %0d held at %0d, then moved to %0d after a %.0f dB step", c,
                 before_hold, pin_gain(), HoldStepDb);
        env.check(abs_int(pin_gain() - (before_hold - int'(HoldStepDb))) <= GainTolerance,
                  $sformatf(
                  "case %0d: after the hold the gain is %0d, expected about %0d",
                  c,
                  pin_gain(),
                  before_hold - int'(HoldStepDb)
                  ));
      end
      dfe_env.finish();
      env.check(dfe_env.histograms_checked >= RunMs, $sformatf(
                "case %0d: %0d histograms compared", c, dfe_env.histograms_checked));
      axil.read(16'h0124, value);
      $display("top_dfe_agc: case %0d done, AGC_STATUS %08h", c, value);
    end

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
