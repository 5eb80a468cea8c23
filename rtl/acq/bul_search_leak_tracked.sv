// Search check phase: a latched channel carried to the span start

module bul_search_leak_tracked
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic start_i,

    input latch_entry_t        entry_i,
    input logic         [31:0] t0_samples_i,

    output logic                    done_o,
    output logic signed [  HzW-1:0] doppler_hz_o,
    output logic        [     20:0] replica_phase_o,
    output logic        [ LogW-1:0] cn0_log_o,
    output logic        [CellW-1:0] cell_o,
    output logic        [ NcoW-1:0] fine_word_o
);

  `include "bul_assert.svh"

  typedef enum logic [3:0] {
    TrackedIdle,
    TrackedStart,
    TrackedProduct,
    TrackedMultiply,
    TrackedAdvance,
    TrackedPhase,
    TrackedChips,
    TrackedFold,
    TrackedCell,
    TrackedFix,
    TrackedDone
  } tracked_state_e;

  localparam int unsigned MultiplyStepW = 5;
  localparam int unsigned ProductW = 64;
  localparam int unsigned PhaseW = 44;
  localparam int unsigned ChipsW = 34;
  localparam int unsigned CellQuotientW = 36;
  localparam int unsigned DividendW = 22;
  localparam logic signed [63:0] DopplerPerWord = 64'sd8184000;
  localparam logic [ChipsW-1:0] ChipBias = ChipsW'(1023) << 18;
  localparam logic [ChipW:0] Chips = 11'd1023;

  tracked_state_e state_q;
  // The channel's activity, PRN and assignment are the caller's
  /* verilator lint_off UNUSEDSIGNAL */
  latch_entry_t entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ProductW-1:0] partial_q[2];
  logic signed [ProductW-1:0] doppler_product_q;
  logic signed [ProductW-1:0] phase_product_q;
  logic signed [ProductW-1:0] multiplicand_q;
  logic [NcoW-1:0] multiplier_q;
  logic [MultiplyStepW-1:0] multiply_step_q;
  logic signed [31:0] delta_dfe_q;
  logic signed [PhaseW-1:0] advance_q;
  logic signed [PhaseW-1:0] position_q;
  logic [ChipsW-1:0] chips_q;
  logic [10:0] chip_frac_q;
  logic signed [HzW-1:0] doppler_hz_q;
  logic [20:0] replica_phase_q;
  logic [LogW-1:0] cn0_log_q;
  logic [DividendW-1:0] dividend_q;
  logic [CellQuotientW-1:0] quotient_q;
  logic [CellW-1:0] cell_q;
  logic [NcoW-1:0] fine_word_q;

  logic [11:0] digit_sum;
  logic [11:0] chip_fold;
  logic [ChipW:0] chip_mod;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TrackedIdle;
      entry_q <= '0;
      partial_q[0] <= '0;
      partial_q[1] <= '0;
      doppler_product_q <= '0;
      phase_product_q <= '0;
      multiplicand_q <= '0;
      multiplier_q <= '0;
      multiply_step_q <= '0;
      delta_dfe_q <= '0;
      advance_q <= '0;
      position_q <= '0;
      chips_q <= '0;
      chip_frac_q <= '0;
      doppler_hz_q <= '0;
      replica_phase_q <= '0;
      cn0_log_q <= '0;
      dividend_q <= '0;
      quotient_q <= '0;
      cell_q <= '0;
      fine_word_q <= '0;
    end else if (clear_i) begin
      state_q <= TrackedIdle;
    end else begin
      case (state_q)
        TrackedIdle: begin
          if (start_i) begin
            entry_q <= entry_i;
            state_q <= TrackedStart;
          end
        end

        // Doppler partial products, the C/N0 in log units and the DFE samples to the span start
        TrackedStart: begin
          logic [27:0] cn0_scaled;
          cn0_scaled = 28'(entry_q.cn0) * 28'(LogPerCentiDbHz) + 28'd2048;
          cn0_log_q <= LogW'(cn0_scaled >> 12);
          partial_q[0] <= ProductW'($unsigned(entry_q.carrier_freq[15:0]) * 24'(DopplerPerWord));
          partial_q[1] <= ProductW'($signed(
              entry_q.carrier_freq[31:16]
          ) * $signed(
              {1'b0, 24'(DopplerPerWord)}
          ));
          delta_dfe_q <= $signed(t0_samples_i - entry_q.sample_low) >>> 1;
          state_q <= TrackedProduct;
        end

        TrackedProduct: begin
          doppler_product_q <= partial_q[0] + (partial_q[1] <<< 16) + 64'sd2147483648;
          phase_product_q <= '0;
          multiplicand_q <= ProductW'(delta_dfe_q);
          multiplier_q <= entry_q.code_rate;
          multiply_step_q <= '0;
          fine_word_q <= NcoW'(((64'(entry_q.carrier_freq) <<< 10) - 64'(entry_q.carrier_freq) +
                                64'sd128) >>> 8);
          state_q <= TrackedMultiply;
        end

        // Multiply the elapsed DFE samples by the code rate one bit per clock
        TrackedMultiply: begin
          doppler_hz_q <= HzW'(doppler_product_q >>> 32);
          if (multiplier_q[0]) begin
            phase_product_q <= phase_product_q + multiplicand_q;
          end
          multiplicand_q <= multiplicand_q <<< 1;
          multiplier_q <= multiplier_q >> 1;
          multiply_step_q <= multiply_step_q + 1'b1;
          if (multiply_step_q == MultiplyStepW'(NcoW - 1)) begin
            state_q <= TrackedAdvance;
          end
        end

        // Q + 511 in 1/2048 chip, split into whole chips and the fraction
        TrackedAdvance: begin
          advance_q <= PhaseW'((phase_product_q + 64'sd1048576) >>> 21);
          state_q   <= TrackedPhase;
        end

        TrackedPhase: begin
          position_q <= (PhaseW'({1'b0, entry_q.code_phase}) <<< 1) + advance_q + PhaseW'(511);
          state_q <= TrackedChips;
        end

        TrackedChips: begin
          chips_q <= ChipsW'(position_q >>> 11) + ChipBias;
          chip_frac_q <= position_q[10:0];
          state_q <= TrackedFold;
        end

        TrackedFold: begin
          replica_phase_q <= {chip_mod[ChipW-1:0], chip_frac_q};
          dividend_q <= DividendW'({chip_mod[ChipW-1:0], chip_frac_q}) + DividendW'(511);
          state_q <= TrackedCell;
        end

        // Cell of the carried code phase, floor((R + 511) / 1023) by a reciprocal and a correction
        TrackedCell: begin
          quotient_q <= (CellQuotientW'(dividend_q) << 13) + (CellQuotientW'(dividend_q) << 3) +
              CellQuotientW'(dividend_q);
          state_q <= TrackedFix;
        end

        TrackedFix: begin
          logic [12:0] estimate;
          logic signed [23:0] rest;
          estimate = 13'(quotient_q >> 23);
          rest = $signed({2'b0, dividend_q}) - $signed(24'(estimate) << 10) +
              $signed(24'(estimate));
          if (rest < 0) begin
            estimate = estimate - 1'b1;
          end else if (rest >= $signed(24'(Chips))) begin
            estimate = estimate + 1'b1;
          end
          cell_q  <= -CellW'(estimate);
          state_q <= TrackedDone;
        end

        TrackedDone: begin
          state_q <= TrackedIdle;
        end

        default: begin
          state_q <= TrackedIdle;
        end
      endcase
    end
  end

  assign done_o = (state_q == TrackedDone);
  assign doppler_hz_o = doppler_hz_q;
  assign replica_phase_o = replica_phase_q;
  assign cn0_log_o = cn0_log_q;
  assign cell_o = cell_q;
  assign fine_word_o = fine_word_q;

  `BUL_ASSERT(TrackedStartIdle, !start_i || (state_q == TrackedIdle), clk_i, rst_ni)
  `BUL_ASSERT(TrackedPhaseRange, (state_q != TrackedDone) || (replica_phase_q < 21'd2095104),
              clk_i, rst_ni)

endmodule
