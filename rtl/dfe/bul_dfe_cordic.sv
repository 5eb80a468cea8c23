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
    output logic signed [CisW-1:0] sin_o
);

  localparam int unsigned Iterations = 16;
  localparam int unsigned Stages = Iterations / 2;
  localparam int unsigned VectorW = 22;
  localparam int unsigned AngleW = 24;
  localparam int unsigned ResidualW = 22;
  localparam int unsigned GuardBits = 4;
  localparam logic signed [VectorW-1:0] StartX = VectorW'(636751);

  typedef struct packed {
    logic signed [VectorW-1:0] x;
    logic signed [VectorW-1:0] y;
    logic signed [AngleW-1:0]  z;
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

  // Rotate towards zero residual angle
  function automatic vector_t rotate(input vector_t value, input int unsigned step);
    vector_t result;
    if (!value.z[AngleW-1]) begin
      result.x = value.x - (value.y >>> step);
      result.y = value.y + (value.x >>> step);
      result.z = value.z - micro_angle(step);
    end else begin
      result.x = value.x + (value.y >>> step);
      result.y = value.y - (value.x >>> step);
      result.z = value.z + micro_angle(step);
    end
    return result;
  endfunction

  // Round half away from zero to the output unit
  function automatic logic signed [CisW-1:0] round_out(input logic signed [VectorW-1:0] value);
    logic signed [VectorW-1:0] biased;
    biased = value + VectorW'(1 << (GuardBits - 1)) - ((value < 0) ? VectorW'(1) : VectorW'(0));
    return CisW'(biased >>> GuardBits);
  endfunction

  // Split the phase into a quarter turn and a residual of at most 45 degrees
  vector_t start;
  logic [1:0] start_quadrant;

  always_comb begin
    start_quadrant = phase_i[NcoW-1-:2] + {1'b0, phase_i[NcoW-3]};
    start.x = StartX;
    start.y = '0;
    start.z = AngleW'(signed'(phase_i[NcoW-3-:ResidualW]));
  end

  // Two micro-rotations per stage
  logic [Stages-1:0] valid_q;
  vector_t vector_q[Stages];
  logic [1:0] quadrant_q[Stages];

  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    vector_t stage_in;
    logic [1:0] quadrant_in;
    logic valid_in;

    if (stage == 0) begin : g_first
      assign stage_in = start;
      assign quadrant_in = start_quadrant;
      assign valid_in = valid_i;
    end else begin : g_next
      assign stage_in = vector_q[stage-1];
      assign quadrant_in = quadrant_q[stage-1];
      assign valid_in = valid_q[stage-1];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[stage] <= 1'b0;
        vector_q[stage] <= '0;
        quadrant_q[stage] <= '0;
      end else begin
        valid_q[stage] <= valid_in;
        if (valid_in) begin
          vector_q[stage]   <= rotate(rotate(stage_in, 2 * stage), 2 * stage + 1);
          quadrant_q[stage] <= quadrant_in;
        end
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
      cos_o   <= '0;
      sin_o   <= '0;
    end else begin
      valid_o <= valid_q[Stages-1];
      if (valid_q[Stages-1]) begin
        unique case (quadrant_q[Stages-1])
          2'd0: begin
            cos_o <= cos_rounded;
            sin_o <= sin_rounded;
          end
          2'd1: begin
            cos_o <= -sin_rounded;
            sin_o <= cos_rounded;
          end
          2'd2: begin
            cos_o <= -cos_rounded;
            sin_o <= -sin_rounded;
          end
          default: begin
            cos_o <= sin_rounded;
            sin_o <= -cos_rounded;
          end
        endcase
      end
    end
  end

  // Check the residual angle and the output range
  `BUL_ASSERT(
      ResidualConverged,
      valid_q[Stages-1] |-> (vector_q[Stages-1].z < AngleW'(200) && vector_q[Stages-1].z > -AngleW'(200)),
      clk_i, rst_ni)
  `BUL_ASSERT(
      OutputInRange,
      valid_o |-> (cos_o <= CisW'(65600) && cos_o >= -CisW'(65600) && sin_o <= CisW'(65600) && sin_o >= -CisW'(65600)),
      clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)

endmodule
