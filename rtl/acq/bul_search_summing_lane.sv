// Summing lane mixer

module bul_search_summing_lane
  import bul_pkg::*;
#(
    localparam int unsigned MixW = 10
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   start_i,
    input logic signed [NcoW-1:0] freq_i,

    input logic        sample_valid_i,
    input acq_sample_t sample_i,
    input logic        negate_i,

    output logic signed [MixW-1:0] mix_re_o,
    output logic signed [MixW-1:0] mix_im_o
);

  `include "bul_assert.svh"

  localparam int unsigned TableW = 7;
  localparam int unsigned IndexW = 6;
  localparam int unsigned ComponentW = 3;
  localparam int unsigned ProductW = ComponentW + TableW;

  logic [NcoW-1:0] phase_q;
  logic [IndexW-1:0] index;
  logic signed [TableW-1:0] cos_value;
  logic signed [TableW-1:0] sin_value;

  logic signed [ComponentW-1:0] x_i_q;
  logic signed [ComponentW-1:0] x_q_q;
  logic signed [TableW-1:0] cos_q;
  logic signed [TableW-1:0] sin_q;
  logic negate_q;
  logic operands_valid_q;

  logic signed [ProductW-1:0] re_sum;
  logic signed [ProductW-1:0] im_sum;

  // Quarter-wave table of round(60 cos(2 pi p / 64))
  function automatic logic signed [TableW-1:0] quarter_cos(input logic [3:0] p, input logic top);
    logic [TableW-1:0] value;
    if (top) begin
      value = 7'd0;
    end else begin
      case (p)
        4'd0: value = 7'd60;
        4'd1: value = 7'd60;
        4'd2: value = 7'd59;
        4'd3: value = 7'd57;
        4'd4: value = 7'd55;
        4'd5: value = 7'd53;
        4'd6: value = 7'd50;
        4'd7: value = 7'd46;
        4'd8: value = 7'd42;
        4'd9: value = 7'd38;
        4'd10: value = 7'd33;
        4'd11: value = 7'd28;
        4'd12: value = 7'd23;
        4'd13: value = 7'd17;
        4'd14: value = 7'd12;
        default: value = 7'd6;
      endcase
    end
    return value;
  endfunction

  // Fold the index into the first quadrant
  function automatic logic signed [TableW-1:0] table_cos(input logic [IndexW-1:0] p);
    logic [IndexW-1:0] folded;
    logic negative;
    folded   = p;
    negative = 1'b0;
    if (p > 6'd32) begin
      folded = 6'd0 - p;
    end
    if (folded > 6'd16) begin
      folded   = 6'd32 - folded;
      negative = 1'b1;
    end
    return negative ? -quarter_cos(folded[3:0], folded[4]) : quarter_cos(folded[3:0], folded[4]);
  endfunction

  // Map sign and magnitude to +-1 and +-3
  function automatic logic signed [ComponentW-1:0] component_value(input acq_component_t c);
    logic signed [ComponentW-1:0] size;
    size = c.mag ? 3'sd3 : 3'sd1;
    return c.sign ? -size : size;
  endfunction

  assign index = phase_q[NcoW-1-:IndexW];
  assign cos_value = table_cos(index);
  assign sin_value = table_cos(index - 6'd16);

  // Advance the phase on every stream sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      operands_valid_q <= 1'b0;
    end else if (start_i) begin
      operands_valid_q <= 1'b0;
      phase_q <= '0;
    end else begin
      operands_valid_q <= sample_valid_i;
      if (sample_valid_i) begin
        phase_q <= phase_q + freq_i;
      end
    end
  end

  // Register the operands
  always_ff @(posedge clk_i) begin
    x_i_q <= component_value(sample_i.i);
    x_q_q <= component_value(sample_i.q);
    cos_q <= cos_value;
    sin_q <= sin_value;
    negate_q <= negate_i;
  end

  // Mix with c - js and apply the data sign
  assign re_sum = ProductW'(x_i_q) * ProductW'(cos_q) + ProductW'(x_q_q) * ProductW'(sin_q);
  assign im_sum = ProductW'(x_q_q) * ProductW'(cos_q) - ProductW'(x_i_q) * ProductW'(sin_q);

  always_ff @(posedge clk_i) begin
    mix_re_o <= MixW'(negate_q ? -re_sum : re_sum);
    mix_im_o <= MixW'(negate_q ? -im_sum : im_sum);
  end

  `BUL_ASSERT(
      MixInRange,
      !operands_valid_q || (re_sum <= 10'sd252 && re_sum >= -10'sd252 && im_sum <= 10'sd252 && im_sum >= -10'sd252),
      clk_i, rst_ni)

endmodule
