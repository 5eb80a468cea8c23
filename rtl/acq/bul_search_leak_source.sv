// Search check phase: source under test

module bul_search_leak_source
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
#(
    parameter int unsigned SourceW = 6,
    parameter int unsigned SignedLogW = LogW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         clear_i,
    input logic         start_i,
    input check_state_e state_i,

    // Command fields
    input logic [MsW-1:0] time_tag_i,
    input logic [    7:0] k_ms_i,
    input logic [   15:0] tracked_tolerance_i,
    input logic [   15:0] candidate_tolerance_i,

    // Candidate and sequence position
    input logic        [   PrnW-1:0] prn_i,
    input logic signed [    HzW-1:0] candidate_hz_i,
    input logic        [       31:0] candidate_floor_i,
    input logic        [   LogW-1:0] candidate_log_i,
    input logic        [   LogW-1:0] check_log_i,
    input logic        [SourceW-1:0] source_i,
    input logic        [   PrnW-1:0] other_prn_i,
    input logic                      read_pending_i,
    input logic                      own_set_i,

    // Channel latch and candidate table reads
    input logic         latch_read_done_i,
    input latch_entry_t latch_data_i,
    input logic         table_read_done_i,
    input candidate_t   table_read_data_i,

    // Measurement of a tracked source
    input logic            measure_done_i,
    input logic [NcaW-1:0] measure_power_i,
    input logic            measure_saturated_i,

    // Steps and tests of the sequence
    output logic tracked_skip_o,
    output logic tracked_done_o,
    output logic doppler_done_o,
    output logic doppler_match_o,
    output logic estimate_passes_o,
    output logic power_passes_o,
    output logic stored_o,
    output logic stored_saturated_o,

    // Source fields for its frames, its measurement and its result
    output logic        [      PrnW-1:0] source_prn_o,
    output logic        [   SourceW-1:0] source_id_o,
    output logic signed [SignedLogW-1:0] source_log_o,
    output logic        [      NcaW-1:0] source_power_o,
    output logic        [   AssignW-1:0] source_assign_o,
    output logic signed [       HzW-1:0] source_hz_o,
    output logic        [          20:0] replica_phase_o,
    output logic signed [           5:0] rotate_o,
    output logic        [     CellW-1:0] measure_cell_o,
    output logic        [      NcoW-1:0] tracked_word_o
);

  `include "bul_assert.svh"

  localparam int unsigned TrackedSources = NumChannels;
  localparam int unsigned LastSource = NumChannels + NumPrns - 1;
  localparam logic [LogW-1:0] LogThousand = 14'd2548;
  localparam logic [SourceW-1:0] CandidateSourceBase = 6'd32;
  localparam logic signed [SignedLogW-1:0] EstimateAllowance = 16'sd510;  // 6 dB

  logic [LogW-1:0] floor_log_q;
  logic [LogW-1:0] k_log_q;
  logic signed [SignedLogW-1:0] tracked_base_q;
  logic [31:0] t0_samples_q;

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
  logic [NcaW-1:0] source_power_q;
  logic [AssignW-1:0] source_assign_q;
  logic [20:0] replica_phase_q;
  logic signed [HzW-1:0] delta_full_q;
  logic signed [SignedLogW-1:0] estimate_log_q;
  logic doppler_start_q;
  logic doppler_done;
  logic doppler_match;
  logic signed [5:0] doppler_rotate;
  logic doppler_match_q;
  logic signed [5:0] rotate_q;

  // Stored measurements of the tracked channels, with and without data bits
  logic [NumChannels-1:0] empty_valid_q;
  logic [NumChannels-1:0] own_valid_q;
  logic [NumChannels-1:0][NcaW-1:0] empty_power_q;
  logic [NumChannels-1:0][NcaW-1:0] own_power_q;
  logic [NumChannels-1:0] empty_saturated_q;
  logic [NumChannels-1:0] own_saturated_q;
  logic [ChanW-1:0] channel;
  logic [NcaW-1:0] stored_power;

  // Stored measurements of the candidate sources, with and without the candidate's data bits
  logic [NumPrns-1:0] other_empty_valid_q;
  logic [NumPrns-1:0] other_own_valid_q;
  logic [NumPrns-1:0][NcaW-1:0] other_empty_power_q;
  logic [NumPrns-1:0][NcaW-1:0] other_own_power_q;
  logic [NumPrns-1:0] other_empty_saturated_q;
  logic [NumPrns-1:0] other_own_saturated_q;
  logic [NcaW-1:0] other_stored_power;
  logic [CellW-1:0] tracked_cell;

  // Channel carried to the span start
  logic tracked_start_q;
  logic tracked_done;
  logic signed [HzW-1:0] tracked_hz;
  logic [20:0] tracked_phase;
  logic [LogW-1:0] tracked_cn0_log;

  logic is_tracked;
  logic candidate_read;

  // Store selects, registered a clock after the source, which the check holds for many clocks
  logic store_tracked_q;
  logic [ChanW-1:0] store_channel_q;
  logic [PrnW-1:0] store_prn_q;
  logic [NcaW-1:0] stored_power_q;

  assign channel = ChanW'(source_i);
  assign is_tracked = source_i < SourceW'(TrackedSources);
  assign candidate_read = (source_i <= SourceW'(LastSource)) && !is_tracked;
  assign other_stored_power = own_set_i ? other_own_power_q[store_prn_q] :
      other_empty_power_q[store_prn_q];
  assign stored_power = !store_tracked_q ? other_stored_power :
      own_set_i ? own_power_q[store_channel_q] : empty_power_q[store_channel_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_tracked_q <= 1'b0;
      store_channel_q <= '0;
      store_prn_q <= '0;
      stored_power_q <= '0;
    end else begin
      store_tracked_q <= is_tracked;
      store_channel_q <= channel;
      store_prn_q <= other_prn_i;
      stored_power_q <= stored_power;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_log_q <= '0;
      k_log_q <= '0;
      tracked_base_q <= '0;
      t0_samples_q <= '0;
      entry_q <= '0;
      other_q <= '0;
      source_prn_q <= '0;
      source_id_q <= '0;
      source_log_q <= '0;
      source_hz_q <= '0;
      source_power_q <= '0;
      source_assign_q <= '0;
      replica_phase_q <= '0;
      delta_full_q <= '0;
      estimate_log_q <= '0;
      doppler_start_q <= 1'b0;
      doppler_match_q <= 1'b0;
      rotate_q <= '0;
      empty_valid_q <= '0;
      own_valid_q <= '0;
      empty_power_q <= '0;
      own_power_q <= '0;
      empty_saturated_q <= '0;
      own_saturated_q <= '0;
      other_empty_valid_q <= '0;
      other_own_valid_q <= '0;
      other_empty_power_q <= '0;
      other_own_power_q <= '0;
      other_empty_saturated_q <= '0;
      other_own_saturated_q <= '0;
      tracked_start_q <= 1'b0;
    end else if (clear_i) begin
      tracked_start_q <= 1'b0;
      doppler_start_q <= 1'b0;
    end else begin
      tracked_start_q <= 1'b0;
      doppler_start_q <= 1'b0;

      case (state_i)
        CheckIdle: begin
          if (start_i) begin
            empty_valid_q <= '0;
            other_empty_valid_q <= '0;
            t0_samples_q <= (time_tag_i << 14) - (time_tag_i << 4);
            k_log_q <= log2_fixed(32'(k_ms_i));
          end
        end

        // Forget the measurements with data bits of the previous PRN
        CheckPick: begin
          own_valid_q <= '0;
          other_own_valid_q <= '0;
        end

        CheckCandidateLogs: begin
          floor_log_q <= log2_fixed(candidate_floor_i);
        end

        CheckCandidateBase: begin
          tracked_base_q <= SignedLogW'({1'b0, floor_log_q}) + SignedLogW'({1'b0, k_log_q}) -
              SignedLogW'({1'b0, LogThousand});
        end

        // Take the latch entry or the table entry of the source
        CheckSource: begin
          if (is_tracked && read_pending_i && latch_read_done_i) begin
            entry_q <= latch_data_i;
          end
          if (candidate_read && read_pending_i && table_read_done_i) begin
            other_q <= table_read_data_i;
          end
        end

        CheckTracked: begin
          if (!tracked_skip_o) begin
            source_prn_q <= entry_q.prn;
            source_id_q <= source_i;
            source_assign_q <= entry_q.assignment;
            tracked_start_q <= 1'b1;
          end
        end

        CheckTrackedWait: begin
          if (tracked_done) begin
            source_hz_q <= tracked_hz;
            replica_phase_q <= tracked_phase;
            estimate_log_q <= tracked_base_q + SignedLogW'({1'b0, tracked_cn0_log});
            delta_full_q <= tracked_hz - candidate_hz_i;
          end
        end

        // Candidate source: its power, Doppler and the phase of its code epoch
        CheckOther: begin
          logic [CellW-1:0] back;
          back = -other_q.code_cell;
          source_log_q <= SignedLogW'({1'b0, log2_fixed(32'(other_q.power))});
          source_power_q <= other_q.power;
          source_assign_q <= '0;
          source_prn_q <= other_prn_i;
          source_id_q <= CandidateSourceBase + SourceW'(other_prn_i);
          source_hz_q <= other_q.doppler_hz;
          replica_phase_q <= 21'(back) * 21'(CaChips);
          delta_full_q <= $signed(other_q.doppler_hz) - candidate_hz_i;
        end

        CheckDelta: begin
          doppler_start_q <= 1'b1;
        end

        CheckDopplerWait: begin
          if (doppler_done) begin
            doppler_match_q <= doppler_match;
            rotate_q <= doppler_rotate;
          end
        end

        CheckMeasure: begin
          if (measure_done_i && !store_tracked_q) begin
            if (own_set_i) begin
              other_own_valid_q[store_prn_q] <= 1'b1;
              other_own_power_q[store_prn_q] <= measure_power_i;
              other_own_saturated_q[store_prn_q] <= measure_saturated_i;
            end else begin
              other_empty_valid_q[store_prn_q] <= 1'b1;
              other_empty_power_q[store_prn_q] <= measure_power_i;
              other_empty_saturated_q[store_prn_q] <= measure_saturated_i;
            end
          end else if (measure_done_i) begin
            if (own_set_i) begin
              own_valid_q[store_channel_q] <= 1'b1;
              own_power_q[store_channel_q] <= measure_power_i;
              own_saturated_q[store_channel_q] <= measure_saturated_i;
            end else begin
              empty_valid_q[store_channel_q] <= 1'b1;
              empty_power_q[store_channel_q] <= measure_power_i;
              empty_saturated_q[store_channel_q] <= measure_saturated_i;
            end
          end
        end

        // Take the stored power registered in the clock before
        CheckMeasured: begin
          source_power_q <= stored_power_q;
          source_log_q   <= SignedLogW'({1'b0, log2_fixed(32'(stored_power_q))});
        end

        default: begin
        end
      endcase
    end
  end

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
      .fine_word_o    (tracked_word_o)
  );

  bul_search_leak_doppler u_doppler (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .start_i       (doppler_start_q),
      .delta_hz_i    (delta_full_q),
      .tolerance_hz_i(is_tracked ? tracked_tolerance_i : candidate_tolerance_i),
      .done_o        (doppler_done),
      .match_o       (doppler_match),
      .rotate_o      (doppler_rotate)
  );

  // Source tests against the candidate
  assign tracked_skip_o = !entry_q.active || entry_q.prn == prn_i;
  assign tracked_done_o = tracked_done;
  assign doppler_done_o = doppler_done;
  assign doppler_match_o = doppler_match_q;
  assign estimate_passes_o = (entry_q.cn0 == '0) || (estimate_log_q + EstimateAllowance - $signed(
      {2'b0, candidate_log_i}
  ) >= $signed(
      {2'b0, check_log_i}
  ));
  assign power_passes_o = source_log_q - $signed(
      {2'b0, candidate_log_i}
  ) >= $signed(
      {2'b0, check_log_i}
  );
  assign stored_o = !store_tracked_q ?
      (own_set_i ? other_own_valid_q[store_prn_q] : other_empty_valid_q[store_prn_q]) :
      (own_set_i ? own_valid_q[store_channel_q] : empty_valid_q[store_channel_q]);
  assign stored_saturated_o = !store_tracked_q ?
      (own_set_i ? other_own_saturated_q[store_prn_q] : other_empty_saturated_q[store_prn_q]) :
      (own_set_i ? own_saturated_q[store_channel_q] : empty_saturated_q[store_channel_q]);
  assign measure_cell_o = is_tracked ? tracked_cell : other_q.code_cell;

  assign source_prn_o = source_prn_q;
  assign source_id_o = source_id_q;
  assign source_log_o = source_log_q;
  assign source_power_o = source_power_q;
  assign source_assign_o = source_assign_q;
  assign source_hz_o = source_hz_q;
  assign replica_phase_o = replica_phase_q;
  assign rotate_o = rotate_q;

  `BUL_ASSERT(
      SourceStoreSelects,
      !(state_i == CheckQualify || state_i == CheckMeasure || state_i == CheckStored || state_i == CheckMeasured) || (store_tracked_q == is_tracked && store_channel_q == channel && store_prn_q == other_prn_i),
      clk_i, rst_ni)
  `BUL_ASSERT(SourceStoreInRange,
              !(state_i == CheckMeasure && measure_done_i) || source_i <= SourceW'(LastSource),
              clk_i, rst_ni)

endmodule
