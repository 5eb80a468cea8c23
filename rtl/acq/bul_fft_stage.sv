// FFT SDF butterfly stage

`include "bul_assert.svh"

module bul_fft_stage
  import bul_pkg::*;
#(
    parameter  int unsigned Delay  = 1024,
    localparam int unsigned DelayW = (Delay > 1) ? $clog2(Delay) : 1,
    localparam int unsigned CountW = FftIndexW
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   run_i,
    input  logic                   in_valid_i,
    input  logic                   in_first_i,
    input  logic      [CountW-1:0] in_pos_i,
    input  fft_cplx_t              in_data_i,
    output logic                   out_valid_o,
    output logic                   out_first_o,
    output logic      [CountW-1:0] out_pos_o,
    output fft_cplx_t              out_data_o
);

  localparam int unsigned HalfBit = $clog2(Delay);
  localparam bit UseSram = Delay >= 256;
  localparam int unsigned WordW = 2 * FftW;
  localparam int unsigned ReadAhead = 2;
  localparam int unsigned SumW = FftW + 1;
  localparam logic signed [SumW-1:0] MaxValue = SumW'(2 ** (FftW - 1) - 1);
  localparam logic signed [SumW-1:0] MinValue = -SumW'(2 ** (FftW - 1));
  localparam logic [CountW-1:0] LastPos = CountW'(FftPoints - 1);
  localparam logic [CountW-1:0] TimerStart = CountW'(Delay - 1);

  fft_cplx_t delayed;
  fft_cplx_t write_data;
  fft_cplx_t sum;
  fft_cplx_t diff;
  fft_cplx_t out_data_q;
  logic second_half;
  logic clip;

  logic signed [SumW-1:0] sum_re;
  logic signed [SumW-1:0] sum_im;
  logic signed [SumW-1:0] diff_re;
  logic signed [SumW-1:0] diff_im;

  logic [CountW-1:0] timer_q;
  logic timer_run_q;
  logic fire;
  logic out_valid_q;
  logic out_first_q;
  logic [CountW-1:0] out_pos_q;

  function automatic logic signed [FftW-1:0] saturate(logic signed [SumW-1:0] value);
    if (value > MaxValue) begin
      return FftW'(MaxValue);
    end else if (value < MinValue) begin
      return FftW'(MinValue);
    end
    return FftW'(value);
  endfunction

  function automatic logic out_of_range(logic signed [SumW-1:0] value);
    return (value > MaxValue) || (value < MinValue);
  endfunction

  // Butterfly on the second half of each block
  assign second_half = in_valid_i && in_pos_i[HalfBit];

  assign sum_re = SumW'(delayed.re) + SumW'(in_data_i.re);
  assign sum_im = SumW'(delayed.im) + SumW'(in_data_i.im);
  assign diff_re = SumW'(delayed.re) - SumW'(in_data_i.re);
  assign diff_im = SumW'(delayed.im) - SumW'(in_data_i.im);

  assign sum.re = saturate(sum_re);
  assign sum.im = saturate(sum_im);
  assign diff.re = saturate(diff_re);
  assign diff.im = saturate(diff_im);

  assign clip = second_half && (out_of_range(
      sum_re
  ) || out_of_range(
      sum_im
  ) || out_of_range(
      diff_re
  ) || out_of_range(
      diff_im
  ));

  // Select the delay line input and the stage output
  assign write_data = second_half ? diff : in_data_i;

  always_ff @(posedge clk_i) begin
    out_data_q <= second_half ? sum : delayed;
  end

  if (UseSram) begin : gen_sram
    logic [DelayW-1:0] pointer_q;
    logic [DelayW-1:0] read_addr_q;
    logic [DelayW-1:0] write_addr_q;
    logic [WordW-1:0] write_word_q;
    logic run_q;
    logic write_en_q;
    logic [WordW-1:0] read_word;
    logic [WordW-1:0] read_word_q;

    // Advance the pointers on every cycle and enable the macro while a frame is inside
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pointer_q <= '0;
        read_addr_q <= DelayW'(ReadAhead);
        run_q <= 1'b0;
        write_en_q <= 1'b0;
      end else begin
        pointer_q <= pointer_q + 1'b1;
        read_addr_q <= read_addr_q + 1'b1;
        run_q <= run_i;
        write_en_q <= run_q;
      end
    end

    // Register the write so the macro sees flop outputs only
    always_ff @(posedge clk_i) begin
      write_addr_q <= pointer_q;
      write_word_q <= write_data;
    end

    // Read two cycles ahead, one for the macro and one for its output register
    bul_sram_2p #(
        .Depth(Delay),
        .Width(WordW)
    ) u_delay (
        .clk_i    (clk_i),
        .wr_en_i  (write_en_q),
        .wr_addr_i(write_addr_q),
        .wr_data_i(write_word_q),
        .rd_en_i  (run_q),
        .rd_addr_i(read_addr_q),
        .rd_data_o(read_word)
    );

    always_ff @(posedge clk_i) begin
      read_word_q <= read_word;
    end

    assign delayed = read_word_q;
  end else begin : gen_flops
    fft_cplx_t line_q[Delay];

    // Shift on every cycle, because an enable would load all 32 x Delay flops
    always_ff @(posedge clk_i) begin
      line_q[0] <= write_data;
      for (int unsigned index = 1; index < Delay; index++) begin
        line_q[index] <= line_q[index-1];
      end
    end

    assign delayed = line_q[Delay-1];
  end

  // Delay the frame start by the stage latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
      timer_run_q <= 1'b0;
    end else if (in_valid_i && in_first_i) begin
      timer_q <= TimerStart;
      timer_run_q <= 1'b1;
    end else if (timer_run_q) begin
      timer_q <= timer_q - 1'b1;
      timer_run_q <= (timer_q != '0);
    end
  end

  assign fire = timer_run_q && (timer_q == '0);

  // Count the output positions of the frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_pos_q   <= '0;
    end else if (fire) begin
      out_valid_q <= 1'b1;
      out_first_q <= 1'b1;
      out_pos_q   <= '0;
    end else begin
      out_first_q <= 1'b0;
      if (out_valid_q) begin
        out_valid_q <= (out_pos_q != LastPos);
        out_pos_q   <= out_pos_q + 1'b1;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_first_o = out_first_q;
  assign out_pos_o   = out_pos_q;
  assign out_data_o  = out_data_q;

  `BUL_ASSERT(FirstWithValid, !in_first_i || in_valid_i, clk_i, rst_ni)
  `BUL_ASSERT(FirstOnPosZero, !(in_valid_i && in_first_i) || (in_pos_i == '0), clk_i, rst_ni)
  `BUL_ASSERT(OneFrameStartInFlight, !(in_valid_i && in_first_i && timer_run_q), clk_i, rst_ni)
  `BUL_ASSERT(RunWithValid, !in_valid_i || run_i, clk_i, rst_ni)
  `BUL_ASSERT(NoClip, !clip, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(OutValidKnown, out_valid_q, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)

endmodule
