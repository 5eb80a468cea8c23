// Dump record FIFO that drops on overflow

module bul_loop_record_fifo
  import bul_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         push_i,
    input  dump_record_t record_i,
    output logic         valid_o,
    input  logic         ready_i,
    output dump_record_t record_o,
    output logic         dropped_o,
    output logic         room_o
);

  `include "bul_assert.svh"

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = PtrW + 1;
  localparam logic [PtrW-1:0] PtrStep = 1;
  localparam logic [CountW-1:0] CountStep = 1;
  localparam int unsigned WordW = 64;
  localparam int unsigned Words = RecordBits / WordW;

  dump_record_t [Depth-1:0] entries_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic dropped_q;
  logic [PtrW-1:0] head_ptr_q[Words];
  logic [PtrW-1:0] read_ptr_d;
  logic [CountW-1:0] count_d;
  logic pop;
  logic full;
  logic write;

  assign pop = valid_o & ready_i;
  assign full = (count_q == CountW'(Depth));

  // A pop in the same clock makes room
  assign write = push_i & (!full | pop);
  assign read_ptr_d = pop ? read_ptr_q + PtrStep : read_ptr_q;
  assign count_d = (write && !pop) ? count_q + CountStep :
      (pop && !write) ? count_q - CountStep : count_q;

  // Keep one copy of the read pointer per 64-bit word of the output, which
  // splits the fanout of the output multiplexer. While the FIFO is empty the
  // copies hold different values, so that synthesis does not merge them.
  function automatic logic [PtrW-1:0] idle_ptr(int unsigned word, logic [PtrW-1:0] ptr);
    return (word < Depth) ? PtrW'(word) : ptr + PtrW'(word - Depth);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned word = 0; word < Words; word++) begin
        head_ptr_q[word] <= idle_ptr(word, '0);
      end
    end else begin
      for (int unsigned word = 0; word < Words; word++) begin
        head_ptr_q[word] <= (count_d != '0) ? read_ptr_d : idle_ptr(word, read_ptr_d);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      dropped_q <= 1'b0;
    end else begin
      if (write) begin
        write_ptr_q <= write_ptr_q + PtrStep;
      end
      read_ptr_q <= read_ptr_d;
      count_q <= count_d;
      dropped_q <= push_i && !write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      entries_q[write_ptr_q] <= record_i;
    end
  end

  assign valid_o = (count_q != '0);
  for (genvar word = 0; word < Words; word++) begin : gen_output
    assign record_o[word*WordW+:WordW] = entries_q[head_ptr_q[word]][word*WordW+:WordW];
    `BUL_ASSERT(HeadPointerCopy, valid_o |-> head_ptr_q[word] == read_ptr_q, clk_i, rst_ni)
  end
  assign dropped_o = dropped_q;
  assign room_o = !full;

  `BUL_ASSERT(RecordCountRange, count_q <= CountW'(Depth), clk_i, rst_ni)
  `BUL_ASSERT(RecordHeldUntilTaken, valid_o && !ready_i |=> valid_o && $stable(record_o), clk_i,
              rst_ni)
  `BUL_ASSERT(RecordDropReported, push_i && !write |=> dropped_o, clk_i, rst_ni)
  `BUL_ASSERT(RecordDropOnlyWhenFull, push_i && !write |-> full && !pop, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(RecordKnown, valid_o ? record_o : '0, clk_i, rst_ni)

endmodule
