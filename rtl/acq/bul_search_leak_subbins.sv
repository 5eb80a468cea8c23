// Search check phase: grid tolerances and measurement sub-bins

module bul_search_leak_subbins
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic start_i,

    // Command and bank fields
    input logic [ 7:0] k_ms_i,
    input logic [ 3:0] fine_steps_i,
    input logic [15:0] fine_step_hz_i,
    input logic [15:0] tolerance_hz_i,

    output logic            ready_o,
    output logic [    15:0] tracked_tolerance_o,
    output logic [    15:0] candidate_tolerance_o,
    output logic [     5:0] bins_o,
    output logic [NcoW-1:0] first_offset_o,
    output logic [NcoW-1:0] step_o
);

  `include "bul_assert.svh"

  typedef enum logic [1:0] {
    SubbinsIdle,
    SubbinsCount,
    SubbinsOffset,
    SubbinsReady
  } subbins_state_e;

  localparam int unsigned SpanW = 24;
  localparam int unsigned QuotientW = 20;
  localparam int unsigned DivideStepW = 5;
  localparam int unsigned BinCountW = 6;
  localparam logic [15:0] CoarseBinHz = 16'd1000;
  localparam logic [SpanW-1:0] HalfKiloHz = 24'd500;
  localparam logic [BinCountW-1:0] MaxBins = 6'd4;
  localparam logic [QuotientW:0] HalfStepDividend = 21'd524288;  // 2^19

  subbins_state_e state_q;
  logic [15:0] bin_hz_q;
  logic [15:0] tracked_tolerance_q;
  logic [15:0] candidate_tolerance_q;
  logic [SpanW-1:0] span_q;
  logic [SpanW-1:0] covered_q;
  logic [BinCountW-1:0] bins_q;
  logic count_done_q;
  logic [QuotientW-1:0] remainder_q;
  logic [QuotientW-1:0] quotient_q;
  logic [DivideStepW-1:0] divide_step_q;
  logic divide_done_q;
  logic [NcoW-1:0] first_offset_q;

  logic [15:0] half_bin;
  logic [QuotientW:0] trial;
  logic [QuotientW:0] shifted;

  assign half_bin = 16'(({1'b0, bin_hz_q} + 17'd1) >> 1);

  // Restoring division of 2^19 by K, one quotient bit per clock from the top
  assign shifted = {
    remainder_q[QuotientW-1:0], HalfStepDividend[DivideStepW'(QuotientW-1)-divide_step_q]
  };
  assign trial = shifted - (QuotientW + 1)'(k_ms_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SubbinsIdle;
      bin_hz_q <= '0;
      tracked_tolerance_q <= '0;
      candidate_tolerance_q <= '0;
      span_q <= '0;
      covered_q <= '0;
      bins_q <= '0;
      count_done_q <= 1'b0;
      remainder_q <= '0;
      quotient_q <= '0;
      divide_step_q <= '0;
      divide_done_q <= 1'b0;
      first_offset_q <= '0;
    end else if (clear_i) begin
      state_q <= SubbinsIdle;
    end else if (start_i) begin
      // Bin width of the search grid, b = s when F is above 1 and 1 kHz otherwise
      bin_hz_q <= (fine_steps_i >= 4'd2) ? fine_step_hz_i : CoarseBinHz;
      span_q <= SpanW'((fine_steps_i >= 4'd2) ? fine_step_hz_i : CoarseBinHz) * SpanW'(k_ms_i);
      covered_q <= HalfKiloHz;
      bins_q <= BinCountW'(1);
      count_done_q <= 1'b0;
      remainder_q <= '0;
      quotient_q <= '0;
      divide_step_q <= '0;
      divide_done_q <= 1'b0;
      state_q <= SubbinsCount;
    end else begin
      case (state_q)
        SubbinsIdle: begin
        end

        // M = min(32, max(1, ceil(b K / 500))) by counting, and H = floor(2^19 / K)
        SubbinsCount: begin
          tracked_tolerance_q   <= (tolerance_hz_i > half_bin) ? tolerance_hz_i : half_bin;
          candidate_tolerance_q <= (tolerance_hz_i > bin_hz_q) ? tolerance_hz_i : bin_hz_q;
          if (!count_done_q) begin
            if (bins_q < MaxBins && covered_q < span_q) begin
              bins_q <= bins_q + 1'b1;
              covered_q <= covered_q + HalfKiloHz;
            end else begin
              count_done_q <= 1'b1;
            end
          end
          if (!divide_done_q) begin
            if (!trial[QuotientW]) begin
              remainder_q <= trial[QuotientW-1:0];
              quotient_q  <= {quotient_q[QuotientW-2:0], 1'b1};
            end else begin
              remainder_q <= shifted[QuotientW-1:0];
              quotient_q  <= {quotient_q[QuotientW-2:0], 1'b0};
            end
            divide_step_q <= divide_step_q + 1'b1;
            if (divide_step_q == DivideStepW'(QuotientW - 1)) begin
              divide_done_q <= 1'b1;
            end
          end
          if (count_done_q && divide_done_q) begin
            state_q <= SubbinsOffset;
          end
        end

        // Offset of sub-bin 0 below the source's Doppler, (M - 1) H
        SubbinsOffset: begin
          first_offset_q <= NcoW'(bins_q - 1'b1) * NcoW'(quotient_q);
          state_q <= SubbinsReady;
        end

        SubbinsReady: begin
        end

        default: begin
          state_q <= SubbinsIdle;
        end
      endcase
    end
  end

  assign ready_o = (state_q == SubbinsReady);
  assign tracked_tolerance_o = tracked_tolerance_q;
  assign candidate_tolerance_o = candidate_tolerance_q;
  assign bins_o = bins_q;
  assign first_offset_o = first_offset_q;
  assign step_o = NcoW'({quotient_q, 1'b0});

  `BUL_ASSERT(SubbinsNonZeroK, (state_q != SubbinsCount) || (k_ms_i != '0), clk_i, rst_ni)
  `BUL_ASSERT(SubbinsBinsRange, !ready_o || (bins_o >= 6'd1 && bins_o <= MaxBins), clk_i, rst_ni)

endmodule
