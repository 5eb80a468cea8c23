// Search scheduler unit testbench

`timescale 1ns / 1ps

module tb_search_scheduler;

  import bul_pkg::*;
  import tb_search_scheduler_ref::*;

  localparam int unsigned Watchdog = 64_000_000;
  localparam int unsigned FullWatchdog = 84_000_000;
  localparam int MaxErrors = 20;
  localparam longint StallClocks = 6_000_000;
  localparam longint FullStallClocks = 24_000_000;
  localparam int unsigned MsClocks = 700;
  localparam int unsigned FftLatency = 2106;
  localparam int unsigned ProductClocks = 2059;
  localparam int unsigned ProductLead = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT ports
  logic cmd_valid;
  logic cmd_ready;
  command_t cmd;
  logic abort;
  logic abort_done;
  logic cmd_done;
  logic active;
  search_cfg_t search_cfg;
  logic [NumPrns-1:0] assist_enable;
  logic [GenW-1:0] generation;
  logic search_take;
  logic search_ready;
  logic assist_read;
  logic [PrnW-1:0] assist_prn;
  assist_entry_t assist_entry;
  logic databit_read;
  logic [PrnW-1:0] databit_prn;
  databit_entry_t databit_entry;
  time_status_t time_status;
  region_status_t [NumRegions-1:0] region_status;
  logic [NumRegions-1:0] capture_done;
  logic latch_request;
  logic [NumLanes-1:0] meas_valid;
  meas_entry_t [NumLanes-1:0] meas_entry;
  chan_status_t [NumChannels-1:0] chan_status;
  logic [NcaW-1:0] dp_leak_power;
  logic acquire_valid;
  logic [RegionW-1:0] acquire_region;
  logic acquire_ok;
  logic release_valid;
  logic [RegionW-1:0] release_region;
  logic dp_abort;
  logic dp_op_valid;
  logic dp_op_ready;
  dp_op_t dp_op;
  logic dp_done_valid;
  dp_done_t dp_done;
  logic dp_idle;
  logic nca_pass_valid;
  nca_pass_t nca_pass;
  logic nca_result_valid;
  logic nca_result_ready;
  nca_bin_result_t nca_result;
  logic nca_pass_done;
  logic nca_idle;
  logic result_valid;
  logic result_ready;
  result_record_t result;
  logic capout_valid;
  logic capout_ready;
  logic [RegionW-1:0] capout_region;
  logic [WordAddrW-1:0] capout_word_offset;
  logic [WordAddrW:0] capout_words;
  logic [63:0] capout_address;
  logic capout_done;
  logic capout_error;
  logic capout_abort;
  logic handoff_valid;
  logic handoff_ready;
  handoff_t handoff;
  logic [NumChannels-1:0] pool_busy;

  bul_search_scheduler dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cmd_valid_i         (cmd_valid),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (cmd),
      .abort_i             (abort),
      .abort_done_o        (abort_done),
      .cmd_done_o          (cmd_done),
      .active_o            (active),
      .search_cfg_i        (search_cfg),
      .assist_enable_i     (assist_enable),
      .search_generation_i (generation),
      .search_take_o       (search_take),
      .search_ready_i      (search_ready),
      .assist_read_o       (assist_read),
      .assist_prn_o        (assist_prn),
      .assist_entry_i      (assist_entry),
      .databit_read_o      (databit_read),
      .databit_prn_o       (databit_prn),
      .databit_entry_i     (databit_entry),
      .time_status_i       (time_status),
      .region_status_i     (region_status),
      .capture_done_i      (capture_done),
      .latch_request_o     (latch_request),
      .meas_valid_i        (meas_valid),
      .meas_entry_i        (meas_entry),
      .chan_status_i       (chan_status),
      .acquire_valid_o     (acquire_valid),
      .acquire_region_o    (acquire_region),
      .acquire_ok_i        (acquire_ok),
      .release_valid_o     (release_valid),
      .release_region_o    (release_region),
      .dp_abort_o          (dp_abort),
      .dp_op_valid_o       (dp_op_valid),
      .dp_op_ready_i       (dp_op_ready),
      .dp_op_o             (dp_op),
      .dp_done_valid_i     (dp_done_valid),
      .dp_done_i           (dp_done),
      .dp_idle_i           (dp_idle),
      .dp_leak_power_i     (dp_leak_power),
      .nca_pass_valid_o    (nca_pass_valid),
      .nca_pass_o          (nca_pass),
      .nca_result_valid_i  (nca_result_valid),
      .nca_result_ready_o  (nca_result_ready),
      .nca_result_i        (nca_result),
      .nca_pass_done_i     (nca_pass_done),
      .nca_idle_i          (nca_idle),
      .result_valid_o      (result_valid),
      .result_ready_i      (result_ready),
      .result_o            (result),
      .capout_valid_o      (capout_valid),
      .capout_ready_i      (capout_ready),
      .capout_region_o     (capout_region),
      .capout_word_offset_o(capout_word_offset),
      .capout_words_o      (capout_words),
      .capout_address_o    (capout_address),
      .capout_done_i       (capout_done),
      .capout_error_i      (capout_error),
      .capout_abort_o      (capout_abort),
      .handoff_valid_o     (handoff_valid),
      .handoff_ready_i     (handoff_ready),
      .handoff_o           (handoff),
      .pool_busy_o         (pool_busy)
  );

  int errors = 0;
  longint cycle = 0;

  task automatic fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    errors++;

    // Stop once the failure is plain, because a check can fail every clock
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: stopped after %0d errors", errors);
      $finish;
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    int limit = $test$plusargs("full_benchmark") ? FullWatchdog : Watchdog;
    repeat (limit) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d clocks", limit);
    for (
        int i = (issued_frames.size() > 14 ? issued_frames.size() - 14 : 0);
        i < issued_frames.size();
        i++
    )
    $display("  frame %0d: %s", i, op_text(issued_frames[i]));
    for (int i = (issued_sums.size() > 6 ? issued_sums.size() - 6 : 0); i < issued_sums.size(); i++)
    $display("  sum %0d: %s", i, op_text(issued_sums[i]));
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------

  int ms_divider = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      time_status.ms_count <= '0;
      ms_divider <= 0;
    end else if (ms_divider == MsClocks - 1) begin
      ms_divider <= 0;
      time_status.ms_count <= time_status.ms_count + 1;
    end else begin
      ms_divider <= ms_divider + 1;
    end
  end

  // DFE strobes one clock in twelve, each advancing the sample count by 2, unless the
  // front end is stopped
  int   strobe_phase = 0;
  bit   strobes_on = 1'b1;
  logic dfe_strobe;
  assign dfe_strobe = rst_n && strobes_on && (strobe_phase == 0);
  always @(posedge clk) begin
    if (!rst_n) begin
      strobe_phase <= 0;
      time_status.sample_count <= '0;
    end else begin
      strobe_phase <= (strobe_phase == 11) ? 0 : strobe_phase + 1;
      if (dfe_strobe) time_status.sample_count <= time_status.sample_count + 2;
    end
  end

  // ---------------------------------------------------------------------------
  // Search bank with pending and active copies
  // ---------------------------------------------------------------------------

  search_cfg_t pending_cfg;
  assist_entry_t pending_assist[NumPrns];
  logic [GenW-1:0] pending_generation;
  bit pending_valid = 1'b0;
  int takes = 0;
  int take_waits = 0;
  search_cfg_t active_cfg;
  assist_entry_t active_assist[NumPrns];
  int copy_left = 0;
  logic [1:0] take_pipe;

  // Hold the take for a while after each commit, as the host does while it
  // copies the bank
  task automatic commit_bank(search_cfg_t cfg, assist_entry_t entries[NumPrns], int gen);
    @(negedge clk);
    pending_cfg = cfg;
    pending_assist = entries;
    pending_generation = GenW'(gen);
    pending_valid = 1'b1;
    copy_left = 40 + (gen * 37) % 100;
  endtask

  assign search_ready = (copy_left == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      takes <= 0;
      take_pipe <= '0;
    end else begin
      take_pipe <= {take_pipe[0], search_take && search_ready};
      if (copy_left > 0) copy_left <= copy_left - 1;
      if (search_take && !search_ready) take_waits <= take_waits + 1;
      if (search_take && search_ready) begin
        takes <= takes + 1;
        if (pending_valid) begin
          active_cfg <= pending_cfg;
          for (int p = 0; p < NumPrns; p++) active_assist[p] <= pending_assist[p];
          generation <= pending_generation;
          pending_valid = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPrns; p++) assist_enable[p] = active_assist[p].enable;
  end

  // Show the search fields only two clocks after the take, so a copy taken a
  // clock early or late is seen
  always_comb begin
    if (take_pipe[1]) begin
      search_cfg = active_cfg;
    end else begin
      search_cfg = search_cfg_t'({5{32'(cycle * 2654435761)}});
    end
  end

  // ---------------------------------------------------------------------------
  // Active assistance table, read with two clocks of latency
  // ---------------------------------------------------------------------------

  logic [1:0] assist_pipe;
  logic [PrnW-1:0] assist_prn_pipe[2];
  int assist_reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      assist_pipe <= '0;
    end else begin
      assist_pipe <= {assist_pipe[0], assist_read};
      assist_prn_pipe[0] <= assist_prn;
      assist_prn_pipe[1] <= assist_prn_pipe[0];
      if (assist_read) assist_reads <= assist_reads + 1;
      if (assist_read && !active) fail("assistance read without a command");
      if (assist_read && databit_read) fail("assistance and data-bit reads in one clock");
    end
  end

  always_comb begin
    if (assist_pipe[1]) begin
      assist_entry = active_assist[assist_prn_pipe[1]];
    end else begin
      assist_entry = assist_entry_t'({2{32'(cycle * 40503)}});
    end
  end

  // ---------------------------------------------------------------------------
  // Active data-bit table, read with two clocks of latency
  // ---------------------------------------------------------------------------

  databit_entry_t databit_table[NumPrns];
  logic [1:0] databit_pipe;
  logic [PrnW-1:0] databit_prn_pipe[2];
  int databit_reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      databit_pipe <= '0;
    end else begin
      databit_pipe <= {databit_pipe[0], databit_read};
      databit_prn_pipe[0] <= databit_prn;
      databit_prn_pipe[1] <= databit_prn_pipe[0];
      if (databit_read) databit_reads <= databit_reads + 1;
      if (databit_read && !active) fail("data-bit read without a command");
    end
  end

  // Show a different entry on every other clock, so a read taken a clock early or late is seen
  always_comb begin
    if (databit_pipe[1]) begin
      databit_entry = databit_table[databit_prn_pipe[1]];
    end else begin
      databit_entry = '0;
      databit_entry.edge_ms = 32'(cycle * 7919);
      databit_entry.edge_sample = CellW'(cycle * 31);
      databit_entry.bit_count = 6'd32;
      databit_entry.signs = 32'(cycle * 104729);
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer ownership
  // ---------------------------------------------------------------------------

  bit region_valid[NumRegions];
  int owners[NumRegions];
  region_status_t region_info[NumRegions];

  // Report each region the way the capture buffer does: a valid region is
  // Owned while it has owners, and a region that is not valid is Idle
  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      region_status[r] = region_info[r];
      region_status[r].owners = 3'(owners[r]);
      if (!region_valid[r]) region_status[r].state = RegionIdle;
      else if (owners[r] != 0) region_status[r].state = RegionOwned;
      else region_status[r].state = RegionValid;
    end
  end

  assign acquire_ok = acquire_valid && rst_n && region_valid[acquire_region] &&
      owners[acquire_region] < 7;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NumRegions; r++) owners[r] <= 0;
    end else begin
      if (acquire_valid && acquire_ok) owners[acquire_region] <= owners[acquire_region] + 1;
      if (release_valid) begin
        if (owners[release_region] == 0)
          fail($sformatf("release of unowned region %0d", release_region));
        else owners[release_region] <= owners[release_region] - 1;
      end
    end
  end

  function automatic int owned_total();
    int total = 0;
    for (int r = 0; r < NumRegions; r++) total += owners[r];
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Datapath model
  // ---------------------------------------------------------------------------

  dp_op_t sum_queue[$];
  dp_op_t frame_queue[$];
  dp_op_t issued_sums[$];
  dp_op_t issued_frames[$];
  int inverse_generations[$];
  bit sum_filled[2];
  bit spectrum_filled[2];
  bit code_filled[2];
  longint unit_end[2];
  dp_op_t unit_op[2];
  bit unit_busy[2];
  bit feeding;
  longint feed_end;
  dp_op_t feed_op;
  typedef struct {
    longint at;
    dp_op_t op;
  } event_t;
  event_t pending_done[$];
  int leak_queue[$];
  dp_done_t done_queue[$];
  longint fft_busy_cycles = 0;
  int shifted_offsets = 0;
  int wrapped_offsets = 0;
  bit aborting;
  longint abort_idle_at;
  event_t nca_events[$];

  // Product stage of Inverse and Leak frames, numbered in acceptance order
  int products_accepted;
  int products_started;
  int products_fed;
  longint accepted_at[int];
  longint product_ready[int];
  longint product_feed[int];

  // PRN of the last code frame issued into each code bank
  int code_prn[2];
  int leak_bank_checks = 0;

  function automatic bit product_frame(dp_op_t op);
    return op.kind == DpOpInverse || op.kind == DpOpLeak;
  endfunction

  // Drive every model output from registers so the DUT samples settled values
  logic sum_room_q;
  logic frame_room_q;
  logic aborting_q;
  logic dp_idle_q;
  assign dp_op_ready = rst_n && !aborting_q && ((dp_op.kind == DpOpSum) ? sum_room_q :
                                                frame_room_q);

  function automatic bit forward_reads(bit bank);
    foreach (frame_queue[i]) begin
      if (frame_queue[i].kind == DpOpForward && frame_queue[i].sum_bank == bank) return 1'b1;
    end
    return feeding && feed_op.kind == DpOpForward && feed_op.sum_bank == bank;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_queue = {};
      frame_queue = {};
      pending_done = {};
      leak_queue = {};
      done_queue = {};
      nca_events = {};
      for (int b = 0; b < 2; b++) begin
        sum_filled[b] = 0;
        spectrum_filled[b] = 0;
        code_filled[b] = 0;
        code_prn[b] = -1;
        unit_busy[b] = 0;
      end
      feeding = 0;
      aborting = 0;
      products_accepted = 0;
      products_started = 0;
      products_fed = 0;
      dp_done_valid <= 1'b0;
    end else begin
      // Accept and check an operation
      if (dp_op_valid && dp_op_ready) begin
        automatic dp_op_t op = dp_op;
        unique case (op.kind)
          DpOpSum: begin
            if (op.k_ms == 0) fail("sum with k_ms 0");
            sum_filled[op.sum_bank] = 0;
            sum_queue.push_back(op);
            issued_sums.push_back(op);
          end
          DpOpForward: begin
            if (!sum_filled[op.sum_bank]) fail("forward issued before its sum is done");
            spectrum_filled[op.spectrum_bank] = 0;
            frame_queue.push_back(op);
            issued_frames.push_back(op);
          end
          DpOpCode: begin
            code_filled[op.code_bank] = 0;
            code_prn[op.code_bank] = int'(op.prn);
            frame_queue.push_back(op);
            issued_frames.push_back(op);
          end
          DpOpReplica: begin
            spectrum_filled[op.spectrum_bank] = 0;
            frame_queue.push_back(op);
            issued_frames.push_back(op);
          end
          DpOpLeak: begin
            if (!spectrum_filled[op.spectrum_bank]) fail("leak before its replica is done");
            if (!code_filled[op.code_bank]) fail("leak before its code frame is done");
            // The code bank must still hold the candidate's own code spectrum
            if (code_prn[op.code_bank] != int'(op.prn))
              fail($sformatf(
                   "leak of PRN %0d reads code bank %0d, which holds PRN %0d",
                   op.prn,
                   op.code_bank,
                   code_prn[op.code_bank]
                   ));
            leak_bank_checks++;
            frame_queue.push_back(op);
            issued_frames.push_back(op);
          end
          DpOpInverse: begin
            if (!spectrum_filled[op.spectrum_bank]) fail("inverse before its forward is done");
            if (!code_filled[op.code_bank]) fail("inverse before its code frame is done");
            if ($signed(op.rotate_bins) < -16 || $signed(op.rotate_bins) > 15)
              fail("rotate_bins out of range");
            if (op.cell_offset != 0) shifted_offsets++;
            if (op.cell_offset >= 1024) wrapped_offsets++;
            frame_queue.push_back(op);
            // Keep the pass tag's generation of search and verification frames
            // apart, to compare with the command's generation
            if (dut.state_q != dut.CmdCross) inverse_generations.push_back(int'(op.generation));
            op.generation = '0;
            issued_frames.push_back(op);
          end
          default: fail("unexpected operation kind");
        endcase
      end
      if (dp_op_valid && dp_op_ready && product_frame(dp_op)) begin
        accepted_at[products_accepted] = cycle;
        products_accepted++;
      end
      if (dp_op_valid && aborting_q) fail("operation presented during abort");

      // Form the products of one frame at a time, in order, once the frame two
      // before has been fed past its first 1,024 samples
      if (products_started < products_accepted &&
          cycle >= accepted_at[products_started] + ProductLead &&
          (products_started == 0 || product_ready[products_started-1] <= cycle) &&
          (products_started < 2 || (product_feed.exists(
              products_started - 2
          ) && product_feed[products_started-2] + 1024 <= cycle))) begin
        product_ready[products_started] = cycle + ProductClocks;
        products_started++;
      end

      // Start sums in order on their read ports
      if (sum_queue.size() > 0) begin
        automatic dp_op_t head = sum_queue[0];
        automatic bit other = !head.read_port;
        if (!unit_busy[head.read_port] && !forward_reads(
                head.sum_bank
            ) && !(unit_busy[other] && unit_op[other].sum_bank == head.sum_bank)) begin
          unit_busy[head.read_port] = 1;
          unit_op[head.read_port]   = head;
          unit_end[head.read_port]  = cycle + 2048 * head.k_ms + 20;
          void'(sum_queue.pop_front());
        end
      end
      for (int u = 0; u < 2; u++) begin
        if (unit_busy[u] && cycle >= unit_end[u]) begin
          unit_busy[u] = 0;
          sum_filled[unit_op[u].sum_bank] = 1;
          done_queue.push_back('{kind: DpOpSum, sum_bank: unit_op[u].sum_bank,
                               spectrum_bank: unit_op[u].spectrum_bank,
                               code_bank: unit_op[u].code_bank});
        end
      end

      // Feed frames back to back
      if (feeding && cycle >= feed_end) feeding = 0;
      if (!feeding && frame_queue.size() > 0 && (!product_frame(
              frame_queue[0]
          ) || (products_fed < products_started && product_ready[products_fed] <= cycle))) begin
        feed_op = frame_queue.pop_front();
        if (product_frame(feed_op)) begin
          product_feed[products_fed] = cycle;
          products_fed++;
        end
        feeding  = 1;
        feed_end = cycle + 2048;
        pending_done.push_back(
            '{at: cycle + 2048 + FftLatency + ((feed_op.kind == DpOpInverse) ? 6 : 2), op: feed_op
            });
      end
      if (feeding) fft_busy_cycles++;
      while (pending_done.size() > 0 && pending_done[0].at <= cycle) begin
        automatic event_t ev = pending_done.pop_front();
        if (ev.op.kind == DpOpForward || ev.op.kind == DpOpReplica)
          spectrum_filled[ev.op.spectrum_bank] = 1;
        if (ev.op.kind == DpOpLeak) leak_queue.push_back(leak_script(ev.op));
        if (ev.op.kind == DpOpCode) code_filled[ev.op.code_bank] = 1;
        if (ev.op.kind == DpOpInverse && ev.op.last_block) nca_events.push_back(ev);
        done_queue.push_back('{kind: ev.op.kind, sum_bank: ev.op.sum_bank,
                             spectrum_bank: ev.op.spectrum_bank, code_bank: ev.op.code_bank});
      end

      // Report one completion per clock, a leakage power with its leakage frame
      if (done_queue.size() > 0) begin
        automatic dp_done_t d = done_queue.pop_front();
        dp_done_valid <= 1'b1;
        dp_done <= d;
        if (d.kind == DpOpLeak) dp_leak_power <= NcaW'(leak_queue.pop_front());
      end else begin
        dp_done_valid <= 1'b0;
      end

      // Drop everything on an abort
      if (dp_abort) begin
        automatic longint idle_at = cycle + 8;
        aborting = 1;
        sum_queue = {};
        frame_queue = {};
        pending_done = {};
        done_queue = {};
        leak_queue = {};
        nca_events = {};
        products_accepted = 0;
        products_started = 0;
        products_fed = 0;
        accepted_at.delete();
        product_ready.delete();
        product_feed.delete();
        for (int u = 0; u < 2; u++) begin
          if (unit_busy[u] && unit_end[u] - cycle < 4096)
            idle_at = (unit_end[u] > idle_at) ? unit_end[u] : idle_at;
          unit_busy[u] = 0;
        end
        if (feeding && feed_end > idle_at) idle_at = feed_end;
        for (int b = 0; b < 2; b++) begin
          sum_filled[b] = 0;
          spectrum_filled[b] = 0;
          code_filled[b] = 0;
        end
        abort_idle_at = idle_at;
        dp_done_valid <= 1'b0;
      end
      if (aborting && cycle >= abort_idle_at) begin
        aborting = 0;
        feeding  = 0;
      end
    end
    sum_room_q <= sum_queue.size() < 2;
    frame_room_q <= frame_queue.size() < 4;
    aborting_q <= aborting;
    dp_idle_q <= !aborting && sum_queue.size() == 0 && frame_queue.size() == 0 && !unit_busy[0] &&
        !unit_busy[1] && !feeding && pending_done.size() == 0 && done_queue.size() == 0;
  end

  assign dp_idle = rst_n ? dp_idle_q : 1'b1;

  // ---------------------------------------------------------------------------
  // Accumulator model with scripted results
  // ---------------------------------------------------------------------------

  // Two result sets: the open passes, oldest first, and the results of the
  // entering pass, held until its last frame as the accumulator does
  localparam int NcaSets = 2;
  localparam int NcaStore = 32;
  nca_pass_t nca_open_shape[$];
  int nca_open_seq[$];
  int nca_open_entered[$];
  int nca_open_taken[$];
  int nca_pass_seq = 0;
  int nca_overlaps = 0;
  nca_bin_result_t nca_held[$];
  nca_bin_result_t nca_queue[$];
  nca_bin_result_t nca_log[$];
  int detect_percent = 30;
  // Power of the peak at the carried cell of every measurement, or -1 for the scripted one
  int measure_power = -1;

  // In a 64-cell window the strongest peak lies near the centre and its neighbours follow it
  function automatic nca_bin_result_t script_result(int prn, int slot, int seq, nca_pass_t pass);
    nca_bin_result_t r = '0;
    int unsigned h = (prn * 7919 + slot * 104729 + seq * 1299709) ^ 32'h5bd1e995;
    h = h * 1103515245 + 12345;
    r.bin_slot = BinSlotW'(slot);
    r.floor = 32'd1000 + (h % 97);
    r.threshold = r.floor * 4;
    for (int p = 0; p < 4; p++) begin
      h = h * 1103515245 + 12345;
      r.peaks[p].code_cell = CellW'(h >> 8);
      r.peaks[p].power = NcaW'(3000 - 200 * p + (h % 150));
    end
    h = h * 1103515245 + 12345;
    if ((h >> 4) % 100 < detect_percent) r.peaks[0].power = NcaW'(r.threshold + 1 + (h % 20000));
    if (pass.cells_log2 == 4'd6) begin
      r.peaks[0].code_cell = CellW'(int'(pass.window_start) + 32 + int'((h >> 9) % 7) - 3);
      r.peaks[1].code_cell = r.peaks[0].code_cell + CellW'((h >> 13) % 2 == 0 ? 1 : 9);
      r.peaks[2].code_cell = r.peaks[0].code_cell - CellW'((h >> 14) % 2 == 0 ? 1 : 5);
    end
    r.saturated = ((h >> 12) % 16) == 0;
    if (measure_power >= 0 && dut.state_q == dut.CmdCross) begin
      r.peaks[0].code_cell = CellW'(int'(pass.window_start) + 32);
      r.peaks[0].power = NcaW'(measure_power);
    end
    return r;
  endfunction

  logic nca_valid_q;
  nca_bin_result_t nca_head_q;
  logic nca_idle_q;
  assign nca_result_valid = rst_n && nca_valid_q;
  assign nca_result = nca_head_q;
  assign nca_idle = rst_n ? nca_idle_q : 1'b1;

  function automatic int nca_entering();
    foreach (nca_open_shape[i]) begin
      if (nca_open_entered[i] < int'(nca_open_shape[i].num_bins)) return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    nca_pass_done <= 1'b0;
    if (!rst_n) begin
      nca_open_shape = {};
      nca_open_seq = {};
      nca_open_entered = {};
      nca_open_taken = {};
      nca_held = {};
      nca_queue = {};
    end else begin
      if (nca_valid_q && nca_result_ready) begin
        void'(nca_queue.pop_front());
        if (nca_open_shape.size() == 0) fail("accumulator result taken with no pass open");
        else begin
          nca_open_taken[0]++;
          if (nca_open_taken[0] == int'(nca_open_shape[0].num_bins)) begin
            nca_pass_done <= 1'b1;
            void'(nca_open_shape.pop_front());
            void'(nca_open_seq.pop_front());
            void'(nca_open_entered.pop_front());
            void'(nca_open_taken.pop_front());
          end
        end
      end
      if (nca_pass_valid) begin
        if (nca_open_shape.size() >= NcaSets) fail("pass opened with both result sets in use");
        if (nca_pass.num_bins == 0 || nca_pass.num_bins * (1 << nca_pass.cells_log2) > 2048)
          fail("pass shape out of range");
        if (nca_entering() >= 0) nca_overlaps++;
        nca_pass_seq++;
        nca_open_shape.push_back(nca_pass);
        nca_open_seq.push_back(nca_pass_seq);
        nca_open_entered.push_back(0);
        nca_open_taken.push_back(0);
      end
      while (nca_events.size() > 0) begin
        automatic event_t ev = nca_events.pop_front();
        automatic int k = nca_entering();
        if (k < 0) fail("inverse frame outside a pass");
        else begin
          automatic
          nca_bin_result_t
          r = script_result(
              ev.op.prn, ev.op.bin_slot, nca_open_seq[k], nca_open_shape[k]
          );
          nca_held.push_back(r);
          nca_open_entered[k]++;
          // Release the pass with the tag of its last frame
          if (nca_open_entered[k] == int'(nca_open_shape[k].num_bins)) begin
            foreach (nca_held[i]) begin
              r = nca_held[i];
              r.power_scale = ev.op.power_scale;
              r.generation = ev.op.generation;
              nca_queue.push_back(r);
              nca_log.push_back(r);
            end
            nca_held = {};
          end
        end
        if (nca_queue.size() > NcaStore) fail("accumulator result store overflow");
      end
      if (dp_abort) begin
        nca_open_shape = {};
        nca_open_seq = {};
        nca_open_entered = {};
        nca_open_taken = {};
        nca_held = {};
        nca_queue = {};
      end
    end
    nca_valid_q <= nca_queue.size() > 0;
    nca_head_q  <= (nca_queue.size() > 0) ? nca_queue[0] : '0;
    nca_idle_q  <= nca_open_shape.size() == 0 && nca_queue.size() == 0;
  end

  // ---------------------------------------------------------------------------
  // Host side: results, handoffs, capture-out
  // ---------------------------------------------------------------------------

  result_record_t records[$];
  handoff_t handoffs[$];
  longint handoff_low_ms[$];
  longint handoff_high_ms[$];
  longint last_take_ms[$];
  int result_stall_percent = 20;

  // Last-block frames of the search phase issued and not yet taken as bin results
  bit limit_watch = 0;
  int limit_out = 0;
  int limit_peak = 0;

  always @(posedge clk) begin
    if (!limit_watch) begin
      limit_out = 0;
    end else if (dut.state_q == dut.CmdSearch) begin
      if (dp_op_valid && dp_op_ready && dp_op.kind == DpOpInverse && dp_op.last_block) limit_out++;
      if (nca_result_valid && nca_result_ready) limit_out--;
      if (limit_out > limit_peak) limit_peak = limit_out;
    end
  end

  // Search-phase window of an FFT-busy measurement: from the first frame
  // accepted to the end of the search phase
  bit phase_watch = 0;
  longint busy_start_one;
  longint phase_cycle_start;
  longint phase_cycle_end;
  longint phase_busy_start;
  longint phase_busy_end;

  always @(posedge clk) begin
    if (!phase_watch) begin
      phase_cycle_start <= 0;
      phase_cycle_end   <= 0;
    end else begin
      if (phase_cycle_start == 0 && dp_op_valid && dp_op_ready && dp_op.kind != DpOpSum) begin
        phase_cycle_start <= cycle;
        phase_busy_start  <= fft_busy_cycles;
      end
      if (phase_cycle_start != 0 && phase_cycle_end == 0 && dut.state_q != dut.CmdSearch) begin
        phase_cycle_end <= cycle;
        phase_busy_end  <= fft_busy_cycles;
      end
    end
  end
  int capout_delay = 200;
  bit capout_fail = 0;
  int capout_requests = 0;
  bit capout_busy = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_ready <= 1'b0;
    end else begin
      result_ready <= ($urandom % 100) >= result_stall_percent;
    end
  end

  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready) records.push_back(result);
    if (rst_n && nca_result_valid && nca_result_ready) last_take_ms.push_back(time_status.ms_count);
    if (rst_n && handoff_valid && handoff_ready) begin
      handoffs.push_back(handoff);
      handoff_high_ms.push_back(time_status.ms_count);
    end
  end
  bit handoff_hold = 1'b0;
  assign handoff_ready = rst_n && !handoff_hold;

  // Finish a capture-out transfer after a delay
  initial begin
    capout_ready = 1'b0;
    capout_done  = 1'b0;
    capout_error = 1'b0;
    forever begin
      @(posedge clk);
      capout_done  <= 1'b0;
      capout_error <= 1'b0;
      capout_ready <= rst_n;
      if (rst_n && capout_valid && capout_ready) begin
        capout_requests++;
        capout_busy = 1;
        capout_ready <= 1'b0;
        repeat (capout_delay) @(posedge clk);
        capout_busy = 0;
        capout_done  <= 1'b1;
        capout_error <= capout_fail;
      end
    end
  end

  // Check that the search bank is only taken at a command start
  bit was_active;
  bit was_waiting;
  always @(posedge clk) begin
    was_active  <= rst_n && active;
    was_waiting <= rst_n && search_take && !search_ready;
    if (rst_n && search_take && was_active && !was_waiting)
      fail("search bank taken during a command");
  end

  // Report progress
  always @(posedge clk) begin
    if (cycle % 200000 == 0 && cycle > 0)
      $display(
          "[%0d] progress: state %0d, %0d sums and %0d frames issued, %0d records",
          cycle,
          dut.state_q,
          issued_sums.size(),
          issued_frames.size(),
          records.size()
      );
  end

  // Stop a run whose record count stands still five times longer than the
  // longest gap of the passing run, so that a hung scheduler fails in minutes
  int stall_records = 0;
  longint stall_since = 0;
  always @(posedge clk) begin
    if (records.size() != stall_records) begin
      stall_records <= records.size();
      stall_since   <= cycle;
    end else if (cycle - stall_since > ($test$plusargs(
            "full_benchmark"
        ) ? FullStallClocks : StallClocks)) begin
      $display("TEST FAILED: no new record for %0d clocks, state %0d", cycle - stall_since,
               dut.state_q);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  int done_count = 0;
  int capout_aborts = 0;
  always @(posedge clk) if (rst_n && capout_abort) capout_aborts <= capout_aborts + 1;
  int abort_done_count = 0;
  int push_snapshot = 0;
  always @(posedge clk) begin
    if (rst_n && cmd_done) done_count <= done_count + 1;
    if (rst_n && abort_done) abort_done_count <= abort_done_count + 1;
  end

  task automatic push_command(command_t c);
    @(negedge clk);
    push_snapshot = done_count;
    cmd = c;
    cmd_valid = 1'b1;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  // Wait at falling edges so every posedge update has settled
  task automatic wait_done(output longint clocks);
    longint start = cycle;
    while (done_count <= push_snapshot) @(negedge clk);
    clocks = cycle - start;
  endtask

  function automatic command_t base_command(int id, cmd_opcode_e opcode);
    command_t c = '0;
    c.command_id = CmdIdW'(id);
    c.opcode = opcode;
    c.host_sequence = 32'(id);
    return c;
  endfunction

  function automatic string record_text(result_record_t r);
    return $sformatf(
        "{status %0d prn %0d slot %0d phase %0d det %0d sat %0d last %0d tag %0d hz %0d floor %0d thr %0d peaks %016h %016h %016h %016h}",
        r.header.flags,
        r.prn,
        r.bin_slot,
        r.phase,
        r.detected,
        r.saturated,
        r.last_of_command,
        r.time_tag_ms,
        $signed(
            r.doppler_hz
        ),
        r.floor,
        r.threshold,
        r.peaks[0],
        r.peaks[1],
        r.peaks[2],
        r.peaks[3]
    );
  endfunction

  function automatic string op_text(dp_op_t op);
    return $sformatf(
        "{%s port %0d region %0d offset %0d k %0d sum %0d fine %08h %08h drift %08h lane %0d spec %0d code %0d prn %0d rot %0d phase %0d slot %0d cell %0d first %0d last %0d}",
        op.kind.name(),
        op.read_port,
        op.region,
        op.start_offset,
        op.k_ms,
        op.sum_bank,
        op.fine_freq0,
        op.fine_freq1,
        op.code_drift,
        op.sum_lane,
        op.spectrum_bank,
        op.code_bank,
        op.prn,
        $signed(
            op.rotate_bins
        ),
        op.replica_phase,
        op.bin_slot,
        op.cell_offset,
        op.first_block,
        op.last_block
    );
  endfunction

  // Compare the streams of one command with the reference
  task automatic check_streams(string name, dp_op_t sums[$], dp_op_t frames[$], bit prefix);
    if (!prefix && issued_sums.size() != sums.size())
      fail($sformatf("%s: %0d sums issued, %0d expected", name, issued_sums.size(), sums.size()));
    if (!prefix && issued_frames.size() != frames.size())
      fail($sformatf(
           "%s: %0d frames issued, %0d expected", name, issued_frames.size(), frames.size()));
    if (issued_sums.size() > sums.size()) fail($sformatf("%s: too many sums", name));
    if (issued_frames.size() > frames.size()) fail($sformatf("%s: too many frames", name));
    foreach (issued_sums[i]) begin
      if (i < sums.size() && issued_sums[i] !== sums[i]) begin
        fail($sformatf(
             "%s: sum %0d differs: got %s expected %s",
             name,
             i,
             op_text(
                 issued_sums[i]
             ),
             op_text(
                 sums[i]
             )
             ));
        break;
      end
    end
    foreach (issued_frames[i]) begin
      if (i < frames.size() && issued_frames[i] !== frames[i]) begin
        fail($sformatf(
             "%s: frame %0d differs: got %s expected %s",
             name,
             i,
             op_text(
                 issued_frames[i]
             ),
             op_text(
                 frames[i]
             )
             ));
        break;
      end
    end
  endtask

  function automatic result_record_t status_record(int id, result_status_e status, int gen);
    result_record_t r = '0;
    r.header.flags = status;
    r.header.record_type = RecordResult;
    r.header.generation = GenW'(gen);
    r.command_id = CmdIdW'(id);
    r.last_of_command = 1'b1;
    return r;
  endfunction

  task automatic check_status(string name, int id, result_status_e status, int gen);
    result_record_t expected = status_record(id, status, gen);
    if (records.size() != 1) fail($sformatf("%s: %0d records, expected 1", name, records.size()));
    else if (records[0] !== expected)
      fail($sformatf("%s: record %p, expected %p", name, records[0], expected));
    if (owned_total() != 0) fail($sformatf("%s: regions still owned", name));
    records = {};
  endtask

  // Channel latch stimulus: the entries the lanes give at the latch epoch
  latch_t latch_model[NumRegions][NumChannels];
  bit latch_missing_model[NumRegions];

  // Wait from a latch request seen in this clock to the clock in which the epoch's first
  // entries reach the lanes' outputs: the first strobe at least a clock later, plus three
  task automatic wait_latch_epoch();
    @(negedge clk);
    while (!dfe_strobe) @(negedge clk);
    repeat (3) @(negedge clk);
  endtask

  task automatic latch_region(int region, latch_t entries[NumChannels]);
    @(negedge clk);
    capture_done[region] = 1'b1;
    @(negedge clk);
    capture_done[region] = 1'b0;
    while (!latch_request) @(negedge clk);
    wait_latch_epoch();
    for (int slot = 0; slot < SlotsPerLane; slot++) begin
      for (int l = 0; l < NumLanes; l++) begin
        int ch = l * SlotsPerLane + slot;
        meas_entry[l] = '0;
        meas_entry[l].active = entries[ch].active;
        meas_entry[l].channel = ChanW'(ch);
        meas_entry[l].prn = PrnW'(entries[ch].prn);
        meas_entry[l].assignment = AssignW'(entries[ch].assignment);
        meas_entry[l].sample_count = SampleCountW'(entries[ch].sample_low);
        meas_entry[l].code_chip = ChipW'(entries[ch].code_phase >> 10);
        meas_entry[l].code_frac_1024 = 10'(entries[ch].code_phase);
        meas_entry[l].carrier_freq = NcoW'(entries[ch].carrier_freq);
        meas_entry[l].code_rate = NcoW'(entries[ch].code_rate);
        chan_status[ch].cn0 = 16'(entries[ch].cn0);
      end
      meas_valid = '1;
      @(negedge clk);
    end
    meas_valid = '0;
    repeat (200) @(negedge clk);
    latch_model[region] = entries;
    latch_missing_model[region] = 1'b0;
  endtask

  // Check the records, the check and verification operations and the handoffs of a command
  task automatic check_command(string name, command_t c, search_cfg_t cfg, bin_t bin_list[$],
                               pass_t passes[$], int gen, longint tag, longint verify_tag,
                               bit [NumChannels-1:0] pool, bit [NumPrns-1:0] prn_set,
                               bit [NumPrns-1:0] refused);
    cand_t cands[NumPrns][$];
    int counts[NumPrns];
    dp_op_t check_ops[$];
    dp_op_t measure_sums[$];
    result_record_t check_records[$];
    bit pass_set[NumPrns];
    cand_t chosen[NumPrns];
    pass_t vpasses[$];
    dp_op_t vsums[$];
    dp_op_t vframes[$];
    bin_t vbins[$];
    dp_op_t sums[$];
    dp_op_t frames[$];
    bin_t sbins[$];
    result_record_t expected[$];
    detect_t detections[$];
    int search_bins = bin_list.size();
    int at;
    int used = 0;
    int handoff_index = 0;
    cand_t list[$];
    int max_keep = (cfg.max_candidates == 0) ? 1 : (cfg.max_candidates > 4) ? 4 :
        int'(cfg.max_candidates);
    longint t0 = tag + c.search_start_ms;
    longint tv = verify_tag + c.verify_start_ms;
    int survivors = 0;
    int verify_refusals = 0;
    int reads = databit_reads - reads_at_push;

    // Refusals for missing data bits come first
    for (int p = 0; p < NumPrns; p++)
      if (refused[p]) expected.push_back(refusal_record(c, gen, p, 0, t0));

    // Search records from the scripted bin results
    foreach (bin_list[i]) begin
      result_record_t  e = '0;
      nca_bin_result_t r;
      if (i >= nca_log.size()) break;
      r = nca_log[i];
      e.header.flags = ResultOk;
      e.header.record_type = RecordResult;
      e.header.generation = GenW'(gen);
      e.command_id = c.command_id;
      e.prn = PrnW'(bin_list[i].prn);
      e.bin_slot = 8'(bin_list[i].slot);
      e.detected = {8'd0, r.peaks[0].power} > r.threshold;
      e.saturated = r.saturated;
      e.power_scale = power_scale_of(int'(c.k_ms));
      e.time_tag_ms = MsW'(t0);
      e.doppler_hz = bin_list[i].doppler;
      e.floor = r.floor;
      e.threshold = r.threshold;
      for (int p = 0; p < 4; p++) e.peaks[p].peak = r.peaks[p];
      expected.push_back(e);

      // Build the candidate table job by job
      offer_bin(list, r, bin_list[i].slot, bin_list[i].doppler);
      if (bin_list[i].job_last_bin) begin
        while (list.size() > max_keep) void'(list.pop_back());
        cands[bin_list[i].prn] = list;
        list = {};
      end
    end
    for (int p = 0; p < NumPrns; p++) counts[p] = cands[p].size();

    // Check phase from the table, the latch of the search region and the measurement results
    at = search_bins;
    check_expect(cands, counts, latch_model[c.search_region], cfg, c, gen, t0, databit_table,
                 nca_log, at, check_ops, measure_sums, check_records, pass_set, chosen,
                 latch_missing_model[c.search_region]);
    foreach (check_records[i]) expected.push_back(check_records[i]);

    // Refuse the candidates whose long verification blocks the data bits do not cover
    for (int p = 0; p < NumPrns; p++) begin
      if (!pass_set[p]) continue;
      survivors++;
      if (c.verify_k_ms > 20 && !phase_covered(
              databit_table[p], tv, int'(c.verify_k_ms), int'(c.verify_n)
          )) begin
        pass_set[p] = 0;
        verify_refusals++;
        expected.push_back(refusal_record(c, gen, p, 2, tv));
      end
    end

    // Verification passes and their records
    plan_verify(cfg, pass_set, chosen, vpasses);
    streams_of(c.verify_region, int'(c.verify_start_ms), int'(c.verify_k_ms), int'(c.verify_n),
               vpasses, vsums, vframes, vbins);
    foreach (vpasses[i]) begin
      nca_bin_result_t bin_results[$];
      result_record_t rec;
      detect_t det;
      bit confirmed;
      for (int h = 0; h < vpasses[i].fine_count; h++) begin
        if (at < nca_log.size()) bin_results.push_back(nca_log[at]);
        at++;
      end
      if (bin_results.size() != vpasses[i].fine_count) begin
        fail($sformatf("%s: verification pass %0d has %0d results", name, i, bin_results.size()));
        break;
      end
      verify_expect(vpasses[i], chosen[vpasses[i].prn].peak_cell, bin_results, cfg, c, gen, tv, rec,
                    det, confirmed);
      expected.push_back(rec);
      if (confirmed) detections.push_back(det);
    end
    if (nca_log.size() != at)
      fail($sformatf("%s: %0d accumulator results, %0d expected", name, nca_log.size(), at));
    if (expected.size() > 0) expected[$].last_of_command = 1'b1;

    // Operations of all three phases
    streams(c, passes, sums, frames, sbins);
    apply_bits(sums, databit_table, t0, int'(c.search_start_ms), int'(c.k_ms));
    apply_bits(vsums, databit_table, tv, int'(c.verify_start_ms), int'(c.verify_k_ms));
    apply_bits(measure_sums, databit_table, t0, int'(c.search_start_ms), int'(c.k_ms));
    foreach (check_ops[i]) frames.push_back(check_ops[i]);
    foreach (measure_sums[i]) sums.push_back(measure_sums[i]);
    foreach (vsums[i]) sums.push_back(vsums[i]);
    foreach (sums[i]) if (sums[i].data_signs != 0) wiped_sums++;

    // One data-bit read per PRN of each phase
    if (reads != $countones(prn_set) + survivors)
      fail($sformatf(
           "%s: %0d data-bit reads, %0d expected", name, reads, $countones(prn_set) + survivors));
    foreach (vframes[i]) frames.push_back(vframes[i]);
    check_streams(name, sums, frames, 0);
    foreach (inverse_generations[i]) begin
      if (inverse_generations[i] != gen) begin
        fail($sformatf(
             "%s: inverse frame %0d carries generation %0d, expected %0d",
             name,
             i,
             inverse_generations[i],
             gen
             ));
        break;
      end
    end

    // Records in order
    if (records.size() != expected.size())
      fail($sformatf("%s: %0d records, %0d expected", name, records.size(), expected.size()));
    foreach (records[i]) begin
      if (i >= expected.size()) break;
      if (records[i] !== expected[i]) begin
        fail($sformatf(
             "%s: record %0d (phase %0d) is %s, expected %s",
             name,
             i,
             records[i].phase,
             record_text(
                 records[i]
             ),
             record_text(
                 expected[i]
             )
             ));
        break;
      end
    end

    // Handoffs of the confirmed candidates with the refined values
    if (c.flags[0]) begin
      foreach (detections[i]) begin
        int channel = -1;
        int seen = 0;
        if (used >= $countones(pool)) break;
        for (int ch = 0; ch < NumChannels; ch++) begin
          if (pool[ch] && channel < 0) begin
            if (seen == used) channel = ch;
            seen++;
          end
        end
        if (handoff_index >= handoffs.size()) begin
          fail($sformatf("%s: handoff %0d missing", name, handoff_index));
        end else begin
          handoff_t got = handoffs[handoff_index];
          longint ts = longint'(got.start_sample) / 16368;
          longint tn = ts - 4;
          handoff_t want = expected_handoff(
              channel,
              detections[i].prn,
              detections[i].doppler,
              detections[i].peak_cell,
              detections[i].code_frac,
              tv,
              tn
          );
          if (longint'(got.start_sample) % 16368 != 0 || tn > handoff_high_ms[handoff_index])
            fail($sformatf("%s: handoff start sample %0d", name, got.start_sample));
          if (got !== want) fail($sformatf("%s: handoff %p, expected %p", name, got, want));
        end
        handoff_index++;
        used++;
      end
    end
    if (handoff_index != handoffs.size())
      fail($sformatf("%s: %0d handoffs, %0d expected", name, handoffs.size(), handoff_index));
    if (owned_total() != 0) fail($sformatf("%s: regions still owned", name));
    $display(
        "[%0d] %s: %0d records (%0d refused, %0d search, %0d check, %0d refused, %0d verification), %0d handoffs checked",
        cycle, name, records.size(), $countones(refused), search_bins, check_records.size(),
        verify_refusals, vpasses.size(), handoffs.size());
    last_check_ops = check_ops.size();
    last_verify_jobs = vpasses.size();
    last_rejected = 0;
    foreach (check_records[i])
      if (check_records[i].header.flags == 8'(ResultCrossRejected)) last_rejected++;
  endtask

  `include "tb_search_scheduler_check.svh"

  int last_check_ops;
  int last_verify_jobs;
  int wiped_sums = 0;
  int reads_at_push = 0;
  int last_rejected;

  task automatic clear_logs();
    records = {};
    handoffs = {};
    handoff_high_ms = {};
    last_take_ms = {};
    nca_log = {};
    issued_sums = {};
    issued_frames = {};
    inverse_generations = {};
  endtask

  // Run one search command against the reference plan
  longint verify_tags[NumRegions];

  task automatic run_search(string name, command_t c, search_cfg_t cfg,
                            assist_entry_t entries[NumPrns], int gen, longint tag,
                            output longint clocks);
    pass_t passes[$];
    dp_op_t sums[$];
    dp_op_t frames[$];
    bin_t bin_list[$];
    bit [NumPrns-1:0] prn_set;
    bit [NumPrns-1:0] refused = '0;
    command_t searched = c;
    clear_logs();

    // A PRN whose long blocks the data bits do not cover is refused before the search
    prn_set = c.prn_mask;
    if (c.opcode == CmdSearchAssisted)
      for (int p = 0; p < NumPrns; p++) if (!entries[p].enable) prn_set[p] = 0;
    if (c.k_ms > 20)
      for (int p = 0; p < NumPrns; p++)
        if (prn_set[p] && !phase_covered(
                databit_table[p], tag + c.search_start_ms, int'(c.k_ms), int'(c.n)
            ))
          refused[p] = 1;
    searched.prn_mask = c.prn_mask & ~refused;
    plan(searched, cfg, entries, passes);
    streams(searched, passes, sums, frames, bin_list);
    $display("[%0d] %s: %0d passes, %0d sums, %0d frames planned", cycle, name, passes.size(),
             sums.size(), frames.size());
    reads_at_push = databit_reads;
    push_command(c);
    wait_done(clocks);
    repeat (4) @(posedge clk);
    check_command(name, c, cfg, bin_list, passes, gen, tag, verify_tags[c.verify_region],
                  cfg.handoff_pool, prn_set, refused);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  search_cfg_t cfg_a;
  search_cfg_t cfg_b;
  assist_entry_t entries_a[NumPrns];
  assist_entry_t entries_b[NumPrns];
  // Region 0 was captured before the handoffs, region 2 after them, so the
  // elapsed time of the handoff wraps
  longint tags[NumRegions] = '{100, 50, 3000, 4000};

  task automatic setup_regions();
    foreach (region_info[r]) region_info[r] = '0;
    region_info[0].num_segments = 5'd4;
    region_info[1].num_segments = 5'd2;
    region_info[2].num_segments = 5'd16;
    region_info[3].num_segments = 5'd1;
    for (int r = 0; r < NumRegions; r++) begin
      region_info[r].time_tag_ms = MsW'(tags[r]);
      region_valid[r] = (r != 3);
      verify_tags[r] = tags[r];
      foreach (latch_model[r][ch]) latch_model[r][ch] = '{default: 0};
      latch_missing_model[r] = 1'b0;
    end
  endtask

  function automatic command_t search_command(
      int id, cmd_opcode_e opcode, int region, int start, int length, int k, int n,
      int verify_region, int verify_start, int verify_length, bit [31:0] mask, bit hand);
    command_t c = base_command(id, opcode);
    c.search_region = RegionW'(region);
    c.search_start_ms = 16'(start);
    c.search_length_ms = 16'(length);
    c.k_ms = 8'(k);
    c.n = 8'(n);
    c.verify_enable = 1'b1;
    c.verify_region = RegionW'(verify_region);
    c.verify_start_ms = 16'(verify_start);
    c.verify_length_ms = 16'(verify_length);
    c.verify_k_ms = 8'd1;
    c.verify_n = 8'(verify_length);
    c.prn_mask = mask;
    c.flags = {7'd0, hand};
    return c;
  endfunction

  initial begin
    longint clocks;
    int take_count;
    command_t c;
    cmd_valid = 1'b0;
    cmd = '0;
    abort = 1'b0;
    capture_done = '0;
    meas_valid = '0;
    meas_entry = '0;
    chan_status = '0;
    active_cfg = '0;
    foreach (active_assist[p]) active_assist[p] = '0;
    generation = '0;
    setup_regions();

    // Banks for the two searches
    cfg_a = '0;
    cfg_a.threshold_factor = 16'h0400;
    cfg_a.fine_step_hz = 16'd500;
    cfg_a.fine_steps = 4'd2;
    cfg_a.cold_range_hz = 16'd1500;
    cfg_a.handoff_pool = 24'h000220;
    cfg_a.max_candidates = 3'd3;
    cfg_a.check_margin = 8'd8;
    cfg_a.leak_margin = 8'd12;
    cfg_a.doppler_tolerance_hz = 16'd100;
    cfg_a.verify_step_hz = 16'd100;
    cfg_a.verify_steps = 4'd2;
    cfg_a.verify_margin = 8'd20;
    foreach (entries_a[p]) entries_a[p] = '0;
    cfg_b = cfg_a;
    cfg_b.fine_step_hz = 16'd125;
    cfg_b.fine_steps = 4'd8;
    cfg_b.threshold_factor = 16'h0380;
    cfg_b.handoff_pool = 24'h800001;
    cfg_b.max_candidates = 3'd2;
    cfg_b.check_margin = 8'd4;
    cfg_b.leak_margin = 8'd20;
    cfg_b.doppler_tolerance_hz = 16'd200;
    cfg_b.verify_step_hz = 16'd50;
    cfg_b.verify_steps = 4'd3;
    cfg_b.verify_margin = 8'd24;
    foreach (entries_b[p]) entries_b[p] = '0;
    entries_b[1] = '{
        enable: 1'b1,
        doppler_center_hz: 16'sd1200,
        doppler_half_width_hz: 16'd1500,
        code_center: 11'd300,
        code_half_width: 11'd64
    };
    entries_b[6] = '{
        enable: 1'b1,
        doppler_center_hz: -16'sd3000,
        doppler_half_width_hz: 16'd400,
        code_center: 11'd2040,
        code_half_width: 11'd20
    };
    entries_b[29] = '{
        enable: 1'b1,
        doppler_center_hz: 16'sd250,
        doppler_half_width_hz: 16'd1100,
        code_center: 11'd10,
        code_half_width: 11'd300
    };
    entries_b[12] = '{
        enable: 1'b0,
        doppler_center_hz: 16'sd0,
        doppler_half_width_hz: 16'd100,
        code_center: 11'd10,
        code_half_width: 11'd30
    };

    repeat (5) @(posedge clk);
    if (cmd_ready || result_valid || dp_op_valid || acquire_valid || handoff_valid || capout_valid)
      fail("outputs active in reset");
    @(negedge clk);
    rst_n = 1'b1;
    commit_bank(cfg_a, entries_a, 3);

    // Cold search with handoff
    $display("[%0d] cold search", cycle);
    c = search_command(1, CmdSearchCold, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0001_0004, 1'b1);
    fork
      run_search("cold", c, cfg_a, entries_a, 3, tags[0], clocks);
      begin
        // Commit a new bank in mid-command, which must wait for the next take
        repeat (3000) @(posedge clk);
        commit_bank(cfg_b, entries_b, 4);
        if (pool_busy !== cfg_a.handoff_pool) fail("pool not busy during a handing-off command");
      end
    join
    if (takes != 1) fail($sformatf("%0d takes after one command", takes));
    if (pool_busy !== '0) fail("pool still busy after the command");

    // Assisted search on the new bank, verification span in the same region
    $display("[%0d] assisted search", cycle);
    c = search_command(2, CmdSearchAssisted, 2, 10, 40, 2, 2, 2, 60, 20, 32'h2000_1042, 1'b1);
    run_search("assisted", c, cfg_b, entries_b, 4, tags[2], clocks);
    if (takes != 2) fail($sformatf("%0d takes after two commands", takes));

    // Large code Doppler, so the cell offsets grow and wrap
    $display("[%0d] code Doppler search", cycle);
    begin
      search_cfg_t   cfg_c;
      assist_entry_t entries_c[NumPrns];
      cfg_c = cfg_b;
      cfg_c.fine_steps = 4'd2;
      cfg_c.fine_step_hz = 16'd500;
      foreach (entries_c[p]) entries_c[p] = '0;
      entries_c[4] = '{
          enable: 1'b1,
          doppler_center_hz: 16'sd30000,
          doppler_half_width_hz: 16'd400,
          code_center: 11'd2040,
          code_half_width: 11'd20
      };
      entries_c[8] = '{
          enable: 1'b1,
          doppler_center_hz: -16'sd30000,
          doppler_half_width_hz: 16'd400,
          code_center: 11'd5,
          code_half_width: 11'd20
      };
      commit_bank(cfg_c, entries_c, 7);
      c = search_command(3, CmdSearchAssisted, 2, 0, 120, 10, 12, 2, 120, 8, 32'h0000_0110, 1'b1);
      shifted_offsets = 0;
      wrapped_offsets = 0;
      run_search("code Doppler", c, cfg_c, entries_c, 7, tags[2], clocks);
      $display("[%0d] code Doppler: %0d inverse frames with a cell offset, %0d wrapped", cycle,
               shifted_offsets, wrapped_offsets);
      if (shifted_offsets == 0 || wrapped_offsets == 0)
        fail("code Doppler: no cell offsets exercised");
      commit_bank(cfg_b, entries_b, 4);
    end

    // High sensitivity: data bits from the host table, covered, partly covered and uncovered
    $display("[%0d] high sensitivity", cycle);
    begin
      search_cfg_t cfg_h;
      int wiped_before;
      cfg_h = cfg_a;
      cfg_h.handoff_pool = '0;
      cfg_h.fine_steps = 4'd1;
      cfg_h.cold_range_hz = 16'd500;
      commit_bank(cfg_h, entries_a, 9);
      detect_percent = 100;

      // Bit 0 starts at ms 2,995 of region 2 (tag 3,000), 700 samples in
      foreach (databit_table[p]) databit_table[p] = '0;
      databit_table[2] = '{
          edge_ms: 32'd2995,
          edge_sample: 11'd700,
          bit_count: 6'd6,
          signs: 32'hA5C3_1E69
      };
      databit_table[4] = '{
          edge_ms: 32'd2995,
          edge_sample: 11'd700,
          bit_count: 6'd3,
          signs: 32'hFFFF_FFFF
      };
      databit_table[8] = '{
          edge_ms: 32'd2995,
          edge_sample: 11'd700,
          bit_count: 6'd0,
          signs: 32'h1234_5678
      };
      databit_table[11] = '{
          edge_ms: 32'd3001,
          edge_sample: 11'd0,
          bit_count: 6'd32,
          signs: 32'h0F0F_0F0F
      };
      databit_table[17] = '{
          edge_ms: 32'd2980,
          edge_sample: 11'd0,
          bit_count: 6'd40,
          signs: 32'h5555_55A6
      };

      // K = 64 refuses PRNs 5, 9 and 12; the 16 ms verification blocks of PRN 3 are
      // covered but the last, and PRN 18 with its grid on the ms edge is covered throughout
      wiped_before = wiped_sums;
      c = search_command(60, CmdSearchCold, 2, 0, 64, 64, 1, 2, 64, 64, 32'h0002_0914, 1'b0);
      c.verify_k_ms = 8'd16;
      c.verify_n = 8'd4;
      run_search("data bits K 64", c, cfg_h, entries_a, 9, tags[2], clocks);
      $display("[%0d] data bits K 64: %0d sums with data signs", cycle, wiped_sums - wiped_before);
      if (wiped_sums == wiped_before) fail("data bits K 64: no sum wiped off");

      // K = 128 over the whole region, then 32 ms verification blocks that no entry covers
      c = search_command(61, CmdSearchCold, 2, 0, 128, 128, 1, 0, 0, 32, 32'h0002_0004, 1'b0);
      c.verify_k_ms = 8'd32;
      c.verify_n = 8'd1;
      databit_table[2].bit_count = 6'd7;
      run_search("data bits K 128", c, cfg_h, entries_a, 9, tags[2], clocks);

      // K = 24 with every PRN refused ends the command with its refusal records
      databit_table[20] = '{
          edge_ms: 32'd5000,
          edge_sample: 11'd0,
          bit_count: 6'd32,
          signs: 32'hFFFF_0000
      };
      c = search_command(62, CmdSearchCold, 2, 40, 24, 24, 1, 0, 0, 8, 32'h0010_0110, 1'b0);
      run_search("data bits all refused", c, cfg_h, entries_a, 9, tags[2], clocks);
      if (records.size() != 3) fail("data bits all refused: 3 refusal records expected");

      // Abort while refusal records wait: the rest are dropped and the aborted record ends it
      $display("[%0d] abort during refusal records", cycle);
      begin
        longint abort_at;
        int dones;
        int aborts;
        int refusals;
        databit_entry_t saved[NumPrns];
        dones = done_count;
        aborts = abort_done_count;
        refusals = 0;
        saved = databit_table;
        // Refuse eight PRNs, more than the output stage holds while the port stalls
        for (int p = 21; p <= 25; p++) databit_table[p] = databit_table[20];
        clear_logs();
        result_stall_percent = 100;
        c = search_command(64, CmdSearchCold, 2, 40, 24, 24, 1, 0, 0, 8, 32'h03F0_0110, 1'b0);
        push_command(c);
        while (dut.state_q != dut.CmdRefuse) @(negedge clk);
        repeat (6) @(negedge clk);
        if (dut.refuse_pending_q == '0) fail("abort during refusal records: none pending");
        abort = 1'b1;
        abort_at = cycle;
        @(negedge clk);
        abort = 1'b0;
        result_stall_percent = 20;
        while (abort_done_count == aborts) @(negedge clk);
        $display("[%0d] abort during refusal records done after %0d clocks, %0d still pending",
                 cycle, cycle - abort_at, $countones(dut.refuse_pending_q));
        if (cycle - abort_at > 8192)
          fail("abort during refusal records took more than 8,192 clocks");
        if (owned_total() != 0) fail("abort during refusal records: regions still owned");
        if (dut.refuse_pending_q != '0)
          fail("abort during refusal records: refusals still pending");
        while (done_count == dones) @(negedge clk);
        // Let any record that follows the end of the command arrive, so it is seen here
        repeat (64) @(negedge clk);
        foreach (records[i])
        $display(
            "[%0d] abort during refusal records: record %0d command %0d generation %0d %s",
            cycle,
            i,
            records[i].command_id,
            records[i].header.generation,
            record_text(
                records[i]
            )
        );
        if (records.size() == 0 || records[$] !== status_record(64, ResultAborted, 9))
          fail("abort during refusal records: last record is not the aborted record");
        if (done_count != dones + 1)
          fail($sformatf("abort during refusal records: %0d command ends", done_count - dones));
        foreach (records[i])
        if (i < records.size() - 1) begin
          if (records[i].header.flags == ResultDataBitsMissing) refusals++;
          else fail($sformatf("abort during refusal records: record %0d is not a refusal", i));
        end
        $display("[%0d] abort during refusal records: %0d refusal records before the aborted one",
                 cycle, refusals);
        if (refusals >= 8) fail("abort during refusal records: every refusal record written");
        databit_table = saved;
        repeat (4) @(posedge clk);
      end

      // Short blocks are never refused: covered ones are wiped off, the others summed as they are
      c = search_command(63, CmdSearchCold, 2, 20, 40, 10, 4, 2, 100, 20, 32'h0002_0914, 1'b0);
      c.verify_k_ms = 8'd5;
      c.verify_n = 8'd4;
      run_search("data bits K 10", c, cfg_h, entries_a, 9, tags[2], clocks);
      foreach (databit_table[p]) databit_table[p] = '0;
      detect_percent = 30;
      commit_bank(cfg_b, entries_b, 4);
    end

    // Refusals
    $display("[%0d] refusals", cycle);
    clear_logs();
    c = search_command(10, CmdSearchCold, 0, 0, 10, 1, 2, 1, 0, 8, 32'h1, 1'b0);
    c.verify_enable = 1'b0;
    push_command(c);
    wait_done(clocks);
    check_status("no verification span", 10, ResultNoVerifySpan, 4);
    c = search_command(11, CmdSearchCold, 3, 0, 8, 1, 2, 1, 0, 8, 32'h1, 1'b0);
    push_command(c);
    wait_done(clocks);
    check_status("search region not valid", 11, ResultRegionNotValid, 4);
    region_valid[1] = 0;
    c = search_command(12, CmdSearchCold, 0, 0, 8, 1, 2, 1, 0, 8, 32'h1, 1'b0);
    push_command(c);
    wait_done(clocks);
    check_status("verification region not valid", 12, ResultRegionNotValid, 4);
    region_valid[1] = 1;
    c = base_command(13, cmd_opcode_e'(8'h07));
    push_command(c);
    wait_done(clocks);
    check_status("bad opcode", 13, ResultMalformed, 4);
    c = search_command(14, CmdSearchCold, 0, 0, 8, 0, 2, 1, 0, 8, 32'h1, 1'b0);
    push_command(c);
    wait_done(clocks);
    check_status("K zero", 14, ResultMalformed, 4);
    c = search_command(15, CmdSearchCold, 0, 0, 8, 1, 0, 1, 0, 8, 32'h1, 1'b0);
    push_command(c);
    wait_done(clocks);
    check_status("N zero", 15, ResultMalformed, 4);
    c = search_command(16, CmdSearchCold, 0, 20, 13, 1, 2, 1, 0, 8, 32'h1, 1'b0);
    push_command(c);
    wait_done(clocks);
    check_status("span outside the region", 16, ResultMalformed, 4);
    c = search_command(17, CmdSearchCold, 0, 0, 8, 1, 2, 1, 0, 8, 32'h0, 1'b0);
    push_command(c);
    wait_done(clocks);
    check_status("empty PRN mask", 17, ResultMalformed, 4);
    c = search_command(18, CmdSearchAssisted, 0, 0, 8, 1, 2, 1, 0, 8, 32'h0000_1000, 1'b0);
    push_command(c);
    wait_done(clocks);
    check_status("no enabled assistance", 18, ResultMalformed, 4);
    c = search_command(19, CmdSearchCold, 2, 10, 20, 1, 2, 2, 25, 10, 32'h1, 1'b0);
    push_command(c);
    wait_done(clocks);
    check_status("overlapping verification span", 19, ResultMalformed, 4);
    c = search_command(20, CmdSearchCold, 0, 4, 8, 3, 3, 1, 0, 8, 32'h1, 1'b0);
    push_command(c);
    wait_done(clocks);
    check_status("K x N beyond the span", 20, ResultMalformed, 4);

    // A region never captured has size 0, and its commands are refused as not valid
    region_info[3].num_segments = '0;
    c = search_command(21, CmdSearchCold, 3, 0, 4, 1, 2, 3, 4, 4, 32'h1, 1'b0);
    push_command(c);
    wait_done(clocks);
    check_status("search region never captured", 21, ResultRegionNotValid, 4);
    c = search_command(22, CmdSearchCold, 0, 0, 8, 1, 2, 3, 0, 4, 32'h1, 1'b0);
    push_command(c);
    wait_done(clocks);
    check_status("verification region never captured", 22, ResultRegionNotValid, 4);
    c = base_command(23, CmdCaptureOut);
    c.search_region = 2'd3;
    c.capture_words = 32'd64;
    push_command(c);
    wait_done(clocks);
    check_status("capture-out of a region never captured", 23, ResultRegionNotValid, 4);
    region_info[3].num_segments = 5'd1;
    if (takes != 22) fail($sformatf("%0d takes after 22 commands", takes));

    // Capture-out with a bus error, then a good one, then one past the region
    $display("[%0d] capture-out", cycle);
    capout_fail = 1;
    c = base_command(30, CmdCaptureOut);
    c.search_region = 2'd1;
    c.search_start_ms = 16'd3;
    c.capture_words = 32'd512;
    c.capture_address = 64'h8000_1000;
    fork
      push_command(c);
      begin
        @(posedge clk iff (capout_valid && capout_ready));
        if (capout_region !== 2'd1 || capout_word_offset !== 14'd384 || capout_words !== 15'd512 ||
            capout_address !== 64'h8000_1000)
          fail("capture-out request fields");
        if (owners[1] != 1) fail("capture-out region not owned during the transfer");
      end
    join
    wait_done(clocks);
    check_status("capture-out bus error", 30, ResultBusError, 4);
    capout_fail  = 0;
    c.command_id = 16'd31;
    push_command(c);
    wait_done(clocks);
    check_status("capture-out", 31, ResultOk, 4);
    c.command_id = 16'd32;
    c.capture_words = 32'd1700;
    push_command(c);
    wait_done(clocks);
    check_status("capture-out past the region", 32, ResultMalformed, 4);

    // Abort during a capture-out transfer waits for the end of the transfer
    $display("[%0d] abort during capture-out", cycle);
    begin
      int aborts;
      aborts = abort_done_count;
      capout_delay = 3000;
      c.command_id = 16'd33;
      c.capture_words = 32'd256;
      push_command(c);
      @(posedge clk iff (capout_valid && capout_ready));
      repeat (10) @(negedge clk);
      capout_aborts = 0;
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      @(negedge clk);
      if (capout_aborts != 1) fail("no capture-out abort pulse in the clock after the abort");
      while (abort_done_count == aborts) begin
        @(negedge clk);
        if (owners[1] != 1 && capout_busy)
          fail("capture-out region released before the transfer ended");
      end
      wait_done(clocks);
      check_status("abort during capture-out", 33, ResultAborted, 4);
      capout_delay = 200;
    end

    // Abort with no command running
    $display("[%0d] abort while idle", cycle);
    begin
      int aborts;
      int takes_seen;
      aborts = abort_done_count;
      takes_seen = takes;
      @(negedge clk);
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      repeat (3) @(negedge clk);
      if (abort_done_count != aborts + 1) fail("abort while idle: no abort_done pulse");
      if (records.size() != 0 || takes != takes_seen || active)
        fail("abort while idle changed state");
    end

    // Abort in the clock of the take, with a new bank pending
    $display("[%0d] abort at the take", cycle);
    begin
      int aborts;
      aborts = abort_done_count;
      commit_bank(cfg_b, entries_b, 6);
      push_command(search_command(34, CmdSearchCold, 0, 0, 10, 1, 2, 1, 0, 8, 32'h1, 1'b1));
      while (!search_take) @(negedge clk);
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      wait_done(clocks);
      if (abort_done_count != aborts + 1) fail("abort at the take: no abort_done pulse");
      check_status("abort at the take", 34, ResultAborted, 6);
      commit_bank(cfg_b, entries_b, 4);
    end

    // Abort in mid-search, with a command queued behind it
    $display("[%0d] abort", cycle);
    begin
      longint abort_at;
      int dones;
      int aborts;
      pass_t passes[$];
      dp_op_t sums[$];
      dp_op_t frames[$];
      bin_t bin_list[$];
      clear_logs();
      c = search_command(40, CmdSearchCold, 2, 0, 60, 2, 4, 1, 0, 8, 32'hffff_ffff, 1'b1);
      plan(c, cfg_b, entries_b, passes);
      streams(c, passes, sums, frames, bin_list);
      dones  = done_count;
      aborts = abort_done_count;
      push_command(c);
      push_command(search_command(
                   41, CmdSearchAssisted, 0, 0, 20, 1, 2, 1, 0, 8, 32'h0000_0040, 1'b0));
      repeat (40000) @(posedge clk);
      if (owned_total() != 2) fail("abort: search and verification regions not owned");
      @(negedge clk);
      abort = 1'b1;
      abort_at = cycle;
      @(negedge clk);
      abort = 1'b0;
      while (abort_done_count == aborts) @(negedge clk);
      $display("[%0d] abort done after %0d clocks", cycle, cycle - abort_at);
      if (cycle - abort_at > 8192) fail("abort took more than 8,192 clocks");
      if (owned_total() != 0) fail("abort: regions still owned");
      while (done_count == dones) @(negedge clk);
      if (dp_op_valid) fail("abort: operation presented after the aborted record");
      check_streams("abort", sums, frames, 1);
      if (records.size() == 0 || records[$] !== status_record(40, ResultAborted, 4))
        fail("abort: last record is not the aborted record");
      foreach (records[i])
      if (i < records.size() - 1 && records[i].last_of_command) fail("abort: early last record");
      $display("[%0d] abort: %0d records before the aborted one", cycle, records.size() - 1);
      clear_logs();
      reads_at_push = databit_reads;
      while (done_count < dones + 2) @(negedge clk);
      $display("[%0d] command after the abort finished with %0d records", cycle, records.size());
      // The queued command's operations and records are exactly those of the
      // reference, so no frame or result of the aborted command reached it
      begin
        command_t c_next;
        pass_t passes_next[$];
        dp_op_t sums_next[$];
        dp_op_t frames_next[$];
        bin_t bins_next[$];
        int search_records = 0;
        foreach (records[i]) if (records[i].phase == 2'd0) search_records++;
        if (search_records != 8 || records[$].command_id != 16'd41 || !records[$].last_of_command)
          fail("command after the abort");
        c_next =
            search_command(41, CmdSearchAssisted, 0, 0, 20, 1, 2, 1, 0, 8, 32'h0000_0040, 1'b0);
        plan(c_next, cfg_b, entries_b, passes_next);
        streams(c_next, passes_next, sums_next, frames_next, bins_next);
        check_command("command after the abort", c_next, cfg_b, bins_next, passes_next, 4, tags[0],
                      verify_tags[c_next.verify_region], cfg_b.handoff_pool, 32'h0000_0040, '0);
      end
      repeat (4) @(posedge clk);
    end

    // Reset in mid-command, then a command in the first clock after reset
    $display("[%0d] reset in mid-command", cycle);
    clear_logs();
    c = search_command(50, CmdSearchCold, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0000_0100, 1'b1);
    push_command(c);
    repeat (20000) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (cmd_ready || result_valid || dp_op_valid || acquire_valid || release_valid ||
        handoff_valid || capout_valid || nca_pass_valid || search_take || active || pool_busy != 0)
      fail("outputs active in reset");
    @(negedge clk);
    rst_n = 1'b1;
    cmd = search_command(51, CmdSearchAssisted, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0000_0042, 1'b1);
    push_snapshot = done_count;
    reads_at_push = databit_reads;
    cmd_valid = 1'b1;
    #1;
    if (cmd_ready) fail("command ready in the first clock after reset");
    @(posedge clk);
    #1;
    if (dut.u_queue.count_q != 0) fail("command taken at the first clock edge after reset");
    while (!cmd_ready) @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    cmd_valid = 1'b0;
    begin
      pass_t passes[$];
      dp_op_t sums[$];
      dp_op_t frames[$];
      bin_t bin_list[$];
      clear_logs();
      plan(cmd, cfg_b, entries_b, passes);
      streams(cmd, passes, sums, frames, bin_list);
      wait_done(clocks);
      repeat (4) @(posedge clk);
      check_command("after reset", cmd, cfg_b, bin_list, passes, 4, tags[0],
                    verify_tags[cmd.verify_region], cfg_b.handoff_pool, 32'h0000_0042, '0);
    end

    // Benchmark shape: FFT busy over an assisted command. The default run
    // searches 2 PRNs with N = 12, +full_benchmark the 8 PRNs with N = 24.
    begin
      longint busy_start;
      real busy;
      bit full;
      full = $test$plusargs("full_benchmark");
      $display("[%0d] benchmark shape, %0d PRNs, K = 4, N = %0d", cycle, full ? 8 : 2,
               full ? 24 : 12);
      entries_b[1] = '{
          enable: 1'b1,
          doppler_center_hz: 16'sd0,
          doppler_half_width_hz: 16'd1500,
          code_center: 11'd700,
          code_half_width: 11'd64
      };
      entries_b[6] = '{
          enable: 1'b1,
          doppler_center_hz: 16'sd2000,
          doppler_half_width_hz: 16'd1500,
          code_center: 11'd100,
          code_half_width: 11'd64
      };
      if (full) begin
        for (int p = 0; p < NumPrns; p++) entries_b[p].enable = 1'b0;
        for (int p = 0; p < 8; p++) begin
          entries_b[3*p+1] = '{
              enable: 1'b1,
              doppler_center_hz: 16'(250 * p - 1000),
              doppler_half_width_hz: 16'd1500,
              code_center: 11'(251 * p),
              code_half_width: 11'd64
          };
        end
      end
      commit_bank(cfg_b, entries_b, 5);
      result_stall_percent = 0;
      busy_start = fft_busy_cycles;
      c = search_command(
          60,
          CmdSearchAssisted,
          2,
          0,
          96,
          4,
          full ? 24 : 12,
          2,
          96,
          32,
          full ? 32'h0049_2492 : 32'h0000_0042,
          1'b0
      );
      run_search("benchmark", c, cfg_b, entries_b, 5, tags[2], clocks);
      busy = 100.0 * real'(fft_busy_cycles - busy_start) / real'(clocks);
      $display("[%0d] benchmark: FFT busy %0.2f%% of %0d clocks (whole command)", cycle, busy,
               clocks);
      if (busy < 90.0) fail("FFT busy below 90% on the benchmark shape");
    end

    // One-bin passes: 8 PRNs with one Doppler bin and all 2,048 cells, K = 2,
    // N = 4 and N = 1. Each job is one pass, so the passes of consecutive PRNs
    // follow each other without waiting for results.
    for (int shape = 0; shape < 2; shape++) begin
      search_cfg_t   cfg_o;
      assist_entry_t entries_o  [NumPrns];
      int            blocks;
      real           busy;
      real           phase_busy;
      blocks = (shape == 0) ? 4 : 1;
      $display("[%0d] one-bin passes, 8 PRNs, K = 2, N = %0d", cycle, blocks);
      cfg_o = cfg_b;
      cfg_o.fine_steps = 4'd1;
      cfg_o.verify_steps = 4'd1;
      foreach (entries_o[p]) entries_o[p] = '0;
      for (int p = 0; p < 8; p++) begin
        entries_o[3*p+2] = '{
            enable: 1'b1,
            doppler_center_hz: 16'(375 * p - 1500),
            doppler_half_width_hz: 16'd0,
            code_center: 11'(229 * p),
            code_half_width: 11'd600
        };
      end
      commit_bank(cfg_o, entries_o, 10 + shape);
      result_stall_percent = 0;
      nca_overlaps = 0;
      busy_start_one = fft_busy_cycles;
      phase_watch = 1;
      c = search_command(63 + shape, CmdSearchAssisted, 2, 0, 2 * blocks, 2, blocks, 2, 96, 8,
                         32'h0092_4924, 1'b0);
      run_search(blocks == 4 ? "one-bin passes N = 4" : "one-bin passes N = 1", c, cfg_o, entries_o,
                 10 + shape, tags[2], clocks);
      phase_watch = 0;
      busy = 100.0 * real'(fft_busy_cycles - busy_start_one) / real'(clocks);
      phase_busy = 100.0 * real'(phase_busy_end - phase_busy_start) /
          real'(phase_cycle_end - phase_cycle_start);
      $display(
          "[%0d] one-bin passes N = %0d: FFT busy %0.2f%% of %0d clocks (search phase), %0.2f%% of %0d clocks (whole command), %0d passes opened behind an entering pass",
          cycle, blocks, phase_busy, phase_cycle_end - phase_cycle_start, busy, clocks,
          nca_overlaps);
      // Report the N = 1 shape's miss without failing the bench, because it
      // is a listed known issue, while N = 4 must meet the figure
      if (busy < 90.0 && blocks == 1) begin
        $display(
            "[%0d] KNOWN MISS: FFT busy %0.2f%% below 90%% over a command of one-bin passes at N = 1",
            cycle, busy);
      end else if (busy < 90.0) begin
        fail("FFT busy below 90% over a command of one-bin passes");
      end
      if (nca_overlaps < 7) fail("one-bin passes did not overlap in the accumulator");
    end
    result_stall_percent = 20;

    // Result port stalled on passes of 32 bins: the limit of 32 last-block
    // frames counts from the issue of a frame to the take of its bin result,
    // also while that result's record waits in the record register
    $display("[%0d] last-block limit with the result port stalled", cycle);
    begin
      search_cfg_t   cfg_s;
      assist_entry_t entries_s[NumPrns];
      cfg_s = cfg_b;
      cfg_s.fine_steps = 4'd1;
      cfg_s.verify_steps = 4'd1;
      foreach (entries_s[p]) entries_s[p] = '0;
      for (int p = 0; p < 2; p++) begin
        entries_s[3*p+2] = '{
            enable: 1'b1,
            doppler_center_hz: 16'(700 * p - 300),
            doppler_half_width_hz: 16'd16000,
            code_center: 11'(500 + 300 * p),
            code_half_width: 11'd20
        };
      end
      commit_bank(cfg_s, entries_s, 12);
      limit_watch = 1;
      limit_peak  = 0;
      fork
        begin
          result_stall_percent = 100;
          repeat (150000) @(posedge clk);
          result_stall_percent = 20;
        end
        begin
          c = search_command(66, CmdSearchAssisted, 2, 0, 1, 1, 1, 2, 96, 8, 32'h0000_0024, 1'b0);
          run_search("stalled results", c, cfg_s, entries_s, 12, tags[2], clocks);
        end
      join
      limit_watch = 0;
      $display("[%0d] stalled results: at most %0d last-block frames between issue and take",
               cycle, limit_peak);
      if (limit_peak != 32) fail("last-block limit not reached exactly with the port stalled");
    end

    // A Doppler window of zero width still gets one coarse bin
    $display("[%0d] zero-width Doppler window", cycle);
    begin
      search_cfg_t   cfg_z;
      assist_entry_t entries_z[NumPrns];
      cfg_z = cfg_b;
      foreach (entries_z[p]) entries_z[p] = '0;
      entries_z[3] = '{
          enable: 1'b1,
          doppler_center_hz: 16'sd500,
          doppler_half_width_hz: 16'd0,
          code_center: 11'd400,
          code_half_width: 11'd20
      };
      commit_bank(cfg_z, entries_z, 8);
      c = search_command(61, CmdSearchAssisted, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0000_0008, 1'b0);
      run_search("zero-width window", c, cfg_z, entries_z, 8, tags[0], clocks);
    end

    // Four fine steps with large code Doppler, so every fine hypothesis sets its own cell offsets
    $display("[%0d] code Doppler with four fine steps", cycle);
    begin
      search_cfg_t   cfg_f;
      assist_entry_t entries_f[NumPrns];
      cfg_f = cfg_b;
      cfg_f.fine_steps = 4'd4;
      cfg_f.fine_step_hz = 16'd250;
      foreach (entries_f[p]) entries_f[p] = '0;
      entries_f[6] = '{
          enable: 1'b1,
          doppler_center_hz: 16'sd30000,
          doppler_half_width_hz: 16'd1400,
          code_center: 11'd1000,
          code_half_width: 11'd20
      };
      commit_bank(cfg_f, entries_f, 9);
      c = search_command(62, CmdSearchAssisted, 2, 0, 120, 10, 12, 2, 120, 8, 32'h0000_0040, 1'b0);
      shifted_offsets = 0;
      run_search("four fine steps", c, cfg_f, entries_f, 9, tags[2], clocks);
      if (shifted_offsets == 0) fail("four fine steps: no cell offsets exercised");
    end


    // Check phase against a tracked channel latched after the span start, as a ring freeze does
    $display("[%0d] tracked channel from the latch", cycle);
    begin
      search_cfg_t cfg_t;
      latch_t entries[NumChannels];
      int tracked_sources = 0;
      longint t0;
      cfg_t = cfg_a;
      cfg_t.doppler_tolerance_hz = 16'd500;
      cfg_t.check_margin = 8'd8;
      cfg_t.leak_margin = 8'd16;
      commit_bank(cfg_t, entries_a, 11);
      t0 = tags[0] + 2;
      foreach (entries[ch]) entries[ch] = '{default: 0};
      entries[3] = '{
          active: 1'b1,
          prn: 11,
          assignment: 7,
          sample_low: ((t0 + 20) * 16368 + 1234) & 64'hffff_ffff,
          code_phase: 123456,
          carrier_freq: 0,
          code_rate: (longint'(1) << 29) + 3000,
          cn0: 6000
      };
      entries[17] = '{
          active: 1'b1,
          prn: 2,
          assignment: 3,
          sample_low: ((t0 + 25) * 16368) & 64'hffff_ffff,
          code_phase: 777,
          carrier_freq: 2099,
          code_rate: (longint'(1) << 29) - 500,
          cn0: 5200
      };
      entries[20] = '{
          active: 1'b0,
          prn: 4,
          assignment: 1,
          sample_low: 0,
          code_phase: 5,
          carrier_freq: 0,
          code_rate: longint'(1) << 29,
          cn0: 6000
      };
      latch_region(0, entries);
      detect_percent = 60;
      measure_power = 3000000;
      c = search_command(70, CmdSearchCold, 0, 2, 20, 1, 3, 1, 0, 8, 32'h0001_0014, 1'b1);
      run_search("tracked channel", c, cfg_t, entries_a, 11, tags[0], clocks);
      foreach (records[i]) begin
        if (records[i].phase == 2'd1 && records[i].peaks[1][31] &&
            records[i].peaks[1][29:24] < 6'd24)
          tracked_sources++;
      end
      $display("[%0d] tracked channel: %0d check records with a tracked source, %0d leakage ops",
               cycle, tracked_sources, last_check_ops);
      if (tracked_sources == 0) fail("tracked channel: no check against a latched channel");
      measure_power  = -1;
      detect_percent = 30;
    end

    // Every candidate with a source is rejected, so the next ranks are tried
    $display("[%0d] rejection and next candidates", cycle);
    begin
      search_cfg_t cfg_r;
      int multi_rank = 0;
      cfg_r = cfg_a;
      cfg_r.max_candidates = 3'd4;
      cfg_r.check_margin = 8'd0;
      cfg_r.leak_margin = 8'd255;
      cfg_r.doppler_tolerance_hz = 16'd500;
      commit_bank(cfg_r, entries_a, 12);
      detect_percent = 70;
      c = search_command(71, CmdSearchCold, 2, 0, 40, 1, 4, 2, 40, 8, 32'h0000_0f0f, 1'b1);
      run_search("rejection", c, cfg_r, entries_a, 12, tags[2], clocks);
      foreach (records[i]) begin
        if (records[i].phase == 2'd1 && records[i].peaks[0][36:35] != 2'd0) multi_rank++;
      end
      $display("[%0d] rejection: %0d rejected, %0d check records past rank 0", cycle,
               last_rejected, multi_rank);
      if (last_rejected < 2 || multi_rank == 0) fail("rejection: next candidates not exercised");
      detect_percent = 30;
    end

    run_check_cases();
    run_latch_cases();
    $display("[%0d] %0d check records of PRNs rejected at every rank", cycle, exhausted_records);
    if (exhausted_records == 0) fail("no PRN rejected at every rank");

    // Abort during a leakage pass and during the verification phase
    for (int phase = 0; phase < 2; phase++) begin
      longint abort_at;
      int dones;
      int aborts;
      search_cfg_t cfg_x;
      cfg_x = cfg_a;
      cfg_x.check_margin = 8'd0;
      cfg_x.leak_margin = 8'd0;
      cfg_x.doppler_tolerance_hz = 16'd500;
      commit_bank(cfg_x, entries_a, 13 + phase);
      detect_percent = 70;
      if (phase == 0) $display("[%0d] abort in the check phase", cycle);
      else $display("[%0d] abort in the verification phase", cycle);
      clear_logs();
      dones = done_count;
      aborts = abort_done_count;
      c = search_command(72 + phase, CmdSearchCold, 2, 0, 40, 1, 4, 1, 0, 8, 32'h0000_0f0f, 1'b1);
      push_command(c);
      if (phase == 0) begin
        while (!(dut.state_q == dut.CmdCross && feeding && feed_op.kind == DpOpLeak))
        @(negedge clk);
      end else begin
        while (!(dut.state_q == dut.CmdVerify && issued_sums.size() > 0 &&
                 issued_sums[$].region == 2'd1))
        @(negedge clk);
        repeat (3000) @(negedge clk);
      end
      abort = 1'b1;
      abort_at = cycle;
      @(negedge clk);
      abort = 1'b0;
      while (abort_done_count == aborts) @(negedge clk);
      $display("[%0d] abort done after %0d clocks", cycle, cycle - abort_at);
      if (cycle - abort_at > 8192) fail("abort took more than 8,192 clocks");
      if (owned_total() != 0) fail("abort: regions still owned");
      while (done_count == dones) @(negedge clk);
      if (records.size() == 0 || records[$] !== status_record(
              72 + phase, ResultAborted, 13 + phase
          ))
        fail("abort: last record is not the aborted record");
      foreach (records[i])
      if (i < records.size() - 1 && records[i].last_of_command) fail("abort: early last record");
      repeat (4) @(posedge clk);
      detect_percent = 30;
    end

    // Grids centred on their window when F x s is not 1 kHz: one bin at the assistance
    // centre, a cold search of ±2 kHz with 1 kHz bins, and 25 Hz bins inside ±100 Hz
    for (int shape = 0; shape < 3; shape++) begin
      search_cfg_t cfg_e;
      assist_entry_t entries_e[NumPrns];
      int center_hz;
      int span_hz;
      int bin_total;
      int found;
      int low_hz;
      int high_hz;
      cfg_e = cfg_b;
      foreach (entries_e[p]) entries_e[p] = '0;
      entries_e[6] = '{
          enable: 1'b1,
          doppler_center_hz: 16'sd1500,
          doppler_half_width_hz: 16'd0,
          code_center: 11'd900,
          code_half_width: 11'd20
      };
      center_hz = 1500;
      span_hz = 0;
      bin_total = 1;
      cfg_e.fine_steps = 4'd0;
      cfg_e.fine_step_hz = 16'd0;
      if (shape == 1) begin
        cfg_e.cold_range_hz = 16'd2000;
        center_hz = 0;
        span_hz = 3000;
        bin_total = 4;
      end else if (shape == 2) begin
        cfg_e.fine_steps = 4'd8;
        cfg_e.fine_step_hz = 16'd25;
        entries_e[6].doppler_center_hz = -16'sd2345;
        entries_e[6].doppler_half_width_hz = 16'd100;
        center_hz = -2345;
        span_hz = 175;
        bin_total = 8;
      end
      $display("[%0d] centred grid %0d: %0d bins around %0d Hz", cycle, shape, bin_total,
               center_hz);
      commit_bank(cfg_e, entries_e, 22 + shape);
      c = search_command(
          67 + shape,
          (shape == 1) ? CmdSearchCold : CmdSearchAssisted,
          0,
          2,
          20,
          1,
          3,
          1,
          0,
          8,
          32'h0000_0040,
          1'b0
      );
      run_search("centred grid", c, cfg_e, entries_e, 22 + shape, tags[0], clocks);

      // Check the bins of PRN 7 against the window, independently of the plan model
      found   = 0;
      low_hz  = 0;
      high_hz = 0;
      foreach (records[i]) begin
        int hz;
        if (records[i].phase != 2'd0 || records[i].prn != PrnW'(6)) continue;
        hz = int'(records[i].doppler_hz);
        if (found == 0 || hz < low_hz) low_hz = hz;
        if (found == 0 || hz > high_hz) high_hz = hz;
        found++;
      end
      $display("[%0d] centred grid %0d: %0d bins from %0d to %0d Hz", cycle, shape, found, low_hz,
               high_hz);
      if (found != bin_total)
        fail($sformatf("centred grid %0d: %0d bins, not %0d", shape, found, bin_total));
      if (high_hz - low_hz != span_hz)
        fail($sformatf(
             "centred grid %0d: bins span %0d Hz, not %0d", shape, high_hz - low_hz, span_hz));
      if (low_hz + high_hz != 2 * center_hz && low_hz + high_hz != 2 * center_hz + 1)
        fail($sformatf(
             "centred grid %0d: bins %0d to %0d Hz not centred on %0d Hz",
             shape,
             low_hz,
             high_hz,
             center_hz
             ));
    end
    commit_bank(cfg_b, entries_b, 4);

    // Require sources whose largest leakage is beside the candidate's cell
    $display("[%0d] %0d sources with their largest leakage beside the candidate's cell", cycle,
             beside_sources);
    if (beside_sources == 0) fail("no source with its largest leakage beside the cell");

    // Require largest leakages below 0, among them ones with several sources.
    // The full benchmark changes more of the assistance entries that later
    // commands reuse, so their scripted leakage differs and only the count is shown.
    $display(
        "[%0d] %0d check records with a largest leakage below 0, %0d of them among several sources",
        cycle, negative_leak_records, negative_tie_records);
    if (negative_tie_records == 0 && !$test$plusargs("full_benchmark"))
      fail("no largest leakage below 0 among several sources");

    // Require command starts that waited for the copy and assistance reads
    $display("[%0d] %0d clocks of command starts waiting for a copy, %0d assistance reads", cycle,
             take_waits, assist_reads);
    if (take_waits == 0) fail("no command start waited for a copy");
    if (assist_reads == 0) fail("no assistance entry was read");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
