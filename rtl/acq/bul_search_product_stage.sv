// Inverse frame products ahead of the feed

module bul_search_product_stage
  import bul_pkg::*;
#(
    localparam int unsigned NumBanks = 2,
    localparam int unsigned BitsW = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // frame to form
    input  logic                      start_i,
    input  logic                      start_spectrum_bank_i,
    input  logic                      start_code_bank_i,
    input  logic signed [        5:0] start_rotate_i,
    input  logic                      start_product_bank_i,
    output logic                      busy_o,
    output logic                      done_o,
    output logic        [        3:0] done_mag_bits_o,
    output logic signed [FftExpW-1:0] done_exponent_o,

    // bank state
    input logic [NumBanks-1:0][BitsW-1:0] spectrum_bits_i,
    input logic signed [NumBanks-1:0][FftExpW-1:0] spectrum_exponent_i,
    input logic [NumBanks-1:0][BitsW-1:0] code_bits_i,
    input logic signed [NumBanks-1:0][FftExpW-1:0] code_exponent_i,

    // spectrum and code store read ports
    output logic                      spectrum_read_o,
    output logic                      spectrum_bank_o,
    output logic      [FftIndexW-1:0] spectrum_index_o,
    input  fft_cplx_t                 spectrum_data_i,
    output logic                      code_read_o,
    output logic                      code_bank_o,
    output logic      [FftIndexW-1:0] code_index_o,
    input  fft_cplx_t                 code_data_i,

    // product store write port
    output logic                      product_write_o,
    output logic                      product_bank_o,
    output logic      [FftIndexW-1:0] product_index_o,
    output fft_cplx_t                 product_data_o
);

  `include "bul_assert.svh"

  localparam int unsigned ProductW = 2 * FftW;
  localparam int unsigned WideW = ProductW + 1;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned SliceW = 4;
  localparam int unsigned NumSlices = FftW / SliceW;
  localparam int unsigned PartialW = FftW + SliceW + 1;
  localparam int unsigned PairW = PartialW + SliceW;
  localparam int unsigned MagW = FftW;
  localparam int unsigned Stages = 10;
  localparam logic [FftIndexW-1:0] LastIndex = '1;
  localparam logic [BitsW-1:0] StoredBits = 5'd14;
  localparam logic signed [WideW-1:0] StoredLimit = WideW'(16384);

  typedef logic signed [NumSlices-1:0][PartialW-1:0] partial_t;

  typedef struct packed {
    logic signed [PairW-1:0] high;
    logic signed [PairW-1:0] low;
  } pair_t;

  // Sequencer
  logic reading_q;
  logic [FftIndexW-1:0] index_q;
  logic spectrum_bank_q;
  logic code_bank_q;
  logic signed [5:0] rotate_q;
  logic product_bank_q;
  logic [ShiftW-1:0] shift_q;
  logic signed [FftExpW-1:0] exponent_q;
  logic [BitsW-1:0] product_bits;
  logic [ShiftW-1:0] product_shift;

  // Pipeline, stage s holds the sample read s clocks earlier
  logic [Stages:1] valid_q;
  logic [Stages:1] last_q;
  logic [FftIndexW-1:0] index_pipe_q[Stages:1];
  fft_cplx_t spectrum_q3;
  fft_cplx_t code_q3;
  partial_t rr_partial_q;
  partial_t ii_partial_q;
  partial_t ri_partial_q;
  partial_t ir_partial_q;
  pair_t rr_pair_q;
  pair_t ii_pair_q;
  pair_t ri_pair_q;
  pair_t ir_pair_q;
  logic signed [ProductW-1:0] rr_q;
  logic signed [ProductW-1:0] ii_q;
  logic signed [ProductW-1:0] ri_q;
  logic signed [ProductW-1:0] ir_q;
  logic signed [WideW-1:0] product_re_q;
  logic signed [WideW-1:0] product_im_q;
  logic signed [WideW-1:0] rounded_re_q;
  logic signed [WideW-1:0] rounded_im_q;
  logic [MagW-1:0] magnitude_q;
  logic [MagW-1:0] largest_q;

  function automatic logic [BitsW-1:0] bit_count(input logic [MagW-1:0] value);
    logic [BitsW-1:0] count;
    count = '0;
    for (int i = 0; i < MagW; i++) begin
      if (value[i]) begin
        count = BitsW'(i + 1);
      end
    end
    return count;
  endfunction

  // Split b into 4-bit slices, unsigned below the signed top slice
  function automatic partial_t partial_products(input logic signed [FftW-1:0] a,
                                                input logic signed [FftW-1:0] b);
    partial_t partial;
    for (int s = 0; s < NumSlices - 1; s++) begin
      partial[s] = PartialW'(a * $signed({1'b0, b[s*SliceW+:SliceW]}));
    end
    partial[NumSlices-1] = PartialW'(a * $signed(b[FftW-1-:SliceW]));
    return partial;
  endfunction

  // Slices of a packed array read back unsigned, so sign them again
  function automatic pair_t join_slices(input partial_t partial);
    return
    '{
        high: (PairW'($signed(partial[3])) <<< SliceW) + PairW'($signed(partial[2])),
        low: (PairW'($signed(partial[1])) <<< SliceW) + PairW'($signed(partial[0]))
    }
    ;
  endfunction

  function automatic logic signed [ProductW-1:0] join_pairs(input pair_t pair);
    return (ProductW'(pair.high) <<< (2 * SliceW)) + ProductW'(pair.low);
  endfunction

  function automatic logic signed [WideW-1:0] round_shift(input logic signed [WideW-1:0] value,
                                                          input logic [ShiftW-1:0] shift);
    logic signed [WideW:0] biased;
    if (shift == '0) begin
      return value;
    end
    biased = (WideW + 1)'(value) + ((WideW + 1)'(1) <<< (shift - 1'b1));
    return WideW'(biased >>> shift);
  endfunction

  function automatic logic [MagW-1:0] larger(input logic [MagW-1:0] a, input logic [MagW-1:0] b);
    return a > b ? a : b;
  endfunction

  function automatic logic [MagW-1:0] magnitude(input logic signed [WideW-1:0] value);
    return value[WideW-1] ? MagW'(-value) : MagW'(value);
  endfunction

  // Round the products to 14 bits of the bound from the stored maxima
  assign product_bits = spectrum_bits_i[start_spectrum_bank_i] +
      code_bits_i[start_code_bank_i] + 1'b1;
  assign product_shift = product_bits > StoredBits ? ShiftW'(product_bits - StoredBits) : '0;

  // Read one sample of each store per clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
      index_q <= '0;
      spectrum_bank_q <= 1'b0;
      code_bank_q <= 1'b0;
      rotate_q <= '0;
      product_bank_q <= 1'b0;
      shift_q <= '0;
      exponent_q <= '0;
    end else if (clear_i) begin
      reading_q <= 1'b0;
    end else if (start_i) begin
      reading_q <= 1'b1;
      index_q <= '0;
      spectrum_bank_q <= start_spectrum_bank_i;
      code_bank_q <= start_code_bank_i;
      rotate_q <= start_rotate_i;
      product_bank_q <= start_product_bank_i;
      shift_q <= product_shift;
      exponent_q <= spectrum_exponent_i[start_spectrum_bank_i] +
          code_exponent_i[start_code_bank_i] + FftExpW'(product_shift);
    end else if (reading_q) begin
      index_q <= index_q + 1'b1;
      if (index_q == LastIndex) begin
        reading_q <= 1'b0;
      end
    end
  end

  assign spectrum_read_o = reading_q;
  assign spectrum_bank_o = spectrum_bank_q;
  assign spectrum_index_o = index_q - FftIndexW'(rotate_q);
  assign code_read_o = reading_q;
  assign code_bank_o = code_bank_q;
  assign code_index_o = index_q;

  // Carry the control along the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      last_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], reading_q};
      last_q  <= {last_q[Stages-1:1], reading_q && index_q == LastIndex};
    end
  end

  always_ff @(posedge clk_i) begin
    index_pipe_q[1] <= index_q;
    for (int s = 2; s <= Stages; s++) begin
      index_pipe_q[s] <= index_pipe_q[s-1];
    end
  end

  // Stage 3: register the store outputs
  always_ff @(posedge clk_i) begin
    spectrum_q3 <= spectrum_data_i;
    code_q3 <= code_data_i;
  end

  // Stage 4: sixteen partial products
  always_ff @(posedge clk_i) begin
    rr_partial_q <= partial_products(spectrum_q3.re, code_q3.re);
    ii_partial_q <= partial_products(spectrum_q3.im, code_q3.im);
    ri_partial_q <= partial_products(spectrum_q3.re, code_q3.im);
    ir_partial_q <= partial_products(spectrum_q3.im, code_q3.re);
  end

  // Stage 5: slice pairs
  always_ff @(posedge clk_i) begin
    rr_pair_q <= join_slices(rr_partial_q);
    ii_pair_q <= join_slices(ii_partial_q);
    ri_pair_q <= join_slices(ri_partial_q);
    ir_pair_q <= join_slices(ir_partial_q);
  end

  // Stage 6: four products
  always_ff @(posedge clk_i) begin
    rr_q <= join_pairs(rr_pair_q);
    ii_q <= join_pairs(ii_pair_q);
    ri_q <= join_pairs(ri_pair_q);
    ir_q <= join_pairs(ir_pair_q);
  end

  // Stage 7: sums
  always_ff @(posedge clk_i) begin
    product_re_q <= WideW'(rr_q) - WideW'(ii_q);
    product_im_q <= WideW'(ri_q) + WideW'(ir_q);
  end

  // Stage 8: round by the frame shift
  always_ff @(posedge clk_i) begin
    rounded_re_q <= round_shift(product_re_q, shift_q);
    rounded_im_q <= round_shift(product_im_q, shift_q);
  end

  assign product_write_o = valid_q[8];
  assign product_bank_o = product_bank_q;
  assign product_index_o = index_pipe_q[8];
  assign product_data_o.re = rounded_re_q[FftW-1:0];
  assign product_data_o.im = rounded_im_q[FftW-1:0];

  // Stages 9 and 10: largest component of the frame
  always_ff @(posedge clk_i) begin
    magnitude_q <= larger(magnitude(rounded_re_q), magnitude(rounded_im_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      largest_q <= '0;
    end else if (start_i) begin
      largest_q <= '0;
    end else if (valid_q[9]) begin
      largest_q <= larger(largest_q, magnitude_q);
    end
  end

  // Offer the tag once the last product is in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      done_mag_bits_o <= '0;
      done_exponent_o <= '0;
    end else begin
      done_o <= last_q[Stages] && !clear_i;
      if (last_q[Stages]) begin
        done_mag_bits_o <= 4'(bit_count(largest_q));
        done_exponent_o <= exponent_q;
      end
    end
  end

  assign busy_o = reading_q || valid_q != '0 || done_o;

  `BUL_ASSERT(StartWhenIdle, !start_i || !busy_o, clk_i, rst_ni)
  `BUL_ASSERT(
      ProductWithinBound,
      !valid_q[8] || (rounded_re_q <= StoredLimit && rounded_re_q >= -StoredLimit && rounded_im_q <= StoredLimit && rounded_im_q >= -StoredLimit),
      clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)

endmodule
