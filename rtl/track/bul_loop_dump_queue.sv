// Dump queue with two write ports

module bul_loop_dump_queue
  import bul_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [NumLanes-1:0]            push_valid_i,
    input  logic [NumLanes-1:0][ChanW-1:0] push_channel_i,
    input  logic                           pop_i,
    output logic                           empty_o,
    output logic [   ChanW-1:0]            head_o
);

  `include "bul_assert.svh"

  localparam int unsigned Depth = NumChannels;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [PtrW-1:0] PtrStep = 1;

  logic [Depth-1:0][ChanW-1:0] entries_d, entries_q;
  logic [PtrW-1:0] write_ptr_d, write_ptr_q;
  logic [PtrW-1:0] read_ptr_d, read_ptr_q;
  logic [CountW-1:0] count_d, count_q;
  logic [PtrW-1:0] write_next;
  logic [PtrW-1:0] write_after;
  logic [CountW-1:0] push_count;
  logic pop;

  function automatic logic [PtrW-1:0] step_ptr(logic [PtrW-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + PtrStep;
  endfunction

  assign write_next = step_ptr(write_ptr_q);
  assign write_after = step_ptr(write_next);
  assign push_count = CountW'(push_valid_i[0]) + CountW'(push_valid_i[1]);
  assign pop = pop_i & (count_q != '0);

  // Write lane 0 ahead of lane 1
  always_comb begin
    entries_d   = entries_q;
    write_ptr_d = write_ptr_q;
    if (push_valid_i[0] && push_valid_i[1]) begin
      entries_d[write_ptr_q] = push_channel_i[0];
      entries_d[write_next] = push_channel_i[1];
      write_ptr_d = write_after;
    end else if (push_valid_i[0]) begin
      entries_d[write_ptr_q] = push_channel_i[0];
      write_ptr_d = write_next;
    end else if (push_valid_i[1]) begin
      entries_d[write_ptr_q] = push_channel_i[1];
      write_ptr_d = write_next;
    end

    read_ptr_d = pop ? step_ptr(read_ptr_q) : read_ptr_q;
    count_d = count_q + push_count - CountW'(pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q <= read_ptr_d;
      count_q <= count_d;
    end
  end

  // Entries need no reset, the count guards them
  always_ff @(posedge clk_i) begin
    entries_q <= entries_d;
  end

  assign empty_o = (count_q == '0);
  assign head_o  = entries_q[read_ptr_q];

  `BUL_ASSERT(QueueNoOverflow, 32'(count_q) + 32'(push_count) - 32'(pop) <= Depth, clk_i, rst_ni)
  `BUL_ASSERT(QueuePopNotEmpty, pop_i |-> (count_q != '0), clk_i, rst_ni)
  `BUL_ASSERT(QueuePointersAgree,
              (count_q == '0 || count_q == CountW'(Depth)) |-> (write_ptr_q == read_ptr_q), clk_i,
              rst_ni)
  `BUL_ASSERT_KNOWN(QueueHeadKnown, (count_q != '0) ? head_o : '0, clk_i, rst_ni)

endmodule
