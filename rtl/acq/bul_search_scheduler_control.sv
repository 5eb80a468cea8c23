// Search scheduler command control

module bul_search_scheduler_control
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Command queue and abort
    input  logic     queue_valid_i,
    input  command_t queue_data_i,
    output logic     queue_pop_o,
    input  logic     abort_i,
    output logic     abort_done_o,
    input  logic     cmd_done_i,
    output logic     active_o,

    // Search bank
    input  logic [NumChannels-1:0] handoff_pool_i,
    input  logic [    NumPrns-1:0] assist_enable_i,
    input  logic [       GenW-1:0] search_generation_i,
    output logic                   search_take_o,
    input  logic                   search_ready_i,

    // Capture buffer ownership
    input  region_status_t [NumRegions-1:0] region_status_i,
    output logic                            acquire_valid_o,
    output logic           [   RegionW-1:0] acquire_region_o,
    input  logic                            acquire_ok_i,
    output logic                            release_valid_o,
    output logic           [   RegionW-1:0] release_region_o,
    input  logic                            release_wait_i,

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

    // Phase progress
    input  logic [    NumPrns-1:0] covered_i,
    input  logic                   bits_done_i,
    input  logic [    NumPrns-1:0] survivor_set_i,
    input  logic                   record_take_i,
    input  logic [       PrnW-1:0] refuse_prn_i,
    input  logic                   search_end_i,
    input  logic                   table_idle_i,
    input  logic                   check_done_i,
    input  logic                   verify_end_i,
    input  logic                   dp_idle_i,
    input  logic                   nca_idle_i,
    input  logic                   handoff_busy_i,
    output logic                   dp_abort_o,
    output logic [NumChannels-1:0] pool_busy_o,

    // Command state
    output cmd_state_e                   state_o,
    output cmd_flags_t                   flags_o,
    output cmd_flags_t                   flags_n_o,
    output command_t                     cmd_o,
    output result_status_e               status_o,
    output logic           [   GenW-1:0] generation_o,
    output logic                         final_search_o,
    output logic                         handoff_cmd_o,
    output logic                         assisted_o,
    output logic           [NumPrns-1:0] prn_set_o,
    output logic           [NumPrns-1:0] refused_o,
    output logic           [NumPrns-1:0] refuse_pending_o,
    output logic           [NumPrns-1:0] refuse_pending_next_o,
    output logic                         bits_verify_o,
    output logic           [NumPrns-1:0] bits_set_o,
    output logic                         bits_start_o,
    output logic                         run_start_o,
    output logic                         cross_start_o,
    output logic                         verify_start_o,
    output logic                         verify_phase_o,
    output logic                         clear_o,
    output logic                         engine_started_o,
    output logic           [    MsW-1:0] time_tag_o,
    output logic           [    MsW-1:0] verify_time_tag_o,
    output logic           [       15:0] search_kn_o,
    output logic           [       15:0] verify_kn_o
);

  `include "bul_assert.svh"

  localparam int unsigned AbortBound = 8192;
  localparam int unsigned AbortCountW = 14;
  localparam int unsigned SpanW = 17;
  localparam int unsigned WordsPerMs = 128;
  localparam logic [31:0] MaxCaptureWords = 32'd16384;
  localparam logic [7:0] MaxUncoveredMs = 8'd20;

  cmd_state_e state_q, state_d;
  cmd_flags_t flags_q, flags_d;
  cmd_flags_t flags_n_q;
  command_t cmd_q;
  logic queue_pop;
  logic own_search_q, own_search_d;
  logic own_verify_q, own_verify_d;
  result_status_e status_q, status_d;
  logic final_search_q, final_search_d;
  logic abort_seen_q, abort_seen_d;
  logic abort_done_q, abort_done_d;
  logic dp_abort_q, dp_abort_d;
  logic capout_abort_q, capout_abort_d;
  logic clear_q;
  logic run_start;
  logic cross_start;
  logic verify_start;
  logic verify_phase_q;
  logic cross_started_q;
  logic handoff_cmd_q, handoff_cmd_d;
  logic assisted_q, assisted_d;
  logic [NumPrns-1:0] prn_set_q, prn_set_d;
  logic [GenW-1:0] generation_q, generation_d;
  logic [MsW-1:0] region_tag_q, region_tag_d;
  logic [MsW-1:0] verify_tag_q, verify_tag_d;
  logic [MsW-1:0] time_tag_q;
  logic [MsW-1:0] verify_time_tag_q;
  logic bits_start;
  logic bits_verify_q, bits_verify_d;
  logic [NumPrns-1:0] bits_set;
  logic [NumPrns-1:0] refused_q, refused_d;
  logic [NumPrns-1:0] refuse_pending_q, refuse_pending_d;
  logic engine_started_q;
  logic abort_timing_q;
  logic [AbortCountW-1:0] abort_clocks_q;

  // Command checks
  logic is_cold;
  logic is_assisted;
  logic is_search;
  logic is_capture;
  logic [NumPrns-1:0] prn_set;
  logic [SpanW-1:0] search_region_ms;
  logic [SpanW-1:0] verify_region_ms;
  logic [SpanW-1:0] search_end;
  logic [SpanW-1:0] verify_end;
  logic [15:0] search_kn_q;
  logic [15:0] verify_kn_q;
  logic search_malformed;
  logic verify_malformed;
  logic capture_malformed;
  logic [34:0] capture_end;
  logic same_region;
  logic search_sized;
  logic verify_sized;

  // ---------------------------------------------------------------------------
  // Command checks
  // ---------------------------------------------------------------------------

  assign is_cold = (cmd_q.opcode == CmdSearchCold);
  assign is_assisted = (cmd_q.opcode == CmdSearchAssisted);
  assign is_search = is_cold || is_assisted;
  assign is_capture = (cmd_q.opcode == CmdCaptureOut);
  assign same_region = (cmd_q.verify_region == cmd_q.search_region);

  assign prn_set = is_assisted ? (cmd_q.prn_mask & assist_enable_i) : cmd_q.prn_mask;

  assign search_region_ms = SpanW'({region_status_i[cmd_q.search_region].num_segments, 3'd0});
  assign verify_region_ms = SpanW'({region_status_i[cmd_q.verify_region].num_segments, 3'd0});
  assign search_end = SpanW'(cmd_q.search_start_ms) + SpanW'(cmd_q.search_length_ms);
  assign verify_end = SpanW'(cmd_q.verify_start_ms) + SpanW'(cmd_q.verify_length_ms);

  // Check a span against a region's size only once a capture has given it one.
  // An idle region has no size yet, and its acquire is refused as not valid.
  assign search_sized = (region_status_i[cmd_q.search_region].state != RegionIdle);
  assign verify_sized = (region_status_i[cmd_q.verify_region].state != RegionIdle);

  assign search_malformed = (cmd_q.k_ms == '0) || (cmd_q.n == '0) ||
      (cmd_q.search_length_ms == '0) || (search_sized && (search_end > search_region_ms)) ||
      (search_kn_q > cmd_q.search_length_ms) || (prn_set == '0);
  assign verify_malformed = (cmd_q.verify_k_ms == '0) || (cmd_q.verify_n == '0) ||
      (cmd_q.verify_length_ms == '0) || (verify_sized && (verify_end > verify_region_ms)) ||
      (verify_kn_q > cmd_q.verify_length_ms) || (same_region &&
      !((verify_end <= SpanW'(cmd_q.search_start_ms)) ||
        (search_end <= SpanW'(cmd_q.verify_start_ms))));
  assign capture_end = 35'(cmd_q.search_start_ms) * 35'(WordsPerMs) + 35'(cmd_q.capture_words);
  assign capture_malformed = (cmd_q.capture_words == '0) ||
      (cmd_q.capture_words > MaxCaptureWords) ||
      (search_sized && (capture_end > 35'(search_region_ms) * 35'(WordsPerMs)));

  // ---------------------------------------------------------------------------
  // Command sequence
  // ---------------------------------------------------------------------------

  assign queue_pop = (state_q == CmdIdle) && queue_valid_i;

  // Data bits of the search phase's PRNs, then of the candidates to verify.
  // The phase of a walk is known from its start clock on.
  assign bits_set = bits_verify_d ? survivor_set_i : prn_set_q;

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
    verify_tag_d = verify_tag_q;
    run_start = 1'b0;
    cross_start = 1'b0;
    verify_start = 1'b0;
    bits_start = 1'b0;
    bits_verify_d = bits_verify_q;
    refused_d = refused_q;
    refuse_pending_d = refuse_pending_q;

    case (state_q)
      CmdIdle: begin
        if (abort_i) begin
          abort_done_d = 1'b1;
        end
        if (queue_valid_i) begin
          status_d = ResultOk;
          final_search_d = 1'b0;
          abort_seen_d = 1'b0;
          handoff_cmd_d = 1'b0;
          state_d = CmdTake;
        end
      end

      // Take the search bank once the host has copied it, then read it two
      // clocks later
      CmdTake: begin
        if (search_ready_i) begin
          state_d = CmdSettle;
        end
      end

      CmdSettle: begin
        state_d = CmdCheck;
      end

      CmdCheck: begin
        generation_d = search_generation_i;
        assisted_d = is_assisted;
        prn_set_d = prn_set;
        bits_verify_d = 1'b0;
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

      // Own the search region, then the verification region. The tags are
      // taken whatever the answer, to keep acquire_ok_i off their enables.
      CmdAcquireSearch: begin
        region_tag_d = region_status_i[cmd_q.search_region].time_tag_ms;
        verify_tag_d = region_status_i[cmd_q.search_region].time_tag_ms;
        if (acquire_ok_i) begin
          own_search_d = 1'b1;
          if (is_search && !same_region) begin
            state_d = CmdAcquireVerify;
          end else if (is_search) begin
            state_d = CmdBits;
            bits_start = 1'b1;
          end else begin
            state_d = CmdCapture;
          end
        end else begin
          status_d = ResultRegionNotValid;
          state_d  = CmdFinal;
        end
      end

      CmdAcquireVerify: begin
        verify_tag_d = region_status_i[cmd_q.verify_region].time_tag_ms;
        if (acquire_ok_i) begin
          own_verify_d = 1'b1;
          state_d = CmdBits;
          bits_start = 1'b1;
        end else begin
          status_d = ResultRegionNotValid;
          state_d  = CmdRelease;
        end
      end

      // Read the data bits of the phase, then refuse the PRNs that a long block leaves uncovered
      CmdBits: begin
        if (bits_done_i) begin
          if ((bits_verify_q ? cmd_q.verify_k_ms : cmd_q.k_ms) > MaxUncoveredMs) begin
            refused_d = bits_set & ~covered_i;
          end else begin
            refused_d = '0;
          end
          refuse_pending_d = refused_d;
          state_d = CmdRefuse;
        end
      end

      // Write a record for each refused PRN, then run the phase on the others.
      // Start the phase from the registered pending set, because a start from
      // the record handshake would put result_ready_i in front of the issue
      // streams' data-bit arithmetic.
      CmdRefuse: begin
        if (record_take_i) begin
          refuse_pending_d = refuse_pending_q & ~(32'd1 << refuse_prn_i);
        end
        if (refuse_pending_q == '0) begin
          if (bits_verify_q && (survivor_set_i & ~refused_q) != '0) begin
            state_d = CmdVerify;
            verify_start = 1'b1;
          end else if (!bits_verify_q && (prn_set_q & ~refused_q) != '0) begin
            state_d   = CmdSearch;
            run_start = 1'b1;
          end else begin
            final_search_d = 1'b1;
            state_d = CmdRelease;
          end
        end
      end

      // Search until the last search record has entered the candidate table
      CmdSearch: begin
        if (search_end_i) begin
          state_d = CmdCross;
        end
      end

      // Check the candidates once the table holds the last job, then verify the ones that passed
      CmdCross: begin
        cross_start = table_idle_i && !cross_started_q;
        if (check_done_i) begin
          if (survivor_set_i != '0) begin
            state_d = CmdBits;
            bits_start = 1'b1;
            bits_verify_d = 1'b1;
          end else begin
            final_search_d = 1'b1;
            state_d = CmdRelease;
          end
        end
      end

      // Verify until the last record is formed and the last handoff is out
      CmdVerify: begin
        if (verify_end_i) begin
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
        if (dp_idle_i && nca_idle_i && !handoff_busy_i) begin
          state_d = CmdRelease;
        end
      end

      // Release after the last handoff has left
      CmdRelease: begin
        if (release_wait_i) begin
        end else if (own_search_q) begin
          own_search_d = 1'b0;
        end else if (own_verify_q) begin
          own_verify_d = 1'b0;
        end
        if (!release_wait_i && !own_search_d && !own_verify_d) begin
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
        if (cmd_done_i) begin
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
        // Only a refused search acquire goes to the final record from these
        // states. No refusal record is pending before the data bits are read.
        CmdAcquireSearch, CmdAcquireVerify, CmdBits, CmdRefuse, CmdSearch, CmdCross, CmdVerify: begin
          if (state_q == CmdAcquireSearch && !acquire_ok_i) begin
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

    if (cmd_done_i) begin
      handoff_cmd_d = 1'b0;
    end

    // Drop the refusal records that an abort leaves unwritten
    if (abort_i && (state_q == CmdBits || state_q == CmdRefuse)) begin
      refuse_pending_d = '0;
    end
  end

  // Decode the next state into flags, so that no wide select hangs on a state compare
  always_comb begin
    flags_d = '0;
    flags_d.check = (state_d == CmdCheck);
    flags_d.refuse = (state_d == CmdRefuse);
    flags_d.search = (state_d == CmdSearch);
    flags_d.cross_check = (state_d == CmdCross);
    flags_d.verify = (state_d == CmdVerify);
    flags_d.final_record = (state_d == CmdFinal);
  end

  // Keep an inverted copy for the record select. Synthesis merges equal
  // registers, and the copy gives the select its own drivers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q   <= '0;
      flags_n_q <= '1;
    end else begin
      flags_q   <= flags_d;
      flags_n_q <= ~flags_d;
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
      verify_tag_q <= '0;
      time_tag_q <= '0;
      verify_time_tag_q <= '0;
      search_kn_q <= '0;
      verify_kn_q <= '0;
      clear_q <= 1'b0;
      verify_phase_q <= 1'b0;
      cross_started_q <= 1'b0;
      bits_verify_q <= 1'b0;
      refused_q <= '0;
      refuse_pending_q <= '0;
      engine_started_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (queue_pop) begin
        cmd_q <= queue_data_i;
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
      verify_tag_q <= verify_tag_d;
      bits_verify_q <= bits_verify_d;
      refused_q <= refused_d;
      refuse_pending_q <= refuse_pending_d;
      if (clear_q) begin
        engine_started_q <= 1'b0;
      end else if (run_start) begin
        engine_started_q <= 1'b1;
      end

      // Add the start offsets a clock after the acquire, long before a record needs them
      time_tag_q <= region_tag_q + MsW'(cmd_q.search_start_ms);
      verify_time_tag_q <= verify_tag_q + MsW'(cmd_q.verify_start_ms);

      // Multiply the span lengths out in the clock after the pop, before the checks
      search_kn_q <= cmd_q.k_ms * cmd_q.n;
      verify_kn_q <= cmd_q.verify_k_ms * cmd_q.verify_n;

      // Clear the search engine a clock after an abort or the last record
      clear_q <= dp_abort_d || cmd_done_i;
      if (clear_q) begin
        verify_phase_q <= 1'b0;
      end else if (verify_start) begin
        verify_phase_q <= 1'b1;
      end
      if (clear_q || run_start) begin
        cross_started_q <= 1'b0;
      end else if (cross_start) begin
        cross_started_q <= 1'b1;
      end
    end
  end

  assign search_take_o = (state_q == CmdTake);
  assign active_o = (state_q != CmdIdle);
  assign abort_done_o = abort_done_q;
  assign dp_abort_o = dp_abort_q;
  assign capout_abort_o = capout_abort_q;

  assign acquire_valid_o = (state_q == CmdAcquireSearch) || (state_q == CmdAcquireVerify);
  assign acquire_region_o = (state_q == CmdAcquireVerify) ? cmd_q.verify_region :
      cmd_q.search_region;
  assign release_valid_o = (state_q == CmdRelease) && !release_wait_i && (own_search_q || own_verify_q);
  assign release_region_o = own_search_q ? cmd_q.search_region : cmd_q.verify_region;

  assign capout_valid_o = (state_q == CmdCapture);
  assign capout_region_o = cmd_q.search_region;
  assign capout_word_offset_o = WordAddrW'(cmd_q.search_start_ms * WordsPerMs);
  assign capout_words_o = (WordAddrW + 1)'(cmd_q.capture_words);
  assign capout_address_o = cmd_q.capture_address;

  assign pool_busy_o = handoff_cmd_q ? handoff_pool_i : '0;

  assign queue_pop_o = queue_pop;
  assign state_o = state_q;
  assign flags_o = flags_q;
  assign flags_n_o = flags_n_q;
  assign cmd_o = cmd_q;
  assign status_o = status_q;
  assign generation_o = generation_q;
  assign final_search_o = final_search_q;
  assign handoff_cmd_o = handoff_cmd_q;
  assign assisted_o = assisted_q;
  assign prn_set_o = prn_set_q;
  assign refused_o = refused_q;
  assign refuse_pending_o = refuse_pending_q;
  assign refuse_pending_next_o = refuse_pending_d;
  assign bits_verify_o = bits_verify_q;
  assign bits_set_o = bits_set;
  assign bits_start_o = bits_start;
  assign run_start_o = run_start;
  assign cross_start_o = cross_start;
  assign verify_start_o = verify_start;
  assign verify_phase_o = verify_phase_q;
  assign clear_o = clear_q;
  assign engine_started_o = engine_started_q;
  assign time_tag_o = time_tag_q;
  assign verify_time_tag_o = verify_time_tag_q;
  assign search_kn_o = search_kn_q;
  assign verify_kn_o = verify_kn_q;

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
  `BUL_ASSERT(SchedTakeOnlyAtStart, !search_take_o || $past(state_q) == CmdIdle || $past(state_q)
              == CmdTake, clk_i, rst_ni)
  `BUL_ASSERT(SchedNoAcquireOwned,
              !(acquire_valid_o && state_q == CmdAcquireSearch) || !own_search_q, clk_i, rst_ni)
  `BUL_ASSERT(
      SchedFlagsMatchState,
      flags_q.check == (state_q == CmdCheck) && flags_q.refuse == (state_q == CmdRefuse) && flags_q.search == (state_q == CmdSearch) && flags_q.cross_check == (state_q == CmdCross) && flags_q.verify == (state_q == CmdVerify) && flags_q.final_record == (state_q == CmdFinal) && flags_n_q == ~flags_q,
      clk_i, rst_ni)
  `BUL_ASSERT(SchedRefusalsPending, (refuse_pending_q & ~refused_q) == '0, clk_i, rst_ni)
  `BUL_ASSERT(SchedNoRefusalOutside, (state_q == CmdRefuse) || (refuse_pending_q == '0), clk_i,
              rst_ni)

endmodule
