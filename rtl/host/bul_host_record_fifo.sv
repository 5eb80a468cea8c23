// Host record FIFO

`include "bul_assert.svh"

module bul_host_record_fifo
  import bul_pkg::*;
#(
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                    push_i,
    input  record_t                                 push_data_i,
    input  logic                                    pop_i,
    input  logic                                    flush_i,
    input  logic    [  CountW-1:0]                  keep_i,
    output logic    [    PtrW-1:0]                  head_slot_o,
    input  logic    [   Depth-1:0][RecordBeats-1:0] read_select_i,
    output logic    [AxiDataW-1:0]                  read_data_o,
    output logic    [  CountW-1:0]                  count_o,
    output logic    [  CountW-1:0]                  flushed_o
);

  record_t [ Depth-1:0] entry_q;
  logic    [  PtrW-1:0] read_ptr_q;
  logic    [  PtrW-1:0] read_ptr_d;
  logic    [CountW-1:0] count_q;
  logic    [CountW-1:0] count_kept;
  logic    [  PtrW-1:0] write_ptr;

  // Drop every entry on a flush except the first ones still in use
  always_comb begin
    read_ptr_d = read_ptr_q + PtrW'(pop_i);
    if (flush_i) begin
      count_kept = keep_i;
    end else begin
      count_kept = count_q - CountW'(pop_i);
    end
    flushed_o = flush_i ? count_q - CountW'(pop_i) - keep_i : '0;
    write_ptr = read_ptr_d + PtrW'(count_kept);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      count_q    <= '0;
    end else begin
      read_ptr_q <= read_ptr_d;
      count_q    <= count_kept + CountW'(push_i);
    end
  end

  // Store records, contents need no reset
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[write_ptr] <= push_data_i;
    end
  end

  // Select one beat of one entry with an AND-OR multiplexer
  always_comb begin
    read_data_o = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      for (int unsigned b = 0; b < RecordBeats; b++) begin
        read_data_o |= entry_q[e][b*AxiDataW+:AxiDataW] & {AxiDataW{read_select_i[e][b]}};
      end
    end
  end

  assign head_slot_o = read_ptr_q;
  assign count_o     = count_q;

  `BUL_ASSERT(NoOverflow, push_i |-> count_kept < CountW'(Depth), clk_i, rst_ni)
  `BUL_ASSERT(NoUnderflow, pop_i |-> count_q != '0, clk_i, rst_ni)
  `BUL_ASSERT(KeepOnlyPresent, flush_i |-> keep_i <= count_q - CountW'(pop_i), clk_i, rst_ni)
  `BUL_ASSERT(ReadOneBeat, $onehot0(read_select_i), clk_i, rst_ni)
  `BUL_ASSERT(CountInRange, count_q <= CountW'(Depth), clk_i, rst_ni)

endmodule
