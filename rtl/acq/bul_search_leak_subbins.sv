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

  typedef enum logic [2:0] {
    SubbinsIdle,
    SubbinsWidth,
    SubbinsSpan,
    SubbinsSpanSum,
    SubbinsCount,
    SubbinsOffset,
    SubbinsReady
  } subbins_state_e;

  localparam int unsigned SpanW = 24;
  localparam int unsigned QuotientW = 20;
  localparam int unsigned DivideStepW = 5;
  localparam int unsigned BinCountW = 6;
  localparam int unsigned GapW = 21;
  localparam logic [15:0] CoarseBinHz = 16'd1000;
  localparam logic [SpanW-1:0] HalfKiloHz = 24'd500;
  localparam logic [BinCountW-1:0] MaxBins = 6'd4;
  localparam logic [QuotientW:0] HalfStepDividend = 21'd524288;  // 2^19

  subbins_state_e state_q;
  logic fine_grid_q;
  logic [15:0] step_hz_q;
  logic [GapW-2:0] fine_span_q;
  logic [15:0] bin_hz_q;
  logic [15:0] tracked_tolerance_q;
  logic [15:0] candidate_tolerance_q;
  logic [SpanW-1:0] span_q;
  logic [15:0] span_low_q;
  logic [15:0] span_high_q;
  logic [BinCountW-1:0] below_first;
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
  logic signed [GapW-1:0] gap_hz;
  logic bin_width_ok;

  assign half_bin = 16'(({1'b0, bin_hz_q} + 17'd1) >> 1);
  assign below_first = bins_q - 1'b1;

  // Gap between the last fine bin of one kHz and the first of the next, 1,000 - (F - 1) s
  assign gap_hz = $signed({5'd0, CoarseBinHz}) - $signed({1'b0, fine_span_q});

  // Check the width against the step
  assign bin_width_ok = fine_grid_q ?
      (bin_hz_q >= step_hz_q && (bin_hz_q == step_hz_q || bin_hz_q <= CoarseBinHz)) :
      (bin_hz_q == CoarseBinHz);

  // Restoring division of 2^19 by K, one quotient bit per clock from the top
  assign shifted = {
    remainder_q[QuotientW-1:0], HalfStepDividend[DivideStepW'(QuotientW-1)-divide_step_q]
  };
  assign trial = shifted - (QuotientW + 1)'(k_ms_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SubbinsIdle;
      fine_grid_q <= 1'b0;
      step_hz_q <= '0;
      fine_span_q <= '0;
      bin_hz_q <= '0;
      tracked_tolerance_q <= '0;
      candidate_tolerance_q <= '0;
      span_q <= '0;
      span_low_q <= '0;
      span_high_q <= '0;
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
      fine_grid_q <= (fine_steps_i >= 4'd2);
      step_hz_q <= fine_step_hz_i;
      fine_span_q <= (GapW - 1)'(fine_steps_i - 4'd1) * (GapW - 1)'(fine_step_hz_i);
      covered_q <= HalfKiloHz;
      bins_q <= BinCountW'(1);
      count_done_q <= 1'b0;
      remainder_q <= '0;
      quotient_q <= '0;
      divide_step_q <= '0;
      divide_done_q <= 1'b0;
      state_q <= SubbinsWidth;
    end else begin
      case (state_q)
        SubbinsIdle: begin
        end

        // Widest spacing of adjacent bin centres, b = max(s, 1,000 - (F - 1) s) for F above 1
        // and 1 kHz otherwise. Fine bins of F s below 1 kHz leave a gap wider than s, and a
        // lobe in the gap is up to half of it from the nearest bin centre.
        SubbinsWidth: begin
          if (!fine_grid_q) begin
            bin_hz_q <= CoarseBinHz;
          end else if (gap_hz > $signed({5'd0, step_hz_q})) begin
            bin_hz_q <= 16'(gap_hz);
          end else begin
            bin_hz_q <= step_hz_q;
          end
          state_q <= SubbinsSpan;
        end

        // Multiply b K as two 8 x 8 halves, then add them
        SubbinsSpan: begin
          span_low_q <= 16'(bin_hz_q[7:0]) * 16'(k_ms_i);
          span_high_q <= 16'(bin_hz_q[15:8]) * 16'(k_ms_i);
          state_q <= SubbinsSpanSum;
        end

        SubbinsSpanSum: begin
          span_q  <= (SpanW'(span_high_q) << 8) + SpanW'(span_low_q);
          state_q <= SubbinsCount;
        end

        // M = min(4, max(1, ceil(b K / 500))) by counting, and H = floor(2^19 / K)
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

        // Offset of sub-bin 0 below the source's Doppler, (M - 1) H, with M - 1 from 0 to 3
        SubbinsOffset: begin
          first_offset_q <= (below_first[0] ? NcoW'(quotient_q) : '0) +
              (below_first[1] ? NcoW'({quotient_q, 1'b0}) : '0);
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

  `BUL_ASSERT(SubbinsBinWidth, (state_q != SubbinsCount) || bin_width_ok, clk_i, rst_ni)
  `BUL_ASSERT(SubbinsNonZeroK, (state_q != SubbinsCount) || (k_ms_i != '0), clk_i, rst_ni)
  `BUL_ASSERT(SubbinsOffsetTerms, (state_q != SubbinsOffset) || (below_first < 6'd4), clk_i, rst_ni)
  `BUL_ASSERT(SubbinsBinsRange, !ready_o || (bins_o >= 6'd1 && bins_o <= MaxBins), clk_i, rst_ni)

endmodule
