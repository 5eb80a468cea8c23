// FFT twiddle multiplier

`include "bul_assert.svh"

module bul_fft_twiddle
  import bul_pkg::*;
#(
    parameter int unsigned BlockLog2 = 11,
    localparam int unsigned CountW = FftIndexW
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    input  logic                   in_first_i,
    input  logic      [CountW-1:0] in_pos_i,
    input  fft_cplx_t              in_data_i,
    output logic                   out_valid_o,
    output logic                   out_first_o,
    output logic      [CountW-1:0] out_pos_o,
    output fft_cplx_t              out_data_o
);

  localparam int unsigned Latency = 8;
  localparam int unsigned LookupStages = 4;
  localparam int unsigned QuarterW = BlockLog2 - 2;
  localparam int unsigned ExpW = FftIndexW;
  localparam int unsigned IndexW = 9;
  localparam int unsigned ProductW = 2 * FftW;
  localparam int unsigned SplitW = FftW / 2;
  localparam int unsigned HighW = FftW + SplitW;
  localparam int unsigned LowW = FftW + SplitW + 1;
  localparam int unsigned RoundShift = FftW;
  localparam int unsigned RoundedW = ProductW - RoundShift + 1;
  localparam logic [IndexW-1:0] OctantEntries = IndexW'(FftPoints / 8);
  localparam logic [IndexW:0] QuadrantSize = (IndexW + 1)'(FftPoints / 4);
  localparam logic signed [RoundedW-1:0] MaxValue = RoundedW'(2 ** (FftW - 1) - 1);
  localparam logic signed [RoundedW-1:0] MinValue = -RoundedW'(2 ** (FftW - 1));

  logic k1;
  logic k2;
  logic [QuarterW-1:0] n3;
  logic [ExpW-1:0] exponent_d;
  logic [ExpW-1:0] exponent_q;
  logic [1:0] quadrant;
  logic [IndexW-1:0] rest;
  logic mirror;
  logic [IndexW-1:0] index_q;
  logic [1:0] quadrant_q[2];
  logic mirror_q[2];
  logic signed [FftW-1:0] table_cos;
  logic signed [FftW-1:0] table_sin;
  logic signed [FftW-1:0] octant_cos;
  logic signed [FftW-1:0] octant_sin;
  logic signed [FftW-1:0] cos_q;
  logic signed [FftW-1:0] sin_q;
  fft_cplx_t data_q[LookupStages];
  logic signed [SplitW-1:0] cos_high;
  logic signed [SplitW-1:0] sin_high;
  logic signed [SplitW:0] cos_low;
  logic signed [SplitW:0] sin_low;
  logic signed [HighW-1:0] re_cos_high_q;
  logic signed [HighW-1:0] im_sin_high_q;
  logic signed [HighW-1:0] im_cos_high_q;
  logic signed [HighW-1:0] re_sin_high_q;
  logic signed [LowW-1:0] re_cos_low_q;
  logic signed [LowW-1:0] im_sin_low_q;
  logic signed [LowW-1:0] im_cos_low_q;
  logic signed [LowW-1:0] re_sin_low_q;
  logic signed [HighW:0] high_re_q;
  logic signed [HighW:0] high_im_q;
  logic signed [LowW:0] low_re_q;
  logic signed [LowW:0] low_im_q;
  logic signed [ProductW-1:0] sum_re_q;
  logic signed [ProductW-1:0] sum_im_q;
  logic signed [RoundedW-1:0] rounded_re;
  logic signed [RoundedW-1:0] rounded_im;
  fft_cplx_t out_data_q;
  logic clip;
  logic [Latency-1:0] valid_q;
  logic [Latency-1:0] first_q;
  logic [CountW-1:0] pos_q[Latency];

  // Round by 2^16 with ties to even
  function automatic logic signed [RoundedW-1:0] round_product(logic signed [ProductW-1:0] value);
    logic carry;
    carry = value[RoundShift-1] && ((value[RoundShift-2:0] != '0) || value[RoundShift]);
    return RoundedW'($signed(value[ProductW-1:RoundShift])) + $signed(RoundedW'(carry));
  endfunction

  function automatic logic signed [FftW-1:0] saturate(logic signed [RoundedW-1:0] value);
    if (value > MaxValue) begin
      return FftW'(MaxValue);
    end else if (value < MinValue) begin
      return FftW'(MinValue);
    end
    return FftW'(value);
  endfunction

  // Exponent n3 * (k1 + 2 k2) in steps of W_2048
  assign k1 = in_pos_i[BlockLog2-1];
  assign k2 = in_pos_i[BlockLog2-2];
  assign n3 = in_pos_i[QuarterW-1:0];
  assign exponent_d = (ExpW'(k1 ? n3 : '0) + ExpW'(k2 ? {n3, 1'b0} : '0)) << (FftIndexW - BlockLog2);

  always_ff @(posedge clk_i) begin
    exponent_q <= exponent_d;
  end

  // Fold the exponent onto the first octant
  assign quadrant = exponent_q[ExpW-1:ExpW-2];
  assign rest = exponent_q[IndexW-1:0];
  assign mirror = rest > OctantEntries;

  always_ff @(posedge clk_i) begin
    index_q <= mirror ? IndexW'(QuadrantSize - (IndexW + 1)'(rest)) : rest;
    quadrant_q[0] <= quadrant;
    mirror_q[0] <= mirror;
    quadrant_q[1] <= quadrant_q[0];
    mirror_q[1] <= mirror_q[0];
  end

  bul_fft_twiddle_rom u_rom (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .index_i(index_q),
      .cos_o  (table_cos),
      .sin_o  (table_sin)
  );

  // Unfold to the quadrant
  assign octant_cos = mirror_q[1] ? table_sin : table_cos;
  assign octant_sin = mirror_q[1] ? table_cos : table_sin;

  always_ff @(posedge clk_i) begin
    unique case (quadrant_q[1])
      2'd0: begin
        cos_q <= octant_cos;
        sin_q <= octant_sin;
      end
      2'd1: begin
        cos_q <= -octant_sin;
        sin_q <= octant_cos;
      end
      2'd2: begin
        cos_q <= -octant_cos;
        sin_q <= -octant_sin;
      end
      2'd3: begin
        cos_q <= octant_sin;
        sin_q <= -octant_cos;
      end
    endcase
  end

  // Hold the data until its twiddle is ready
  always_ff @(posedge clk_i) begin
    data_q[0] <= in_data_i;
    for (int unsigned stage = 1; stage < LookupStages; stage++) begin
      data_q[stage] <= data_q[stage-1];
    end
  end

  // Multiply by the signed high and unsigned low byte of each twiddle
  assign cos_high = $signed(cos_q[FftW-1:SplitW]);
  assign sin_high = $signed(sin_q[FftW-1:SplitW]);
  assign cos_low  = $signed({1'b0, cos_q[SplitW-1:0]});
  assign sin_low  = $signed({1'b0, sin_q[SplitW-1:0]});

  always_ff @(posedge clk_i) begin
    re_cos_high_q <= HighW'(data_q[LookupStages-1].re) * HighW'(cos_high);
    im_sin_high_q <= HighW'(data_q[LookupStages-1].im) * HighW'(sin_high);
    im_cos_high_q <= HighW'(data_q[LookupStages-1].im) * HighW'(cos_high);
    re_sin_high_q <= HighW'(data_q[LookupStages-1].re) * HighW'(sin_high);
    re_cos_low_q  <= LowW'(data_q[LookupStages-1].re) * LowW'(cos_low);
    im_sin_low_q  <= LowW'(data_q[LookupStages-1].im) * LowW'(sin_low);
    im_cos_low_q  <= LowW'(data_q[LookupStages-1].im) * LowW'(cos_low);
    re_sin_low_q  <= LowW'(data_q[LookupStages-1].re) * LowW'(sin_low);
  end

  // Add the partial products of equal weight
  always_ff @(posedge clk_i) begin
    high_re_q <= re_cos_high_q + im_sin_high_q;
    high_im_q <= im_cos_high_q - re_sin_high_q;
    low_re_q  <= re_cos_low_q + im_sin_low_q;
    low_im_q  <= im_cos_low_q - re_sin_low_q;
  end

  // Join the two weights
  always_ff @(posedge clk_i) begin
    sum_re_q <= (ProductW'(high_re_q) <<< SplitW) + ProductW'(low_re_q);
    sum_im_q <= (ProductW'(high_im_q) <<< SplitW) + ProductW'(low_im_q);
  end

  // Round, halve and saturate
  assign rounded_re = round_product(sum_re_q);
  assign rounded_im = round_product(sum_im_q);
  assign clip = valid_q[Latency-2] && (rounded_re > MaxValue || rounded_re < MinValue ||
                                       rounded_im > MaxValue || rounded_im < MinValue);

  always_ff @(posedge clk_i) begin
    out_data_q.re <= saturate(rounded_re);
    out_data_q.im <= saturate(rounded_im);
  end

  // Carry the frame timing along
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      pos_q   <= '{default: '0};
    end else begin
      valid_q  <= {valid_q[Latency-2:0], in_valid_i};
      first_q  <= {first_q[Latency-2:0], in_valid_i && in_first_i};
      pos_q[0] <= in_pos_i;
      for (int unsigned stage = 1; stage < Latency; stage++) begin
        pos_q[stage] <= pos_q[stage-1];
      end
    end
  end

  assign out_valid_o = valid_q[Latency-1];
  assign out_first_o = first_q[Latency-1];
  assign out_pos_o   = pos_q[Latency-1];
  assign out_data_o  = out_data_q;

  `BUL_ASSERT(NoClip, !clip, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(OutValidKnown, valid_q, clk_i, rst_ni)

endmodule
