// Coherent summing unit, two lanes on one read stream

module bul_search_summing_unit
  import bul_pkg::*;
#(
    localparam int unsigned SumAddrW = 10,
    localparam int unsigned MemW = 64,
    localparam int unsigned MagW = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input  logic   start_i,
    input  dp_op_t op_i,
    output logic   busy_o,
    output logic   done_o,

    output logic                          read_req_valid_o,
    input  logic                          read_req_ready_i,
    output logic        [    RegionW-1:0] read_req_region_o,
    output logic        [BufferAddrW-1:0] read_req_offset_o,
    output logic        [ BufferLenW-1:0] read_req_length_o,
    input  logic                          read_valid_i,
    output logic                          read_ready_o,
    input  acq_sample_t                   read_sample_i,
    input  logic                          read_last_i,

    output logic                          mem_req_o,
    output logic                          mem_we_o,
    output logic [SumAddrW-1:0]           mem_addr_o,
    output logic [NumLanes-1:0][MemW-1:0] mem_wdata_o,
    input  logic [NumLanes-1:0][MemW-1:0] mem_rdata_i,
    output logic [NumLanes-1:0][MagW-1:0] max_o
);

  `include "bul_assert.svh"

  localparam int unsigned MixW = 10;
  localparam int unsigned SumW = 16;
  localparam int unsigned CountW = 19;
  localparam int unsigned CellPtrW = 20;
  localparam int unsigned GlobalWordW = CellPtrW - 1;
  localparam int unsigned PeriodW = 17;
  localparam logic [PeriodW-1:0] BitPeriod = 17'd40960;
  localparam logic [BufferLenW-1:0] RequestLength = BufferLenW'(AcqSamplesPerMs);
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoPtrW = 3;
  localparam int unsigned ReadyLimit = 5;
  localparam logic signed [SumW-1:0] SumMax = 16'sd32767;
  localparam logic [GlobalWordW-1:0] LastBlockZeroWord = GlobalWordW'(1023);
  localparam int unsigned ComponentsPerWord = MemW / SumW;

  typedef struct packed {
    logic signed [MixW-1:0] re;
    logic signed [MixW-1:0] im;
  } mix_t;

  typedef struct packed {
    logic [GlobalWordW-1:0] word;
    mix_t [NumLanes-1:0] low;
    mix_t [NumLanes-1:0] high;
  } entry_t;

  typedef struct packed {
    logic valid;
    logic drop;
    logic last;
    logic [CellPtrW-1:0] position;
  } control_t;

  // Operation
  logic [RegionW-1:0] region_q;
  logic [7:0] k_ms_q;
  logic signed [NcoW-1:0] code_drift_q;
  logic signed [NcoW-1:0] fine_freq0_q;
  logic signed [NcoW-1:0] fine_freq1_q;
  logic [7:0] data_signs_q;
  logic active_q;
  logic draining_q;
  logic [CountW-1:0] total_q;

  // Requests
  logic [7:0] requests_issued_q;
  logic [BufferAddrW-1:0] request_offset_q;
  logic [8:0] outstanding_q;
  logic request_held_q;
  logic request_accept;
  logic last_accept;

  // Stream position
  logic [CountW-1:0] count_q;
  logic stream_done_q;
  logic [NcoW-1:0] drift_frac_q;
  logic [CellPtrW-1:0] next_cell_q;
  logic [CellPtrW-1:0] next_cell_d;
  logic [2:0] period_q;
  logic [PeriodW-1:0] period_left_q;
  logic accept;
  logic first_sample;
  logic signed [NcoW+1:0] drift_sum;
  logic signed [1:0] slip;
  control_t control_a;
  control_t control_b_q;
  control_t control_c_q;
  logic negate;

  // Lane outputs
  logic signed [NumLanes-1:0][MixW-1:0] mix_re;
  logic signed [NumLanes-1:0][MixW-1:0] mix_im;

  // Pair assembly
  logic pair_valid_q;
  entry_t pair_q;
  logic flush_pending_q;
  logic fill_active_q;
  logic [GlobalWordW-1:0] last_word_q;
  logic place;
  logic emit_old;
  logic emit_new;
  entry_t placed;
  logic [GlobalWordW-1:0] place_word;

  // Emission queue
  entry_t [FifoDepth-1:0] fifo_q;
  logic [FifoPtrW-1:0] fifo_head_q;
  logic [FifoPtrW-1:0] fifo_tail_q;
  logic [FifoPtrW:0] fifo_count_q;
  logic fifo_push;
  entry_t fifo_push_entry;
  logic fifo_pop;
  entry_t fifo_head;
  logic head_reads;

  // Read-modify-write pipeline
  logic [2:0] pop_history_q;
  logic r1_valid_q;
  logic r1_reads_q;
  entry_t r1_q;
  logic r2_valid_q;
  logic r2_reads_q;
  entry_t r2_q;
  logic w3_valid_q;
  logic [SumAddrW-1:0] w3_addr_q;
  logic [NumLanes-1:0][MemW-1:0] w3_data_q;
  logic [NumLanes-1:0][MemW-1:0] new_word;
  logic [NumLanes-1:0][MagW-1:0] max_q;

  // Magnitude tracking pipeline
  logic m4_valid_q;
  logic m5_valid_q;
  logic m6_valid_q;
  logic [NumLanes-1:0][ComponentsPerWord-1:0][MagW-1:0] magnitude_q;
  logic [NumLanes-1:0][1:0][MagW-1:0] pair_max_q;
  logic [NumLanes-1:0][MagW-1:0] word_max_q;

  function automatic logic signed [SumW-1:0] saturate_add(input logic signed [SumW-1:0] old_value,
                                                          input logic signed [MixW-1:0] add_value);
    logic signed [SumW:0] total;
    total = (SumW + 1)'(old_value) + (SumW + 1)'(add_value);
    if (total > (SumW + 1)'(SumMax)) begin
      return SumMax;
    end else if (total < -(SumW + 1)'(SumMax)) begin
      return -SumMax;
    end
    return total[SumW-1:0];
  endfunction

  function automatic logic [MagW-1:0] magnitude(input logic signed [SumW-1:0] value);
    return value[SumW-1] ? MagW'(-value) : MagW'(value);
  endfunction

  function automatic logic [MagW-1:0] larger(input logic [MagW-1:0] a, input logic [MagW-1:0] b);
    return a > b ? a : b;
  endfunction

  // Unused operation fields
  logic unused_fields;
  assign unused_fields = ^op_i;

  // Take the operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q <= '0;
      k_ms_q <= '0;
      code_drift_q <= '0;
      fine_freq0_q <= '0;
      fine_freq1_q <= '0;
      data_signs_q <= '0;
      total_q <= '0;
    end else if (start_i) begin
      region_q <= op_i.region;
      k_ms_q <= op_i.k_ms;
      code_drift_q <= op_i.code_drift;
      fine_freq0_q <= op_i.fine_freq0;
      fine_freq1_q <= op_i.fine_freq1;
      data_signs_q <= op_i.data_signs;
      total_q <= {op_i.k_ms, 11'd0};
    end
  end

  // Request one millisecond at a time so that an abort drains quickly. A request that is
  // presented when the abort comes stays until it is taken, and its samples are discarded.
  assign read_req_valid_o = active_q && (draining_q ? request_held_q : requests_issued_q != k_ms_q);
  assign read_req_region_o = region_q;
  assign read_req_offset_o = request_offset_q;
  assign read_req_length_o = RequestLength;
  assign request_accept = read_req_valid_o && read_req_ready_i;
  assign last_accept = read_valid_i && read_ready_o && read_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_issued_q <= '0;
      request_offset_q <= '0;
      outstanding_q <= '0;
      request_held_q <= 1'b0;
    end else begin
      request_held_q <= read_req_valid_o && !read_req_ready_i;
      if (start_i) begin
        requests_issued_q <= '0;
        request_offset_q  <= op_i.start_offset;
      end else if (request_accept) begin
        requests_issued_q <= requests_issued_q + 1'b1;
        request_offset_q  <= request_offset_q + BufferAddrW'(AcqSamplesPerMs);
      end
      outstanding_q <= outstanding_q + 9'(request_accept) - 9'(last_accept);
    end
  end

  // Accept samples while the queue has room, or discard them after an abort
  assign read_ready_o = draining_q || (active_q && !stream_done_q && fifo_count_q < (FifoPtrW + 1)'(ReadyLimit));
  assign accept = read_valid_i && read_ready_o && !draining_q;
  assign first_sample = count_q == '0;

  // Slip when the accumulated drift crosses half a sample
  assign drift_sum = $signed({2'b00, drift_frac_q}) + (NcoW + 2)'(code_drift_q);
  assign slip = first_sample ? 2'sd0 : drift_sum[NcoW+1:NcoW];

  // Form both increments before the slip is known to keep the drift add off the cell adder
  always_comb begin
    control_a.valid = accept;
    control_a.drop  = slip == 2'sd1;
    control_a.last  = count_q == total_q - 1'b1;
    if (first_sample) begin
      control_a.position = '0;
      next_cell_d = CellPtrW'(1);
    end else if (slip == -2'sd1) begin
      control_a.position = next_cell_q + 1'b1;
      next_cell_d = next_cell_q + CellPtrW'(2);
    end else begin
      control_a.position = next_cell_q;
      next_cell_d = next_cell_q + 1'b1;
    end
  end

  assign negate = data_signs_q[period_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      stream_done_q <= 1'b0;
      drift_frac_q <= '0;
      next_cell_q <= '0;
      period_q <= '0;
      period_left_q <= '0;
    end else if (start_i) begin
      count_q <= '0;
      stream_done_q <= 1'b0;
      drift_frac_q <= 32'h8000_0000;
      next_cell_q <= '0;
      if ({op_i.bit_edge_ms, op_i.bit_edge_sample} == '0) begin
        period_q <= 3'd1;
        period_left_q <= BitPeriod;
      end else begin
        period_q <= 3'd0;
        period_left_q <= PeriodW'({op_i.bit_edge_ms, op_i.bit_edge_sample});
      end
    end else if (accept) begin
      count_q <= count_q + 1'b1;
      stream_done_q <= control_a.last;
      if (!first_sample) begin
        drift_frac_q <= drift_sum[NcoW-1:0];
      end
      if (!control_a.drop) begin
        next_cell_q <= next_cell_d;
      end
      if (period_left_q == PeriodW'(1)) begin
        period_left_q <= BitPeriod;
        if (period_q != 3'd7) begin
          period_q <= period_q + 1'b1;
        end
      end else begin
        period_left_q <= period_left_q - 1'b1;
      end
    end
  end

  // Mix both lanes
  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    bul_search_summing_lane u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .start_i       (start_i),
        .freq_i        (l == 0 ? fine_freq0_q : fine_freq1_q),
        .sample_valid_i(accept),
        .sample_i      (read_sample_i),
        .negate_i      (negate),
        .mix_re_o      (mix_re[l]),
        .mix_im_o      (mix_im[l])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_b_q <= '0;
      control_c_q <= '0;
    end else if (abort_i) begin
      control_b_q <= '0;
      control_c_q <= '0;
    end else begin
      control_b_q <= control_a;
      control_c_q <= control_b_q;
    end
  end

  // Collect the two cells of a word
  assign place = control_c_q.valid && !control_c_q.drop;
  assign place_word = control_c_q.position[CellPtrW-1:1];
  assign emit_old = place && pair_valid_q && place_word != pair_q.word;

  always_comb begin
    if (pair_valid_q && !emit_old) begin
      placed = pair_q;
    end else begin
      placed = '0;
      placed.word = place_word;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (control_c_q.position[0]) begin
        placed.high[l] = '{re: mix_re[l], im: mix_im[l]};
      end else begin
        placed.low[l] = '{re: mix_re[l], im: mix_im[l]};
      end
    end
  end

  assign emit_new = place && control_c_q.position[0];

  always_comb begin
    fifo_push = 1'b0;
    fifo_push_entry = pair_q;
    if (emit_old || flush_pending_q) begin
      fifo_push = pair_valid_q;
    end else if (emit_new) begin
      fifo_push = 1'b1;
      fifo_push_entry = placed;
    end else if (fill_active_q) begin
      fifo_push = fifo_count_q != (FifoPtrW + 1)'(FifoDepth) && last_word_q < LastBlockZeroWord;
      fifo_push_entry = '0;
      fifo_push_entry.word = last_word_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_q <= '0;
      flush_pending_q <= 1'b0;
      fill_active_q <= 1'b0;
      last_word_q <= '0;
    end else if (abort_i || start_i) begin
      pair_valid_q <= 1'b0;
      flush_pending_q <= 1'b0;
      fill_active_q <= 1'b0;
      last_word_q <= '0;
    end else begin
      if (place) begin
        pair_valid_q <= !control_c_q.position[0];
        pair_q <= placed;
      end else if (flush_pending_q) begin
        pair_valid_q <= 1'b0;
      end
      flush_pending_q <= control_c_q.valid && control_c_q.last;
      if (flush_pending_q) begin
        fill_active_q <= 1'b1;
      end
      if (fifo_push) begin
        last_word_q <= fifo_push_entry.word;
      end
      if (fill_active_q && (last_word_q >= LastBlockZeroWord ||
          (fifo_push && fifo_push_entry.word == LastBlockZeroWord))) begin
        fill_active_q <= 1'b0;
      end
    end
  end

  // Emission queue
  assign fifo_head  = fifo_q[fifo_head_q];
  assign head_reads = fifo_head.word >= GlobalWordW'(1024);
  assign fifo_pop   = fifo_count_q != '0 && !(head_reads && pop_history_q[2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
    end else if (abort_i || start_i) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_tail_q <= fifo_tail_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_head_q <= fifo_head_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + (FifoPtrW + 1)'(fifo_push) - (FifoPtrW + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_push) begin
      fifo_q[fifo_tail_q] <= fifo_push_entry;
    end
  end

  // Read at the pop, add two clocks later, write three clocks after the pop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_history_q <= '0;
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      w3_valid_q <= 1'b0;
    end else if (abort_i) begin
      pop_history_q <= '0;
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      w3_valid_q <= 1'b0;
    end else begin
      pop_history_q <= {pop_history_q[1:0], fifo_pop};
      r1_valid_q <= fifo_pop;
      r2_valid_q <= r1_valid_q;
      w3_valid_q <= r2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    r1_q <= fifo_head;
    r1_reads_q <= head_reads;
    r2_q <= r1_q;
    r2_reads_q <= r1_reads_q;
    w3_addr_q <= r2_q.word[SumAddrW-1:0];
    w3_data_q <= new_word;
  end

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      logic signed [SumW-1:0] low_re;
      logic signed [SumW-1:0] low_im;
      logic signed [SumW-1:0] high_re;
      logic signed [SumW-1:0] high_im;
      if (r2_reads_q) begin
        low_re  = saturate_add(mem_rdata_i[l][15:0], r2_q.low[l].re);
        low_im  = saturate_add(mem_rdata_i[l][31:16], r2_q.low[l].im);
        high_re = saturate_add(mem_rdata_i[l][47:32], r2_q.high[l].re);
        high_im = saturate_add(mem_rdata_i[l][63:48], r2_q.high[l].im);
      end else begin
        low_re  = SumW'(r2_q.low[l].re);
        low_im  = SumW'(r2_q.low[l].im);
        high_re = SumW'(r2_q.high[l].re);
        high_im = SumW'(r2_q.high[l].im);
      end
      new_word[l] = {high_im, high_re, low_im, low_re};
    end
  end

  // Track the largest component written, one compare level per stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m4_valid_q <= 1'b0;
      m5_valid_q <= 1'b0;
      m6_valid_q <= 1'b0;
    end else if (abort_i || start_i) begin
      m4_valid_q <= 1'b0;
      m5_valid_q <= 1'b0;
      m6_valid_q <= 1'b0;
    end else begin
      m4_valid_q <= w3_valid_q;
      m5_valid_q <= m4_valid_q;
      m6_valid_q <= m5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLanes; l++) begin
      for (int c = 0; c < ComponentsPerWord; c++) begin
        magnitude_q[l][c] <= magnitude(w3_data_q[l][c*SumW+:SumW]);
      end
      pair_max_q[l][0] <= larger(magnitude_q[l][0], magnitude_q[l][1]);
      pair_max_q[l][1] <= larger(magnitude_q[l][2], magnitude_q[l][3]);
      word_max_q[l] <= larger(pair_max_q[l][0], pair_max_q[l][1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_q <= '0;
    end else if (start_i) begin
      max_q <= '0;
    end else if (m6_valid_q) begin
      for (int l = 0; l < NumLanes; l++) begin
        max_q[l] <= larger(max_q[l], word_max_q[l]);
      end
    end
  end

  assign max_o = max_q;

  // Memory port, the write slot never meets a read by the pop rule
  assign mem_req_o = w3_valid_q || (fifo_pop && head_reads);
  assign mem_we_o = w3_valid_q;
  assign mem_addr_o = w3_valid_q ? w3_addr_q : fifo_head.word[SumAddrW-1:0];
  assign mem_wdata_o = w3_data_q;

  // Operation state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      draining_q <= 1'b0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        active_q   <= 1'b1;
        draining_q <= 1'b0;
      end else if (abort_i && active_q) begin
        draining_q <= 1'b1;
      end else if (draining_q) begin
        if (outstanding_q == '0 && !request_accept && !request_held_q) begin
          active_q   <= 1'b0;
          draining_q <= 1'b0;
        end
      end else if (active_q && stream_done_q && !control_b_q.valid && !control_c_q.valid &&
                   !flush_pending_q && !fill_active_q && fifo_count_q == '0 &&
                   !r1_valid_q && !r2_valid_q && !w3_valid_q && !m4_valid_q && !m5_valid_q &&
                   !m6_valid_q) begin
        active_q <= 1'b0;
        done_o   <= 1'b1;
      end
    end
  end

  assign busy_o = active_q;

  `BUL_ASSERT(StartWhenIdle, !start_i || !active_q, clk_i, rst_ni)
  `BUL_ASSERT(NoSlotClash, !(w3_valid_q && fifo_pop && head_reads), clk_i, rst_ni)
  `BUL_ASSERT(FifoNoOverflow,
              !(fifo_push && !fifo_pop && fifo_count_q == (FifoPtrW + 1)'(FifoDepth)), clk_i,
              rst_ni)
  `BUL_ASSERT(SinglePushPerClock, !(emit_old && emit_new), clk_i, rst_ni)
  `BUL_ASSERT(RequestStable, read_req_valid_o && !read_req_ready_i |=> read_req_valid_o && $stable
                             (read_req_offset_o), clk_i, rst_ni)
  `BUL_ASSERT(StreamEndsWithRequest, !last_accept || outstanding_q != '0, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ReadReadyKnown, read_ready_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(RequestValidKnown, read_req_valid_o, clk_i, rst_ni)

endmodule
