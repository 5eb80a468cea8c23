// 2,048-point radix-2^2 SDF FFT

`include "bul_assert.svh"

module bul_fft
  import bul_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      in_valid_i,
    input  logic                      in_first_i,
    input  fft_cplx_t                 in_data_i,
    input  fft_tag_t                  in_tag_i,
    output logic                      out_valid_o,
    output logic                      out_first_o,
    output logic                      out_last_o,
    output logic      [FftIndexW-1:0] out_index_o,
    output fft_cplx_t                 out_data_o,
    output fft_tag_t                  out_tag_o,
    output logic                      busy_o
);

  localparam int unsigned Stages = FftIndexW;
  localparam int unsigned CountW = FftIndexW;
  localparam int unsigned MagW = 4;
  localparam int unsigned TagDepth = 4;
  localparam int unsigned TagPtrW = $clog2(TagDepth);
  localparam int unsigned NormShift = FftW - 3;
  localparam int unsigned WideW = 2 * FftW;
  localparam int unsigned WideExpW = FftExpW + 2;
  localparam logic [CountW-1:0] LastPos = CountW'(FftPoints - 1);
  localparam logic [MagW-1:0] FullMag = MagW'(FftW - 1);
  localparam logic signed [WideW-1:0] MaxValue = 2 ** (FftW - 1) - 1;
  localparam logic signed [WideW-1:0] MinValue = -(2 ** (FftW - 1));
  localparam logic signed [WideExpW-1:0] MaxExp = WideExpW'(2 ** (FftExpW - 1) - 1);
  localparam logic signed [WideExpW-1:0] MinExp = -WideExpW'(2 ** (FftExpW - 1));
  localparam logic signed [WideExpW-1:0] ShiftBias = WideExpW'(3);

  // Stage chain signals, index 0 is the normalized input
  logic stage_valid[Stages+1];
  logic stage_first[Stages+1];
  logic [CountW-1:0] stage_pos[Stages+1];
  fft_cplx_t stage_data[Stages+1];

  logic in_valid_q;
  logic in_first_q;
  logic frame_start;
  logic [CountW-1:0] in_pos_q;
  fft_cplx_t in_data_q;
  logic frame_inverse_q;
  logic [MagW-1:0] frame_mag_q;
  logic frame_open;

  fft_cplx_t swapped;
  fft_cplx_t normalized;
  logic norm_valid_q;
  logic norm_first_q;
  logic [CountW-1:0] norm_pos_q;
  fft_cplx_t norm_data_q;

  fft_tag_t tag_q[TagDepth];
  logic [TagPtrW-1:0] tag_write_q;
  logic [TagPtrW-1:0] tag_read_q;
  logic [TagPtrW:0] tag_count_q;
  logic tag_push;
  logic tag_pop;
  fft_tag_t push_tag;
  fft_tag_t head_tag;
  logic signed [WideExpW-1:0] tag_exponent;
  logic signed [WideExpW-1:0] tag_mag_bits;
  logic signed [WideExpW-1:0] out_exponent;
  logic [MagW-1:0] bound_mag;
  logic in_bound;

  logic out_valid_q;
  logic out_first_q;
  logic out_last_q;
  logic [FftIndexW-1:0] out_index_q;
  fft_cplx_t out_data_q;
  fft_tag_t out_tag_q;
  logic run;

  // Scale one component to at most 2^13 for the frame's mag_bits
  function automatic logic signed [FftW-1:0] normalize(logic signed [FftW-1:0] value,
                                                       logic [MagW-1:0] mag_bits);
    logic signed [WideW-1:0] wide;
    if (mag_bits == FullMag) begin
      return FftW'((WideW'(value) + 1 + $signed(WideW'(value[2]))) >>> 2);
    end else if (mag_bits == FullMag - 1'b1) begin
      return FftW'((WideW'(value) + $signed(WideW'(value[1]))) >>> 1);
    end
    wide = WideW'(value) <<< (NormShift - 32'(mag_bits));
    if (wide > MaxValue) begin
      return FftW'(MaxValue);
    end else if (wide < MinValue) begin
      return FftW'(MinValue);
    end
    return FftW'(wide);
  endfunction

  function automatic logic within_bound(logic signed [FftW-1:0] value, logic [MagW-1:0] mag_bits);
    logic signed [WideW-1:0] limit;
    limit = 1 <<< mag_bits;
    return (mag_bits == FullMag) || ((WideW'(value) <= limit) && (WideW'(value) >= -limit));
  endfunction

  function automatic logic [FftIndexW-1:0] bit_reverse(logic [FftIndexW-1:0] value);
    for (int unsigned bit_index = 0; bit_index < FftIndexW; bit_index++) begin
      bit_reverse[bit_index] = value[FftIndexW-1-bit_index];
    end
  endfunction

  // Take 2,048 cycles from each accepted first sample as the frame
  assign frame_open  = in_valid_q && (in_pos_q != LastPos);
  assign frame_start = in_valid_i && in_first_i && !frame_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_pos_q <= '0;
      frame_inverse_q <= 1'b0;
      frame_mag_q <= '0;
    end else begin
      in_valid_q <= frame_start || frame_open;
      in_first_q <= frame_start;
      if (frame_start) begin
        in_pos_q <= '0;
        frame_inverse_q <= in_tag_i.inverse;
        frame_mag_q <= in_tag_i.mag_bits;
      end else if (frame_open) begin
        in_pos_q <= in_pos_q + 1'b1;
      end
    end
  end

  // Replace a missing sample inside a frame by zero
  always_ff @(posedge clk_i) begin
    in_data_q <= in_valid_i ? in_data_i : '0;
  end

  // Swap for an inverse frame, then normalize
  assign swapped.re = frame_inverse_q ? in_data_q.im : in_data_q.re;
  assign swapped.im = frame_inverse_q ? in_data_q.re : in_data_q.im;
  assign normalized.re = normalize(swapped.re, frame_mag_q);
  assign normalized.im = normalize(swapped.im, frame_mag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
      norm_first_q <= 1'b0;
      norm_pos_q   <= '0;
    end else begin
      norm_valid_q <= in_valid_q;
      norm_first_q <= in_first_q;
      norm_pos_q   <= in_pos_q;
    end
  end

  always_ff @(posedge clk_i) begin
    norm_data_q <= normalized;
  end

  assign stage_valid[0] = norm_valid_q;
  assign stage_first[0] = norm_first_q;
  assign stage_pos[0]   = norm_pos_q;
  assign stage_data[0]  = norm_data_q;

  // Butterfly stages, each followed by a rotation or a twiddle
  for (genvar stage = 1; stage <= Stages; stage++) begin : gen_stage
    localparam int unsigned Delay = 2 ** (Stages - stage);

    logic bf_valid;
    logic bf_first;
    logic [CountW-1:0] bf_pos;
    fft_cplx_t bf_data;

    bul_fft_stage #(
        .Delay(Delay)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .run_i      (run),
        .in_valid_i (stage_valid[stage-1]),
        .in_first_i (stage_first[stage-1]),
        .in_pos_i   (stage_pos[stage-1]),
        .in_data_i  (stage_data[stage-1]),
        .out_valid_o(bf_valid),
        .out_first_o(bf_first),
        .out_pos_o  (bf_pos),
        .out_data_o (bf_data)
    );

    if (stage == Stages) begin : gen_last
      assign stage_valid[stage] = bf_valid;
      assign stage_first[stage] = bf_first;
      assign stage_pos[stage]   = bf_pos;
      assign stage_data[stage]  = bf_data;
    end else if (stage % 2 == 1) begin : gen_rotate
      bul_fft_rotate #(
          .Delay(Delay)
      ) u_rotate (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (bf_valid),
          .in_first_i (bf_first),
          .in_pos_i   (bf_pos),
          .in_data_i  (bf_data),
          .out_valid_o(stage_valid[stage]),
          .out_first_o(stage_first[stage]),
          .out_pos_o  (stage_pos[stage]),
          .out_data_o (stage_data[stage])
      );
    end else begin : gen_twiddle
      bul_fft_twiddle #(
          .BlockLog2(Stages - stage + 2)
      ) u_twiddle (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (bf_valid),
          .in_first_i (bf_first),
          .in_pos_i   (bf_pos),
          .in_data_i  (bf_data),
          .out_valid_o(stage_valid[stage]),
          .out_first_o(stage_first[stage]),
          .out_pos_o  (stage_pos[stage]),
          .out_data_o (stage_data[stage])
      );
    end
  end

  // Queue the frame tags with the output exponent
  assign tag_exponent = WideExpW'(in_tag_i.exponent);
  assign tag_mag_bits = $signed(WideExpW'(in_tag_i.mag_bits));
  assign out_exponent = tag_exponent + tag_mag_bits - ShiftBias;

  always_comb begin
    push_tag = in_tag_i;
    push_tag.exponent = FftExpW'(out_exponent);
  end

  assign tag_push = frame_start;
  assign tag_pop  = stage_valid[Stages] && (stage_pos[Stages] == LastPos);
  assign head_tag = tag_q[tag_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_write_q <= '0;
      tag_read_q  <= '0;
      tag_count_q <= '0;
    end else begin
      if (tag_push) begin
        tag_write_q <= tag_write_q + 1'b1;
      end
      if (tag_pop) begin
        tag_read_q <= tag_read_q + 1'b1;
      end
      tag_count_q <= tag_count_q + (TagPtrW + 1)'(tag_push) - (TagPtrW + 1)'(tag_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_push) begin
      tag_q[tag_write_q] <= push_tag;
    end
  end

  // Register the output, swapping back for an inverse frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_index_q <= '0;
    end else begin
      out_valid_q <= stage_valid[Stages];
      out_first_q <= stage_valid[Stages] && stage_first[Stages];
      out_last_q  <= tag_pop;
      out_index_q <= bit_reverse(stage_pos[Stages]);
    end
  end

  always_ff @(posedge clk_i) begin
    out_tag_q <= head_tag;
    if (head_tag.inverse) begin
      out_data_q.re <= stage_data[Stages].im;
      out_data_q.im <= stage_data[Stages].re;
    end else begin
      out_data_q <= stage_data[Stages];
    end
  end

  // Run the delay lines while a frame is inside
  assign run = (tag_count_q != '0) || out_valid_q;

  assign out_valid_o = out_valid_q;
  assign out_first_o = out_first_q;
  assign out_last_o = out_last_q;
  assign out_index_o = out_index_q;
  assign out_data_o = out_data_q;
  assign out_tag_o = out_tag_q;
  assign busy_o = run;

  // Input rules
  assign bound_mag = frame_start ? in_tag_i.mag_bits : frame_mag_q;
  assign in_bound = within_bound(in_data_i.re, bound_mag) && within_bound(in_data_i.im, bound_mag);

  `BUL_ASSERT(FirstWithValid, !in_first_i || in_valid_i, clk_i, rst_ni)
  `BUL_ASSERT(FrameConsecutive, !frame_open || in_valid_i, clk_i, rst_ni)
  `BUL_ASSERT(NoFirstInsideFrame, !(frame_open && in_first_i), clk_i, rst_ni)
  `BUL_ASSERT(NoValidOutsideFrame, !(in_valid_i && !in_first_i && !frame_open), clk_i, rst_ni)
  `BUL_ASSERT(InputWithinMagBits, !(frame_start || (frame_open && in_valid_i)) || in_bound, clk_i,
              rst_ni)
  `BUL_ASSERT(ExponentInRange, !tag_push || (out_exponent <= MaxExp && out_exponent >= MinExp),
              clk_i, rst_ni)

  // Pipeline invariants
  `BUL_ASSERT(TagQueueNoOverflow,
              !(tag_push && !tag_pop && tag_count_q == (TagPtrW + 1)'(TagDepth)), clk_i, rst_ni)
  `BUL_ASSERT(TagQueueNoUnderflow, !(tag_pop && tag_count_q == '0), clk_i, rst_ni)
  `BUL_ASSERT(OutputFirstAtIndexZero, !out_first_q || (out_index_q == '0), clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(OutValidKnown, out_valid_q, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(OutDataKnown, out_valid_q ? out_data_q : '0, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(BusyKnown, busy_o, clk_i, rst_ni)

endmodule
