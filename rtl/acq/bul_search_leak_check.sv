// Search check phase: stronger sources and leakage passes

module bul_search_leak_check
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic start_i,

    // Command and bank fields
    input logic [CmdIdW-1:0] command_id_i,
    input logic [  GenW-1:0] generation_i,
    input logic [   MsW-1:0] time_tag_i,
    input logic [       7:0] k_ms_i,
    input logic [       7:0] check_margin_i,
    input logic [       7:0] leak_margin_i,
    input logic [      15:0] tolerance_hz_i,
    input logic [       3:0] fine_steps_i,
    input logic [      15:0] fine_step_hz_i,

    // Search span and data bits, for the measurement of tracked sources
    input logic          [    RegionW-1:0] region_i,
    input logic          [BufferAddrW-1:0] span_offset_i,
    input logic          [            7:0] blocks_i,
    input logic          [           15:0] threshold_factor_i,
    input power_scale_t                    power_scale_i,
    input databit_plan_t [    NumPrns-1:0] plans_i,

    // Candidate table
    input  logic       [NumPrns-1:0][RankCountW-1:0] counts_i,
    output logic                                     table_read_valid_o,
    output logic       [   PrnW-1:0]                 table_read_prn_o,
    output logic       [  RankW-1:0]                 table_read_rank_o,
    input  logic                                     table_read_done_i,
    input  candidate_t                               table_read_data_i,

    // Channel latch of the search region
    output logic                     latch_read_valid_o,
    output logic         [ChanW-1:0] latch_channel_o,
    input  logic                     latch_read_done_i,
    input  latch_entry_t             latch_data_i,
    input  logic                     latch_missing_i,

    // Datapath operations
    output logic                dp_op_valid_o,
    input  logic                dp_op_ready_i,
    output dp_op_t              dp_op_o,
    input  logic                dp_done_valid_i,
    // Only the kind and the banks of a completion are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  dp_done_t            dp_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NcaW-1:0] leak_power_i,

    // Accumulator pass of a measurement
    output logic            nca_pass_valid_o,
    output nca_pass_t       nca_pass_o,
    input  logic            nca_result_valid_i,
    output logic            nca_result_ready_o,
    input  nca_bin_result_t nca_result_i,
    input  logic            nca_pass_done_i,

    // Check records and the candidates that passed
    output logic                                    record_valid_o,
    input  logic                                    record_ready_i,
    output result_record_t                          record_o,
    output logic           [NumPrns-1:0]            survivor_set_o,
    output logic signed    [NumPrns-1:0][  HzW-1:0] survivor_doppler_o,
    output logic           [NumPrns-1:0][CellW-1:0] survivor_cell_o,
    output logic                                    done_o
);

  `include "bul_assert.svh"

  localparam int unsigned SourceW = 6;
  localparam int unsigned TrackedSources = NumChannels;
  localparam int unsigned LastSource = NumChannels + NumPrns - 1;
  localparam int unsigned SignedLogW = LogW + 2;
  localparam int unsigned LeakFieldW = 13;
  localparam logic [LogW-1:0] LogMax = 14'd8191;

  check_state_e state_q;
  logic [PrnW-1:0] prn_q;
  databit_plan_t plan_q;
  logic [RankW-1:0] rank_q;
  candidate_t candidate_q;
  logic [LogW-1:0] candidate_log_q;
  logic [LogW-1:0] check_log_q;
  logic [LogW-1:0] leak_margin_log_q;
  logic [SourceW-1:0] source_q;
  logic read_pending_q;
  logic read_start_q;
  logic own_set_q;
  logic candidate_saturated_q;
  logic flush_measure_q;
  logic measure_start_q;
  logic rejected_q;
  logic exhausted;

  // Source under test
  logic tracked_skip;
  logic tracked_done;
  logic doppler_done;
  logic doppler_match;
  logic estimate_passes;
  logic power_passes;
  logic stored;
  logic stored_saturated;
  logic [PrnW-1:0] source_prn;
  logic [SourceW-1:0] source_id;
  logic signed [SignedLogW-1:0] source_log;
  logic [NcaW-1:0] source_power;
  logic [AssignW-1:0] source_assign;
  logic signed [HzW-1:0] source_hz;
  logic [20:0] replica_phase;
  logic signed [5:0] rotate;
  logic [CellW-1:0] measure_cell;
  logic other_differs;

  // Grid tolerances and the sub-bins of a candidate-source measurement
  logic subbins_ready;
  logic [15:0] tracked_tolerance;
  logic [15:0] candidate_tolerance;
  logic [5:0] subbins;
  logic [NcoW-1:0] subbin_offset;
  logic [NcoW-1:0] subbin_step;
  logic forward_parity;
  logic [NcoW-1:0] tracked_word;

  // Measurement of a tracked source for the candidate's wipe-off set
  logic measuring;
  logic measure_done;
  logic measure_saturated;
  logic [NcaW-1:0] measure_power;
  logic measure_op_valid;
  dp_op_t measure_op;
  logic check_done_valid;

  // Frames of the candidate and its sources
  logic op_valid;
  dp_op_t op;
  logic op_accept;
  logic frame_free;
  logic replica_free;
  logic leak_pending;
  logic leak_last;
  logic code_issued;
  logic code_next;
  logic spectrum_bank;

  // Leakage frames in flight and the largest leakage
  logic [1:0] spectrum_full;
  logic code_full;
  logic frames_room;
  logic leaks_room;
  logic results_idle;
  logic any_source;
  logic [5:0] sources;
  logic signed [SignedLogW-1:0] max_log;
  logic [SourceW-1:0] max_id;
  logic [NcaW-1:0] max_power;
  logic [AssignW-1:0] max_assign;

  logic record_valid_q;
  result_record_t record_q;
  logic [NumPrns-1:0] survivor_set_q;
  logic signed [NumPrns-1:0][HzW-1:0] survivor_doppler_q;
  logic [NumPrns-1:0][CellW-1:0] survivor_cell_q;

  // Combinational helpers
  logic [PrnW-1:0] other_prn;
  logic [LeakFieldW-1:0] clamped_max;
  logic signed [SignedLogW:0] leak_headroom;

  assign other_prn = PrnW'(source_q - SourceW'(TrackedSources));

  // Hold the candidate's data-bit plan, so the measurement's arithmetic does not start at the PRN select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q <= '0;
    end else begin
      plan_q <= plans_i[prn_q];
    end
  end

  // A candidate source summed with other data bits than the candidate is measured
  assign other_differs = own_set_q || (plans_i[other_prn].count != '0);
  assign check_done_valid = dp_done_valid_i && !measuring;
  assign exhausted = rejected_q && !(RankCountW'(rank_q) + 1'b1 < counts_i[prn_q]);

  // Compare the candidate with the exact largest leakage, not the limited one
  assign leak_headroom = $signed({3'b0, candidate_log_q}) - (SignedLogW + 1)'(max_log);

  // Limit the largest leakage to 0 to 8,191 for its 13-bit record field
  always_comb begin
    if (max_log < 0) begin
      clamped_max = '0;
    end else if (max_log > SignedLogW'({1'b0, LogMax})) begin
      clamped_max = LeakFieldW'(LogMax);
    end else begin
      clamped_max = LeakFieldW'(max_log);
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate and source sequence
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CheckIdle;
      prn_q <= '0;
      rank_q <= '0;
      candidate_q <= '0;
      candidate_log_q <= '0;
      check_log_q <= '0;
      leak_margin_log_q <= '0;
      source_q <= '0;
      read_pending_q <= 1'b0;
      read_start_q <= 1'b0;
      own_set_q <= 1'b0;
      candidate_saturated_q <= 1'b0;
      flush_measure_q <= 1'b0;
      measure_start_q <= 1'b0;
      rejected_q <= 1'b0;
      record_valid_q <= 1'b0;
      record_q <= '0;
      survivor_set_q <= '0;
      survivor_doppler_q <= '0;
      survivor_cell_q <= '0;
    end else if (clear_i) begin
      state_q <= CheckIdle;
      read_pending_q <= 1'b0;
      read_start_q <= 1'b0;
      measure_start_q <= 1'b0;
      flush_measure_q <= 1'b0;
      if (record_ready_i) begin
        record_valid_q <= 1'b0;
      end
    end else begin
      read_start_q <= 1'b0;
      measure_start_q <= 1'b0;
      if (record_valid_q && record_ready_i) begin
        record_valid_q <= 1'b0;
      end

      case (state_q)
        CheckIdle: begin
          if (start_i) begin
            prn_q <= '0;
            survivor_set_q <= '0;
            check_log_q <= margin_log(check_margin_i);
            leak_margin_log_q <= margin_log(leak_margin_i);
            state_q <= CheckPick;
          end
        end

        // Walk the PRNs that have candidates
        CheckPick: begin
          if (!subbins_ready) begin
          end else if (counts_i[prn_q] != '0) begin
            rank_q <= '0;
            own_set_q <= (plans_i[prn_q].count != '0);
            read_pending_q <= 1'b1;
            read_start_q <= 1'b1;
            state_q <= CheckCandidate;
          end else if (prn_q == PrnW'(NumPrns - 1)) begin
            state_q <= CheckDone;
          end else begin
            prn_q <= prn_q + 1'b1;
          end
        end

        CheckCandidate: begin
          if (table_read_done_i) begin
            read_pending_q <= 1'b0;
            candidate_q <= table_read_data_i;
            state_q <= CheckCandidateLogs;
          end
        end

        CheckCandidateLogs: begin
          candidate_saturated_q <= candidate_q.saturated;
          candidate_log_q <= log2_fixed(32'(candidate_q.power));
          source_q <= '0;
          state_q <= CheckCandidateBase;
        end

        CheckCandidateBase: begin
          state_q <= CheckSource;
        end

        // Fetch the next source, a tracked channel or another PRN's best candidate
        CheckSource: begin
          if (source_q > SourceW'(LastSource)) begin
            state_q <= CheckFlush;
          end else if (source_q < SourceW'(TrackedSources)) begin
            if (!read_pending_q) begin
              read_pending_q <= 1'b1;
              read_start_q   <= 1'b1;
            end else if (latch_read_done_i) begin
              read_pending_q <= 1'b0;
              state_q <= CheckTracked;
            end
          end else if (other_prn == prn_q || counts_i[other_prn] == '0) begin
            source_q <= source_q + 1'b1;
          end else if (!read_pending_q) begin
            read_pending_q <= 1'b1;
            read_start_q   <= 1'b1;
          end else if (table_read_done_i) begin
            read_pending_q <= 1'b0;
            state_q <= CheckOther;
          end
        end

        // Tracked channel: Doppler, code phase and C/N0 carried to the span start
        CheckTracked: begin
          if (tracked_skip) begin
            source_q <= source_q + 1'b1;
            state_q  <= CheckSource;
          end else begin
            state_q <= CheckTrackedWait;
          end
        end

        CheckTrackedWait: begin
          if (tracked_done) begin
            state_q <= CheckDelta;
          end
        end

        CheckOther: begin
          state_q <= CheckDelta;
        end

        // Whole-kHz Doppler test of the source
        CheckDelta: begin
          state_q <= CheckDopplerWait;
        end

        CheckDopplerWait: begin
          if (doppler_done) begin
            state_q <= CheckQualify;
          end
        end

        // Doppler test, then the C/N0 selection of a channel or the power test of a candidate
        CheckQualify: begin
          if (source_q < SourceW'(TrackedSources)) begin
            if (!(doppler_match && estimate_passes)) begin
              source_q <= source_q + 1'b1;
              state_q  <= CheckSource;
            end else if (stored) begin
              state_q <= CheckStored;
            end else begin
              flush_measure_q <= 1'b1;
              state_q <= CheckFlush;
            end
          end else if (doppler_match && other_differs) begin
            if (stored) begin
              state_q <= CheckStored;
            end else begin
              flush_measure_q <= 1'b1;
              state_q <= CheckFlush;
            end
          end else if (doppler_match && power_passes) begin
            state_q <= code_issued ? CheckIssueReplica : CheckIssueCode;
          end else begin
            source_q <= source_q + 1'b1;
            state_q  <= CheckSource;
          end
        end

        // Measure the channel once the frames of the previous source are done
        CheckMeasureStart: begin
          measure_start_q <= 1'b1;
          flush_measure_q <= 1'b0;
          state_q <= CheckMeasure;
        end

        CheckMeasure: begin
          if (measure_done) begin
            state_q <= CheckStored;
          end
        end

        // Let the source unit register the stored power
        CheckStored: begin
          state_q <= CheckMeasured;
        end

        CheckMeasured: begin
          candidate_saturated_q <= candidate_saturated_q | stored_saturated;
          state_q <= CheckMeasuredQualify;
        end

        CheckMeasuredQualify: begin
          if (power_passes) begin
            state_q <= code_issued ? CheckIssueReplica : CheckIssueCode;
          end else begin
            source_q <= source_q + 1'b1;
            state_q  <= CheckSource;
          end
        end

        CheckIssueCode: begin
          if (frame_free) begin
            state_q <= CheckIssueReplica;
          end
        end

        CheckIssueReplica: begin
          if (replica_free) begin
            state_q <= CheckIssueLeak;
          end
        end

        // Leakage frames of the source before, then the next source
        CheckIssueLeak: begin
          if (!leak_pending || leak_last) begin
            source_q <= source_q + 1'b1;
            state_q  <= CheckSource;
          end
        end

        CheckFlush: begin
          if (!leak_pending || leak_last) begin
            state_q <= CheckDrain;
          end
        end

        CheckDrain: begin
          if (!op_valid && results_idle) begin
            state_q <= flush_measure_q ? CheckMeasureStart : CheckDecide;
          end
        end

        CheckDecide: begin
          rejected_q <= any_source && (leak_headroom < $signed({3'b0, leak_margin_log_q}));
          state_q <= CheckRecord;
        end

        // Write the check record, then move to the next rank or PRN
        CheckRecord: begin
          if (!record_valid_q) begin
            record_valid_q <= 1'b1;
            record_q <= '0;
            record_q.header.flags <= rejected_q ? ResultCrossRejected : ResultOk;
            record_q.header.record_type <= RecordResult;
            record_q.header.generation <= generation_i;
            record_q.command_id <= command_id_i;
            record_q.prn <= prn_q;
            record_q.bin_slot <= 8'(candidate_q.bin_slot);
            record_q.phase <= 2'd1;
            record_q.detected <= !rejected_q;
            record_q.saturated <= candidate_saturated_q;
            record_q.time_tag_ms <= time_tag_i;
            record_q.doppler_hz <= candidate_q.doppler_hz;
            record_q.floor <= candidate_q.floor;
            record_q.threshold <= candidate_q.threshold;
            record_q.peaks[0].peak.code_cell <= candidate_q.code_cell;
            record_q.peaks[0].peak.power <= candidate_q.power;
            record_q.peaks[0].reserved <= 29'(rank_q);
            record_q.peaks[1] <= {
              31'd0,
              latch_missing_i,
              any_source,
              exhausted,
              max_id,
              2'd0,
              sources,
              3'd0,
              clamped_max
            };
            record_q.peaks[2] <= any_source ? 64'({max_assign, max_power}) : '0;
            if (!rejected_q) begin
              survivor_set_q[prn_q] <= 1'b1;
              survivor_doppler_q[prn_q] <= candidate_q.doppler_hz;
              survivor_cell_q[prn_q] <= candidate_q.code_cell;
            end
            if (rejected_q && RankCountW'(rank_q) + 1'b1 < counts_i[prn_q]) begin
              rank_q <= rank_q + 1'b1;
              read_pending_q <= 1'b1;
              read_start_q <= 1'b1;
              state_q <= CheckCandidate;
            end else if (prn_q == PrnW'(NumPrns - 1)) begin
              state_q <= CheckDone;
            end else begin
              prn_q   <= prn_q + 1'b1;
              state_q <= CheckPick;
            end
          end
        end

        CheckDone: begin
        end

        default: begin
          state_q <= CheckIdle;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Source arithmetic, frames, leakage results and measurements
  // ---------------------------------------------------------------------------

  bul_search_leak_source #(
      .SourceW   (SourceW),
      .SignedLogW(SignedLogW)
  ) u_source (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (clear_i),
      .start_i              (start_i),
      .state_i              (state_q),
      .time_tag_i           (time_tag_i),
      .k_ms_i               (k_ms_i),
      .tracked_tolerance_i  (tracked_tolerance),
      .candidate_tolerance_i(candidate_tolerance),
      .prn_i                (prn_q),
      .candidate_hz_i       (candidate_q.doppler_hz),
      .candidate_floor_i    (candidate_q.floor),
      .candidate_log_i      (candidate_log_q),
      .check_log_i          (check_log_q),
      .source_i             (source_q),
      .other_prn_i          (other_prn),
      .read_pending_i       (read_pending_q),
      .own_set_i            (own_set_q),
      .latch_read_done_i    (latch_read_done_i),
      .latch_data_i         (latch_data_i),
      .table_read_done_i    (table_read_done_i),
      .table_read_data_i    (table_read_data_i),
      .measure_done_i       (measure_done),
      .measure_power_i      (measure_power),
      .measure_saturated_i  (measure_saturated),
      .tracked_skip_o       (tracked_skip),
      .tracked_done_o       (tracked_done),
      .doppler_done_o       (doppler_done),
      .doppler_match_o      (doppler_match),
      .estimate_passes_o    (estimate_passes),
      .power_passes_o       (power_passes),
      .stored_o             (stored),
      .stored_saturated_o   (stored_saturated),
      .source_prn_o         (source_prn),
      .source_id_o          (source_id),
      .source_log_o         (source_log),
      .source_power_o       (source_power),
      .source_assign_o      (source_assign),
      .source_hz_o          (source_hz),
      .replica_phase_o      (replica_phase),
      .rotate_o             (rotate),
      .measure_cell_o       (measure_cell),
      .tracked_word_o       (tracked_word)
  );

  bul_search_leak_issue u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .start_i        (start_i),
      .state_i        (state_q),
      .prn_i          (prn_q),
      .code_cell_i    (candidate_q.code_cell),
      .source_prn_i   (source_prn),
      .replica_phase_i(replica_phase),
      .rotate_i       (rotate),
      .odd_forwards_i (forward_parity),
      .frames_room_i  (frames_room),
      .leaks_room_i   (leaks_room),
      .spectrum_full_i(spectrum_full),
      .code_full_i    (code_full),
      .measuring_i    (measuring),
      .measure_done_i (measure_done),
      .op_valid_o     (op_valid),
      .dp_op_ready_i  (dp_op_ready_i),
      .op_o           (op),
      .op_accept_o    (op_accept),
      .frame_free_o   (frame_free),
      .replica_free_o (replica_free),
      .pending_o      (leak_pending),
      .leak_last_o    (leak_last),
      .code_issued_o  (code_issued),
      .code_next_o    (code_next),
      .spectrum_bank_o(spectrum_bank)
  );

  bul_search_leak_results #(
      .SourceW   (SourceW),
      .SignedLogW(SignedLogW)
  ) u_results (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i || start_i),
      .candidate_start_i (state_q == CheckCandidateLogs),
      .op_accept_i       (op_accept),
      .op_kind_i         (op.kind),
      .op_spectrum_bank_i(op.spectrum_bank),
      .source_log_i      (source_log),
      .source_id_i       (source_id),
      .source_power_i    (source_power),
      .source_assign_i   (source_assign),
      .dp_done_valid_i   (check_done_valid),
      .dp_done_i         (dp_done_i),
      .leak_power_i      (leak_power_i),
      .spectrum_full_o   (spectrum_full),
      .code_full_o       (code_full),
      .frames_room_o     (frames_room),
      .leaks_room_o      (leaks_room),
      .idle_o            (results_idle),
      .any_o             (any_source),
      .sources_o         (sources),
      .max_log_o         (max_log),
      .max_id_o          (max_id),
      .max_power_o       (max_power),
      .max_assign_o      (max_assign)
  );

  assign table_read_valid_o = read_start_q &&
      ((state_q == CheckCandidate) || (state_q == CheckSource && source_q >= SourceW'(TrackedSources)));
  assign table_read_prn_o = (state_q == CheckCandidate) ? prn_q : other_prn;
  assign table_read_rank_o = (state_q == CheckCandidate) ? rank_q : '0;
  assign latch_read_valid_o = read_start_q && (state_q == CheckSource) &&
      (source_q < SourceW'(TrackedSources));
  assign latch_channel_o = ChanW'(source_q);

  // Measurement of a tracked source, which has the datapath and the accumulator to itself
  bul_search_leak_measure u_measure (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .start_i           (measure_start_q),
      .source_prn_i      (source_prn),
      .prn_i             (prn_q),
      .cell_i            (measure_cell),
      .fine_word_i       (tracked_word),
      .doppler_hz_i      (source_hz),
      .candidate_i       (source_q >= SourceW'(TrackedSources)),
      .bins_i            (subbins),
      .first_offset_i    (subbin_offset),
      .step_i            (subbin_step),
      .bits_i            (own_set_q),
      .plan_i            (plan_q),
      .region_i          (region_i),
      .span_offset_i     (span_offset_i),
      .k_ms_i            (k_ms_i),
      .blocks_i          (blocks_i),
      .threshold_factor_i(threshold_factor_i),
      .power_scale_i     (power_scale_i),
      .code_bank_i       (code_next),
      .spectrum_bank_i   (spectrum_bank),
      .dp_op_valid_o     (measure_op_valid),
      .dp_op_ready_i     (dp_op_ready_i),
      .dp_op_o           (measure_op),
      .dp_done_valid_i   (dp_done_valid_i),
      .dp_done_i         (dp_done_i),
      .nca_pass_valid_o  (nca_pass_valid_o),
      .nca_pass_o        (nca_pass_o),
      .nca_result_valid_i(nca_result_valid_i),
      .nca_result_ready_o(nca_result_ready_o),
      .nca_result_i      (nca_result_i),
      .nca_pass_done_i   (nca_pass_done_i),
      .busy_o            (measuring),
      .done_o            (measure_done),
      .power_o           (measure_power),
      .saturated_o       (measure_saturated),
      .forward_parity_o  (forward_parity)
  );

  bul_search_leak_subbins u_subbins (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (clear_i),
      .start_i              (start_i),
      .k_ms_i               (k_ms_i),
      .fine_steps_i         (fine_steps_i),
      .fine_step_hz_i       (fine_step_hz_i),
      .tolerance_hz_i       (tolerance_hz_i),
      .ready_o              (subbins_ready),
      .tracked_tolerance_o  (tracked_tolerance),
      .candidate_tolerance_o(candidate_tolerance),
      .bins_o               (subbins),
      .first_offset_o       (subbin_offset),
      .step_o               (subbin_step)
  );

  assign dp_op_valid_o = measuring ? measure_op_valid : op_valid;
  assign dp_op_o = measuring ? measure_op : op;
  assign record_valid_o = record_valid_q;
  assign record_o = record_q;
  assign survivor_set_o = survivor_set_q;
  assign survivor_doppler_o = survivor_doppler_q;
  assign survivor_cell_o = survivor_cell_q;
  assign done_o = (state_q == CheckDone) && !record_valid_q;

  `BUL_ASSERT(
      CheckLatchReadOwned,
      !latch_read_done_i || clear_i || (state_q == CheckSource && read_pending_q && source_q < SourceW'(TrackedSources)),
      clk_i, rst_ni)
  `BUL_ASSERT(CheckPlanHeld, !measuring || plan_q == plans_i[prn_q], clk_i, rst_ni)
  `BUL_ASSERT(CheckQuietWhileMeasuring, !measuring || (!op_valid && results_idle), clk_i, rst_ni)
  `BUL_ASSERT(CheckRecordHeld,
              (record_valid_q && !record_ready_i && !clear_i) |=> (record_valid_q && $stable
              (record_q)), clk_i, rst_ni)

endmodule
