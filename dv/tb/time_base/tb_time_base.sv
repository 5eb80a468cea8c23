// Time base unit testbench


module tb_time_base;
  import bul_pkg::*;

  localparam int unsigned MaxCycles = 3_000_000;
  localparam realtime ClockPeriod = 10.18ns;

  logic clk;
  logic rst_n;
  time_cfg_t cfg;
  logic meas_request;
  logic latch_request;
  logic time_mark;
  logic dfe_valid;
  sample_time_t sample_time;
  time_status_t status;
  logic epoch_event;
  logic time_mark_event;
  logic pps;
  logic pps_event;

  bul_time_base dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .meas_request_i   (meas_request),
      .latch_request_i  (latch_request),
      .time_mark_i      (time_mark),
      .dfe_valid_i      (dfe_valid),
      .sample_time_o    (sample_time),
      .status_o         (status),
      .epoch_event_o    (epoch_event),
      .time_mark_event_o(time_mark_event),
      .pps_o            (pps),
      .pps_event_o      (pps_event)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Reference model state, as the specification describes it
  longint unsigned m_count;
  longint unsigned m_ms;
  int unsigned m_pos;
  int unsigned m_period_pos;
  longint unsigned m_epoch_number;
  bit m_request;
  bit m_latch;
  bit m_mark_armed;
  bit m_sync0, m_sync1, m_mark_prev;
  longint unsigned m_mark_count;
  bit m_mark_valid;
  bit m_epoch_event, m_mark_event;
  longint unsigned m_pps_next, m_pps_end;
  bit m_pps, m_pps_event;

  int unsigned errors;
  int unsigned checks;
  longint unsigned cycles;
  int unsigned epochs_seen;
  int unsigned samples_seen;
  int unsigned marks_seen;
  int unsigned pps_seen;
  int unsigned pps_skips;
  bit in_reset;

  // Latch requests: clock of the request and clocks until the strobe that served it
  longint unsigned latch_asked_at;
  bit latch_waiting;
  int unsigned latch_served;
  int unsigned latch_worst;

  // Directed observations
  longint unsigned last_epoch_count;
  longint unsigned pps_rise_counts[$];
  longint unsigned pps_fall_counts[$];
  longint unsigned last_sample_count;

  task automatic model_reset();
    m_count = 0;
    m_ms = 0;
    m_pos = 0;
    m_period_pos = 0;
    m_epoch_number = 0;
    m_request = 0;
    m_latch = 0;
    m_mark_armed = 0;
    m_sync0 = 0;
    m_sync1 = 0;
    m_mark_prev = 0;
    m_mark_count = 0;
    m_mark_valid = 0;
    m_epoch_event = 0;
    m_mark_event = 0;
    m_pps_next = 0;
    m_pps_end = 0;
    m_pps = 0;
    m_pps_event = 0;
  endtask

  function automatic void check(string what, longint unsigned got, longint unsigned exp);
    checks++;
    if (got != exp) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR cycle %0d: %s got %0d expected %0d", cycles, what, got, exp);
      end
    end
  endfunction

  // Compare the outputs, then step the model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      in_reset = 1'b1;
    end else begin
      bit edge_seen;
      bit period_epoch;
      bit epoch;
      longint unsigned period_len;
      longint unsigned mask48;
      cycles++;
      in_reset = 1'b0;
      mask48 = (64'd1 << 48) - 1;

      period_len = (cfg.epoch_period_ms == 0) ? 1 : cfg.epoch_period_ms;
      period_epoch = cfg.epoch_enable && (m_pos == 0) && (m_period_pos == 0);
      epoch = period_epoch || m_request || m_latch || (m_mark_armed && cfg.epoch_on_time_mark);
      edge_seen = m_sync1 && !m_mark_prev;

      // Registered outputs every clock
      check("status.sample_count", status.sample_count, m_count);
      check("status.ms_count", status.ms_count, m_ms);
      check("status.time_mark_count", status.time_mark_count, m_mark_count);
      check("status.time_mark_valid", status.time_mark_valid, m_mark_valid);
      check("status.epoch_number", status.epoch_number, m_epoch_number);
      check("epoch_event", epoch_event, m_epoch_event);
      check("time_mark_event", time_mark_event, m_mark_event);
      check("pps", pps, m_pps);
      check("pps_event", pps_event, m_pps_event);

      if (m_pps_event) begin
        pps_rise_counts.push_back(last_sample_count);
      end

      m_epoch_event = 0;
      m_mark_event  = 0;
      m_pps_event   = 0;

      if (dfe_valid) begin
        samples_seen++;
        check("sample_count", sample_time.sample_count, m_count);
        check("ms_count", sample_time.ms_count, m_ms);
        check("ms_start", sample_time.ms_start, m_pos == 0);
        check("meas_epoch", sample_time.meas_epoch, epoch);
        check("epoch_number", sample_time.epoch_number, m_epoch_number);
        last_sample_count = m_count;

        if (epoch) begin
          epochs_seen++;
          last_epoch_count = m_count;
          m_epoch_number = (m_epoch_number + 1) & 32'hffff_ffff;
          m_epoch_event = 1;
        end
        m_request = meas_request;
        if (m_latch) begin
          if (!epoch) begin
            errors++;
            $display("ERROR cycle %0d: latch request held over a sample without an epoch", cycles);
          end
          if (latch_waiting) begin
            latch_served++;
            if (cycles - latch_asked_at > latch_worst) latch_worst = cycles - latch_asked_at;
            if (cycles - latch_asked_at > 12) begin
              errors++;
              $display("ERROR cycle %0d: latch request served %0d clocks after it", cycles,
                       cycles - latch_asked_at);
            end
            latch_waiting = 0;
          end
        end
        m_latch = latch_request;
        if (latch_request) begin
          latch_asked_at = cycles;
          latch_waiting  = 1;
        end

        if (m_mark_armed) begin
          m_mark_count = m_count;
          m_mark_valid = 1;
          m_mark_event = 1;
          marks_seen++;
        end
        m_mark_armed = edge_seen;

        if (cfg.pps_enable) begin
          if (m_count >= m_pps_next) begin
            longint unsigned diff;
            diff = m_count - m_pps_next;
            if (diff < 2) begin
              m_pps = 1;
              m_pps_event = 1;
              m_pps_end = m_pps_next + cfg.pps_width;
              pps_seen++;
            end else begin
              pps_skips++;
              if (m_count >= m_pps_end) m_pps = 0;
            end
            m_pps_next = m_pps_next + cfg.pps_period;
          end else if (m_count >= m_pps_end) begin
            if (m_pps) pps_fall_counts.push_back(m_count);
            m_pps = 0;
          end
        end

        m_count = (m_count + 2) & mask48;
        if (m_pos == DfeSamplesPerMs - 1) begin
          m_pos = 0;
          m_ms = (m_ms + 1) & 32'hffff_ffff;
          m_period_pos = (m_period_pos + 1 >= period_len) ? 0 : m_period_pos + 1;
        end else begin
          m_pos++;
        end
      end else begin
        m_request = m_request || meas_request;
        m_latch   = m_latch || latch_request;
        if (latch_request) begin
          latch_asked_at = cycles;
          latch_waiting  = 1;
        end
        m_mark_armed = m_mark_armed || edge_seen;
      end

      if (!cfg.pps_enable) begin
        m_pps_next = cfg.pps_phase;
        m_pps_end = 0;
        m_pps = 0;
        m_pps_event = 0;
      end

      // Synchronizer and edge register
      m_mark_prev = m_sync1;
      m_sync1 = m_sync0;
      m_sync0 = time_mark;
    end
  end

  // DFE strobe, one clock in twelve
  int unsigned strobe_phase;
  always @(negedge clk) begin
    if (!rst_n) begin
      strobe_phase <= 0;
      dfe_valid <= 1'b0;
    end else begin
      strobe_phase <= (strobe_phase == 11) ? 0 : strobe_phase + 1;
      dfe_valid <= (strobe_phase == 5);
    end
  end

  // Watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", MaxCycles);
    $finish;
  end

  task automatic wait_samples(int unsigned n);
    repeat (n) begin
      @(posedge clk);
      while (!dfe_valid) @(posedge clk);
    end
  endtask

  task automatic request_pulse();
    @(negedge clk);
    meas_request = 1'b1;
    @(negedge clk);
    meas_request = 1'b0;
  endtask

  task automatic latch_pulse();
    @(negedge clk);
    latch_request = 1'b1;
    @(negedge clk);
    latch_request = 1'b0;
  endtask

  // Pulse the pin off the clock grid
  task automatic mark_pulse(realtime offset, realtime width);
    #(offset);
    time_mark = 1'b1;
    #(width);
    time_mark = 1'b0;
  endtask

  // Reset, then request an epoch in the first clock after it
  task automatic apply_reset(int unsigned clocks);
    int unsigned epochs_before;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
    meas_request = 1'b1;
    @(negedge clk);
    meas_request  = 1'b0;
    epochs_before = epochs_seen;
    wait_samples(2);
    if (epochs_seen != epochs_before + 1 || last_epoch_count != 0) begin
      errors++;
      $display("ERROR: request after reset gave no epoch on sample 0");
    end
  endtask

  initial begin
    int unsigned epochs_before;
    int unsigned rises;
    cfg = '0;
    meas_request = 1'b0;
    latch_request = 1'b0;
    latch_waiting = 0;
    latch_served = 0;
    latch_worst = 0;
    time_mark = 1'b0;
    rst_n = 1'b0;
    errors = 0;
    checks = 0;
    cycles = 0;
    repeat (5) @(negedge clk);

    // Request in the first clock after reset
    $display("time_base: request in the first clock after reset");
    rst_n = 1'b1;
    meas_request = 1'b1;
    @(negedge clk);
    meas_request = 1'b0;
    wait_samples(3);
    if (last_epoch_count != 0 || epochs_seen != 1) begin
      errors++;
      $display("ERROR: first-cycle request gave epoch at count %0d, %0d epochs", last_epoch_count,
               epochs_seen);
    end

    // Periodic epochs every millisecond, then every third
    $display("time_base: periodic epochs, period 1 ms then 3 ms");
    cfg.epoch_enable = 1'b1;
    cfg.epoch_period_ms = 16'd1;
    epochs_before = epochs_seen;
    wait_samples(2 * DfeSamplesPerMs);
    $display("time_base:   %0d epochs over 2 ms", epochs_seen - epochs_before);
    if (epochs_seen - epochs_before != 2) begin
      errors++;
      $display("ERROR: period 1 gave %0d epochs in 2 ms", epochs_seen - epochs_before);
    end
    cfg.epoch_period_ms = 16'd3;
    epochs_before = epochs_seen;
    wait_samples(7 * DfeSamplesPerMs);
    $display("time_base:   %0d epochs over 7 ms at period 3", epochs_seen - epochs_before);
    if (epochs_seen - epochs_before < 2 || epochs_seen - epochs_before > 3) begin
      errors++;
      $display("ERROR: period 3 gave %0d epochs in 7 ms", epochs_seen - epochs_before);
    end

    // Merge a request with the periodic epoch
    $display("time_base: merge of requests, time mark and periodic epoch");
    cfg.epoch_period_ms = 16'd1;
    cfg.epoch_on_time_mark = 1'b1;
    while (!(dfe_valid && m_pos == DfeSamplesPerMs - 1)) @(posedge clk);
    @(negedge clk);
    meas_request = 1'b1;
    time_mark = 1'b1;
    @(negedge clk);
    meas_request = 1'b0;
    @(negedge clk);
    meas_request = 1'b1;
    @(negedge clk);
    meas_request  = 1'b0;
    epochs_before = epochs_seen;
    wait_samples(2);
    time_mark = 1'b0;
    $display("time_base:   %0d epoch for three merged requests", epochs_seen - epochs_before);
    if (epochs_seen - epochs_before != 1 || marks_seen == 0) begin
      errors++;
      $display("ERROR: merged requests gave %0d epochs", epochs_seen - epochs_before);
    end
    cfg.epoch_enable = 1'b0;

    // Latch requests at every clock of the strobe period, between 5 ms periodic epochs, each
    // served by the next strobe, and one beside a host request
    $display("time_base: latch requests between periodic epochs");
    cfg.epoch_enable = 1'b1;
    cfg.epoch_period_ms = 16'd5;
    cfg.epoch_on_time_mark = 1'b0;
    for (int offset = 0; offset < 24; offset++) begin
      int unsigned served_before;
      @(posedge clk);
      while (!dfe_valid) @(posedge clk);
      repeat (offset % 12) @(negedge clk);
      served_before = latch_served;
      epochs_before = epochs_seen;
      if (offset >= 12) begin
        fork
          latch_pulse();
          request_pulse();
        join
      end else begin
        latch_pulse();
      end
      wait_samples(2);
      if (latch_served != served_before + 1 || epochs_seen - epochs_before < 1) begin
        errors++;
        $display("ERROR: latch request at offset %0d not served (%0d epochs)", offset,
                 epochs_seen - epochs_before);
      end
    end
    $display("time_base:   %0d latch requests served, at most %0d clocks after the request",
             latch_served, latch_worst);
    cfg.epoch_enable = 1'b0;

    // Requests on and between strobes
    $display("time_base: random requests and asynchronous time marks");
    for (int i = 0; i < 300; i++) begin
      repeat ($urandom_range(0, 40)) @(negedge clk);
      if ($urandom_range(0, 3) == 0) begin
        latch_pulse();
      end else if ($urandom_range(0, 1) == 0) begin
        request_pulse();
      end else begin
        mark_pulse(real'($urandom_range(1, 9000)) * 1ps, real'($urandom_range(30, 200)) * 1ns);
      end
    end
    $display("time_base:   %0d epochs, %0d time marks so far", epochs_seen, marks_seen);

    // PPS at period 10,000, phase 3,000, width 2,500
    $display("time_base: PPS");
    cfg.pps_period = 32'd10000;
    cfg.pps_phase  = 32'(status.sample_count) + 32'd3001;
    cfg.pps_width  = 32'd2500;
    repeat (2) @(negedge clk);
    cfg.pps_enable = 1'b1;
    pps_rise_counts.delete();
    pps_fall_counts.delete();
    wait_samples(40000);
    rises = pps_rise_counts.size();
    $display("time_base:   %0d PPS pulses", rises);
    if (rises < 7) begin
      errors++;
      $display("ERROR: too few PPS pulses");
    end
    for (int k = 0; k < pps_rise_counts.size(); k++) begin
      longint unsigned edge_count;
      edge_count = longint'(cfg.pps_phase) + longint'(k) * 10000;
      if (pps_rise_counts[k] < edge_count || pps_rise_counts[k] > edge_count + 1) begin
        errors++;
        $display("ERROR: PPS rise %0d at count %0d, edge %0d", k, pps_rise_counts[k], edge_count);
      end
    end
    for (int k = 0; k < pps_fall_counts.size(); k++) begin
      if (pps_fall_counts[k] - pps_rise_counts[k] < 2500 ||
          pps_fall_counts[k] - pps_rise_counts[k] > 2502) begin
        errors++;
        $display("ERROR: PPS pulse %0d from %0d to %0d", k, pps_rise_counts[k], pps_fall_counts[k]);
      end
    end

    // Enable PPS with the phase far in the past
    $display("time_base: PPS enabled late skips missed edges");
    cfg.pps_enable = 1'b0;
    cfg.pps_phase  = 32'd10;
    cfg.pps_period = 32'd3000;
    cfg.pps_width  = 32'd100;
    repeat (2) @(negedge clk);
    cfg.pps_enable = 1'b1;
    wait_samples(1000);
    $display("time_base:   %0d edges skipped", pps_skips);
    if (pps_skips == 0) begin
      errors++;
      $display("ERROR: no skipped PPS edge");
    end

    // Reset in mid-traffic with a request and a mark pending
    $display("time_base: reset in mid-traffic");
    cfg.epoch_enable = 1'b1;
    cfg.epoch_period_ms = 16'd2;
    fork
      request_pulse();
      mark_pulse(3ns, 60ns);
    join
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (status.sample_count != 0 || pps || epoch_event || status.time_mark_valid) begin
      errors++;
      $display("ERROR: outputs not cleared by reset");
    end
    apply_reset(2);
    wait_samples(2 * DfeSamplesPerMs + 100);
    for (int i = 0; i < 50; i++) begin
      repeat ($urandom_range(0, 100)) @(negedge clk);
      request_pulse();
    end

    // Reset alone
    $display("time_base: reset alone");
    cfg = '0;
    apply_reset(2);
    wait_samples(500);

    $display("time_base: %0d checks, %0d samples, %0d epochs, %0d marks, %0d PPS pulses", checks,
             samples_seen, epochs_seen, marks_seen, pps_seen);
    $display("time_base: %0d latch requests served, at most %0d clocks after the request",
             latch_served, latch_worst);
    if (latch_served < 24) begin
      errors++;
      $display("ERROR: only %0d latch requests served", latch_served);
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
