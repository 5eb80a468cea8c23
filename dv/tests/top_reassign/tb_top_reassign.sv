// Channel reassignment top-level test

module tb_top_reassign;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int Channel = 5;
  localparam int Bystander = 14;
  localparam int PrnA = 7;
  localparam int PrnB = 19;

  bul_tb_harness #(.MaxCycles(64'd5_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;
  bul_sat sat_a;
  bul_sat sat_b;
  bul_loop_settings_t settings;

  // Point a channel's shadow bank at a satellite and commit it
  task automatic assign_channel(int channel, bul_sat sat, bit reload, real code_offset,
                                longint delay, bit [15:0] generation);
    longint now;
    env.sample_count(now);
    env.write_start(channel, sat, now + delay, code_offset, 3.0);
    axil.write(host.chan_reg(16'h2000, channel, 16'h00), env.control_word(
               1, reload, sat.prn, settings));
    axil.write(16'h0008, 32'(generation));
    if (reload)
      $display(
          "top_reassign: generation %0d reloads channel %0d on PRN %0d from sample %0d",
          generation,
          channel,
          sat.prn,
          now + delay
      );
    else
      $display(
          "top_reassign: generation %0d puts channel %0d on PRN %0d from sample %0d",
          generation,
          channel,
          sat.prn,
          now + delay
      );
  endtask

  // Return the newest code error of a channel against a satellite
  function automatic real code_error(int channel, bul_sat sat, int assignment);
    real result;
    result = 99.0;
    foreach (host.received[host.RingMeas][r]) begin
      meas_record_t record;
      bul_track_error_t error_seen;
      record = meas_record_t'(host.received[host.RingMeas][r]);
      if (record.channel != channel || record.assignment != assignment) continue;
      error_seen = env.truth_error(record, sat);
      result = error_seen.code_error_chips;
    end
    return result;
  endfunction

  initial begin
    int assignments[$], counts[$];
    bit stale_last[$];
    real error_b, error_a;
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd301);
    mem = new(u_harness.axi_if, 64'd302);
    host = new(axil, mem, 64'd303);
    fe = new(u_harness.fe_if, 64'd304);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_reassign", axil, host, fe, monitor);
    sat_a = new(PrnA, 311.37, 1520.0, 48.0);
    sat_b = new(PrnB, 845.9, -2310.0, 48.0);
    sat_b.doppler_rate_hz_s = -0.6;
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

    $display("top_reassign: reset, then configure the DFE, epochs and rings");
    u_harness.reset(10);
    env.configure(1);
    settings = env.default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 25.0;
    settings.dll_hz = 2.0;
    env.write_loop(Channel, settings);
    env.write_loop(Bystander, settings);
    assign_channel(Bystander, sat_b, 0, 0.0, 2 * FeSamplesPerMs, 16'd1);
    assign_channel(Channel, sat_a, 0, 0.0, 2 * FeSamplesPerMs, 16'd1);
    env.run_ms(8);

    // Move the channel to the other satellite while it runs
    assign_channel(Channel, sat_b, 0, 0.02, FeSamplesPerMs, 16'd2);
    env.run_ms(7);

    // Reload it, then move it again while it waits for its start sample
    assign_channel(Channel, sat_b, 1, 0.2, 3 * FeSamplesPerMs, 16'd3);
    env.run_ms(2);
    axil.expect_read(host.chan_reg(16'h6000, Channel, 16'h34), 32'd3, '1,
                     "active generation of the reload");
    assign_channel(Channel, sat_a, 0, -0.02, FeSamplesPerMs / 2, 16'd4);
    env.run_ms(8);
    env.drain();

    // Check the dump stream of the reassigned channel
    env.check_dump_stream(Channel, assignments, counts, stale_last);
    foreach (assignments[i])
    $display(
        "top_reassign: channel %0d assignment %0d: %0d dumps, last stale %0d",
        Channel,
        assignments[i],
        counts[i],
        stale_last[i]
    );
    env.check(
        assignments.size() == 3 && assignments[0] == 1 && assignments[1] == 2
              && assignments[2] == 4,
        "channel dumps do not show assignments 1, 2 and 4");
    env.check(stale_last.size() == 3 && stale_last[0] && stale_last[1] && !stale_last[2],
              "stale flags at the ends of the assignments are wrong");
    env.check_dump_stream(Bystander, assignments, counts, stale_last);
    env.check(assignments.size() == 1 && counts[0] > 20, "bystander channel was disturbed");

    // Check that each new assignment found its satellite
    error_b = code_error(Channel, sat_b, 2);
    error_a = code_error(Channel, sat_a, 4);
    $display("top_reassign: last code error %.4f chip on PRN %0d, %.4f chip on PRN %0d", error_b,
             PrnB, error_a, PrnA);
    env.check(error_b > -0.1 && error_b < 0.1, "assignment 2 lost PRN 19");
    env.check(error_a > -0.1 && error_a < 0.1, "assignment 4 lost PRN 7");

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
