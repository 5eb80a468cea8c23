// Search scheduler verification peak and interpolation

module bul_search_scheduler_verify
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    input logic [       15:0]            step_hz_i,
    input logic [        3:0]            steps_i,
    input logic [        7:0]            margin_i,
    input logic                          handoff_enable_i,
    input logic [NumPrns-1:0][CellW-1:0] checked_cell_i,

    // Bin records of the verification passes
    input  logic        bin_valid_i,
    output logic        bin_ready_o,
    input  bin_record_t bin_i,

    // Verification records
    output logic           record_valid_o,
    input  logic           record_ready_i,
    output result_record_t record_o,
    output logic           record_last_o,

    output logic       detection_valid_o,
    input  logic       detection_ready_i,
    output detection_t detection_o,

    output logic idle_o
);

  `include "bul_assert.svh"

  typedef enum logic [3:0] {
    VerifyBins,
    VerifyNeighbours,
    VerifyTerms,
    VerifyLogs,
    VerifyDivide,
    VerifyNext,
    VerifyScale,
    VerifyRecord,
    VerifyHandoff
  } verify_state_e;

  localparam int unsigned PowerSumW = NcaW + 3;
  localparam int unsigned DivideW = PowerSumW + 5;
  localparam int unsigned QuotientW = 5;
  localparam logic [QuotientW-1:0] MaxQuotient = 5'd8;
  localparam int unsigned DivideSteps = 5;

  verify_state_e state_q;
  logic [BinSlotW-1:0] slot_q;
  logic [BinSlotW-1:0] last_slot;
  logic [NcaW-1:0] last_power_q;
  logic best_valid_q;
  // The job flags of the best bin are not needed after the job ends
  /* verilator lint_off UNUSEDSIGNAL */
  bin_record_t best_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NcaW-1:0] minus_q;
  logic [NcaW-1:0] plus_q;
  logic plus_seen_q;
  logic job_command_end_q;

  logic [NcaW-1:0] code_minus;
  logic [NcaW-1:0] code_plus;
  logic [NcaW-1:0] code_minus_q;
  logic [NcaW-1:0] code_plus_q;
  logic [CellW-1:0] best_cell;
  logic [NcaW-1:0] best_power;

  logic second_q;
  logic negative_q;
  logic [DivideW-1:0] remainder_q;
  logic [DivideW-1:0] divisor_q;
  logic [DivideW-1:0] shifted_divisor_q;
  logic [QuotientW-1:0] quotient_q;
  logic [2:0] step_q;
  logic [NumPrns-1:0] job_select_q;
  logic [CellW-1:0] checked_cell;
  logic [PowerSumW-1:0] magnitude;
  logic signed [FracStepW-1:0] doppler_frac_q;
  logic signed [FracStepW-1:0] code_frac_q;
  logic signed [PowerSumW-1:0] numerator;
  logic signed [PowerSumW-1:0] denominator;
  logic [LogW-1:0] peak_log_q;
  logic [LogW-1:0] floor_log_q;
  logic [LogW-1:0] margin_log_q;
  logic confirmed_q;
  logic near_q;
  logic signed [HzW-1:0] offset_hz_q;

  logic record_valid_q;
  logic record_last_q;
  result_record_t record_q;
  logic detection_valid_q;
  detection_t detection_q;

  assign last_slot   = BinSlotW'({steps_i, 1'b0});
  assign bin_ready_o = (state_q == VerifyBins) && !clear_i;
  assign best_cell   = best_q.record.peaks[0].peak.code_cell;
  assign best_power  = best_q.record.peaks[0].peak.power;

  // Find the neighbour cells of the peak among the other three peaks
  always_comb begin
    code_minus = '0;
    code_plus  = '0;
    for (int p = 3; p >= 1; p--) begin
      if (best_q.record.peaks[p].peak.code_cell == best_cell - 1'b1) begin
        code_minus = best_q.record.peaks[p].peak.power;
      end
      if (best_q.record.peaks[p].peak.code_cell == best_cell + 1'b1) begin
        code_plus = best_q.record.peaks[p].peak.power;
      end
    end
  end

  // Numerator and divisor of the Doppler pass, then of the code pass
  always_comb begin
    if (!second_q) begin
      numerator = PowerSumW'(plus_q) - PowerSumW'(minus_q);
      denominator = (PowerSumW'(best_power) <<< 2) - (PowerSumW'(minus_q) <<< 1) -
          (PowerSumW'(plus_q) <<< 1);
    end else begin
      numerator = PowerSumW'(code_plus_q) - PowerSumW'(code_minus_q);
      denominator = (PowerSumW'(best_power) <<< 2) - (PowerSumW'(code_minus_q) <<< 1) -
          (PowerSumW'(code_plus_q) <<< 1);
    end
  end

  assign magnitude = (numerator < 0) ? $unsigned(-numerator) : $unsigned(numerator);

  // Select the checked cell of the job through a registered one-hot PRN
  always_comb begin
    checked_cell = '0;
    for (int unsigned p = 0; p < NumPrns; p++) begin
      checked_cell = checked_cell | (checked_cell_i[p] & {CellW{job_select_q[p]}});
    end
  end

  logic record_load;
  logic signed [HzW-1:0] refined_hz;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= VerifyBins;
      slot_q <= '0;
      last_power_q <= '0;
      best_valid_q <= 1'b0;
      best_q <= '0;
      minus_q <= '0;
      plus_q <= '0;
      code_minus_q <= '0;
      code_plus_q <= '0;
      plus_seen_q <= 1'b0;
      job_command_end_q <= 1'b0;
      second_q <= 1'b0;
      negative_q <= 1'b0;
      remainder_q <= '0;
      divisor_q <= '0;
      shifted_divisor_q <= '0;
      job_select_q <= '0;
      quotient_q <= '0;
      step_q <= '0;
      doppler_frac_q <= '0;
      code_frac_q <= '0;
      peak_log_q <= '0;
      floor_log_q <= '0;
      margin_log_q <= '0;
      confirmed_q <= 1'b0;
      near_q <= 1'b0;
      offset_hz_q <= '0;
      record_valid_q <= 1'b0;
      record_last_q <= 1'b0;
      detection_valid_q <= 1'b0;
    end else if (clear_i) begin
      state_q <= VerifyBins;
      slot_q <= '0;
      best_valid_q <= 1'b0;
      detection_valid_q <= 1'b0;
      if (record_ready_i) begin
        record_valid_q <= 1'b0;
      end
    end else begin
      if (record_valid_q && record_ready_i) begin
        record_valid_q <= 1'b0;
      end
      if (detection_valid_q && detection_ready_i) begin
        detection_valid_q <= 1'b0;
      end

      case (state_q)
        // Follow the strongest slot and the powers beside it
        VerifyBins: begin
          if (bin_valid_i) begin
            slot_q <= slot_q + 1'b1;
            job_select_q <= NumPrns'(1) << bin_i.record.prn;
            last_power_q <= bin_i.record.peaks[0].peak.power;
            if (!best_valid_q || bin_i.record.peaks[0].peak.power > best_power) begin
              best_valid_q <= 1'b1;
              best_q <= bin_i;
              minus_q <= (slot_q == '0) ? '0 : last_power_q;
              plus_seen_q <= 1'b0;
              plus_q <= '0;
            end else if (!plus_seen_q && BinSlotW'(best_q.record.bin_slot) == slot_q - 1'b1) begin
              plus_q <= bin_i.record.peaks[0].peak.power;
              plus_seen_q <= 1'b1;
            end
            if (bin_i.job_end) begin
              job_command_end_q <= bin_i.command_end;
              second_q <= 1'b0;
              state_q <= VerifyNeighbours;
            end
          end
        end

        // Find the neighbour cells of the peak in the best bin
        VerifyNeighbours: begin
          code_minus_q <= code_minus;
          code_plus_q <= code_plus;
          state_q <= VerifyTerms;
        end

        // Load one division, with the Doppler edges of the grid giving no offset
        VerifyTerms: begin
          negative_q <= numerator < 0;
          remainder_q <= DivideW'(magnitude) << 4;
          divisor_q <= DivideW'(denominator);
          shifted_divisor_q <= DivideW'(denominator) << (QuotientW - 1);
          quotient_q <= '0;
          step_q <= '0;
          if (!second_q) begin
            logic [CellW-1:0] distance;
            distance = best_cell - checked_cell;
            near_q <= (distance <= CellW'(NearCells)) ||
                (distance >= CellW'(FftPoints - NearCells));
            peak_log_q <= log2_fixed(32'(best_power));
            floor_log_q <= log2_fixed(best_q.record.floor);
            margin_log_q <= margin_log(margin_i);
          end
          state_q <= VerifyDivide;
        end

        // Restoring division, one quotient bit per clock from bit 4 down
        VerifyDivide: begin
          if (remainder_q >= shifted_divisor_q) begin
            remainder_q <= remainder_q - shifted_divisor_q;
          end
          quotient_q <= {quotient_q[QuotientW-2:0], remainder_q >= shifted_divisor_q};
          shifted_divisor_q <= shifted_divisor_q >> 1;
          step_q <= step_q + 1'b1;
          if (step_q == 3'(DivideSteps - 1)) begin
            state_q <= VerifyNext;
          end
        end

        VerifyNext: begin
          logic [QuotientW-1:0] limited;
          logic signed [FracStepW-1:0] signed_frac;
          logic edge_slot;
          limited = (divisor_q == '0) ? '0 : (quotient_q > MaxQuotient) ? MaxQuotient : quotient_q;
          signed_frac = negative_q ? -$signed(limited) : $signed(limited);
          edge_slot = (best_q.record.bin_slot == 8'd0) || (best_q.record.bin_slot == 8'(last_slot));
          if (!second_q) begin
            doppler_frac_q <= edge_slot ? '0 : signed_frac;
            second_q <= 1'b1;
            state_q <= VerifyTerms;
          end else begin
            code_frac_q <= signed_frac;
            state_q <= VerifyScale;
          end
        end

        // Confirm against the floor and scale the Doppler offset
        VerifyScale: begin
          confirmed_q <= near_q && ($signed(
              {1'b0, peak_log_q}
          ) - $signed(
              {1'b0, floor_log_q}
          ) >= $signed(
              {1'b0, margin_log_q}
          ));
          offset_hz_q <= (HzW'(doppler_frac_q) * $signed({16'd0, step_hz_i})) >>> 4;
          state_q <= VerifyRecord;
        end

        VerifyRecord: begin
          if (!record_valid_q) begin
            record_valid_q <= 1'b1;
            record_last_q <= job_command_end_q;
            best_valid_q <= 1'b0;
            slot_q <= '0;
            if (confirmed_q && handoff_enable_i) begin
              state_q <= VerifyHandoff;
            end else begin
              state_q <= VerifyBins;
            end
          end
        end

        // Request the handoff once the record has been formed
        VerifyHandoff: begin
          detection_valid_q <= 1'b1;
          state_q <= VerifyBins;
        end

        default: begin
          state_q <= VerifyBins;
        end
      endcase
    end
  end

  // Load the record and the detection without the clear in their enable, which
  // would otherwise fan out to every record bit and miss the clock. A record
  // loaded in the clock of a clear is never presented, because the clear holds
  // record_valid_q low.
  assign record_load = (state_q == VerifyRecord) && !record_valid_q;
  assign refined_hz  = best_q.record.doppler_hz + offset_hz_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      detection_q <= '0;
    end else if (record_load) begin
      record_q <= best_q.record;
      record_q.header.flags <= confirmed_q ? ResultOk : ResultNotConfirmed;
      record_q.phase <= 2'd2;
      record_q.detected <= confirmed_q;
      record_q.last_of_command <= 1'b0;
      record_q.peaks[0].reserved <= 29'($unsigned(code_frac_q));
      record_q.peaks[1].reserved <= 29'($unsigned(refined_hz));
      detection_q <= '{
          prn: best_q.record.prn,
          doppler_hz: refined_hz,
          code_cell: best_cell,
          code_frac: code_frac_q
      };
    end
  end

  assign record_valid_o = record_valid_q;
  assign record_o = record_q;
  assign record_last_o = record_last_q;
  assign detection_valid_o = detection_valid_q;
  assign detection_o = detection_q;
  assign idle_o = (state_q == VerifyBins) && !best_valid_q && !record_valid_q && !detection_valid_q;

  `BUL_ASSERT(VerifySlotOrder,
              !(bin_valid_i && bin_ready_o) || BinSlotW'(bin_i.record.bin_slot) == slot_q, clk_i,
              rst_ni)
  `BUL_ASSERT(VerifyDivisorPositive, state_q != VerifyDivide || $signed(divisor_q) >= 0, clk_i,
              rst_ni)
  `BUL_ASSERT(
      VerifyDetectionStable,
      (detection_valid_q && !detection_ready_i && !clear_i) |=> (detection_valid_q && $stable
      (detection_q)), clk_i, rst_ni)

endmodule
