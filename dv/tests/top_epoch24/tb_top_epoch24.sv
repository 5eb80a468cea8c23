// All channels closing on one sample top-level test

module tb_top_epoch24;
  import bul_pkg::*;
  import bul_dv_pkg::*;

  localparam int RunMs = 20;
  localparam int CodeRateOffset = 16384;  // epochs drift by a quarter sample per ms
  localparam int EpochPosition = 7163;  // DFE samples after the ms start of the restart sample

  bul_tb_harness #(.MaxCycles(64'd5_000_000)) u_harness ();

  bul_axil_driver axil;
  bul_axi_mem mem;
  bul_host_model host;
  bul_fe_model fe;
  bul_ref_track_monitor monitor;
  bul_ref_track_env env;

  // Count the samples on which every channel closed a dump
  function automatic int full_samples(output int partial_samples);
    int closing[longint];
    int full;
    full = 0;
    partial_samples = 0;
    foreach (host.received[host.RingDump][r]) begin
      dump_record_t dump;
      dump = dump_record_t'(host.received[host.RingDump][r]);
      if (dump.header.record_type != RecordDump) continue;
      if (closing.exists(longint'(dump.close_sample))) closing[longint'(dump.close_sample)]++;
      else closing[longint'(dump.close_sample)] = 1;
    end
    foreach (closing[sample]) begin
      if (closing[sample] == NumChannels) full++;
      else partial_samples++;
    end
    return full;
  endfunction

  // Place every measurement epoch relative to the newest NCO update of its channel
  function automatic void update_timing(output int at_apply, output int after_apply,
                                        output int other);
    longint apply_n[NumChannels];
    int event_index;
    at_apply = 0;
    after_apply = 0;
    other = 0;
    foreach (apply_n[c]) apply_n[c] = -1;
    event_index = 0;
    foreach (env.model.meas[m]) begin
      longint n;
      int c;
      n = longint'(env.model.meas[m].record.sample_count) / 2;
      c = int'(env.model.meas[m].record.channel);
      while (event_index < env.model.loop_events.size()
             && env.model.loop_events[event_index].close_n < n) begin
        bul_loop_event_t entry;
        entry = env.model.loop_events[event_index];
        if (!entry.stale) apply_n[entry.channel] = entry.close_n + NcoUpdateDelay;
        event_index++;
      end
      if (apply_n[c] == n) at_apply++;
      else if (apply_n[c] + 1 == n) after_apply++;
      else other++;
    end
  endfunction

  initial begin
    bul_loop_settings_t settings;
    longint now, start_n;
    int full, partial, at_apply, after_apply, other;
    int assignments[$], counts[$];
    bit stale_last[$];
    bul_sat sats[2];
    u_harness.wait_selected();
    axil = new(u_harness.axil_if, 64'd401);
    mem = new(u_harness.axi_if, 64'd402);
    host = new(axil, mem, 64'd403);
    fe = new(u_harness.fe_if, 64'd404);
    monitor = new(u_harness.fe_if, u_harness.axil_if);
    env = new("top_epoch24", axil, host, fe, monitor);
    sats[0] = new(3, 0.0, 0.0, 50.0);
    sats[1] = new(16, 0.0, 0.0, 47.0);
    foreach (sats[i]) fe.add_sat(sats[i]);
    fe.keep_samples = 0;
    fe.truth_interval = 0;
    fe.start_gap = 400;
    axil.idle();
    fork
      mem.run();
      fe.run();
      monitor.run();
    join_none

    $display("top_epoch24: reset, then configure the DFE, epochs and rings");
    u_harness.reset(10);
    env.configure(1);

    // Start all channels on one sample with one code phase and rate
    settings = env.default_settings();
    settings.fll_hz = 20.0;
    settings.pll_hz = 25.0;
    settings.dll_hz = 0.0;
    env.sample_count(now);
    start_n = now / 2 + 2 * DfeSamplesPerMs;
    start_n = start_n - start_n % DfeSamplesPerMs + EpochPosition;
    for (int c = 0; c < NumChannels; c++) begin
      env.write_loop(c, settings);
      axil.write(host.chan_reg(16'h2000, c, 16'h08), 32'(2 * start_n));
      axil.write(host.chan_reg(16'h2000, c, 16'h10), 32'h2000_0000 + CodeRateOffset);
      axil.write(host.chan_reg(16'h2000, c, 16'h18), 32'h1000_0000);
      axil.write(host.chan_reg(16'h2000, c, 16'h00), env.control_word(1, 0, c + 1, settings));
    end
    axil.write(16'h0008, 32'd1);
    $display("top_epoch24: 24 channels start at sample %0d", 2 * start_n);

    env.run_ms(RunMs);
    env.drain();

    // Check that the dumps closed together and none is missing
    full = full_samples(partial);
    $display("top_epoch24: %0d samples closed 24 dumps, %0d samples closed fewer", full, partial);
    env.check(full >= RunMs - 6, $sformatf("only %0d samples closed 24 dumps", full));
    for (int c = 0; c < NumChannels; c++) begin
      env.check_dump_stream(c, assignments, counts, stale_last);
      env.check(assignments.size() == 1 && counts[0] >= RunMs - 4, $sformatf(
                "channel %0d has %0d assignments and %0d dumps",
                c,
                assignments.size(),
                counts.size() ? counts[0] : 0
                ));
    end

    // Check that measurements met the update samples
    update_timing(at_apply, after_apply, other);
    $display(
        "top_epoch24: measurement latches on the update sample %0d, one after it %0d, elsewhere %0d",
        at_apply, after_apply, other);
    env.check(at_apply >= NumChannels && after_apply >= NumChannels,
              "measurement epochs did not meet the update sample and the one after it");

    if (env.total_errors() == 0 && env.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", env.total_errors());
    $finish;
  end
endmodule
