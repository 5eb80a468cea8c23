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

  typedef enum logic [5:0] {
    CheckIdle,
    CheckPick,
    CheckCandidate,
    CheckCandidateLogs,
    CheckCandidateBase,
    CheckSource,
    CheckTracked,
    CheckTrackedWait,
    CheckOther,
    CheckDelta,
    CheckDopplerWait,
    CheckQualify,
    CheckMeasureStart,
    CheckMeasure,
    CheckMeasured,
    CheckMeasuredQualify,
    CheckIssueCode,
    CheckIssueReplica,
    CheckIssueLeak,
    CheckFlush,
    CheckDrain,
    CheckDecide,
    CheckRecord,
    CheckDone
  } check_state_e;

  localparam int unsigned SourceW = 6;
  localparam int unsigned TrackedSources = NumChannels;
  localparam int unsigned LastSource = NumChannels + NumPrns - 1;
  localparam int unsigned SignedLogW = LogW + 2;
  localparam logic [LogW-1:0] LogThousand = 14'd2548;
  localparam int unsigned LeakFieldW = 13;
  localparam logic [LogW-1:0] LogMax = 14'd8191;
  localparam logic [SourceW-1:0] CandidateSourceBase = 6'd32;
  localparam int unsigned LeakStepW = 3;
  localparam logic [LeakStepW-1:0] LastLeakStep = 3'd4;
  localparam logic [CellW-1:0] LeakSideCells = CellW'(2);
  localparam logic signed [SignedLogW-1:0] EstimateAllowance = 16'sd510;  // 6 dB

  check_state_e state_q;
  logic [PrnW-1:0] prn_q;
  logic [RankW-1:0] rank_q;
  candidate_t candidate_q;
  logic [LogW-1:0] candidate_log_q;
  logic [LogW-1:0] floor_log_q;
  logic signed [SignedLogW-1:0] tracked_base_q;
  logic [LogW-1:0] check_log_q;
  logic [LogW-1:0] leak_margin_log_q;
  logic [LogW-1:0] k_log_q;
  logic [31:0] t0_samples_q;
  logic [SourceW-1:0] source_q;
  logic read_pending_q;
  logic read_start_q;

  // Source under test
  latch_entry_t entry_q;
  // A candidate source needs its power, cell and Doppler only
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t other_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PrnW-1:0] source_prn_q;
  logic [SourceW-1:0] source_id_q;
  logic signed [SignedLogW-1:0] source_log_q;
  logic signed [HzW-1:0] source_hz_q;
  logic [20:0] replica_phase_q;
  logic signed [HzW-1:0] delta_full_q;
  logic doppler_start_q;
  logic doppler_done;
  logic doppler_match;
  logic signed [5:0] doppler_rotate;
  logic doppler_match_q;
  logic signed [5:0] rotate_q;

  // Measurement of a tracked source for the candidate's wipe-off set
  logic signed [SignedLogW-1:0] estimate_log_q;
  logic own_set_q;
  logic [NumChannels-1:0] empty_valid_q;
  logic [NumChannels-1:0] own_valid_q;
  logic [NumChannels-1:0][NcaW-1:0] empty_power_q;
  logic [NumChannels-1:0][NcaW-1:0] own_power_q;
  logic [NumChannels-1:0] empty_saturated_q;
  logic [NumChannels-1:0] own_saturated_q;
  logic candidate_saturated_q;
  logic measure_saturated;
  logic [NcaW-1:0] source_power_q;
  logic [AssignW-1:0] source_assign_q;
  logic flush_measure_q;
  logic measure_start_q;
  logic measuring;
  logic measure_done;
  logic [NcaW-1:0] measure_power;
  logic measure_op_valid;
  dp_op_t measure_op;
  logic check_done_valid;

  // Channel carried to the span start
  logic tracked_start_q;
  logic tracked_done;
  logic signed [HzW-1:0] tracked_hz;
  logic [20:0] tracked_phase;
  logic [LogW-1:0] tracked_cn0_log;
  logic [CellW-1:0] tracked_cell;
  logic [NcoW-1:0] tracked_word;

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

  // Leakage passes of the candidate
  logic code_issued_q;
  logic code_next_q;
  logic code_bank_q;
  logic spectrum_bank_q;
  logic previous_valid_q;
  logic previous_bank_q;
  logic signed [5:0] previous_rotate_q;
  logic [LeakStepW-1:0] leak_step_q;
  logic [CellW-1:0] leak_cell;
  logic rejected_q;
  logic exhausted;

  logic op_valid_q;
  dp_op_t op_q;
  logic op_accept;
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

  // Leakage frame d = leak_step - 2 reads the output at cell c + d
  assign leak_cell = candidate_q.code_cell + CellW'(leak_step_q) - LeakSideCells;
  assign op_accept = op_valid_q && dp_op_ready_i && !measuring;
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
      floor_log_q <= '0;
      tracked_base_q <= '0;
      check_log_q <= '0;
      leak_margin_log_q <= '0;
      k_log_q <= '0;
      t0_samples_q <= '0;
      source_q <= '0;
      read_pending_q <= 1'b0;
      read_start_q <= 1'b0;
      entry_q <= '0;
      other_q <= '0;
      source_prn_q <= '0;
      source_id_q <= '0;
      source_log_q <= '0;
      source_hz_q <= '0;
      replica_phase_q <= '0;
      delta_full_q <= '0;
      doppler_start_q <= 1'b0;
      doppler_match_q <= 1'b0;
      rotate_q <= '0;
      estimate_log_q <= '0;
      own_set_q <= 1'b0;
      empty_valid_q <= '0;
      own_valid_q <= '0;
      empty_power_q <= '0;
      own_power_q <= '0;
      empty_saturated_q <= '0;
      own_saturated_q <= '0;
      candidate_saturated_q <= 1'b0;
      source_power_q <= '0;
      source_assign_q <= '0;
      tracked_start_q <= 1'b0;
      doppler_start_q <= 1'b0;
      flush_measure_q <= 1'b0;
      measure_start_q <= 1'b0;
      code_issued_q <= 1'b0;
      code_next_q <= 1'b0;
      code_bank_q <= 1'b0;
      spectrum_bank_q <= 1'b0;
      previous_valid_q <= 1'b0;
      previous_bank_q <= 1'b0;
      previous_rotate_q <= '0;
      leak_step_q <= '0;
      rejected_q <= 1'b0;
      op_valid_q <= 1'b0;
      op_q <= '0;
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
      tracked_start_q <= 1'b0;
      doppler_start_q <= 1'b0;
      flush_measure_q <= 1'b0;
      op_valid_q <= 1'b0;
      previous_valid_q <= 1'b0;
      leak_step_q <= '0;
      if (record_ready_i) begin
        record_valid_q <= 1'b0;
      end
    end else begin
      read_start_q <= 1'b0;
      measure_start_q <= 1'b0;
      tracked_start_q <= 1'b0;
      doppler_start_q <= 1'b0;
      if (op_accept) begin
        op_valid_q <= 1'b0;
      end
      if (record_valid_q && record_ready_i) begin
        record_valid_q <= 1'b0;
      end

      case (state_q)
        CheckIdle: begin
          if (start_i) begin
            prn_q <= '0;
            survivor_set_q <= '0;
            empty_valid_q <= '0;
            code_next_q <= 1'b0;
            spectrum_bank_q <= 1'b0;
            t0_samples_q <= (time_tag_i << 14) - (time_tag_i << 4);
            k_log_q <= log2_fixed(32'(k_ms_i));
            check_log_q <= margin_log(check_margin_i);
            leak_margin_log_q <= margin_log(leak_margin_i);
            state_q <= CheckPick;
          end
        end

        // Walk the PRNs that have candidates
        CheckPick: begin
          if (counts_i[prn_q] != '0) begin
            rank_q <= '0;
            own_set_q <= (plans_i[prn_q].count != '0);
            own_valid_q <= '0;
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
          floor_log_q <= log2_fixed(candidate_q.floor);
          source_q <= '0;
          code_issued_q <= 1'b0;
          previous_valid_q <= 1'b0;
          state_q <= CheckCandidateBase;
        end

        CheckCandidateBase: begin
          tracked_base_q <= SignedLogW'({1'b0, floor_log_q}) + SignedLogW'({1'b0, k_log_q}) -
              SignedLogW'({1'b0, LogThousand});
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
              entry_q <= latch_data_i;
              state_q <= CheckTracked;
            end
          end else if (other_prn == prn_q || counts_i[other_prn] == '0) begin
            source_q <= source_q + 1'b1;
          end else if (!read_pending_q) begin
            read_pending_q <= 1'b1;
            read_start_q   <= 1'b1;
          end else if (table_read_done_i) begin
            read_pending_q <= 1'b0;
            other_q <= table_read_data_i;
            state_q <= CheckOther;
          end
        end

        // Tracked channel: Doppler, code phase and C/N0 carried to the span start
        CheckTracked: begin
          if (!entry_q.active || entry_q.prn == prn_q) begin
            source_q <= source_q + 1'b1;
            state_q  <= CheckSource;
          end else begin
            source_prn_q <= entry_q.prn;
            source_id_q <= source_q;
            source_assign_q <= entry_q.assignment;
            tracked_start_q <= 1'b1;
            state_q <= CheckTrackedWait;
          end
        end

        CheckTrackedWait: begin
          if (tracked_done) begin
            source_hz_q <= tracked_hz;
            replica_phase_q <= tracked_phase;
            estimate_log_q <= tracked_base_q + SignedLogW'({1'b0, tracked_cn0_log});
            delta_full_q <= tracked_hz - $signed(candidate_q.doppler_hz);
            state_q <= CheckDelta;
          end
        end

        // Candidate source: its power, Doppler and the phase of its code epoch
        CheckOther: begin
          logic [CellW-1:0] back;
          back = -other_q.code_cell;
          source_log_q <= SignedLogW'({1'b0, log2_fixed(32'(other_q.power))});
          source_power_q <= other_q.power;
          source_assign_q <= '0;
          source_prn_q <= other_prn;
          source_id_q <= CandidateSourceBase + SourceW'(other_prn);
          source_hz_q <= other_q.doppler_hz;
          replica_phase_q <= 21'(back) * 21'(CaChips);
          delta_full_q <= $signed(other_q.doppler_hz) - $signed(candidate_q.doppler_hz);
          state_q <= CheckDelta;
        end

        // Whole-kHz Doppler test of the source
        CheckDelta: begin
          doppler_start_q <= 1'b1;
          state_q <= CheckDopplerWait;
        end

        CheckDopplerWait: begin
          if (doppler_done) begin
            doppler_match_q <= doppler_match;
            rotate_q <= doppler_rotate;
            state_q <= CheckQualify;
          end
        end

        // Doppler test, then the C/N0 selection of a channel or the power test of a candidate
        CheckQualify: begin
          logic doppler_ok;
          logic selected;
          logic qualifies;
          doppler_ok = doppler_match_q;
          selected = doppler_ok && ((entry_q.cn0 == '0) ||
                                    (estimate_log_q + EstimateAllowance -
                                     $signed({2'b0, candidate_log_q}) >=
              $signed({2'b0, check_log_q})));
          qualifies = doppler_ok &&
              (source_log_q - $signed({2'b0, candidate_log_q}) >= $signed({2'b0, check_log_q}));
          if (source_q < SourceW'(TrackedSources)) begin
            if (!selected) begin
              source_q <= source_q + 1'b1;
              state_q  <= CheckSource;
            end else if (own_set_q ? own_valid_q[ChanW'(source_q)] : empty_valid_q[ChanW'(source_q)]) begin
              state_q <= CheckMeasured;
            end else begin
              flush_measure_q <= 1'b1;
              state_q <= CheckFlush;
            end
          end else if (qualifies) begin
            state_q <= code_issued_q ? CheckIssueReplica : CheckIssueCode;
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
            if (own_set_q) begin
              own_valid_q[ChanW'(source_q)] <= 1'b1;
              own_power_q[ChanW'(source_q)] <= measure_power;
              own_saturated_q[ChanW'(source_q)] <= measure_saturated;
            end else begin
              empty_valid_q[ChanW'(source_q)] <= 1'b1;
              empty_power_q[ChanW'(source_q)] <= measure_power;
              empty_saturated_q[ChanW'(source_q)] <= measure_saturated;
            end
            // Keep the candidate's code bank for its leakage frames. A measurement after
            // the candidate's code frame used the other bank and leaves the alternation.
            if (!code_issued_q) begin
              code_next_q <= !code_next_q;
            end
            spectrum_bank_q <= spectrum_bank_q ^ blocks_i[0];
            state_q <= CheckMeasured;
          end
        end

        CheckMeasured: begin
          candidate_saturated_q <= candidate_saturated_q | (own_set_q ?
              own_saturated_q[ChanW'(source_q)] : empty_saturated_q[ChanW'(source_q)]);
          source_power_q <= own_set_q ? own_power_q[ChanW'(source_q)] : empty_power_q[ChanW'(source_q)];
          source_log_q <= SignedLogW'({
            1'b0,
            log2_fixed(
                32'(own_set_q ? own_power_q[ChanW'(source_q)] : empty_power_q[ChanW'(source_q)])
            )
          });
          state_q <= CheckMeasuredQualify;
        end

        CheckMeasuredQualify: begin
          if (source_log_q - $signed({2'b0, candidate_log_q}) >= $signed({2'b0, check_log_q})) begin
            state_q <= code_issued_q ? CheckIssueReplica : CheckIssueCode;
          end else begin
            source_q <= source_q + 1'b1;
            state_q  <= CheckSource;
          end
        end

        // Code frame of the candidate before its first leakage pass
        CheckIssueCode: begin
          if (!op_valid_q && frames_room) begin
            op_valid_q <= 1'b1;
            op_q <= '0;
            op_q.kind <= DpOpCode;
            op_q.prn <= prn_q;
            op_q.code_bank <= code_next_q;
            code_bank_q <= code_next_q;
            code_next_q <= !code_next_q;
            code_issued_q <= 1'b1;
            state_q <= CheckIssueReplica;
          end
        end

        CheckIssueReplica: begin
          if (!op_valid_q && frames_room && leaks_room) begin
            op_valid_q <= 1'b1;
            op_q <= '0;
            op_q.kind <= DpOpReplica;
            op_q.prn <= source_prn_q;
            op_q.replica_phase <= replica_phase_q;
            op_q.spectrum_bank <= spectrum_bank_q;
            spectrum_bank_q <= !spectrum_bank_q;
            state_q <= CheckIssueLeak;
          end
        end

        // Five leakage frames of the source before, then note this source as the pending one
        CheckIssueLeak: begin
          if (!previous_valid_q) begin
            previous_valid_q <= 1'b1;
            previous_bank_q <= !spectrum_bank_q;
            previous_rotate_q <= rotate_q;
            source_q <= source_q + 1'b1;
            state_q <= CheckSource;
          end else if (!op_valid_q && frames_room &&
                       spectrum_full[previous_bank_q] && code_full) begin
            op_valid_q <= 1'b1;
            op_q <= '0;
            op_q.kind <= DpOpLeak;
            op_q.prn <= prn_q;
            op_q.spectrum_bank <= previous_bank_q;
            op_q.code_bank <= code_bank_q;
            op_q.rotate_bins <= previous_rotate_q;
            op_q.cell_offset <= -leak_cell;
            if (leak_step_q == LastLeakStep) begin
              leak_step_q <= '0;
              previous_bank_q <= !spectrum_bank_q;
              previous_rotate_q <= rotate_q;
              source_q <= source_q + 1'b1;
              state_q <= CheckSource;
            end else begin
              leak_step_q <= leak_step_q + 1'b1;
            end
          end
        end

        // Leakage frames of the last source
        CheckFlush: begin
          if (!previous_valid_q) begin
            state_q <= CheckDrain;
          end else if (!op_valid_q && frames_room &&
                       spectrum_full[previous_bank_q] && code_full) begin
            op_valid_q <= 1'b1;
            op_q <= '0;
            op_q.kind <= DpOpLeak;
            op_q.prn <= prn_q;
            op_q.spectrum_bank <= previous_bank_q;
            op_q.code_bank <= code_bank_q;
            op_q.rotate_bins <= previous_rotate_q;
            op_q.cell_offset <= -leak_cell;
            if (leak_step_q == LastLeakStep) begin
              leak_step_q <= '0;
              previous_valid_q <= 1'b0;
              state_q <= CheckDrain;
            end else begin
              leak_step_q <= leak_step_q + 1'b1;
            end
          end
        end

        CheckDrain: begin
          if (!op_valid_q && results_idle) begin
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
              32'd0, any_source, exhausted, max_id, 2'd0, sources, 3'd0, clamped_max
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
  // Channel arithmetic, leakage results and measurements
  // ---------------------------------------------------------------------------

  bul_search_leak_tracked u_tracked (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .start_i        (tracked_start_q),
      .entry_i        (entry_q),
      .t0_samples_i   (t0_samples_q),
      .done_o         (tracked_done),
      .doppler_hz_o   (tracked_hz),
      .replica_phase_o(tracked_phase),
      .cn0_log_o      (tracked_cn0_log),
      .cell_o         (tracked_cell),
      .fine_word_o    (tracked_word)
  );

  bul_search_leak_doppler u_doppler (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .start_i       (doppler_start_q),
      .delta_hz_i    (delta_full_q),
      .tolerance_hz_i(tolerance_hz_i),
      .done_o        (doppler_done),
      .match_o       (doppler_match),
      .rotate_o      (doppler_rotate)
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
      .op_kind_i         (op_q.kind),
      .op_spectrum_bank_i(op_q.spectrum_bank),
      .source_log_i      (source_log_q),
      .source_id_i       (source_id_q),
      .source_power_i    (source_power_q),
      .source_assign_i   (source_assign_q),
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
      .source_prn_i      (source_prn_q),
      .prn_i             (prn_q),
      .cell_i            (tracked_cell),
      .fine_word_i       (tracked_word),
      .doppler_hz_i      (source_hz_q),
      .bits_i            (own_set_q),
      .plan_i            (plans_i[prn_q]),
      .region_i          (region_i),
      .span_offset_i     (span_offset_i),
      .k_ms_i            (k_ms_i),
      .blocks_i          (blocks_i),
      .threshold_factor_i(threshold_factor_i),
      .power_scale_i     (power_scale_i),
      .code_bank_i       (code_next_q),
      .spectrum_bank_i   (spectrum_bank_q),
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
      .saturated_o       (measure_saturated)
  );

  assign dp_op_valid_o = measuring ? measure_op_valid : op_valid_q;
  assign dp_op_o = measuring ? measure_op : op_q;
  assign record_valid_o = record_valid_q;
  assign record_o = record_q;
  assign survivor_set_o = survivor_set_q;
  assign survivor_doppler_o = survivor_doppler_q;
  assign survivor_cell_o = survivor_cell_q;
  assign done_o = (state_q == CheckDone) && !record_valid_q;

  `BUL_ASSERT(CheckOpStable, (op_valid_q && !op_accept && !clear_i) |=> (op_valid_q && $stable
                             (op_q)), clk_i, rst_ni)
  `BUL_ASSERT(CheckQuietWhileMeasuring, !measuring || (!op_valid_q && results_idle), clk_i, rst_ni)
  `BUL_ASSERT(
      CheckLeakOrder,
      !(op_valid_q && op_q.kind == DpOpLeak) || (spectrum_full[op_q.spectrum_bank] && code_full),
      clk_i, rst_ni)
  `BUL_ASSERT(CheckRotateRange, !(op_valid_q && op_q.kind == DpOpLeak) || ($signed
              (op_q.rotate_bins) >= -16 && $signed(op_q.rotate_bins) <= 15), clk_i, rst_ni)
  `BUL_ASSERT(CheckMeasureKeepsCode, !(measuring && code_issued_q) || (code_next_q != code_bank_q),
              clk_i, rst_ni)

endmodule
