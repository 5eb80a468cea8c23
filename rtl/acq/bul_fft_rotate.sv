// FFT trivial rotation and halving

`include "bul_assert.svh"

module bul_fft_rotate
  import bul_pkg::*;
#(
    parameter  int unsigned Delay  = 1024,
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

  localparam int unsigned HalfBit = $clog2(Delay);
  localparam int unsigned SumW = FftW + 1;

  fft_cplx_t half;
  fft_cplx_t half_q;
  fft_cplx_t out_data_q;
  logic rotate;
  logic rotate_q;
  logic [1:0] valid_q;
  logic [1:0] first_q;
  logic [CountW-1:0] pos_q[2];

  // Halve with ties to even, which cannot leave 16 bits
  function automatic logic signed [FftW-1:0] halve(logic signed [FftW-1:0] value);
    return FftW'((SumW'(value) + $signed(SumW'(value[1]))) >>> 1);
  endfunction

  assign half.re = halve(in_data_i.re);
  assign half.im = halve(in_data_i.im);

  // Rotate by -j in the last quarter of each block
  assign rotate  = in_pos_i[HalfBit] && in_pos_i[HalfBit-1];

  always_ff @(posedge clk_i) begin
    half_q   <= half;
    rotate_q <= rotate;
    if (rotate_q) begin
      out_data_q.re <= half_q.im;
      out_data_q.im <= -half_q.re;
    end else begin
      out_data_q <= half_q;
    end
  end

  // Carry the frame timing along
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      pos_q   <= '{default: '0};
    end else begin
      valid_q  <= {valid_q[0], in_valid_i};
      first_q  <= {first_q[0], in_valid_i && in_first_i};
      pos_q[0] <= in_pos_i;
      pos_q[1] <= pos_q[0];
    end
  end

  assign out_valid_o = valid_q[1];
  assign out_first_o = first_q[1];
  assign out_pos_o   = pos_q[1];
  assign out_data_o  = out_data_q;

  `BUL_ASSERT(HalfInRange, !rotate_q || (half_q.re != -16'sd32768), clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(OutValidKnown, valid_q, clk_i, rst_ni)

endmodule
