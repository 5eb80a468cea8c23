// Non-coherent accumulator

module bul_nca
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input  logic      pass_valid_i,
    output logic      pass_ready_o,
    input  nca_pass_t pass_i,

    input logic        in_valid_i,
    input nca_sample_t in_sample_i,

    output logic            result_valid_o,
    input  logic            result_ready_i,
    output nca_bin_result_t result_o,
    output logic            pass_done_o,
    output logic            idle_o
);

  `include "bul_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned NumSlots = 2;
  localparam int unsigned BankAddrW = CellW - 1;
  localparam int unsigned RamW = 32;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned HistoryDepth = 6;
  localparam int unsigned NumSets = 2;
  localparam int unsigned SeqW = 4;
  localparam logic [SeqW-1:0] SeqWindow = SeqW'(8);
  localparam int unsigned RecentClocks = 4;
  localparam logic [NcaW-1:0] PowerMax = '1;

  typedef struct packed {
    logic [CellW-1:0] addr;
    logic [CellW-1:0] code_cell;
    logic [BinSlotW-1:0] bin;
    logic [NcaW-1:0] power;
    logic clipped;
    logic keep;
    logic set;
    logic [SeqW-1:0] seq;
    logic pass_last;
    logic first_block;
    logic last_block;
    logic frame_last;
  } sample_t;

  typedef struct packed {
    logic [CellW-1:0] addr;
    logic [SeqW-1:0]  seq;
    logic [NcaW-1:0]  value;
  } write_t;

  // Result sets used in turn. A set is open from its pass_valid_i until the
  // last result of its pass is taken, and entering until its last frame has
  // passed the input, so the next pass can enter behind it without a gap.
  logic [NumSets-1:0][BinSlotW:0] num_bins_q;
  logic [NumSets-1:0][CellW-1:0] window_start_q;
  logic [NumSets-1:0][3:0] cells_log2_q;
  logic [NumSets-1:0][15:0] factor_q;
  logic [NumSets-1:0] saturated_q;
  logic [NumSets-1:0] open_q;
  logic [NumSets-1:0] entering_q;
  logic open_ptr_q;
  logic close_ptr_q;
  logic in_set_q;
  logic [BinSlotW:0] frames_done_q;
  logic in_pass_last;
  logic aborted_q;
  logic pass_start;
  logic pass_close;
  logic input_accept;
  logic input_frame_end;
  logic [SeqW-1:0] pair_seq_q;

  // Input pairing
  sample_t sample_d;
  logic [CellW-1:0] window_offset;
  logic [CellW:0] cells;
  logic pair_phase_q;
  sample_t even_q;

  // Pair pipeline, slot 0 is the earlier sample
  logic s1_valid_q;
  sample_t [NumSlots-1:0] s1_q;
  logic s2_valid_q;
  sample_t [NumSlots-1:0] s2_q;
  logic s3_valid_q;
  sample_t [NumSlots-1:0] s3_q;
  logic s4_valid_q;
  sample_t [NumSlots-1:0] s4_q;
  logic [NumSlots-1:0][NcaW-1:0] s4_value_q;
  logic [NumSlots-1:0] s4_saturated_q;
  logic s5_valid_q;
  sample_t s5_q;
  logic [NcaW-1:0] s5_value_q;
  logic s5_saturated_q;

  // Banks
  logic [NumSlots-1:0] slot_read;
  logic [NumBanks-1:0] bank_read;
  logic [NumBanks-1:0][BankAddrW-1:0] read_addr;
  logic [NumBanks-1:0] bank_req;
  logic [NumBanks-1:0] bank_we;
  logic [NumBanks-1:0][BankAddrW-1:0] bank_addr;
  logic [NumBanks-1:0][RamW-1:0] bank_wdata;
  logic [NumBanks-1:0][RamW-1:0] bank_rdata;
  logic [NumBanks-1:0][NcaW-1:0] bank_rdata_q;

  // Write queues
  write_t [NumBanks-1:0][QueueDepth-1:0] queue_q;
  logic [NumBanks-1:0][QueueDepth-1:0] queue_full_q;
  logic [NumBanks-1:0] queue_push;
  write_t [NumBanks-1:0] queue_push_entry;
  logic [NumBanks-1:0] queue_pop;

  // Forwarding history, entry 0 newest
  logic [HistoryDepth-1:0][NumSlots-1:0] history_valid_q;
  write_t [HistoryDepth-1:0][NumSlots-1:0] history_q;

  logic [NumSlots-1:0][NcaW-1:0] old_value;
  logic [NumSlots-1:0][NcaW:0] add_full;
  logic [NumSlots-1:0][NcaW-1:0] new_value;
  logic [NumSlots-1:0] new_saturated;

  // Value stream in arrival order
  logic stream_valid;
  sample_t stream;
  logic [NcaW-1:0] stream_value;
  logic stream_saturated;

  // Results
  logic frame_end;
  logic results_busy;
  logic [NumSets-1:0] pass_open_set;
  logic [NumSets-1:0] pass_close_set;
  logic [SeqW-1:0] last_write_seq_q[NumBanks];
  logic [NumBanks-1:0][RecentClocks-1:0] write_recent_q;

  assign pass_ready_o = !open_q[open_ptr_q] || (pass_close && close_ptr_q == open_ptr_q);
  assign pass_start = pass_valid_i && pass_ready_o;
  assign input_accept = in_valid_i && entering_q[in_set_q];
  assign input_frame_end = input_accept && in_sample_i.frame_last && in_sample_i.last_block;
  assign in_pass_last = frames_done_q + 1'b1 == num_bins_q[in_set_q];
  assign cells = (CellW + 1)'(1) << cells_log2_q[in_set_q];

  // Map the code cell into the window of the entering pass
  assign window_offset = in_sample_i.code_cell - window_start_q[in_set_q];

  always_comb begin
    sample_d.code_cell = in_sample_i.code_cell;
    sample_d.bin = in_sample_i.bin_slot;
    sample_d.power = in_sample_i.power;
    sample_d.clipped = in_sample_i.clipped;
    sample_d.first_block = in_sample_i.first_block;
    sample_d.last_block = in_sample_i.last_block;
    sample_d.frame_last = in_sample_i.frame_last;
    sample_d.keep = (CellW + 1)'(window_offset) < cells;
    sample_d.set = in_set_q;
    sample_d.seq = pair_seq_q;
    sample_d.pass_last = in_pass_last;
    sample_d.addr = CellW'((CellW'(in_sample_i.bin_slot) << cells_log2_q[in_set_q]) |
                           window_offset);
  end

  // Open a pass in the next set, close the oldest set after its last result
  always_comb begin
    for (int k = 0; k < NumSets; k++) begin
      pass_open_set[k]  = pass_start && open_ptr_q == k[0];
      pass_close_set[k] = pass_close && close_ptr_q == k[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_bins_q <= '0;
      window_start_q <= '0;
      cells_log2_q <= '0;
      factor_q <= '0;
      saturated_q <= '0;
      open_q <= '0;
      entering_q <= '0;
      open_ptr_q <= 1'b0;
      close_ptr_q <= 1'b0;
      in_set_q <= 1'b0;
      frames_done_q <= '0;
      aborted_q <= 1'b0;
    end else if (abort_i) begin
      open_q <= '0;
      entering_q <= '0;
      open_ptr_q <= 1'b0;
      close_ptr_q <= 1'b0;
      in_set_q <= 1'b0;
      frames_done_q <= '0;
      aborted_q <= 1'b1;
    end else begin
      for (int k = 0; k < NumSets; k++) begin
        if (pass_open_set[k]) begin
          num_bins_q[k] <= pass_i.num_bins;
          window_start_q[k] <= pass_i.window_start;
          cells_log2_q[k] <= pass_i.cells_log2;
          factor_q[k] <= pass_i.threshold_factor;
          saturated_q[k] <= 1'b0;
          open_q[k] <= 1'b1;
          entering_q[k] <= 1'b1;
        end else begin
          if (stream_valid && stream_saturated && stream.set == k[0]) begin
            saturated_q[k] <= 1'b1;
          end
          if (pass_close_set[k]) begin
            open_q[k] <= 1'b0;
          end
          if (input_frame_end && in_pass_last && in_set_q == k[0]) begin
            entering_q[k] <= 1'b0;
          end
        end
      end
      if (pass_start) begin
        open_ptr_q <= !open_ptr_q;
        aborted_q  <= 1'b0;
      end
      if (pass_close) begin
        close_ptr_q <= !close_ptr_q;
      end

      // Move the input to the next set behind the last frame of the pass
      if (input_frame_end) begin
        if (in_pass_last) begin
          frames_done_q <= '0;
          in_set_q <= !in_set_q;
        end else begin
          frames_done_q <= frames_done_q + 1'b1;
        end
      end
    end
  end

  // Pair each even frame position with the next sample, number the pairs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_phase_q <= 1'b0;
      pair_seq_q   <= '0;
    end else if (abort_i) begin
      pair_phase_q <= 1'b0;
    end else if (input_accept) begin
      pair_phase_q <= !pair_phase_q;
      if (pair_phase_q) begin
        pair_seq_q <= pair_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (input_accept && !pair_phase_q) begin
      even_q <= sample_d;
    end
  end

  // Advance the pair pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else if (abort_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= input_accept && pair_phase_q;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= {sample_d, even_q};
    s2_q <= s1_q;
    s3_q <= s2_q;
    s4_q <= s3_q;
    s4_value_q <= new_value;
    s5_q <= s4_q[1];
    s5_value_q <= s4_value_q[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_saturated_q <= '0;
      s5_saturated_q <= 1'b0;
    end else begin
      for (int k = 0; k < NumSlots; k++) begin
        s4_saturated_q[k] <= s3_valid_q && s3_q[k].keep && (new_saturated[k] || s3_q[k].clipped);
      end
      s5_saturated_q <= s4_saturated_q[1];
    end
  end

  // Read both cells of the pair in one clock, first-block samples read nothing
  always_comb begin
    bank_read = '0;
    read_addr = '0;
    for (int k = 0; k < NumSlots; k++) begin
      slot_read[k] = s1_valid_q && s1_q[k].keep && !s1_q[k].first_block;
      if (slot_read[k]) begin
        bank_read[s1_q[k].addr[CellW-1]] = 1'b1;
        read_addr[s1_q[k].addr[CellW-1]] = s1_q[k].addr[BankAddrW-1:0];
      end
    end
  end

  // Register both macro outputs before the mux
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_rdata_q[b] <= bank_rdata[b][NcaW-1:0];
    end
  end

  // Take the newest value still in flight, else the memory
  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      old_value[k] = bank_rdata_q[s3_q[k].addr[CellW-1]];
      for (int h = HistoryDepth - 1; h >= 0; h--) begin
        for (int j = 0; j < NumSlots; j++) begin
          if (history_valid_q[h][j] && history_q[h][j].addr == s3_q[k].addr) begin
            old_value[k] = history_q[h][j].value;
          end
        end
      end
      add_full[k] = {1'b0, old_value[k]} + {1'b0, s3_q[k].power};
      new_saturated[k] = 1'b0;
      if (s3_q[k].first_block) begin
        new_value[k] = s3_q[k].power;
      end else if (add_full[k][NcaW]) begin
        new_value[k] = PowerMax;
        new_saturated[k] = 1'b1;
      end else begin
        new_value[k] = add_full[k][NcaW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q[0] <= {s3_valid_q && s3_q[1].keep, s3_valid_q && s3_q[0].keep};
      for (int h = 1; h < HistoryDepth; h++) begin
        history_valid_q[h] <= history_valid_q[h-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    history_q[0] <= {
      {s3_q[1].addr, s3_q[1].seq, new_value[1]}, {s3_q[0].addr, s3_q[0].seq, new_value[0]}
    };
    for (int h = 1; h < HistoryDepth; h++) begin
      history_q[h] <= history_q[h-1];
    end
  end

  // Queue each computed value for its bank
  always_comb begin
    queue_push = '0;
    queue_push_entry = '0;
    for (int k = 0; k < NumSlots; k++) begin
      if (s3_valid_q && s3_q[k].keep) begin
        queue_push[s3_q[k].addr[CellW-1]] = 1'b1;
        queue_push_entry[s3_q[k].addr[CellW-1]] = '{
            addr: s3_q[k].addr,
            seq: s3_q[k].seq,
            value: new_value[k]
        };
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      queue_pop[b] = queue_full_q[b][0] && !bank_read[b];
    end
  end

  // Two-entry queue per bank, entry 0 is the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_full_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (queue_pop[b]) begin
          queue_full_q[b][0] <= queue_full_q[b][1] || queue_push[b];
          queue_full_q[b][1] <= queue_full_q[b][1] && queue_push[b];
        end else if (queue_push[b]) begin
          queue_full_q[b][0] <= 1'b1;
          queue_full_q[b][1] <= queue_full_q[b][0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (queue_pop[b]) begin
        queue_q[b][0] <= queue_full_q[b][1] ? queue_q[b][1] : queue_push_entry[b];
        queue_q[b][1] <= queue_push_entry[b];
      end else if (queue_push[b]) begin
        if (!queue_full_q[b][0]) begin
          queue_q[b][0] <= queue_push_entry[b];
        end else begin
          queue_q[b][1] <= queue_push_entry[b];
        end
      end
    end
  end

  // Drive the banks, reads first
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_req[b] = bank_read[b] || queue_pop[b];
      bank_we[b] = !bank_read[b];
      bank_addr[b] = bank_read[b] ? read_addr[b] : queue_q[b][0].addr[BankAddrW-1:0];
      bank_wdata[b] = RamW'(queue_q[b][0].value);
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    bul_sram_1p #(
        .Depth(1024),
        .Width(RamW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Put the pair back into arrival order
  always_comb begin
    stream_valid = s4_valid_q || s5_valid_q;
    if (s4_valid_q) begin
      stream = s4_q[0];
      stream_value = s4_value_q[0];
      stream_saturated = s4_saturated_q[0];
    end else begin
      stream = s5_q;
      stream_value = s5_value_q;
      stream_saturated = s5_saturated_q;
    end
  end

  // Unused stream fields
  logic unused_fields;
  assign unused_fields = ^{stream.addr, stream.clipped, stream.first_block, stream.seq};

  // Keep the pass tag of the entering pass's last frame
  power_scale_t [NumSets-1:0] tag_scale_q;
  logic [NumSets-1:0][GenW-1:0] tag_generation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_scale_q <= '0;
      tag_generation_q <= '0;
    end else if (input_frame_end && in_pass_last) begin
      tag_scale_q[in_set_q] <= in_sample_i.power_scale;
      tag_generation_q[in_set_q] <= in_sample_i.generation;
    end
  end

  // Collect the last block of each bin
  assign frame_end = stream_valid && stream.frame_last && stream.last_block;

  bul_nca_bin_result u_bin_result (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (abort_i),
      .open_i            (pass_start),
      .open_set_i        (open_ptr_q),
      .power_valid_i     (stream_valid),
      .power_set_i       (stream.set),
      .power_i           (stream.power),
      .value_valid_i     (stream_valid && stream.keep && stream.last_block),
      .value_i           (stream_value),
      .value_cell_i      (stream.code_cell),
      .frame_end_i       (frame_end),
      .frame_bin_i       (stream.bin),
      .frame_set_i       (stream.set),
      .pass_bins_i       (num_bins_q[stream.set]),
      .pass_saturated_i  (saturated_q[stream.set] || stream_saturated),
      .frame_pass_last_i (stream.pass_last),
      .threshold_factor_i(factor_q[stream.set]),
      .tag_scale_i       (tag_scale_q[stream.set]),
      .tag_generation_i  (tag_generation_q[stream.set]),
      .result_valid_o    (result_valid_o),
      .result_ready_i    (result_ready_i),
      .result_o          (result_o),
      .pass_done_o       (pass_close),
      .busy_o            (results_busy)
  );

  assign pass_done_o = pass_close;
  assign idle_o = open_q == '0 && !results_busy && !s1_valid_q && !s2_valid_q && !s3_valid_q &&
      !s4_valid_q && !s5_valid_q && queue_full_q == '0;

  // Record the arrival order of each bank's recent writes. Pairs arrive at
  // most every other clock, so the sequence numbers of writes a few clocks
  // apart are well inside the comparison window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_recent_q <= '0;
      for (int b = 0; b < NumBanks; b++) begin
        last_write_seq_q[b] <= '0;
      end
    end else if (abort_i) begin
      write_recent_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        write_recent_q[b] <= {write_recent_q[b][RecentClocks-2:0], queue_pop[b]};
        if (queue_pop[b]) begin
          last_write_seq_q[b] <= queue_q[b][0].seq;
        end
      end
    end
  end

  `BUL_ASSERT(PassWithoutFreeSet, !(pass_valid_i && !pass_ready_o), clk_i, rst_ni)
  `BUL_ASSERT(
      PassShape,
      !pass_start || (pass_i.cells_log2 >= 4'd6 && pass_i.cells_log2 <= 4'd11 && pass_i.num_bins != '0 && (18'(pass_i.num_bins) << pass_i.cells_log2) <= 18'd2048),
      clk_i, rst_ni)
  `BUL_ASSERT(SampleWithoutPass, !(in_valid_i && !entering_q[in_set_q] && !aborted_q), clk_i,
              rst_ni)
  `BUL_ASSERT(EnteringSetOpen, (entering_q & ~open_q) == '0, clk_i, rst_ni)
  `BUL_ASSERT(FrameLastOnOddPosition, !(input_accept && in_sample_i.frame_last) || pair_phase_q,
              clk_i, rst_ni)
  `BUL_ASSERT(BinInPass,
              !(s1_valid_q && s1_q[0].keep) || {1'b0, s1_q[0].bin} < num_bins_q[s1_q[0].set],
              clk_i, rst_ni)
  `BUL_ASSERT(PairBanksDiffer,
              !(slot_read[0] && slot_read[1] && s1_q[0].addr[CellW-1] == s1_q[1].addr[CellW-1]),
              clk_i, rst_ni)
  `BUL_ASSERT(
      PairPushBanksDiffer,
      !(s3_valid_q && s3_q[0].keep && s3_q[1].keep && s3_q[0].addr[CellW-1] == s3_q[1].addr[CellW-1]),
      clk_i, rst_ni)
  `BUL_ASSERT(StreamNoOverlap, !(s4_valid_q && s5_valid_q), clk_i, rst_ni)
  for (genvar b = 0; b < NumBanks; b++) begin : gen_queue_assert
    `BUL_ASSERT(WriteQueueNoOverflow, !(queue_push[b] && !queue_pop[b] && queue_full_q[b][1]),
                clk_i, rst_ni)
    // Writes of a bank leave in arrival order, so a later pass's first write
    // is never overwritten by the earlier pass's final value
    `BUL_ASSERT(WriteInArrivalOrder,
                !(queue_pop[b] && write_recent_q[b] != '0) ||
                SeqW'(queue_q[b][0].seq - last_write_seq_q[b]) < SeqWindow,
                clk_i, rst_ni)
  end
  // Read before write: a value forwarded to a read is always from an earlier sample
  for (genvar k = 0; k < NumSlots; k++) begin : gen_forward_assert
    for (genvar h = 0; h < HistoryDepth; h++) begin : gen_history
      for (genvar j = 0; j < NumSlots; j++) begin : gen_slot
        `BUL_ASSERT(ForwardFromEarlierSample,
                    !(s3_valid_q && s3_q[k].keep && !s3_q[k].first_block &&
                      history_valid_q[h][j] && history_q[h][j].addr == s3_q[k].addr) ||
                    (SeqW'(s3_q[k].seq - history_q[h][j].seq) != '0 &&
                     SeqW'(s3_q[k].seq - history_q[h][j].seq) < SeqWindow),
                    clk_i, rst_ni)
      end
    end
  end
  `BUL_ASSERT_KNOWN(ResultValidKnown, result_valid_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(PassDoneKnown, pass_done_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(PassReadyKnown, pass_ready_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(IdleKnown, idle_o, clk_i, rst_ni)
  `BUL_ASSERT(
      ResultStable, result_valid_o && !result_ready_i && !abort_i |=> result_valid_o && $stable
                    (result_o), clk_i, rst_ni)

endmodule
