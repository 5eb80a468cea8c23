// Notch CORDIC

`include "bul_assert.svh"

module bul_dfe_cordic
  import bul_pkg::*;
#(
    parameter int unsigned CisW = 18
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic        [NcoW-1:0] phase_i,
    output logic                   valid_o,
    output logic signed [CisW-1:0] cos_o,
    output logic signed [CisW-1:0] sin_o,
    output logic signed [CisW-1:0] cos_negated_o,
    output logic signed [CisW-1:0] sin_negated_o
);

  localparam int unsigned Iterations = 16;
  localparam int unsigned FirstIteration = 3;
  localparam int unsigned Stages = Iterations - FirstIteration + 1;
  localparam int unsigned VectorW = 22;
  localparam int unsigned AngleW = 24;
  localparam int unsigned ResidualW = 22;
  localparam int unsigned GuardBits = 4;
  localparam logic signed [VectorW-1:0] StartX = VectorW'(636751);

  typedef struct packed {
    logic signed [VectorW-1:0] x;
    logic signed [VectorW-1:0] y;
  } vector_t;

  // Angle of each micro-rotation in 2^-24 cycle
  function automatic logic signed [AngleW-1:0] micro_angle(input int unsigned step);
    case (step)
      0: return AngleW'(2097152);
      1: return AngleW'(1238021);
      2: return AngleW'(654136);
      3: return AngleW'(332050);
      4: return AngleW'(166669);
      5: return AngleW'(83416);
      6: return AngleW'(41718);
      7: return AngleW'(20860);
      8: return AngleW'(10430);
      9: return AngleW'(5215);
      10: return AngleW'(2608);
      11: return AngleW'(1304);
      12: return AngleW'(652);
      13: return AngleW'(326);
      14: return AngleW'(163);
      default: return AngleW'(81);
    endcase
  endfunction

  // Turn the residual angle by one micro-rotation, towards zero
  function automatic logic signed [AngleW-1:0] turn_angle(input logic signed [AngleW-1:0] angle,
                                                          input int unsigned step);
    return angle[AngleW-1] ? angle + micro_angle(step) : angle - micro_angle(step);
  endfunction

  // Rotate the vector by one micro-rotation, positive when the angle was not
  // negative. The x and y sums take the direction from separate flops, one of
  // them inverted so that synthesis keeps both, because each fans out to a
  // whole sum.
  function automatic vector_t rotate(input vector_t value, input int unsigned step,
                                     input logic positive_x, input logic negative_y);
    vector_t result;
    result.x = positive_x ? value.x - (value.y >>> step) : value.x + (value.y >>> step);
    result.y = negative_y ? value.y - (value.x >>> step) : value.y + (value.x >>> step);
    return result;
  endfunction

  // Vector after the first three micro-rotations. The second always turns
  // against the first, because the first leaves a residual of the other sign.
  function automatic vector_t start_vector(input logic first_positive, input logic third_positive);
    vector_t value;
    value = '{x: StartX, y: '0};
    value = rotate(value, 0, first_positive, !first_positive);
    value = rotate(value, 1, !first_positive, first_positive);
    value = rotate(value, 2, third_positive, !third_positive);
    return value;
  endfunction

  // Round half away from zero to the output unit
  function automatic logic signed [CisW-1:0] round_out(input logic signed [VectorW-1:0] value);
    logic signed [VectorW-1:0] biased;
    biased = value + VectorW'(1 << (GuardBits - 1)) - ((value < 0) ? VectorW'(1) : VectorW'(0));
    return CisW'(biased >>> GuardBits);
  endfunction

  // Split the phase into a quarter turn and a residual of at most 45 degrees
  logic [1:0] start_quadrant;
  logic signed [AngleW-1:0] start_angle;

  assign start_quadrant = phase_i[NcoW-1-:2] + {1'b0, phase_i[NcoW-3]};
  assign start_angle = AngleW'(signed'(phase_i[NcoW-3-:ResidualW]));

  // Take the first three micro-rotations at once. Their vector is one of four
  // constants, and both residual angles after the third are formed beside the
  // one after the second, which then selects between them.
  localparam logic signed [AngleW-1:0] FirstTwo = micro_angle(0) - micro_angle(1);

  logic first_positive;
  logic third_positive;
  logic signed [AngleW-1:0] second_angle;
  logic signed [AngleW-1:0] third_angle_up;
  logic signed [AngleW-1:0] third_angle_down;
  logic signed [AngleW-1:0] third_angle;
  vector_t third_vector;

  assign first_positive = !start_angle[AngleW-1];
  assign second_angle = first_positive ? start_angle - FirstTwo : start_angle + FirstTwo;
  assign third_angle_up = first_positive ? start_angle - FirstTwo + micro_angle(
      2
  ) : start_angle + FirstTwo + micro_angle(
      2
  );
  assign third_angle_down = first_positive ? start_angle - FirstTwo - micro_angle(
      2
  ) : start_angle + FirstTwo - micro_angle(
      2
  );
  assign third_positive = !second_angle[AngleW-1];
  assign third_angle = third_positive ? third_angle_down : third_angle_up;

  always_comb begin
    unique case ({
      first_positive, third_positive
    })
      2'b00:   third_vector = start_vector(1'b0, 1'b0);
      2'b01:   third_vector = start_vector(1'b0, 1'b1);
      2'b10:   third_vector = start_vector(1'b1, 1'b0);
      default: third_vector = start_vector(1'b1, 1'b1);
    endcase
  end

  // One micro-rotation per stage. Each stage registers the sign of its new
  // residual angle, so the next vector sum starts from a flop.
  logic [Stages-1:0] valid_q;
  vector_t vector_q[Stages];
  logic signed [AngleW-1:0] angle_q[Stages];
  logic direction_q[Stages];
  logic direction_n_q[Stages];
  logic [1:0] quadrant_q[Stages];

  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    vector_t vector_in;
    logic signed [AngleW-1:0] angle_in;
    logic [1:0] quadrant_in;
    logic valid_in;

    if (stage == 0) begin : g_first
      assign vector_in = third_vector;
      assign angle_in = third_angle;
      assign quadrant_in = start_quadrant;
      assign valid_in = valid_i;
    end else begin : g_next
      assign vector_in = rotate(
          vector_q[stage-1],
          FirstIteration + stage - 1,
          direction_q[stage-1],
          direction_n_q[stage-1]
      );
      assign angle_in = turn_angle(angle_q[stage-1], FirstIteration + stage - 1);
      assign quadrant_in = quadrant_q[stage-1];
      assign valid_in = valid_q[stage-1];
    end

    // Run every clock, so only the output register needs the strobe
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[stage] <= 1'b0;
        vector_q[stage] <= '0;
        angle_q[stage] <= '0;
        direction_q[stage] <= 1'b0;
        direction_n_q[stage] <= 1'b0;
        quadrant_q[stage] <= '0;
      end else begin
        valid_q[stage] <= valid_in;
        vector_q[stage] <= vector_in;
        angle_q[stage] <= angle_in;
        direction_q[stage] <= !angle_in[AngleW-1];
        direction_n_q[stage] <= angle_in[AngleW-1];
        quadrant_q[stage] <= quadrant_in;
      end
    end
  end

  // Round and turn by the quarter
  logic signed [CisW-1:0] cos_rounded;
  logic signed [CisW-1:0] sin_rounded;

  assign cos_rounded = round_out(vector_q[Stages-1].x);
  assign sin_rounded = round_out(vector_q[Stages-1].y);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      cos_o <= '0;
      sin_o <= '0;
      cos_negated_o <= '0;
      sin_negated_o <= '0;
    end else begin
      valid_o <= valid_q[Stages-1];
      if (valid_q[Stages-1]) begin
        unique case (quadrant_q[Stages-1])
          2'd0: begin
            cos_o <= cos_rounded;
            sin_o <= sin_rounded;
            cos_negated_o <= -cos_rounded;
            sin_negated_o <= -sin_rounded;
          end
          2'd1: begin
            cos_o <= -sin_rounded;
            sin_o <= cos_rounded;
            cos_negated_o <= sin_rounded;
            sin_negated_o <= -cos_rounded;
          end
          2'd2: begin
            cos_o <= -cos_rounded;
            sin_o <= -sin_rounded;
            cos_negated_o <= cos_rounded;
            sin_negated_o <= sin_rounded;
          end
          default: begin
            cos_o <= sin_rounded;
            sin_o <= -cos_rounded;
            cos_negated_o <= -sin_rounded;
            sin_negated_o <= cos_rounded;
          end
        endcase
      end
    end
  end

  // Check the residual angle and the output range
  `BUL_ASSERT(
      ResidualConverged,
      valid_q[Stages-1] |-> (angle_q[Stages-1] < AngleW'(200) && angle_q[Stages-1] > -AngleW'(200)),
      clk_i, rst_ni)
  `BUL_ASSERT(
      OutputInRange,
      valid_o |-> (cos_o <= CisW'(65600) && cos_o >= -CisW'(65600) && sin_o <= CisW'(65600) && sin_o >= -CisW'(65600)),
      clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)

endmodule
