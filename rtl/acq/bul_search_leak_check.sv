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
    CheckTrackedProduct,
    CheckTrackedMultiply,
    CheckTrackedAdvance,
    CheckTrackedPhase,
    CheckTrackedChips,
    CheckTrackedFold,
    CheckOther,
    CheckDelta,
    CheckQuotient,
    CheckScale,
    CheckProduct,
    CheckRemainder,
    CheckQualify,
    CheckMeasureCell,
    CheckMeasureFix,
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
  localparam int unsigned MultiplyStepW = 5;
  localparam int unsigned TrackedSources = NumChannels;
  localparam int unsigned LastSource = NumChannels + NumPrns - 1;
  localparam int unsigned OutW = 3;
  localparam int unsigned MaxFramesOut = 4;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrW = 2;
  localparam int unsigned ProductW = 64;
  localparam int unsigned PhaseW = 44;
  localparam int unsigned ChipsW = 34;
  localparam int unsigned DeltaW = 20;
  localparam int unsigned SignedLogW = LogW + 2;
  localparam logic [LogW-1:0] LogThousand = 14'd2548;
  localparam logic [LogW-1:0] LogReplicaPeak = 14'd5632;
  localparam int unsigned LeakFieldW = 13;
  localparam logic [LogW-1:0] LogMax = 14'd8191;
  localparam logic signed [DeltaW-1:0] DeltaLimit = 20'sd17000;
  localparam logic signed [DeltaW-1:0] Thousand = 20'sd1000;
  localparam logic signed [DeltaW-1:0] HalfThousand = 20'sd500;
  localparam logic signed [DeltaW+15:0] ThousandReciprocal = 36'sd16778;  // ceil(2^24 / 1000)
  localparam logic signed [63:0] DopplerPerWord = 64'sd8184000;
  localparam logic [ChipsW-1:0] ChipBias = ChipsW'(1023) << 18;
  localparam logic [SourceW-1:0] CandidateSourceBase = 6'd32;
  localparam int unsigned LeakStepW = 3;
  localparam logic [LeakStepW-1:0] LastLeakStep = 3'd4;
  localparam logic [CellW-1:0] LeakSideCells = CellW'(2);
  localparam logic signed [SignedLogW-1:0] EstimateAllowance = 16'sd510;  // 6 dB
  localparam int unsigned CellQuotientW = 36;
  localparam logic [ChipW:0] Chips = 11'd1023;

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
  logic signed [ProductW-1:0] doppler_product_q;
  logic signed [ProductW-1:0] partial_q[4];
  logic signed [ProductW-1:0] phase_product_q;
  logic signed [ProductW-1:0] multiplicand_q;
  logic [NcoW-1:0] multiplier_q;
  logic [MultiplyStepW-1:0] multiply_step_q;
  logic signed [PhaseW-1:0] advance_q;
  logic signed [PhaseW-1:0] position_q;
  logic signed [HzW-1:0] delta_full_q;
  logic [LogW-1:0] gamma_q;
  logic signed [31:0] delta_dfe_q;
  logic signed [DeltaW-1:0] delta_q;
  logic in_range_q;
  logic signed [DeltaW-1:0] quotient_q;
  logic signed [DeltaW-1:0] remainder_q;
  logic signed [DeltaW-1:0] shift_q;
  logic signed [DeltaW-1:0] product_q;
  logic [ChipsW-1:0] chips_q;
  logic [10:0] chip_frac_q;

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
  logic [CellQuotientW-1:0] cell_quotient_q;
  logic [21:0] cell_dividend_q;
  logic [CellW-1:0] measure_cell_q;
  logic [NcoW-1:0] measure_word_q;
  logic flush_measure_q;
  logic measure_start_q;
  logic measuring;
  logic measure_done;
  logic [NcaW-1:0] measure_power;
  logic measure_op_valid;
  dp_op_t measure_op;
  logic check_done_valid;

  // Leakage passes of the candidate
  logic code_issued_q;
  logic code_next_q;
  logic code_bank_q;
  logic spectrum_bank_q;
  logic [1:0] spectrum_full_q;
  logic code_full_q;
  logic previous_valid_q;
  logic previous_bank_q;
  logic signed [5:0] previous_rotate_q;
  logic [LeakStepW-1:0] leak_step_q;
  logic [CellW-1:0] leak_cell;
  logic [LeakStepW-1:0] leak_count_q;
  logic [NcaW-1:0] leak_best_q;
  logic [NcaW-1:0] leak_best;
  logic [OutW-1:0] frames_out_q;
  logic [SignedLogW-1:0] fifo_log_q[FifoDepth];
  logic [SourceW-1:0] fifo_id_q[FifoDepth];
  logic [NcaW-1:0] fifo_power_q[FifoDepth];
  logic [AssignW-1:0] fifo_assign_q[FifoDepth];
  logic [FifoPtrW-1:0] fifo_head_q;
  logic [FifoPtrW-1:0] fifo_tail_q;
  logic [FifoPtrW:0] leaks_out_q;
  logic leak_seen_q;
  logic leak_ready_q;
  logic signed [SignedLogW-1:0] leak_log_q;
  logic [NcaW-1:0] leak_power_q;
  logic [SignedLogW-1:0] leak_source_log_q;
  logic [SourceW-1:0] leak_source_id_q;
  logic [NcaW-1:0] leak_source_power_q;
  logic [AssignW-1:0] leak_source_assign_q;
  logic any_q;
  logic [5:0] sources_q;
  logic signed [SignedLogW-1:0] max_log_q;
  logic [SourceW-1:0] max_id_q;
  logic [NcaW-1:0] max_power_q;
  logic [AssignW-1:0] max_assign_q;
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
  logic leak_last;
  logic [PrnW-1:0] other_prn;
  logic [11:0] digit_sum;
  logic [11:0] chip_fold;
  logic [ChipW:0] chip_mod;
  logic [LeakFieldW-1:0] clamped_max;
  logic signed [SignedLogW:0] leak_headroom;

  assign other_prn = PrnW'(source_q - SourceW'(TrackedSources));

  // Leakage frame d = leak_step - 2 reads the output at cell c + d
  assign leak_cell = candidate_q.code_cell + CellW'(leak_step_q) - LeakSideCells;
  assign op_accept = op_valid_q && dp_op_ready_i && !measuring;
  assign check_done_valid = dp_done_valid_i && !measuring;
  assign exhausted = rejected_q && !(RankCountW'(rank_q) + 1'b1 < counts_i[prn_q]);

  // Reduce whole chips modulo 1023 by folding 10-bit digits
  assign digit_sum = 12'(chips_q[9:0]) + 12'(chips_q[19:10]) + 12'(chips_q[29:20]) +
      12'(chips_q[ChipsW-1:30]);
  assign chip_fold = 12'(digit_sum[9:0]) + 12'(digit_sum[11:10]);
  always_comb begin
    chip_mod = (ChipW + 1)'(chip_fold[9:0]) + (ChipW + 1)'(chip_fold[11:10]);
    if (chip_mod >= (ChipW + 1)'(CaChips)) begin
      chip_mod = chip_mod - (ChipW + 1)'(CaChips);
    end
  end

  // Count a source's leakage results and keep the largest
  assign leak_last = check_done_valid && (dp_done_i.kind == DpOpLeak) &&
      (leak_count_q == LastLeakStep);
  assign leak_best = (leak_count_q == '0 || leak_power_i > leak_best_q) ? leak_power_i :
      leak_best_q;

  // Compare the candidate with the exact largest leakage, not the limited one
  assign leak_headroom = $signed({3'b0, candidate_log_q}) - (SignedLogW + 1)'(max_log_q);

  // Limit the largest leakage to 0 to 8,191 for its 13-bit record field
  always_comb begin
    if (max_log_q < 0) begin
      clamped_max = '0;
    end else if (max_log_q > SignedLogW'({1'b0, LogMax})) begin
      clamped_max = LeakFieldW'(LogMax);
    end else begin
      clamped_max = LeakFieldW'(max_log_q);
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
      doppler_product_q <= '0;
      for (int k = 0; k < 4; k++) begin
        partial_q[k] <= '0;
      end
      phase_product_q <= '0;
      multiplicand_q <= '0;
      multiplier_q <= '0;
      multiply_step_q <= '0;
      advance_q <= '0;
      position_q <= '0;
      delta_full_q <= '0;
      gamma_q <= '0;
      delta_dfe_q <= '0;
      delta_q <= '0;
      in_range_q <= 1'b0;
      quotient_q <= '0;
      remainder_q <= '0;
      shift_q <= '0;
      product_q <= '0;
      chips_q <= '0;
      chip_frac_q <= '0;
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
      cell_quotient_q <= '0;
      cell_dividend_q <= '0;
      measure_cell_q <= '0;
      measure_word_q <= '0;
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

        // Tracked channel: power from C/N0, Doppler and phase carried to the span start
        CheckTracked: begin
          if (!entry_q.active || entry_q.prn == prn_q) begin
            source_q <= source_q + 1'b1;
            state_q  <= CheckSource;
          end else begin
            logic [27:0] cn0_scaled;
            cn0_scaled = 28'(entry_q.cn0) * 28'(LogPerCentiDbHz) + 28'd2048;
            gamma_q <= LogW'(cn0_scaled >> 12);
            source_prn_q <= entry_q.prn;
            source_id_q <= source_q;
            source_assign_q <= entry_q.assignment;
            partial_q[0] <= ProductW'($unsigned(entry_q.carrier_freq[15:0]) * 24'(DopplerPerWord));
            partial_q[1] <= ProductW'($signed(
                entry_q.carrier_freq[31:16]
            ) * $signed(
                {1'b0, 24'(DopplerPerWord)}
            ));
            delta_dfe_q <= $signed(t0_samples_q - entry_q.sample_low) >>> 1;
            state_q <= CheckTrackedProduct;
          end
        end

        // Multiply the elapsed DFE samples by the code rate one bit per clock
        CheckTrackedProduct: begin
          doppler_product_q <= partial_q[0] + (partial_q[1] <<< 16) + 64'sd2147483648;
          estimate_log_q <= tracked_base_q + SignedLogW'({1'b0, gamma_q});
          phase_product_q <= '0;
          multiplicand_q <= ProductW'(delta_dfe_q);
          multiplier_q <= entry_q.code_rate;
          multiply_step_q <= '0;
          state_q <= CheckTrackedMultiply;
        end

        CheckTrackedMultiply: begin
          source_hz_q <= HzW'(doppler_product_q >>> 32);
          if (multiplier_q[0]) begin
            phase_product_q <= phase_product_q + multiplicand_q;
          end
          multiplicand_q <= multiplicand_q <<< 1;
          multiplier_q <= multiplier_q >> 1;
          multiply_step_q <= multiply_step_q + 1'b1;
          if (multiply_step_q == MultiplyStepW'(NcoW - 1)) begin
            state_q <= CheckTrackedAdvance;
          end
        end

        // Q + 511 in 1/2048 chip, split into whole chips and the fraction
        CheckTrackedAdvance: begin
          advance_q <= PhaseW'((phase_product_q + 64'sd1048576) >>> 21);
          state_q   <= CheckTrackedPhase;
        end

        CheckTrackedPhase: begin
          position_q <= (PhaseW'({1'b0, entry_q.code_phase}) <<< 1) + advance_q + PhaseW'(511);
          state_q <= CheckTrackedChips;
        end

        CheckTrackedChips: begin
          chips_q <= ChipsW'(position_q >>> 11) + ChipBias;
          chip_frac_q <= position_q[10:0];
          state_q <= CheckTrackedFold;
        end

        CheckTrackedFold: begin
          replica_phase_q <= {chip_mod[ChipW-1:0], chip_frac_q};
          delta_full_q <= source_hz_q - $signed(candidate_q.doppler_hz);
          state_q <= CheckDelta;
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

        CheckDelta: begin
          delta_q <= DeltaW'(delta_full_q);
          in_range_q <= (delta_full_q <= HzW'(DeltaLimit)) && (delta_full_q >= -HzW'(DeltaLimit));
          state_q <= CheckQuotient;
        end

        // Nearest whole kHz, floor((delta + 500) / 1000) by reciprocal and correction
        CheckQuotient: begin
          shift_q <= delta_q + HalfThousand;
          state_q <= CheckScale;
        end

        CheckScale: begin
          logic signed [DeltaW+15:0] scaled;
          scaled = (DeltaW + 16)'(shift_q) * ThousandReciprocal;
          quotient_q <= DeltaW'(scaled >>> 24);
          state_q <= CheckProduct;
        end

        CheckProduct: begin
          product_q <= quotient_q * Thousand;
          state_q   <= CheckRemainder;
        end

        CheckRemainder: begin
          logic signed [DeltaW-1:0] rest;
          rest = shift_q - product_q;
          if (rest >= Thousand) begin
            quotient_q  <= quotient_q + 1'b1;
            remainder_q <= rest - Thousand - HalfThousand;
          end else if (rest < 0) begin
            quotient_q  <= quotient_q - 1'b1;
            remainder_q <= rest + Thousand - HalfThousand;
          end else begin
            remainder_q <= rest - HalfThousand;
          end
          state_q <= CheckQualify;
        end

        // Doppler test, then the C/N0 selection of a channel or the power test of a candidate
        CheckQualify: begin
          logic doppler_ok;
          logic selected;
          logic qualifies;
          doppler_ok = in_range_q && quotient_q >= -20'sd16 && quotient_q <= 20'sd15 &&
              remainder_q <= $signed({4'd0, tolerance_hz_i}) &&
              remainder_q >= -$signed({4'd0, tolerance_hz_i});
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
              cell_dividend_q <= 22'(replica_phase_q) + 22'd511;
              state_q <= CheckMeasureCell;
            end
          end else if (qualifies) begin
            state_q <= code_issued_q ? CheckIssueReplica : CheckIssueCode;
          end else begin
            source_q <= source_q + 1'b1;
            state_q  <= CheckSource;
          end
        end

        // Cell of the carried code phase, floor((R + 511) / 1023) by a reciprocal and a correction
        CheckMeasureCell: begin
          cell_quotient_q <= (CellQuotientW'(cell_dividend_q) << 13) +
              (CellQuotientW'(cell_dividend_q) << 3) + CellQuotientW'(cell_dividend_q);
          measure_word_q <= NcoW'(((64'(entry_q.carrier_freq) <<< 10) - 64'(entry_q.carrier_freq) +
                                   64'sd128) >>> 8);
          state_q <= CheckMeasureFix;
        end

        CheckMeasureFix: begin
          logic [12:0] estimate;
          logic signed [23:0] rest;
          estimate = 13'(cell_quotient_q >> 23);
          rest = $signed({2'b0, cell_dividend_q}) - $signed(24'(estimate) << 10) +
              $signed(24'(estimate));
          if (rest < 0) begin
            estimate = estimate - 1'b1;
          end else if (rest >= $signed(24'(Chips))) begin
            estimate = estimate + 1'b1;
          end
          measure_cell_q <= -CellW'(estimate);
          flush_measure_q <= 1'b1;
          state_q <= CheckFlush;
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
            code_next_q <= !code_next_q;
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
          if (!op_valid_q && frames_out_q < OutW'(MaxFramesOut)) begin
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
          if (!op_valid_q && frames_out_q < OutW'(MaxFramesOut) &&
              leaks_out_q < (FifoPtrW + 1)'(FifoDepth - 1)) begin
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
            previous_rotate_q <= 6'(quotient_q);
            source_q <= source_q + 1'b1;
            state_q <= CheckSource;
          end else if (!op_valid_q && frames_out_q < OutW'(MaxFramesOut) &&
                       spectrum_full_q[previous_bank_q] && code_full_q) begin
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
              previous_rotate_q <= 6'(quotient_q);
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
          end else if (!op_valid_q && frames_out_q < OutW'(MaxFramesOut) &&
                       spectrum_full_q[previous_bank_q] && code_full_q) begin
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
          if (!op_valid_q && frames_out_q == '0 && leaks_out_q == '0 && !leak_seen_q &&
              !leak_ready_q) begin
            state_q <= flush_measure_q ? CheckMeasureStart : CheckDecide;
          end
        end

        CheckDecide: begin
          rejected_q <= any_q && (leak_headroom < $signed({3'b0, leak_margin_log_q}));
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
              32'd0, any_q, exhausted, max_id_q, 2'd0, sources_q, 3'd0, clamped_max
            };
            record_q.peaks[2] <= any_q ? 64'({max_assign_q, max_power_q}) : '0;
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
  // Frame scoreboard and leakage results
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spectrum_full_q <= '0;
      code_full_q <= 1'b0;
      frames_out_q <= '0;
      fifo_head_q <= '0;
      fifo_tail_q <= '0;
      leaks_out_q <= '0;
      leak_seen_q <= 1'b0;
      leak_ready_q <= 1'b0;
      leak_count_q <= '0;
      leak_best_q <= '0;
      leak_log_q <= '0;
      leak_power_q <= '0;
      leak_source_log_q <= '0;
      leak_source_id_q <= '0;
      any_q <= 1'b0;
      sources_q <= '0;
      max_log_q <= '0;
      max_id_q <= '0;
      max_power_q <= '0;
      max_assign_q <= '0;
      leak_source_power_q <= '0;
      leak_source_assign_q <= '0;
      for (int i = 0; i < FifoDepth; i++) begin
        fifo_log_q[i] <= '0;
        fifo_id_q[i] <= '0;
        fifo_power_q[i] <= '0;
        fifo_assign_q[i] <= '0;
      end
    end else if (clear_i || start_i) begin
      spectrum_full_q <= '0;
      code_full_q <= 1'b0;
      frames_out_q <= '0;
      fifo_head_q <= '0;
      fifo_tail_q <= '0;
      leaks_out_q <= '0;
      leak_seen_q <= 1'b0;
      leak_ready_q <= 1'b0;
      leak_count_q <= '0;
    end else begin
      // Count frames from issue to done
      frames_out_q <= frames_out_q + OutW'(op_accept) - OutW'(check_done_valid);

      // Mark the banks that the issued and finished frames fill
      if (op_accept && op_q.kind == DpOpReplica) begin
        spectrum_full_q[op_q.spectrum_bank] <= 1'b0;
      end
      if (op_accept && op_q.kind == DpOpCode) begin
        code_full_q <= 1'b0;
      end
      if (check_done_valid && dp_done_i.kind == DpOpReplica) begin
        spectrum_full_q[dp_done_i.spectrum_bank] <= 1'b1;
      end
      if (check_done_valid && dp_done_i.kind == DpOpCode) begin
        code_full_q <= 1'b1;
      end

      // Queue the source of each replica for its leakage result
      if (op_accept && op_q.kind == DpOpReplica) begin
        fifo_log_q[fifo_tail_q] <= source_log_q;
        fifo_id_q[fifo_tail_q] <= source_id_q;
        fifo_power_q[fifo_tail_q] <= source_power_q;
        fifo_assign_q[fifo_tail_q] <= source_assign_q;
        fifo_tail_q <= fifo_tail_q + 1'b1;
      end
      leaks_out_q <= leaks_out_q + (FifoPtrW + 1)'(op_accept && op_q.kind == DpOpReplica) -
          (FifoPtrW + 1)'(leak_last);

      // Keep the largest of a source's five leakage powers
      if (check_done_valid && dp_done_i.kind == DpOpLeak) begin
        leak_count_q <= leak_last ? '0 : leak_count_q + 1'b1;
        leak_best_q  <= leak_best;
      end

      // Take the leakage power with its source, then update the largest leakage
      leak_seen_q <= leak_last;
      if (leak_last) begin
        leak_power_q <= leak_best;
        leak_source_log_q <= fifo_log_q[fifo_head_q];
        leak_source_id_q <= fifo_id_q[fifo_head_q];
        leak_source_power_q <= fifo_power_q[fifo_head_q];
        leak_source_assign_q <= fifo_assign_q[fifo_head_q];
        fifo_head_q <= fifo_head_q + 1'b1;
      end
      leak_ready_q <= leak_seen_q;
      leak_log_q <= leak_source_log_q + SignedLogW'({1'b0, log2_fixed(
          32'(leak_power_q)
      )}) - SignedLogW'({1'b0, LogReplicaPeak});
      if (state_q == CheckCandidateLogs) begin
        any_q <= 1'b0;
        sources_q <= '0;
        max_log_q <= '0;
        max_id_q <= '0;
        max_power_q <= '0;
        max_assign_q <= '0;
      end else if (leak_ready_q) begin
        sources_q <= sources_q + 1'b1;
        if (!any_q || leak_log_q > max_log_q) begin
          max_log_q <= leak_log_q;
          max_id_q <= leak_source_id_q;
          max_power_q <= leak_source_power_q;
          max_assign_q <= leak_source_assign_q;
        end
        any_q <= 1'b1;
      end
    end
  end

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
      .cell_i            (measure_cell_q),
      .fine_word_i       (measure_word_q),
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
  `BUL_ASSERT(CheckQuietWhileMeasuring,
              !measuring || (!op_valid_q && frames_out_q == '0 && leaks_out_q == '0), clk_i, rst_ni)
  `BUL_ASSERT(CheckFramesBound, frames_out_q <= OutW'(MaxFramesOut), clk_i, rst_ni)
  `BUL_ASSERT(
      CheckLeakOrder,
      !(op_valid_q && op_q.kind == DpOpLeak) || (spectrum_full_q[op_q.spectrum_bank] && code_full_q),
      clk_i, rst_ni)
  `BUL_ASSERT(CheckDoneExpected, !check_done_valid || frames_out_q != '0, clk_i, rst_ni)
  `BUL_ASSERT(CheckLeakCount, leak_count_q <= LastLeakStep, clk_i, rst_ni)
  `BUL_ASSERT(CheckLeakResultExpected,
              !(check_done_valid && dp_done_i.kind == DpOpLeak) || leaks_out_q != '0, clk_i, rst_ni)
  `BUL_ASSERT(CheckRotateRange, !(op_valid_q && op_q.kind == DpOpLeak) || ($signed
              (op_q.rotate_bins) >= -16 && $signed(op_q.rotate_bins) <= 15), clk_i, rst_ni)

endmodule
