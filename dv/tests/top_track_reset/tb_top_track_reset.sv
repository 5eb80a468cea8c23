// Reset in mid-tracking top-level test

module tb_top_track_reset;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int ChannelA = 2;
  localparam int ChannelB = 15;

  bul_tb_harness #(.MaxCycles(64'd4_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_sat sat_a;
  bul_sat sat_b;

  // Put two channels on their satellites
  task automatic assign_channels(bit [15:0] generation);
    bul_loop_settings_t settings;
    longint now;
    settings = env.default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 25.0;
    settings.dll_hz = 2.0;
    env.sample_count(now);
    env.write_loop(ChannelA, settings);
    env.write_loop(ChannelB, settings);
    env.write_start(ChannelA, sat_a, now + 2 * FeSamplesPerMs, 0.03, 4.0);
    env.write_start(ChannelB, sat_b, now + 2 * FeSamplesPerMs + 600, -0.03, -4.0);
    axil.write(host.chan_reg(16'h2000, ChannelA, 16'h00), env.control_word(1, 0, sat_a.prn, settings
               ));
    axil.write(host.chan_reg(16'h2000, ChannelB, 16'h00), env.control_word(1, 0, sat_b.prn, settings
               ));
    axil.write(16'h0008, 32'(generation));
  endtask

  // Return the newest code error of a channel
  function automatic real last_code_error(int channel, bul_sat sat);
    real result;
    result = 99.0;
    for (int r = env.meas_segment_start; r < host.received[host.RingMeas].size(); r++) begin
      meas_record_t record;
      bul_track_error_t error_seen;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (record.channel != channel) continue;
      error_seen = env.truth_error(record, sat);
      result = error_seen.code_error_chips;
    end
    return result;
  endfunction

  initial begin
    int saved;
    real error_a, error_b;
    longint request_count, strobed_count;
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd601);
    mem = new(u_harness.axi_if, 64'd602);
    host = new(axil, mem, 64'd603);
    fe = new(u_harness.fe_if, 64'd604);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_track_reset", axil, host, fe, monitor);
    sat_a = new(7, 311.37, 1520.0, 48.0);
    sat_b = new(19, 845.9, -2310.0, 48.0);
    fe.add_sat(sat_a);
    fe.add_sat(sat_b);
    fe.keep_samples = 0;
    fe.truth_interval = 0;
    fe.start_gap = 400;
    axil.idle();
    fork
      mem.run();
      fe.run();
      monitor.run();
    join_none

    $display("top_track_reset: first run");
    u_harness.reset(10);
    env.configure(1);
    assign_channels(16'd1);
    env.run_ms(7);
    env.check(env.dumps_compared > 6 && env.meas_compared > 6, "too few records before the reset");
    $display("top_track_reset: %0d dump and %0d measurement records matched before the reset",
             env.dumps_compared, env.meas_compared);

    // Reset while channels track and rings write, with a write in the first clock after it
    host.consumer_run = '{0, 0, 0, 0};
    repeat (4000) @(posedge u_harness.clk);
    $display("top_track_reset: reset in mid-tracking at clock %0d", monitor.clock);
    saved = axil.max_delay;
    axil.max_delay = 0;
    u_harness.reset(10);
    axil.write(16'h0100, 32'h0000_0500);
    axil.expect_read(16'h0000, 32'h4255_4C47, '1, "ID after the reset");
    axil.max_delay = saved;
    env.check(monitor.writes[$].clock - monitor.release_clocks[$] >= 2, $sformatf(
              "write of the first clock performed %0d clocks after the reset ended",
              monitor.writes[$].clock - monitor.release_clocks[$]
              ));
    axil.expect_read(16'h0100, 32'h0000_0500, '1, "DFE_CONTROL written in the first clock");
    axil.expect_read(16'h0228, 32'h0, '1, "EPOCH_NUMBER after the reset");

    // Request the first epoch and wait for two DFE samples after it
    axil.write(16'h0028, 32'h1);
    env.sample_count(request_count);
    strobed_count = request_count;
    for (int polls = 0; polls < 200 && strobed_count < request_count + 4; polls++) begin
      repeat (20) @(posedge u_harness.clk);
      env.sample_count(strobed_count);
    end
    env.check(strobed_count >= request_count + 4, "no DFE sample after the epoch request");

    // Read the count of the requested epoch
    axil.expect_read(16'h0228, 32'h1, '1, "EPOCH_NUMBER after the first epoch");
    $display("top_track_reset: EPOCH_NUMBER read after the first epoch, at sample count %0d",
             strobed_count);
    axil.expect_read(host.chan_reg(16'h6000, ChannelA, 16'h00), 32'h0, '1,
                     "active CH_CONTROL after the reset");
    axil.expect_read(host.ring_reg(host.RingDump, 16'h20), 32'h0, '1, "dump SEQUENCE after reset");

    // Track again and compare against a fresh model segment
    $display("top_track_reset: second run");
    env.configure(1);
    assign_channels(16'd1);
    env.run_ms(9);
    env.drain();
    error_a = last_code_error(ChannelA, sat_a);
    error_b = last_code_error(ChannelB, sat_b);
    $display("top_track_reset: code errors after the reset %.4f and %.4f chip", error_a, error_b);
    env.check(error_a > -0.06 && error_a < 0.06, "channel A lost its satellite after the reset");
    env.check(error_b > -0.06 && error_b < 0.06, "channel B lost its satellite after the reset");
    env.check(env.model.segment >= 2, "the model did not see the reset");

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
