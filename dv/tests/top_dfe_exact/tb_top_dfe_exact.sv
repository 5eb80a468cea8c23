// DFE bit-exactness top-level test

module tb_top_dfe_exact;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int RunMs = 10;
  localparam int NumSats = 3;
  localparam int Channels[NumSats] = '{2, 9, 14};
  localparam int Prns[NumSats] = '{7, 12, 25};
  localparam real Delays[NumSats] = '{311.37, 120.52, 700.21};
  localparam real Dopplers[NumSats] = '{1520.0, -830.0, 2210.0};
  localparam real Cn0s[NumSats] = '{48.0, 46.0, 50.0};
  localparam real IfHz = 4.092e6;

  bul_tb_harness #(.MaxCycles(64'd4_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_dfe_pin_monitor pins;
  bul_dfe_env dfe_env;
  bul_sat sats[NumSats];

  initial begin
    bul_loop_settings_t settings;
    bul_dfe_settings_t dfe_settings;
    bul_jammer jammer;
    bul_pulse_train pulses;
    longint now;
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd611);
    mem = new(u_harness.axi_if, 64'd612);
    host = new(axil, mem, 64'd613);
    fe = new(u_harness.fe_if, 64'd614);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    pins = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_dfe_exact", axil, host, fe, monitor);
    dfe_env = new(env, pins);

    // Build three satellites, two jammers and a pulse train behind the gain law
    for (int s = 0; s < NumSats; s++) begin
      sats[s] = new(Prns[s], Delays[s], Dopplers[s], Cn0s[s]);
      sats[s].carrier_phase_cycles = 0.1 * real'(s + 1);
      fe.add_sat(sats[s]);
    end
    jammer = new(IfHz + 180.0e3, 20.0);
    fe.add_jammer(jammer);
    jammer = new(IfHz - 600.0e3, 12.0);
    fe.add_jammer(jammer);
    pulses = new(8184 + 37, 10, 25.0);
    pulses.offset = 3000;
    fe.add_pulses(pulses);
    fe.gain_law = 1;
    fe.input_level_db = 3.0;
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

    // Configure the blanker, the AGC and both notches before the first sample
    $display("top_dfe_exact: reset, then configure the DFE with blanker, AGC and notches on");
    u_harness.reset(10);
    axil.max_delay = 0;
    dfe_settings = bul_dfe_env::default_settings();
    dfe_settings.agc_enable = 1;
    dfe_settings.blanker_enable = 1;
    dfe_settings.agc_window = 2048;
    dfe_settings.step = 2;
    dfe_env.write_dfe(dfe_settings);
    dfe_env.write_notch(0, 1, 1, 6, 4, bul_ref_dfe::notch_word(160.0e3));
    dfe_env.write_notch(1, 1, 0, 7, 0, bul_ref_dfe::notch_word(-600.0e3));
    axil.write(16'h0008, 32'd1);
    axil.max_delay = 3;
    env.check(fe.sample_index == 0, "front-end samples arrived before the DFE was configured");
    dfe_env.start_rings(1);

    // Track the three satellites
    settings = env.default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 46.0;
    settings.dll_hz = 2.0;
    settings.pll_lock_threshold = 6000;
    settings.fll_lock_threshold = 8000;
    settings.lock_count = 1;
    env.sample_count(now);
    now = env.aligned_start(sats[0], now + 2 * FeSamplesPerMs);
    for (int s = 0; s < NumSats; s++) begin
      env.write_start(Channels[s], sats[s], now + 2 * s, 0.03, 6.0);
      env.write_loop(Channels[s], settings);
      axil.write(host.chan_reg(16'h2000, Channels[s], 16'h00), env.control_word(
                 1, 0, Prns[s], settings));
    end
    axil.write(16'h0008, 32'd2);
    $display("top_dfe_exact: channels %0d, %0d and %0d start from sample %0d", Channels[0],
             Channels[1], Channels[2], now);

    // Retune notch 0 halfway and read histograms as the run goes
    for (int part = 0; part < 5; part++) begin
      env.run_ms(RunMs / 5, RunMs / 5);
      dfe_env.check_histogram();
      if (part == 2) begin
        dfe_env.write_notch(0, 1, 1, 7, 5, bul_ref_dfe::notch_word(175.0e3));
        axil.write(16'h0008, 32'd3);
        $display("top_dfe_exact: notch 0 retuned by generation 3");
      end
    end
    dfe_env.finish();
    env.check(dfe_env.histograms_checked >= 4, $sformatf(
              "only %0d histograms compared", dfe_env.histograms_checked));
    env.check(env.model.dfe.blanked_count > 0, "no sample was blanked");
    env.check(env.model.dfe.gain_events.size() > 2, "the AGC never moved the gain");
    env.check(env.model.dfe.engaged_samples[0] > 0 && env.model.dfe.engaged_samples[1] > 0,
              $sformatf(
              "notches engaged for %0d and %0d samples",
              env.model.dfe.engaged_samples[0],
              env.model.dfe.engaged_samples[1]
              ));
    env.check(env.model.dfe.applies >= 2, $sformatf(
              "the model applied %0d notch banks", env.model.dfe.applies));
    $display(
        "top_dfe_exact: notch 0 engaged for %0d and notch 1 for %0d DFE samples, %0d banks applied",
        env.model.dfe.engaged_samples[0], env.model.dfe.engaged_samples[1], env.model.dfe.applies);

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
