// Power of the inverse output on the common scale

module bul_search_power
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input logic                        valid_i,
    input fft_cplx_t                   data_i,
    input logic signed [  FftExpW-1:0] exponent_i,
    input logic        [FftIndexW-1:0] index_i,
    input logic                        last_i,
    input dp_op_t                      op_i,

    output logic        nca_valid_o,
    output nca_sample_t nca_sample_o,

    output logic     done_valid_o,
    output dp_done_t done_o,
    output logic     busy_o
);

  `include "bul_assert.svh"

  localparam int unsigned SquareW = 2 * FftW - 1;
  localparam int unsigned PowerW = 2 * FftW;
  localparam int unsigned HalfW = FftW / 2;
  localparam int unsigned PartialW = FftW + HalfW;
  localparam int unsigned ShiftW = FftExpW + 2;
  localparam logic signed [FftExpW+1:0] CommonShift = 10'sd42;
  localparam logic signed [FftExpW+1:0] MaxRightShift = 10'sd32;
  localparam logic signed [FftExpW+1:0] MaxLeftShift = 10'sd24;

  typedef struct packed {
    logic [BinSlotW-1:0] bin_slot;
    logic [CellW-1:0] code_cell;
    logic first_block;
    logic last_block;
    logic frame_last;
    dp_done_t done;
  } info_t;

  logic [4:1] valid_q;
  info_t [4:1] info_q;
  logic signed [PartialW-1:0] re_high_q;
  logic signed [PartialW-1:0] re_low_q;
  logic signed [PartialW-1:0] im_high_q;
  logic signed [PartialW-1:0] im_low_q;
  logic [SquareW-1:0] re_square_q;
  logic [SquareW-1:0] im_square_q;
  logic signed [ShiftW-1:0] shift_q1;
  logic signed [ShiftW-1:0] shift_q2;
  logic signed [ShiftW-1:0] shift_q3;
  logic [PowerW-1:0] power_q3;
  logic [PowerW:0] scaled_q4;
  logic saturate_q4;
  info_t info_d;
  logic [PowerW:0] scaled;
  logic saturate;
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
    info_d.done = '{
        kind: op_i.kind,
        sum_bank: op_i.sum_bank,
        spectrum_bank: op_i.spectrum_bank,
        code_bank: op_i.code_bank
    };
  end

  // Stage 1: partial products and the right shift 42 - 2e
  always_ff @(posedge clk_i) begin
    re_high_q <= high_partial(data_i.re);
    re_low_q  <= low_partial(data_i.re);
    im_high_q <= high_partial(data_i.im);
    im_low_q  <= low_partial(data_i.im);
    shift_q1  <= CommonShift - (ShiftW'(exponent_i) <<< 1);
    info_q[1] <= info_d;
  end

  // Stage 2: squares
  always_ff @(posedge clk_i) begin
    re_square_q <= join_partials(re_high_q, re_low_q);
    im_square_q <= join_partials(im_high_q, im_low_q);
    shift_q2 <= shift_q1;
    info_q[2] <= info_q[1];
  end

  // Stage 3: sum
  always_ff @(posedge clk_i) begin
    power_q3  <= PowerW'(re_square_q) + PowerW'(im_square_q);
    shift_q3  <= shift_q2;
    info_q[3] <= info_q[2];
  end

  // Stage 4: round half up, or shift left and saturate
  always_comb begin
    saturate = 1'b0;
    scaled   = '0;
    if (shift_q3 > MaxRightShift) begin
      scaled = '0;
    end else if (shift_q3 > 10'sd0) begin
      scaled = ((PowerW + 1)'(power_q3) + ((PowerW + 1)'(1) << (shift_q3 - 10'sd1))) >> shift_q3;
    end else if (shift_q3 > -MaxLeftShift) begin
      scaled   = (PowerW + 1)'(power_q3) << (-shift_q3);
      saturate = (power_q3 >> (MaxLeftShift + shift_q3)) != '0;
    end else begin
      saturate = power_q3 != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    scaled_q4   <= scaled;
    saturate_q4 <= saturate;
    info_q[4]   <= info_q[3];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (abort_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:1], valid_i};
    end
  end

  // Stage 5: saturate to 24 bits into the output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nca_valid_o <= 1'b0;
    end else if (abort_i) begin
      nca_valid_o <= 1'b0;
    end else begin
      nca_valid_o <= valid_q[4];
    end
  end

  always_ff @(posedge clk_i) begin
    nca_sample_o.bin_slot <= info_q[4].bin_slot;
    nca_sample_o.code_cell <= info_q[4].code_cell;
    nca_sample_o.first_block <= info_q[4].first_block;
    nca_sample_o.last_block <= info_q[4].last_block;
    nca_sample_o.frame_last <= info_q[4].frame_last;
    if (saturate_q4 || scaled_q4[PowerW:NcaW] != '0) begin
      nca_sample_o.power <= '1;
    end else begin
      nca_sample_o.power <= scaled_q4[NcaW-1:0];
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
      frame_done_q <= valid_q[4] && info_q[4].frame_last;
      frame_done_info_q <= info_q[4].done;
      done_valid_o <= frame_done_q;
      done_o <= frame_done_info_q;
    end
  end

  assign busy_o = valid_q != '0 || nca_valid_o || frame_done_q || done_valid_o;

  `BUL_ASSERT_KNOWN(NcaValidKnown, nca_valid_o, clk_i, rst_ni)
  `BUL_ASSERT(PowerFitsSquare, !valid_q[3] || power_q3[PowerW-1] == 1'b0, clk_i, rst_ni)

endmodule
