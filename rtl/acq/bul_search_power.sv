// Scaled power of the inverse output

module bul_search_power
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input logic                         valid_i,
    input fft_cplx_t                    data_i,
    input logic signed  [  FftExpW-1:0] exponent_i,
    input power_scale_t                 scale_i,
    input logic         [FftIndexW-1:0] index_i,
    input logic                         last_i,
    input dp_op_t                       op_i,

    output logic        nca_valid_o,
    output nca_sample_t nca_sample_o,

    output logic     done_valid_o,
    output dp_done_t done_o,
    output logic     busy_o
);

  `include "bul_assert.svh"

  localparam int unsigned Stages = 6;
  localparam int unsigned SquareW = 2 * FftW - 1;
  localparam int unsigned PowerW = 2 * FftW;
  localparam int unsigned HalfW = FftW / 2;
  localparam int unsigned PartialW = FftW + HalfW;
  localparam int unsigned ProductW = PowerW + PowerMultW;
  localparam int unsigned ProductHalfW = FftW + PowerMultW;
  localparam int unsigned ShiftW = FftExpW + 2;
  // Twice the power plus the rounding bit, and one bit to detect overflow
  localparam int unsigned DoubleW = NcaW + 2;
  localparam logic signed [ShiftW-1:0] LastRightShift = ShiftW'(ProductW);
  localparam logic signed [ShiftW-1:0] LastLeftShift = ShiftW'(DoubleW);

  typedef struct packed {
    logic [BinSlotW-1:0] bin_slot;
    logic [CellW-1:0] code_cell;
    logic first_block;
    logic last_block;
    logic frame_last;
    power_scale_t tag_scale;
    logic [GenW-1:0] tag_generation;
    dp_done_t done;
  } info_t;

  logic [Stages:1] valid_q;
  info_t [Stages:1] info_q;
  logic signed [PartialW-1:0] re_high_q;
  logic signed [PartialW-1:0] re_low_q;
  logic signed [PartialW-1:0] im_high_q;
  logic signed [PartialW-1:0] im_low_q;
  logic [SquareW-1:0] re_square_q;
  logic [SquareW-1:0] im_square_q;
  logic [PowerW-1:0] power_q3;
  logic [ProductHalfW-1:0] product_low_q4;
  logic [ProductHalfW-1:0] product_high_q4;
  logic [ProductW-1:0] product_q5;
  logic signed [ShiftW-1:0] shift_q[1:5];
  logic [PowerMultW-1:0] mult_q[1:3];
  logic [DoubleW-1:0] double_q6;
  logic overflow_q6;
  info_t info_d;
  logic [ProductW-1:0] right_value;
  logic [ProductW+DoubleW-1:0] left_value;
  logic [DoubleW-1:0] double_value;
  logic overflow;
  logic [DoubleW-1:0] rounded;
  logic clipped;
  logic frame_done_q;
  dp_done_t frame_done_info_q;

  // Split value as high * 2^8 + low with a signed high and an unsigned low byte
  function automatic logic signed [PartialW-1:0] high_partial(input logic signed [FftW-1:0] value);
    logic signed [HalfW-1:0] high;
    high = value[FftW-1:HalfW];
    return PartialW'(value * high);
  endfunction

  function automatic logic signed [PartialW-1:0] low_partial(input logic signed [FftW-1:0] value);
    logic signed [HalfW:0] low;
    low = {1'b0, value[HalfW-1:0]};
    return PartialW'(value * low);
  endfunction

  function automatic logic [SquareW-1:0] join_partials(input logic signed [PartialW-1:0] high,
                                                       input logic signed [PartialW-1:0] low);
    return (SquareW'(high) << HalfW) + SquareW'(low);
  endfunction

  // Unused operation fields
  logic unused_fields;
  assign unused_fields = ^op_i;

  always_comb begin
    info_d.bin_slot = op_i.bin_slot;
    info_d.code_cell = index_i + op_i.cell_offset;
    info_d.first_block = op_i.first_block;
    info_d.last_block = op_i.last_block;
    info_d.frame_last = last_i;
    info_d.tag_scale = op_i.power_scale;
    info_d.tag_generation = op_i.generation;
    info_d.done = '{
        kind: op_i.kind,
        sum_bank: op_i.sum_bank,
        spectrum_bank: op_i.spectrum_bank,
        code_bank: op_i.code_bank
    };
  end

  // Stage 1: partial products and the right shift r = shift - 2e
  always_ff @(posedge clk_i) begin
    re_high_q  <= high_partial(data_i.re);
    re_low_q   <= low_partial(data_i.re);
    im_high_q  <= high_partial(data_i.im);
    im_low_q   <= low_partial(data_i.im);
    shift_q[1] <= ShiftW'(scale_i.shift) - (ShiftW'(exponent_i) <<< 1);
    mult_q[1]  <= scale_i.mult;
    info_q[1]  <= info_d;
  end

  // Stage 2: squares
  always_ff @(posedge clk_i) begin
    re_square_q <= join_partials(re_high_q, re_low_q);
    im_square_q <= join_partials(im_high_q, im_low_q);
    shift_q[2]  <= shift_q[1];
    mult_q[2]   <= mult_q[1];
    info_q[2]   <= info_q[1];
  end

  // Stage 3: power
  always_ff @(posedge clk_i) begin
    power_q3   <= PowerW'(re_square_q) + PowerW'(im_square_q);
    shift_q[3] <= shift_q[2];
    mult_q[3]  <= mult_q[2];
    info_q[3]  <= info_q[2];
  end

  // Stage 4: power times the multiplier in two halves
  always_ff @(posedge clk_i) begin
    product_low_q4 <= ProductHalfW'(power_q3[FftW-1:0]) * ProductHalfW'(mult_q[3]);
    product_high_q4 <= ProductHalfW'(power_q3[PowerW-1:FftW]) * ProductHalfW'(mult_q[3]);
    shift_q[4] <= shift_q[3];
    info_q[4] <= info_q[3];
  end

  // Stage 5: join the halves
  always_ff @(posedge clk_i) begin
    product_q5 <= (ProductW'(product_high_q4) << FftW) + ProductW'(product_low_q4);
    shift_q[5] <= shift_q[4];
    info_q[5]  <= info_q[4];
  end

  // Stage 6: shift to twice the power, that is right by r - 1 or left by 1 - r
  assign right_value = product_q5 >> (shift_q[5] - 10'sd1);
  assign left_value  = (ProductW + DoubleW)'(product_q5) << (10'sd1 - shift_q[5]);

  always_comb begin
    double_value = '0;
    overflow = 1'b0;
    if (shift_q[5] > LastRightShift) begin
      double_value = '0;
    end else if (shift_q[5] > 10'sd0) begin
      double_value = right_value[DoubleW-1:0];
      overflow = right_value[ProductW-1:DoubleW] != '0;
    end else if (shift_q[5] > -LastLeftShift) begin
      double_value = left_value[DoubleW-1:0];
      overflow = left_value[ProductW+DoubleW-1:DoubleW] != '0;
    end else begin
      overflow = product_q5 != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    double_q6   <= double_value;
    overflow_q6 <= overflow;
    info_q[6]   <= info_q[5];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (abort_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  // Stage 7: round half up and clip to 24 bits into the output register
  assign rounded = DoubleW'(((DoubleW + 1)'(double_q6) + (DoubleW + 1)'(1)) >> 1);
  assign clipped = overflow_q6 || rounded[DoubleW-1:NcaW] != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nca_valid_o <= 1'b0;
    end else if (abort_i) begin
      nca_valid_o <= 1'b0;
    end else begin
      nca_valid_o <= valid_q[Stages];
    end
  end

  always_ff @(posedge clk_i) begin
    nca_sample_o.bin_slot <= info_q[Stages].bin_slot;
    nca_sample_o.code_cell <= info_q[Stages].code_cell;
    nca_sample_o.first_block <= info_q[Stages].first_block;
    nca_sample_o.last_block <= info_q[Stages].last_block;
    nca_sample_o.frame_last <= info_q[Stages].frame_last;
    nca_sample_o.power_scale <= info_q[Stages].tag_scale;
    nca_sample_o.generation <= info_q[Stages].tag_generation;
    nca_sample_o.clipped <= clipped;
    if (clipped) begin
      nca_sample_o.power <= '1;
    end else begin
      nca_sample_o.power <= rounded[NcaW-1:0];
    end
  end

  // Report the frame in the clock after its last sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_done_q <= 1'b0;
      frame_done_info_q <= '0;
      done_valid_o <= 1'b0;
      done_o <= '0;
    end else if (abort_i) begin
      frame_done_q <= 1'b0;
      done_valid_o <= 1'b0;
    end else begin
      frame_done_q <= valid_q[Stages] && info_q[Stages].frame_last;
      frame_done_info_q <= info_q[Stages].done;
      done_valid_o <= frame_done_q;
      done_o <= frame_done_info_q;
    end
  end

  assign busy_o = valid_q != '0 || nca_valid_o || frame_done_q || done_valid_o;

  `BUL_ASSERT_KNOWN(NcaValidKnown, nca_valid_o, clk_i, rst_ni)
  `BUL_ASSERT(PowerFitsSquare, !valid_q[3] || power_q3[PowerW-1] == 1'b0, clk_i, rst_ni)
  `BUL_ASSERT(ProductFits, !valid_q[5] || product_q5[ProductW-1] == 1'b0, clk_i, rst_ni)

endmodule
