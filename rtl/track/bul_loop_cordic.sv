// Iterative vectoring CORDIC

module bul_loop_cordic
  import bul_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  corr_t             value_i,
    output logic              done_o,
    output logic  [     15:0] angle_o,
    output logic  [CorrW+2:0] magnitude_o
);

  `include "bul_assert.svh"

  localparam int unsigned Iterations = 14;
  localparam int unsigned IterW = $clog2(Iterations);
  localparam int unsigned VecW = CorrW + 3;
  localparam int unsigned AngleW = 16;
  localparam logic [AngleW-1:0] HalfCycle = 16'h8000;
  localparam logic [IterW-1:0] LastIter = IterW'(Iterations - 1);
  localparam logic [IterW-1:0] IterStep = 1;

  logic busy_q;
  logic done_q;
  logic add_q;
  logic signed [VecW-1:0] x_step_q, y_step_q;
  logic y_negative_q;
  logic [IterW-1:0] iter_q;
  logic signed [VecW-1:0] x_q, y_q;
  logic [AngleW-1:0] z_q;
  logic signed [VecW-1:0] x_shift, y_shift;
  logic [AngleW-1:0] step_angle;

  // Arctangent of 2^-i in 2^-16 cycle
  always_comb begin
    case (iter_q)
      4'd0: step_angle = 16'd8192;
      4'd1: step_angle = 16'd4836;
      4'd2: step_angle = 16'd2555;
      4'd3: step_angle = 16'd1297;
      4'd4: step_angle = 16'd651;
      4'd5: step_angle = 16'd326;
      4'd6: step_angle = 16'd163;
      4'd7: step_angle = 16'd81;
      4'd8: step_angle = 16'd41;
      4'd9: step_angle = 16'd20;
      4'd10: step_angle = 16'd10;
      4'd11: step_angle = 16'd5;
      4'd12: step_angle = 16'd3;
      4'd13: step_angle = 16'd1;
      default: step_angle = '0;
    endcase
  end

  assign x_shift = x_q >>> iter_q;
  assign y_shift = y_q >>> iter_q;

  // Shift in one clock and add in the next, so that no clock holds both. The
  // shift clock also picks each step's sign from y, and a subtraction adds
  // the inverted step with a carry in, so the add clock has no select.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      add_q <= 1'b0;
      x_step_q <= '0;
      y_step_q <= '0;
      y_negative_q <= 1'b0;
      iter_q <= '0;
      x_q <= '0;
      y_q <= '0;
      z_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        // Fold the left half plane by half a cycle
        busy_q <= 1'b1;
        add_q  <= 1'b0;
        iter_q <= '0;
        if (value_i.i[CorrW-1]) begin
          x_q <= -VecW'(value_i.i);
          y_q <= -VecW'(value_i.q);
          z_q <= HalfCycle;
        end else begin
          x_q <= VecW'(value_i.i);
          y_q <= VecW'(value_i.q);
          z_q <= '0;
        end
      end else if (busy_q && !add_q) begin
        x_step_q <= y_q[VecW-1] ? ~y_shift : y_shift;
        y_step_q <= y_q[VecW-1] ? x_shift : ~x_shift;
        y_negative_q <= y_q[VecW-1];
        add_q <= 1'b1;
      end else if (busy_q) begin
        // Rotate towards the x axis
        x_q <= x_q + x_step_q + VecW'(y_negative_q);
        y_q <= y_q + y_step_q + VecW'(!y_negative_q);
        z_q <= y_negative_q ? z_q - step_angle : z_q + step_angle;
        add_q <= 1'b0;
        iter_q <= iter_q + IterStep;
        if (iter_q == LastIter) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign done_o = done_q;
  assign angle_o = z_q;
  assign magnitude_o = $unsigned(x_q);

  `BUL_ASSERT(CordicStartIdle, start_i |-> !busy_q, clk_i, rst_ni)
  `BUL_ASSERT(CordicMagnitudePositive, done_q |-> !x_q[VecW-1], clk_i, rst_ni)

endmodule
