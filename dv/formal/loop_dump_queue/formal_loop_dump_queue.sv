// Dump queue ordering properties

module formal_loop_dump_queue
  import bul_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic [NumLanes-1:0]            push_valid_i,
    input logic [NumLanes-1:0][ChanW-1:0] push_channel_i,
    input logic                           pop_i
);

  localparam int unsigned Depth = NumChannels;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic empty;
  logic [ChanW-1:0] head;

  bul_loop_dump_queue u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_valid_i  (push_valid_i),
      .push_channel_i(push_channel_i),
      .pop_i         (pop_i),
      .empty_o       (empty),
      .head_o        (head)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Keep a reference queue in arrival order, lane 0 first
  logic [Depth-1:0][ChanW-1:0] expected_q;
  logic [CountW-1:0] expected_count_q;
  logic [Depth-1:0][ChanW-1:0] after_pop;
  logic [Depth-1:0][ChanW-1:0] expected_d;
  logic [CountW-1:0] kept;
  logic [CountW-1:0] pushes;
  logic pop;

  assign pop = pop_i && expected_count_q != '0;
  assign pushes = CountW'(push_valid_i[0]) + CountW'(push_valid_i[1]);

  always_comb begin
    after_pop = expected_q;
    kept = expected_count_q;
    if (pop) begin
      for (int unsigned i = 0; i + 1 < Depth; i++) begin
        after_pop[i] = expected_q[i+1];
      end
      kept = expected_count_q - 1'b1;
    end
    expected_d = after_pop;
    if (push_valid_i[0] && push_valid_i[1]) begin
      expected_d[kept] = push_channel_i[0];
      expected_d[kept+1'b1] = push_channel_i[1];
    end else if (push_valid_i[0]) begin
      expected_d[kept] = push_channel_i[0];
    end else if (push_valid_i[1]) begin
      expected_d[kept] = push_channel_i[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      expected_count_q <= '0;
    end else begin
      expected_q <= expected_d;
      expected_count_q <= kept + pushes;
    end
  end

  // Pop only a filled queue and never push past its depth
  always_comb begin
    if (rst_ni) begin
      assume (!pop_i || !empty);
      assume (32'(expected_count_q) + 32'(pushes) - 32'(pop) <= Depth);
    end
  end

  // Gather the queue state
  logic [Depth-1:0][ChanW-1:0] entries;
  logic [PtrW-1:0] read_ptr;
  logic [PtrW-1:0] write_ptr;
  logic [CountW-1:0] count;

  assign entries = u_queue.entries_q;
  assign read_ptr = u_queue.read_ptr_q;
  assign write_ptr = u_queue.write_ptr_q;
  assign count = u_queue.count_q;

  // Check every slot number leaves once and in order
  always_comb begin
    if (rst_ni && started_q) begin
      assert (empty == (expected_count_q == '0));
      if (!empty) begin
        assert (head == expected_q[0]);
      end
      assert (count == expected_count_q);
      assert (read_ptr < PtrW'(Depth));
      assert (write_ptr < PtrW'(Depth));
      assert (32'(write_ptr) == (32'(read_ptr) + 32'(count)) % Depth);
      for (int unsigned i = 0; i < Depth; i++) begin
        if (i < 32'(expected_count_q)) begin
          assert (entries[(32'(read_ptr)+i)%Depth] == expected_q[i]);
        end
      end
    end
  end

endmodule
