// Search scheduler result output

module bul_search_scheduler_output
  import bul_pkg::*;
#(
    parameter int unsigned Depth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Record of the selected source, taken only while room_o is high
    input  logic           take_i,
    input  result_record_t record_i,
    output logic           room_o,
    // No record of the command is left to take
    input  logic           final_i,

    output logic           result_valid_o,
    input  logic           result_ready_i,
    output result_record_t result_o,
    output logic           idle_o
);

  `include "bul_assert.svh"

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 3);
  localparam logic [CountW-1:0] Capacity = CountW'(Depth + 1);

  logic [CountW-1:0] occupancy_q;
  logic select_valid_q;
  result_record_t select_q;
  logic hold_valid_q;
  result_record_t hold_q;
  result_record_t [Depth-1:0] fifo_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW:0] count_q;
  logic push;
  logic push_last;
  logic pop;

  // Count every record from its take to its pop, so that a take never needs the port
  assign room_o = occupancy_q < Capacity;
  assign pop = result_valid_o && result_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + CountW'(take_i) - CountW'(pop);
    end
  end

  // Register the selected source every clock
  always_ff @(posedge clk_i) begin
    select_q <= record_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= take_i;
    end
  end

  // Hold the newest record until the next one or the end of the command marks it
  assign push_last = !select_valid_q && final_i && (count_q < (PtrW + 1)'(Depth));
  assign push = hold_valid_q && (select_valid_q || push_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (select_valid_q) begin
      hold_valid_q <= 1'b1;
    end else if (push) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_valid_q) begin
      hold_q <= select_q;
    end
  end

  // Queue the marked records for the port
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Depth; e++) begin
      if (push && write_ptr_q == PtrW'(e)) begin
        fifo_q[e] <= hold_q;
        fifo_q[e].last_of_command <= push_last;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PtrW'(Depth - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PtrW'(Depth - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(push) - (PtrW + 1)'(pop);
    end
  end

  assign result_valid_o = count_q != '0;
  assign result_o = fifo_q[read_ptr_q];
  assign idle_o = occupancy_q == '0;

  `BUL_ASSERT(OutputTakeWithRoom, !take_i || room_o, clk_i, rst_ni)
  `BUL_ASSERT(OutputNoOverflow, !push || pop || count_q < (PtrW + 1)'(Depth), clk_i, rst_ni)
  `BUL_ASSERT(OutputOccupancy,
              occupancy_q == CountW'(select_valid_q) + CountW'(hold_valid_q) + CountW'(count_q),
              clk_i, rst_ni)
  `BUL_ASSERT(OutputNoTakeAtEnd, !(final_i && take_i), clk_i, rst_ni)
  `BUL_ASSERT(OutputResultStable, (result_valid_o && !result_ready_i) |=> (result_valid_o && $stable
                                  (result_o)), clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(OutputValidKnown, result_valid_o, clk_i, rst_ni)

endmodule
