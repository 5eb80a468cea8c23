// Sequential restoring divider

module bul_loop_divider #(
    parameter int unsigned DividendW = 27,
    parameter int unsigned QuotientW = 16
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic [DividendW-1:0] dividend_i,
    input  logic [  DividendW:0] divisor_i,
    output logic                 done_o,
    output logic [QuotientW-1:0] quotient_o
);

  `include "bul_assert.svh"

  localparam int unsigned RemW = DividendW + 2;
  localparam int unsigned StepW = $clog2(QuotientW);
  localparam logic [StepW-1:0] LastStep = StepW'(QuotientW - 1);
  localparam logic [StepW-1:0] StepOne = 1;

  logic busy_q;
  logic done_q;
  logic [StepW-1:0] step_q;
  logic [RemW-1:0] remainder_q;
  logic [RemW-1:0] divisor_q;
  logic [QuotientW-1:0] quotient_q;
  logic [RemW-1:0] trial;
  logic fits;

  // The first step compares without doubling
  assign trial = (step_q == '0) ? remainder_q : {remainder_q[RemW-2:0], 1'b0};
  assign fits  = (trial >= divisor_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
      remainder_q <= '0;
      divisor_q <= '0;
      quotient_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q <= 1'b1;
        step_q <= '0;
        remainder_q <= RemW'(dividend_i);
        divisor_q <= RemW'(divisor_i);
        quotient_q <= '0;
      end else if (busy_q) begin
        remainder_q <= fits ? trial - divisor_q : trial;
        quotient_q <= {quotient_q[QuotientW-2:0], fits};
        step_q <= step_q + StepOne;
        if (step_q == LastStep) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // A zero divisor gives a zero quotient
  assign done_o = done_q;
  assign quotient_o = (divisor_q == '0) ? '0 : quotient_q;

  `BUL_ASSERT(DividerStartIdle, start_i |-> !busy_q, clk_i, rst_ni)
  `BUL_ASSERT(DividerNoOverflow, start_i |-> (RemW'(dividend_i) <= RemW'(divisor_i)), clk_i, rst_ni)

endmodule
