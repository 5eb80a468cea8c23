// Search command queue

module bul_search_scheduler_queue
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     push_valid_i,
    output logic     push_ready_o,
    input  command_t push_data_i,

    output logic     pop_valid_o,
    input  logic     pop_ready_i,
    output command_t pop_data_o
);

  `include "bul_assert.svh"

  localparam int unsigned Depth = 4;
  localparam int unsigned IndexW = $clog2(Depth);

  command_t [Depth-1:0] entries_q;
  logic [IndexW-1:0] read_index_q;
  logic [IndexW-1:0] write_index_q;
  logic [IndexW:0] count_q;
  logic ready_q;
  logic push;
  logic pop;

  // Hold ready low in the first clock after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign push_ready_o = ready_q && (count_q < (IndexW + 1)'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = entries_q[read_index_q];
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Store pushed commands
  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[write_index_q] <= push_data_i;
    end
  end

  // Advance the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q <= '0;
      write_index_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_index_q <= write_index_q + 1'b1;
      end
      if (pop) begin
        read_index_q <= read_index_q + 1'b1;
      end
      case ({
        push, pop
      })
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: count_q <= count_q;
      endcase
    end
  end

  `BUL_ASSERT(QueueNoOverflow, !(push_valid_i && push_ready_o) || count_q < (IndexW + 1)'(Depth),
              clk_i, rst_ni)
  `BUL_ASSERT(QueueCountRange, count_q <= (IndexW + 1)'(Depth), clk_i, rst_ni)
  `BUL_ASSERT(QueuePopStable, (pop_valid_o && !pop_ready_i) |=> pop_valid_o, clk_i, rst_ni)

endmodule
