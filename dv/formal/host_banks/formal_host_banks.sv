// Channel bank setup window, take and copy properties

module formal_host_banks
  import bul_pkg::*;
  import bul_host_bank_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic        [NumChannels-1:0] wr_chan_i,
    input logic        [            4:0] wr_word_i,
    input logic        [  AxilDataW-1:0] wr_data_i,
    input logic        [            3:0] wr_strb_i,
    input logic                          commit_i,
    input logic        [       GenW-1:0] commit_gen_i,
    input logic        [NumChannels-1:0] pool_busy_i,
    input logic                          rd_req_i,
    input logic        [            1:0] rd_bank_i,
    input logic        [      ChanW-1:0] rd_channel_i,
    input logic        [            4:0] rd_word_i,
    input logic                          handoff_take_i,
    input handoff_t                      handoff_i,
    input bank_apply_t [   NumLanes-1:0] bank_apply_i,
    input logic                          active_read_i,
    input logic        [      ChanW-1:0] active_channel_i,
    input logic        [      ChanW-1:0] watch_i
);

  // A handoff is due this many clocks after its handshake
  localparam int unsigned HandoffDue = 16;

  // The loop processor reads one bank per dump, and no more than this many
  // reads are assumed to meet one copy
  localparam int unsigned LoopReadsPerCopy = 16;

  localparam int unsigned SinceW = 11;
  localparam int unsigned CountW = 9;

  logic [NumChannels-1:0] refuse;
  logic busy;
  logic copying;
  logic rd_valid;
  logic [AxilDataW-1:0] rd_data;
  chan_take_t [NumChannels-1:0] chan_take;
  logic [NumChannels-1:0][GenW-1:0] chan_pending_generation;
  logic [NumChannels-1:0] chan_pending_ready;
  slot_return_t [NumLanes-1:0] slot_return;
  logic active_ready;
  chan_cfg_t active_cfg;
  logic [NumChannels-1:0] dirty;
  logic [NumChannels-1:0] pending_valid;
  logic [NumChannels-1:0] pending_due;
  logic [NumChannels-1:0][GenW-1:0] pending_gen;
  logic [NumChannels-1:0][GenW-1:0] active_gen;
  logic [GenW-1:0] last_gen_q;

  bul_host_chan_banks u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .wr_chan_i                (wr_chan_i),
      .wr_word_i                (wr_word_i),
      .wr_data_i                (wr_data_i),
      .wr_strb_i                (wr_strb_i),
      .commit_i                 (commit_i),
      .commit_gen_i             (commit_gen_i),
      .last_gen_i               (last_gen_q),
      .pool_busy_i              (pool_busy_i),
      .refuse_o                 (refuse),
      .busy_o                   (busy),
      .copying_o                (copying),
      .rd_req_i                 (rd_req_i),
      .rd_bank_i                (rd_bank_i),
      .rd_channel_i             (rd_channel_i),
      .rd_word_i                (rd_word_i),
      .rd_valid_o               (rd_valid),
      .rd_data_o                (rd_data),
      .handoff_take_i           (handoff_take_i),
      .handoff_i                (handoff_i),
      .chan_take_o              (chan_take),
      .chan_pending_generation_o(chan_pending_generation),
      .chan_pending_ready_o     (chan_pending_ready),
      .bank_apply_i             (bank_apply_i),
      .slot_return_o            (slot_return),
      .active_read_i            (active_read_i),
      .active_channel_i         (active_channel_i),
      .active_ready_o           (active_ready),
      .active_cfg_o             (active_cfg),
      .dirty_o                  (dirty),
      .pending_valid_o          (pending_valid),
      .pending_due_o            (pending_due),
      .pending_gen_o            (pending_gen),
      .active_gen_o             (active_gen)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Watch one channel, chosen freely and held
  logic [ChanW-1:0] watch_q;
  logic watch_lane;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  assign watch_lane = watch_i >= ChanW'(SlotsPerLane);

  // Events of the watched channel and of the copy
  logic commit_here;
  logic handoff_here;
  logic apply_here;
  logic commit_copies;

  assign handoff_here = handoff_take_i && handoff_i.channel == watch_i;
  assign commit_here = commit_i && dirty[watch_i] && !pool_busy_i[watch_i];
  assign apply_here = bank_apply_i[watch_lane].valid && bank_apply_i[watch_lane].channel == watch_i;
  assign commit_copies = commit_i && (dirty & ~pool_busy_i) != '0;

  // Reference state: the newest pending event of the watched channel, the
  // clocks since it, the generation taken last, and the clocks and loop
  // processor reads since the last commit that copies
  logic pending_q;
  logic handoff_kind_q;
  logic [GenW-1:0] generation_q;
  logic [SinceW-1:0] since_q;
  logic [GenW-1:0] active_generation_q;
  logic [CountW-1:0] copy_since_q;
  logic [CountW-1:0] loop_reads_q;
  logic read_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q           <= 1'b0;
      handoff_kind_q      <= 1'b0;
      generation_q        <= '0;
      since_q             <= '0;
      active_generation_q <= '0;
      copy_since_q        <= '0;
      loop_reads_q        <= '0;
      last_gen_q          <= '0;
      read_open_q         <= 1'b0;
    end else begin
      if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
      if (apply_here) begin
        pending_q           <= 1'b0;
        active_generation_q <= generation_q;
      end
      if (commit_here || handoff_here) begin
        pending_q      <= 1'b1;
        handoff_kind_q <= handoff_here;
        generation_q   <= handoff_here ? last_gen_q : commit_gen_i;
        since_q        <= SinceW'(1);
      end

      if (copy_since_q != '1) begin
        copy_since_q <= copy_since_q + 1'b1;
      end
      if (active_read_i && loop_reads_q != '1) begin
        loop_reads_q <= loop_reads_q + 1'b1;
      end
      if (commit_copies) begin
        copy_since_q <= CountW'(1);
        loop_reads_q <= '0;
      end

      if (commit_i) begin
        last_gen_q <= commit_gen_i;
      end
      if (rd_req_i) begin
        read_open_q <= 1'b1;
      end else if (rd_valid) begin
        read_open_q <= 1'b0;
      end
    end
  end

  // Environment: the slave, the handoff port, the lanes and the loop processor
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (watch_i < ChanW'(NumChannels));
    if (started_q) begin
      assume (watch_i == watch_q);
    end
    if (rst_ni) begin
      // The slave performs one write at a time, holds bank writes and COMMIT
      // while the banks are busy or a handoff is offered, and issues one bank
      // read at a time
      assume ((wr_chan_i & (wr_chan_i - 1'b1)) == '0);
      assume (wr_word_i < 5'd21);
      if (wr_chan_i != '0) begin
        assume (!busy && !commit_i && !handoff_take_i);
      end
      if (commit_i) begin
        assume (!busy && !handoff_take_i);
      end
      if (handoff_take_i) begin
        assume (!busy && handoff_i.channel < ChanW'(NumChannels));
      end
      if (rd_req_i) begin
        assume (!read_open_q && rd_channel_i < ChanW'(NumChannels) && rd_bank_i != 2'd3);
        assume (rd_word_i < 5'd21);
      end

      // A lane takes a due bank of its own with the generation it read
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (bank_apply_i[l].valid) begin
          assume (bank_apply_i[l].channel < ChanW'(NumChannels));
          assume ((bank_apply_i[l].channel >= ChanW'(SlotsPerLane)) == (l == 1));
          assume (chan_pending_ready[bank_apply_i[l].channel]);
          assume (bank_apply_i[l].generation == chan_pending_generation[bank_apply_i[l].channel]);
        end
      end

      // The loop processor reads while the port is ready, and at most
      // LoopReadsPerCopy reads meet one copy
      if (active_read_i) begin
        assume (active_ready && active_channel_i < ChanW'(NumChannels));
        if (copying) begin
          assume (loop_reads_q < CountW'(LoopReadsPerCopy));
        end
      end
    end
  end

  // Remaining clocks of each lane's copies when no read takes the port, and
  // the reads that can still take it while they run
  logic [NumLanes-1:0][CountW-1:0] copy_left;
  logic [CountW-1:0] port_reads_left;

  always_comb begin
    port_reads_left = CountW'(LoopReadsPerCopy) - loop_reads_q;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      port_reads_left = port_reads_left + CountW'(pending_valid[c]);
    end
    port_reads_left = port_reads_left + CountW'(u_dut.lane_read_q[0]) +
        CountW'(u_dut.lane_read_q[1]);
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lanes
    localparam int unsigned First = l * SlotsPerLane;
    logic [3:0] copies;
    logic [2:0] job;
    logic [1:0] phase;

    assign job   = 3'(u_dut.gen_lanes[l].job_q);
    assign phase = 2'(u_dut.gen_lanes[l].phase_q);

    always_comb begin
      copies = '0;
      for (int unsigned s = 0; s < SlotsPerLane; s++) begin
        copies = copies + 4'(u_dut.copy_q[First+s]);
      end
      // The phases also cycle with no job while the rows are walked after
      // reset, so a lane can be up to three clocks from its next pick
      copy_left[l] = CountW'(5) * CountW'(copies);
      if (job == 3'd1 && copies != '0) begin
        copy_left[l] = copy_left[l] - CountW'(5) + CountW'(3'd4 - 3'(phase));
      end else if (job == 3'd0 && phase != 2'd0) begin
        copy_left[l] = copy_left[l] + CountW'(3'd4 - 3'(phase));
      end
    end

    // The job sequencer stays in its states
    always_comb begin
      if (rst_ni && started_q) begin
        assert (job <= 3'd5);
        if (job != 3'd0) begin
          assert (u_dut.gen_lanes[l].slot_q < SlotW'(SlotsPerLane));
        end
        if (job == 3'd5) begin
          assert (phase != 2'd3);
          assert (u_dut.rd_job_q && (u_dut.rd_channel_q >= ChanW'(SlotsPerLane)) == (l == 1));
        end
        if (u_dut.init_q[l]) begin
          assert (job == 3'd0);
        end
      end
    end

    // Copies run alone on the lane, one job at a time
    always_comb begin
      if (rst_ni && started_q && copying) begin
        assert (u_dut.init_q[l] == 1'b0);
        assert (job == 3'd0 || job == 3'd1 || job == 3'd5);
        if (job == 3'd1) begin
          assert (u_dut.copy_q[First+u_dut.gen_lanes[l].slot_q]);
        end
        if (job == 3'd5) begin
          assert (copies == '0);
        end
        assert (copy_since_q + copy_left[l] + port_reads_left <= CountW'(CopyClocks));
      end
    end
  end

  // Properties
  logic [SinceW-1:0] due;

  assign due = handoff_kind_q ? SinceW'(HandoffDue) : SinceW'(SetupWindow);

  always_comb begin
    if (rst_ni && started_q) begin
      // Queued requests name a channel that exists
      assert (u_dut.wr_channel_q < ChanW'(NumChannels));
      assert (u_dut.rd_channel_q < ChanW'(NumChannels));
      assert (u_dut.handoff_q.channel < ChanW'(NumChannels));
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (u_dut.lane_read_q[l]) begin
          assert (u_dut.lane_read_slot_q[l] < SlotW'(SlotsPerLane));
        end
      end
      assert (read_open_q == u_dut.rd_job_q);

      // A due bank is pending and its window has run out
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (u_dut.ready_q[c]) begin
          assert (pending_valid[c] && u_dut.window_q[c] == '0);
        end
      end

      // The pending state, its generation and its due bit follow the newest
      // commit or handoff of the channel, and the due bit rises in the clock
      // after the due clock
      assert (pending_valid[watch_i] == pending_q);
      if (pending_q) begin
        assert (pending_gen[watch_i] == generation_q);
        assert (chan_pending_generation[watch_i] == generation_q);
      end
      assert (chan_pending_ready[watch_i] == (pending_q && since_q > due));
      assert (pending_due[watch_i] == chan_pending_ready[watch_i]);

      // A take comes at or after the due clock of the newest event, so a
      // replaced generation is never taken, and the active generation is the
      // one taken last
      if (apply_here) begin
        assert (pending_q && since_q > due);
      end
      assert (active_gen[watch_i] == active_generation_q);

      // The setup counter runs from the newest event
      if (pending_q && since_q <= due) begin
        assert (u_dut.window_q[watch_i] == DueW'(due + 1'b1 - since_q));
      end else begin
        assert (u_dut.window_q[watch_i] == '0);
      end
      if (!pending_q) begin
        assert (!u_dut.ready_q[watch_i]);
      end

      // A copy ends within its bound, and the banks are busy while it runs,
      // so the slave holds every shadow write and COMMIT meanwhile
      if (copying) begin
        assert (busy);
        assert (copy_since_q <= CountW'(CopyClocks));
        assert (loop_reads_q <= CountW'(LoopReadsPerCopy));
        assert (!u_dut.handoff_job_q && !u_dut.wr_job_q);
      end
    end
  end

endmodule
