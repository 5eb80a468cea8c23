// Search check phase: whole-kHz Doppler test of a source

module bul_search_leak_doppler
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic start_i,

    input logic signed [HzW-1:0] delta_hz_i,
    input logic        [   15:0] tolerance_hz_i,

    output logic              done_o,
    output logic              match_o,
    output logic signed [5:0] rotate_o
);

  `include "bul_assert.svh"

  localparam int unsigned Stages = 6;
  localparam int unsigned DeltaW = 20;
  localparam logic signed [DeltaW-1:0] DeltaLimit = 20'sd17000;
  localparam logic signed [DeltaW-1:0] Thousand = 20'sd1000;
  localparam logic signed [DeltaW-1:0] HalfThousand = 20'sd500;
  localparam logic signed [DeltaW+15:0] ThousandReciprocal = 36'sd16778;  // ceil(2^24 / 1000)

  logic [Stages-1:0] valid_q;
  logic signed [DeltaW-1:0] delta_q;
  logic in_range_q;
  logic signed [DeltaW-1:0] shift_q;
  logic signed [DeltaW-1:0] quotient_q;
  logic signed [DeltaW-1:0] product_q;
  logic signed [DeltaW-1:0] remainder_q;
  logic match_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      delta_q <= '0;
      in_range_q <= 1'b0;
      shift_q <= '0;
      quotient_q <= '0;
      product_q <= '0;
      remainder_q <= '0;
      match_q <= 1'b0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], start_i};

      // Limit the difference, then offset it by half a kHz
      if (start_i) begin
        delta_q <= DeltaW'(delta_hz_i);
        in_range_q <= (delta_hz_i <= HzW'(DeltaLimit)) && (delta_hz_i >= -HzW'(DeltaLimit));
      end
      if (valid_q[0]) begin
        shift_q <= delta_q + HalfThousand;
      end

      // Nearest whole kHz, floor((delta + 500) / 1000) by reciprocal and correction
      if (valid_q[1]) begin
        logic signed [DeltaW+15:0] scaled;
        scaled = (DeltaW + 16)'(shift_q) * ThousandReciprocal;
        quotient_q <= DeltaW'(scaled >>> 24);
      end
      if (valid_q[2]) begin
        product_q <= quotient_q * Thousand;
      end
      if (valid_q[3]) begin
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
      end

      // Whole kHz within the rotations and the residual within the tolerance
      if (valid_q[4]) begin
        match_q <= in_range_q && quotient_q >= -20'sd16 && quotient_q <= 20'sd15 &&
            remainder_q <= $signed({4'd0, tolerance_hz_i}) &&
            remainder_q >= -$signed({4'd0, tolerance_hz_i});
      end
    end
  end

  assign done_o   = valid_q[Stages-1] && !clear_i;
  assign match_o  = match_q;
  assign rotate_o = 6'(quotient_q);

  `BUL_ASSERT(DopplerOneAtATime, !start_i || (valid_q == '0), clk_i, rst_ni)

endmodule
