// Capture buffer prefetch queue

`include "bul_assert.svh"

module bul_capture_buffer_queue #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PointerW = $clog2(Depth)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [ Width-1:0] data_i,
    input  logic              pop_i,
    output logic              empty_o,
    output logic [ Width-1:0] head_o,
    output logic [CountW-1:0] count_o
);

  logic [Width-1:0] entries_q[Depth];
  logic [PointerW-1:0] read_q;
  logic [PointerW-1:0] write_q;
  logic [CountW-1:0] count_q;

  // Store entries, data needs no reset
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries_q[write_q] <= data_i;
    end
  end

  // Move the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_q <= (write_q == PointerW'(Depth - 1)) ? '0 : write_q + 1'b1;
      end
      if (pop_i) begin
        read_q <= (read_q == PointerW'(Depth - 1)) ? '0 : read_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  assign empty_o = count_q == '0;
  assign head_o  = entries_q[read_q];
  assign count_o = count_q;

  `BUL_ASSERT(NoOverflow, push_i |-> (count_q < CountW'(Depth) || pop_i), clk_i, rst_ni)
  `BUL_ASSERT(NoUnderflow, pop_i |-> !empty_o, clk_i, rst_ni)

endmodule
