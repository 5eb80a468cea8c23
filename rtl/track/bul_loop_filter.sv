// Loop filter product unit

module bul_loop_filter (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic signed [31:0] x_i,
    input  logic               scale_i,
    input  logic        [ 4:0] length_i,
    input  logic        [15:0] coef_i,
    input  logic        [ 4:0] shift_i,
    output logic               done_o,
    output logic signed [31:0] result_o
);

  `include "bul_assert.svh"

  localparam int unsigned WordW = 32;
  localparam int unsigned HalfW = 16;
  localparam int unsigned MulW = HalfW + 1;
  localparam int unsigned ByteW = 8;
  localparam int unsigned ByteProdW = 2 * ByteW;
  localparam int unsigned SignedProdW = ByteProdW + 1;
  localparam int unsigned SumLowW = ByteProdW + ByteW;
  localparam int unsigned SumHighW = WordW - ByteW;

  typedef enum logic [3:0] {
    PhaseIdle,
    PhaseScale,
    PhaseScaleWait,
    PhaseScaleLoad,
    PhaseHigh,
    PhaseHighWait,
    PhaseLow,
    PhaseRound,
    PhaseShift,
    PhaseSum
  } phase_e;

  phase_e phase_q;
  logic done_q;
  logic [HalfW-1:0] x_low_q;
  logic [HalfW-1:0] coef_q;
  logic [4:0] shift_q;
  logic signed [WordW-1:0] high_q;
  logic signed [WordW-1:0] high_shifted_q;
  logic [WordW:0] round_sum_q;
  logic [WordW-1:0] rounded_q;
  logic signed [WordW-1:0] result_q;

  logic signed [MulW-1:0] mul_a_q;
  logic [HalfW-1:0] mul_b_q;
  logic [ByteProdW-1:0] prod_ll_q, prod_lh_q, prod_hh_q;
  logic signed [SignedProdW-1:0] prod_hl_q;
  logic [SumLowW-1:0] sum_low_q;
  logic [SumHighW-1:0] sum_high_q;
  logic signed [WordW-1:0] mul_p;
  logic [WordW:0] round_bit_q;
  logic [4:0] high_shift;

  // Share one 17 x 16 multiplier in three stages: the four byte products,
  // two partial sums, and the final sum in the phase that uses the product.
  // A product is therefore ready two phases after its operands were loaded.
  // The low byte of the signed operand is unsigned, its high byte signed.
  assign mul_p = {sum_high_q, ByteW'(0)} + WordW'(sum_low_q);
  assign high_shift = 5'd16 - shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_ll_q  <= '0;
      prod_lh_q  <= '0;
      prod_hl_q  <= '0;
      prod_hh_q  <= '0;
      sum_low_q  <= '0;
      sum_high_q <= '0;
    end else begin
      prod_ll_q <= mul_a_q[ByteW-1:0] * mul_b_q[ByteW-1:0];
      prod_lh_q <= mul_a_q[ByteW-1:0] * mul_b_q[HalfW-1:ByteW];
      prod_hl_q <= $signed(mul_a_q[MulW-1:ByteW]) * $signed({1'b0, mul_b_q[ByteW-1:0]});
      prod_hh_q <= ByteProdW'($signed(
          mul_a_q[MulW-1:ByteW]
      ) * $signed(
          {1'b0, mul_b_q[HalfW-1:ByteW]}
      ));
      sum_low_q <= SumLowW'(prod_ll_q) + {prod_lh_q, ByteW'(0)};
      sum_high_q <= SumHighW'(prod_hl_q) + {prod_hh_q, ByteW'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseIdle;
      done_q <= 1'b0;
      x_low_q <= '0;
      coef_q <= '0;
      shift_q <= 5'd1;
      mul_a_q <= '0;
      mul_b_q <= '0;
      high_q <= '0;
      high_shifted_q <= '0;
      round_sum_q <= '0;
      round_bit_q <= '0;
      rounded_q <= '0;
      result_q <= '0;
    end else begin
      done_q <= 1'b0;
      unique case (phase_q)
        PhaseIdle: begin
          if (start_i) begin
            x_low_q <= x_i[HalfW-1:0];
            coef_q <= coef_i;
            shift_q <= shift_i;
            round_bit_q <= {{WordW{1'b0}}, 1'b1} << (shift_i - 5'd1);
            if (scale_i) begin
              mul_a_q <= $signed({x_i[HalfW-1], x_i[HalfW-1:0]});
              mul_b_q <= {11'b0, length_i};
              phase_q <= PhaseScale;
            end else begin
              mul_a_q <= $signed({x_i[WordW-1], x_i[WordW-1:HalfW]});
              mul_b_q <= coef_i;
              phase_q <= PhaseHigh;
            end
          end
        end

        // Scale the error by the dump length
        PhaseScale: begin
          phase_q <= PhaseScaleWait;
        end
        PhaseScaleWait: begin
          phase_q <= PhaseScaleLoad;
        end
        PhaseScaleLoad: begin
          x_low_q <= mul_p[HalfW-1:0];
          mul_a_q <= $signed({mul_p[WordW-1], mul_p[WordW-1:HalfW]});
          mul_b_q <= coef_q;
          phase_q <= PhaseHigh;
        end

        // Multiply the two halves
        PhaseHigh: begin
          mul_a_q <= $signed({1'b0, x_low_q});
          phase_q <= PhaseHighWait;
        end
        PhaseHighWait: begin
          phase_q <= PhaseLow;
        end
        PhaseLow: begin
          high_q  <= mul_p;
          phase_q <= PhaseRound;
        end

        // Round the low half, shift it and add the high half
        PhaseRound: begin
          round_sum_q <= {1'b0, $unsigned(mul_p)} + round_bit_q;
          phase_q <= PhaseShift;
        end
        PhaseShift: begin
          rounded_q <= WordW'(round_sum_q >> shift_q);
          high_shifted_q <= high_q <<< high_shift;
          phase_q <= PhaseSum;
        end
        PhaseSum: begin
          result_q <= high_shifted_q + $signed(rounded_q);
          done_q   <= 1'b1;
          phase_q  <= PhaseIdle;
        end
      endcase
    end
  end

  assign done_o   = done_q;
  assign result_o = result_q;

  `BUL_ASSERT(FilterStartIdle, start_i |-> (phase_q == PhaseIdle), clk_i, rst_ni)
  `BUL_ASSERT(FilterShiftRange, start_i |-> (shift_i >= 5'd1 && shift_i <= 5'd16), clk_i, rst_ni)

endmodule
