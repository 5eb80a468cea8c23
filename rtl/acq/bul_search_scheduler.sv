// Search scheduler

module bul_search_scheduler
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commands and control
    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  command_t cmd_i,
    input  logic     abort_i,
    output logic     abort_done_o,
    output logic     cmd_done_o,
    output logic     active_o,

    // Search bank (the check and verification margins are for the phases not built yet)
    /* verilator lint_off UNUSEDSIGNAL */
    input  search_cfg_t                 search_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  assist_entry_t [NumPrns-1:0] assist_i,
    input  logic          [   GenW-1:0] search_generation_i,
    output logic                        search_take_o,
    // Only the ms count of the time status is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  time_status_t                time_status_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Capture buffer ownership
    input  region_status_t [NumRegions-1:0] region_status_i,
    output logic                            acquire_valid_o,
    output logic           [   RegionW-1:0] acquire_region_o,
    input  logic                            acquire_ok_i,
    output logic                            release_valid_o,
    output logic           [   RegionW-1:0] release_region_o,

    // Search datapath
    output logic     dp_abort_o,
    output logic     dp_op_valid_o,
    input  logic     dp_op_ready_i,
    output dp_op_t   dp_op_o,
    input  logic     dp_done_valid_i,
    input  dp_done_t dp_done_i,
    input  logic     dp_idle_i,

    // Accumulator
    output logic            nca_pass_valid_o,
    output nca_pass_t       nca_pass_o,
    input  logic            nca_result_valid_i,
    output logic            nca_result_ready_o,
    input  nca_bin_result_t nca_result_i,
    input  logic            nca_pass_done_i,
    input  logic            nca_idle_i,

    // Result records
    output logic           result_valid_o,
    input  logic           result_ready_i,
    output result_record_t result_o,

    // Capture-out
    output logic                 capout_valid_o,
    input  logic                 capout_ready_i,
    output logic [  RegionW-1:0] capout_region_o,
    output logic [WordAddrW-1:0] capout_word_offset_o,
    output logic [  WordAddrW:0] capout_words_o,
    output logic [         63:0] capout_address_o,
    input  logic                 capout_done_i,
    input  logic                 capout_error_i,
    output logic                 capout_abort_o,

    // Handoff
    output logic                       handoff_valid_o,
    input  logic                       handoff_ready_i,
    output handoff_t                   handoff_o,
    output logic     [NumChannels-1:0] pool_busy_o
);

  `include "bul_assert.svh"

  typedef enum logic [3:0] {
    CmdIdle,
    CmdTake,
    CmdSettle,
    CmdCheck,
    CmdAcquireSearch,
    CmdAcquireVerify,
    CmdRun,
    CmdCapture,
    CmdCaptureWait,
    CmdAbortDrain,
    CmdRelease,
    CmdFinal
  } cmd_state_e;

  localparam int unsigned AbortBound = 8192;
  localparam int unsigned AbortCountW = 14;
  localparam int unsigned SpanW = 17;
  localparam int unsigned WordsPerMs = 128;
  localparam logic [31:0] MaxCaptureWords = 32'd16384;

  cmd_state_e state_q, state_d;
  // The host sequence and reserved words of a command are not used
  /* verilator lint_off UNUSEDSIGNAL */
  command_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_valid;
  command_t queue_data;
  logic queue_pop;

  logic own_search_q, own_search_d;
  logic own_verify_q, own_verify_d;
  result_status_e status_q, status_d;
  logic final_search_q, final_search_d;
  logic abort_seen_q, abort_seen_d;
  logic abort_done_q, abort_done_d;
  logic dp_abort_q, dp_abort_d;
  logic capout_abort_q, capout_abort_d;
  logic clear;
  logic run_start;
  logic handoff_cmd_q, handoff_cmd_d;
  logic assisted_q, assisted_d;
  logic [NumPrns-1:0] prn_set_q, prn_set_d;
  logic [GenW-1:0] generation_q, generation_d;
  logic [MsW-1:0] region_tag_q, region_tag_d;
  logic [MsW-1:0] time_tag_q;
  logic abort_timing_q;
  logic [AbortCountW-1:0] abort_clocks_q;

  // Command checks
  logic is_cold;
  logic is_assisted;
  logic is_search;
  logic is_capture;
  logic [NumPrns-1:0] assist_enabled;
  logic [NumPrns-1:0] prn_set;
  logic [SpanW-1:0] search_region_ms;
  logic [SpanW-1:0] verify_region_ms;
  logic [SpanW-1:0] search_end;
  logic [SpanW-1:0] verify_end;
  logic [15:0] search_kn;
  logic [15:0] verify_kn;
  logic search_malformed;
  logic verify_malformed;
  logic capture_malformed;
  logic [34:0] capture_end;
  logic same_region;

  // Submodule links
  pass_desc_t [RingDepth-1:0] ring;
  logic [RingPtrW-1:0] write_ptr;
  logic [RingPtrW-1:0] result_ptr;
  logic [NcoW-1:0] step_word;
  logic planner_done;
  logic issue_idle;
  logic record_valid;
  logic record_last;
  result_record_t search_record;
  logic record_accept;
  logic detection_valid;
  logic detection_ready;
  detection_t detection;
  logic handoff_idle;
  logic signed [HzW-1:0] step_hz;
  result_record_t status_record;
  logic status_record_valid;
  logic result_accept;

  // ---------------------------------------------------------------------------
  // Command queue
  // ---------------------------------------------------------------------------

  bul_search_scheduler_queue u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cmd_valid_i),
      .push_ready_o(cmd_ready_o),
      .push_data_i (cmd_i),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_data)
  );

  assign queue_pop = (state_q == CmdIdle) && queue_valid;

  // ---------------------------------------------------------------------------
  // Command checks
  // ---------------------------------------------------------------------------

  assign is_cold = (cmd_q.opcode == CmdSearchCold);
  assign is_assisted = (cmd_q.opcode == CmdSearchAssisted);
  assign is_search = is_cold || is_assisted;
  assign is_capture = (cmd_q.opcode == CmdCaptureOut);
  assign same_region = (cmd_q.verify_region == cmd_q.search_region);

  always_comb begin
    for (int unsigned p = 0; p < NumPrns; p++) begin
      assist_enabled[p] = assist_i[p].enable;
    end
  end
  assign prn_set = is_assisted ? (cmd_q.prn_mask & assist_enabled) : cmd_q.prn_mask;

  assign search_region_ms = SpanW'({region_status_i[cmd_q.search_region].num_segments, 3'd0});
  assign verify_region_ms = SpanW'({region_status_i[cmd_q.verify_region].num_segments, 3'd0});
  assign search_end = SpanW'(cmd_q.search_start_ms) + SpanW'(cmd_q.search_length_ms);
  assign verify_end = SpanW'(cmd_q.verify_start_ms) + SpanW'(cmd_q.verify_length_ms);
  assign search_kn = cmd_q.k_ms * cmd_q.n;
  assign verify_kn = cmd_q.verify_k_ms * cmd_q.verify_n;

  assign search_malformed = (cmd_q.k_ms == '0) || (cmd_q.n == '0) ||
      (cmd_q.search_length_ms == '0) || (search_end > search_region_ms) ||
      (search_kn > cmd_q.search_length_ms) || (prn_set == '0);
  assign verify_malformed = (cmd_q.verify_k_ms == '0) || (cmd_q.verify_n == '0) ||
      (cmd_q.verify_length_ms == '0) || (verify_end > verify_region_ms) ||
      (verify_kn > cmd_q.verify_length_ms) || (same_region &&
      !((verify_end <= SpanW'(cmd_q.search_start_ms)) ||
        (search_end <= SpanW'(cmd_q.verify_start_ms))));
  assign capture_end = 35'(cmd_q.search_start_ms) * 35'(WordsPerMs) + 35'(cmd_q.capture_words);
  assign capture_malformed = (cmd_q.capture_words == '0) ||
      (cmd_q.capture_words > MaxCaptureWords) ||
      (capture_end > 35'(search_region_ms) * 35'(WordsPerMs));

  // ---------------------------------------------------------------------------
  // Command sequence
  // ---------------------------------------------------------------------------

  assign result_accept = result_valid_o && result_ready_i;
  assign cmd_done_o = result_accept && result_o.last_of_command;

  always_comb begin
    state_d = state_q;
    own_search_d = own_search_q;
    own_verify_d = own_verify_q;
    status_d = status_q;
    final_search_d = final_search_q;
    abort_seen_d = abort_seen_q;
    abort_done_d = 1'b0;
    dp_abort_d = 1'b0;
    capout_abort_d = 1'b0;
    handoff_cmd_d = handoff_cmd_q;
    assisted_d = assisted_q;
    prn_set_d = prn_set_q;
    generation_d = generation_q;
    region_tag_d = region_tag_q;
    run_start = 1'b0;

    case (state_q)
      CmdIdle: begin
        if (abort_i) begin
          abort_done_d = 1'b1;
        end
        if (queue_valid) begin
          status_d = ResultOk;
          final_search_d = 1'b0;
          abort_seen_d = 1'b0;
          handoff_cmd_d = 1'b0;
          state_d = CmdTake;
        end
      end

      // Take the search bank, then read it two clocks later
      CmdTake: begin
        state_d = CmdSettle;
      end

      CmdSettle: begin
        state_d = CmdCheck;
      end

      CmdCheck: begin
        generation_d = search_generation_i;
        assisted_d = is_assisted;
        prn_set_d = prn_set;
        if (abort_seen_q) begin
          status_d = ResultAborted;
          abort_done_d = 1'b1;
          state_d = CmdFinal;
        end else if (!is_search && !is_capture) begin
          status_d = ResultMalformed;
          state_d  = CmdFinal;
        end else if (is_capture && capture_malformed) begin
          status_d = ResultMalformed;
          state_d  = CmdFinal;
        end else if (is_search && search_malformed) begin
          status_d = ResultMalformed;
          state_d  = CmdFinal;
        end else if (is_search && !cmd_q.verify_enable) begin
          status_d = ResultNoVerifySpan;
          state_d  = CmdFinal;
        end else if (is_search && verify_malformed) begin
          status_d = ResultMalformed;
          state_d  = CmdFinal;
        end else begin
          handoff_cmd_d = is_search && cmd_q.flags[0];
          state_d = CmdAcquireSearch;
        end
      end

      // Own the search region, then the verification region
      CmdAcquireSearch: begin
        if (acquire_ok_i) begin
          own_search_d = 1'b1;
          region_tag_d = region_status_i[cmd_q.search_region].time_tag_ms;
          if (is_search && !same_region) begin
            state_d = CmdAcquireVerify;
          end else if (is_search) begin
            state_d   = CmdRun;
            run_start = 1'b1;
          end else begin
            state_d = CmdCapture;
          end
        end else begin
          status_d = ResultRegionNotValid;
          state_d  = CmdFinal;
        end
      end

      CmdAcquireVerify: begin
        if (acquire_ok_i) begin
          own_verify_d = 1'b1;
          state_d = CmdRun;
          run_start = 1'b1;
        end else begin
          status_d = ResultRegionNotValid;
          state_d  = CmdRelease;
        end
      end

      // Search until the last record is formed and the last handoff is out
      CmdRun: begin
        if (record_valid && record_last && !detection_valid && handoff_idle) begin
          final_search_d = 1'b1;
          state_d = CmdRelease;
        end
      end

      CmdCapture: begin
        if (capout_ready_i) begin
          state_d = CmdCaptureWait;
        end
      end

      CmdCaptureWait: begin
        if (capout_done_i) begin
          if (abort_seen_q) begin
            status_d = ResultAborted;
          end else if (capout_error_i) begin
            status_d = ResultBusError;
          end
          state_d = CmdRelease;
        end
      end

      // Wait for the datapath, the accumulator and a handoff on the port
      CmdAbortDrain: begin
        if (dp_idle_i && nca_idle_i && !handoff_valid_o) begin
          state_d = CmdRelease;
        end
      end

      CmdRelease: begin
        if (own_search_q) begin
          own_search_d = 1'b0;
        end else if (own_verify_q) begin
          own_verify_d = 1'b0;
        end
        if (!own_search_d && !own_verify_d) begin
          state_d = CmdFinal;
          if (abort_seen_q) begin
            abort_done_d = 1'b1;
          end
        end
      end

      CmdFinal: begin
        if (abort_i) begin
          abort_done_d = 1'b1;
        end
        if (cmd_done_o) begin
          state_d = CmdIdle;
        end
      end

      default: begin
        state_d = CmdIdle;
      end
    endcase

    // Stop the running command on an abort
    if (abort_i) begin
      case (state_q)
        // Finish the checks first so the record carries the new generation
        CmdTake, CmdSettle: begin
          abort_seen_d = 1'b1;
        end
        CmdCheck: begin
          status_d = ResultAborted;
          abort_done_d = 1'b1;
          state_d = CmdFinal;
          handoff_cmd_d = 1'b0;
        end
        CmdAcquireSearch, CmdAcquireVerify, CmdRun: begin
          if (state_d == CmdFinal) begin
            abort_done_d = 1'b1;
          end else begin
            status_d = ResultAborted;
            abort_seen_d = 1'b1;
            final_search_d = 1'b0;
            dp_abort_d = 1'b1;
            state_d = CmdAbortDrain;
          end
        end
        CmdCapture, CmdCaptureWait: begin
          abort_seen_d   = 1'b1;
          capout_abort_d = 1'b1;
        end
        CmdAbortDrain: begin
        end
        CmdRelease: begin
          if (!abort_seen_q) begin
            abort_done_d = 1'b1;
          end
        end
        CmdIdle, CmdFinal: begin
        end
        default: begin
        end
      endcase
    end

    if (cmd_done_o) begin
      handoff_cmd_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CmdIdle;
      cmd_q <= '0;
      own_search_q <= 1'b0;
      own_verify_q <= 1'b0;
      status_q <= ResultOk;
      final_search_q <= 1'b0;
      abort_seen_q <= 1'b0;
      abort_done_q <= 1'b0;
      dp_abort_q <= 1'b0;
      capout_abort_q <= 1'b0;
      handoff_cmd_q <= 1'b0;
      assisted_q <= 1'b0;
      prn_set_q <= '0;
      generation_q <= '0;
      region_tag_q <= '0;
      time_tag_q <= '0;
    end else begin
      state_q <= state_d;
      if (queue_pop) begin
        cmd_q <= queue_data;
      end
      own_search_q <= own_search_d;
      own_verify_q <= own_verify_d;
      status_q <= status_d;
      final_search_q <= final_search_d;
      abort_seen_q <= abort_seen_d;
      abort_done_q <= abort_done_d;
      dp_abort_q <= dp_abort_d;
      capout_abort_q <= capout_abort_d;
      handoff_cmd_q <= handoff_cmd_d;
      assisted_q <= assisted_d;
      prn_set_q <= prn_set_d;
      generation_q <= generation_d;
      region_tag_q <= region_tag_d;

      // Add the start offset a clock after the acquire, long before a record needs it
      time_tag_q <= region_tag_q + MsW'(cmd_q.search_start_ms);
    end
  end

  // Clear the search engine on an abort and after the last record
  assign clear = dp_abort_d || cmd_done_o;

  assign search_take_o = (state_q == CmdTake);
  assign active_o = (state_q != CmdIdle);
  assign abort_done_o = abort_done_q;
  assign dp_abort_o = dp_abort_q;
  assign capout_abort_o = capout_abort_q;

  assign acquire_valid_o = (state_q == CmdAcquireSearch) || (state_q == CmdAcquireVerify);
  assign acquire_region_o = (state_q == CmdAcquireVerify) ? cmd_q.verify_region :
      cmd_q.search_region;
  assign release_valid_o = (state_q == CmdRelease) && (own_search_q || own_verify_q);
  assign release_region_o = own_search_q ? cmd_q.search_region : cmd_q.verify_region;

  assign capout_valid_o = (state_q == CmdCapture);
  assign capout_region_o = cmd_q.search_region;
  assign capout_word_offset_o = WordAddrW'(cmd_q.search_start_ms * WordsPerMs);
  assign capout_words_o = (WordAddrW + 1)'(cmd_q.capture_words);
  assign capout_address_o = cmd_q.capture_address;

  assign pool_busy_o = handoff_cmd_q ? search_cfg_i.handoff_pool : '0;

  // ---------------------------------------------------------------------------
  // Search engine
  // ---------------------------------------------------------------------------

  bul_search_scheduler_planner u_planner (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (run_start),
      .clear_i         (clear),
      .assisted_i      (assisted_q),
      .prn_set_i       (prn_set_q),
      .fine_steps_i    (search_cfg_i.fine_steps),
      .fine_step_hz_i  (search_cfg_i.fine_step_hz),
      .cold_range_hz_i (search_cfg_i.cold_range_hz),
      .assist_i        (assist_i),
      .result_ptr_i    (result_ptr),
      .ring_o          (ring),
      .write_ptr_o     (write_ptr),
      .fine_step_hz_o  (step_hz),
      .fine_step_word_o(step_word),
      .done_o          (planner_done)
  );

  bul_search_scheduler_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear),
      .start_i           (run_start),
      .ring_i            (ring),
      .write_ptr_i       (write_ptr),
      .region_i          (cmd_q.search_region),
      .span_offset_i     (BufferAddrW'({cmd_q.search_start_ms, 11'd0})),
      .k_ms_i            (cmd_q.k_ms),
      .blocks_i          (cmd_q.n),
      .step_hz_i         (step_hz),
      .step_word_i       (step_word),
      .threshold_factor_i(search_cfg_i.threshold_factor),
      .final_release_i   (record_accept),
      .dp_op_valid_o     (dp_op_valid_o),
      .dp_op_ready_i     (dp_op_ready_i),
      .dp_op_o           (dp_op_o),
      .dp_done_valid_i   (dp_done_valid_i),
      .dp_done_i         (dp_done_i),
      .nca_pass_valid_o  (nca_pass_valid_o),
      .nca_pass_o        (nca_pass_o),
      .nca_pass_done_i   (nca_pass_done_i),
      .idle_o            (issue_idle)
  );

  bul_search_scheduler_results u_results (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear),
      .ring_i            (ring),
      .result_ptr_o      (result_ptr),
      .step_hz_i         (step_hz),
      .command_id_i      (cmd_q.command_id),
      .generation_i      (generation_q),
      .time_tag_i        (time_tag_q),
      .handoff_enable_i  (handoff_cmd_q),
      .nca_result_valid_i(nca_result_valid_i),
      .nca_result_ready_o(nca_result_ready_o),
      .nca_result_i      (nca_result_i),
      .record_valid_o    (record_valid),
      .record_last_o     (record_last),
      .record_o          (search_record),
      .record_accept_i   (record_accept),
      .detection_valid_o (detection_valid),
      .detection_ready_i (detection_ready),
      .detection_o       (detection)
  );

  bul_search_scheduler_handoff u_handoff (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear),
      .start_i          (run_start),
      .detection_valid_i(detection_valid),
      .detection_ready_o(detection_ready),
      .detection_i      (detection),
      .pool_i           (search_cfg_i.handoff_pool),
      .time_tag_i       (time_tag_q),
      .ms_count_i       (time_status_i.ms_count),
      .handoff_valid_o  (handoff_valid_o),
      .handoff_ready_i  (handoff_ready_i),
      .handoff_o        (handoff_o),
      .idle_o           (handoff_idle)
  );

  // ---------------------------------------------------------------------------
  // Result records
  // ---------------------------------------------------------------------------

  always_comb begin
    status_record = '0;
    status_record.header.flags = status_q;
    status_record.header.record_type = RecordResult;
    status_record.header.generation = generation_q;
    status_record.command_id = cmd_q.command_id;
    status_record.last_of_command = 1'b1;
  end

  // Search records stream out, the last one only after the release
  assign status_record_valid = (state_q == CmdFinal) && !final_search_q && !record_valid;
  always_comb begin
    if (status_record_valid) begin
      result_valid_o = 1'b1;
      result_o = status_record;
    end else begin
      result_valid_o = record_valid && (!record_last || (state_q == CmdFinal && final_search_q));
      result_o = search_record;
    end
  end
  assign record_accept = result_accept && !status_record_valid;

  // ---------------------------------------------------------------------------
  // Abort bound
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_timing_q <= 1'b0;
      abort_clocks_q <= '0;
    end else if (dp_abort_d) begin
      abort_timing_q <= 1'b1;
      abort_clocks_q <= '0;
    end else if (abort_done_q) begin
      abort_timing_q <= 1'b0;
    end else if (abort_timing_q && abort_clocks_q != '1) begin
      abort_clocks_q <= abort_clocks_q + 1'b1;
    end
  end

  `BUL_ASSERT(SchedAbortBound, !abort_timing_q || abort_clocks_q < AbortCountW'(AbortBound), clk_i,
              rst_ni)
  `BUL_ASSERT(SchedNothingOwnedIdle, (state_q != CmdIdle) || (!own_search_q && !own_verify_q),
              clk_i, rst_ni)
  `BUL_ASSERT(SchedNoOpWhileAborting, (state_q != CmdAbortDrain) || !dp_op_valid_o, clk_i, rst_ni)
  `BUL_ASSERT(SchedResultStable, (result_valid_o && !result_ready_i) |=> (result_valid_o && $stable
                                 (result_o)), clk_i, rst_ni)
  `BUL_ASSERT(SchedCapoutStable, (capout_valid_o && !capout_ready_i) |=> capout_valid_o, clk_i,
              rst_ni)
  `BUL_ASSERT(SchedTakeOnlyAtStart, !search_take_o || $past(state_q) == CmdIdle, clk_i, rst_ni)
  `BUL_ASSERT(SchedNoAcquireOwned,
              !(acquire_valid_o && state_q == CmdAcquireSearch) || !own_search_q, clk_i, rst_ni)
  `BUL_ASSERT(SchedEngineDrained, !(cmd_done_o && final_search_q) || (planner_done && issue_idle),
              clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(SchedResultValidKnown, result_valid_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(SchedOpValidKnown, dp_op_valid_o, clk_i, rst_ni)

endmodule
