// Channel bank setup window, take, copy and data properties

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
    input logic        [      ChanW-1:0] watch_i,
    input logic        [     MacroW-1:0] any_data_i
);

  // A handoff is due this many clocks after its handshake
  localparam int unsigned HandoffDue = 16;

  // The loop processor reads one bank per dump, and no more than this many
  // reads are assumed to meet one copy
  localparam int unsigned LoopReadsPerCopy = 16;

  localparam int unsigned SinceW = 11;
  localparam int unsigned CountW = 9;

  // The loop processor is assumed not to read in the first clocks after the
  // reset walk, while a lane's phases may still run on without a job
  localparam int unsigned WalkSettle = 4;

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
  logic [NumLanes-1:0][CountW-1:0] since_walk_q;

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

  // A shadow write or a handoff queued or running
  logic job_writing;
  logic job_handing;

  assign job_writing = u_dut.wr_job_q || u_dut.gen_lanes[0].job_q == 3'd2 ||
      u_dut.gen_lanes[1].job_q == 3'd2;
  assign job_handing = u_dut.handoff_job_q || u_dut.gen_lanes[0].job_q == 3'd3 ||
      u_dut.gen_lanes[0].job_q == 3'd4 || u_dut.gen_lanes[1].job_q == 3'd3 ||
      u_dut.gen_lanes[1].job_q == 3'd4;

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
        assume (u_dut.init_q == '0 && since_walk_q[0] > CountW'(WalkSettle) &&
                since_walk_q[1] > CountW'(WalkSettle));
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
        if (job == 3'd1) begin
          assert (u_dut.copy_q[First+u_dut.gen_lanes[l].slot_q]);
        end
        if (job == 3'd2) begin
          assert (!u_dut.wr_job_q);
          assert (u_dut.wr_channel_q == ChanW'(First) + ChanW'(u_dut.gen_lanes[l].slot_q));
        end
        if (job == 3'd3 || job == 3'd4) begin
          assert (!u_dut.handoff_job_q);
          assert (u_dut.handoff_q.channel == ChanW'(First) + ChanW'(u_dut.gen_lanes[l].slot_q));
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
        assert (32'(copy_since_q) + 32'(copy_left[l]) + 32'(port_reads_left) <= CopyClocks);
      end
    end
  end

  // Properties
  logic [SinceW-1:0] due;

  assign due = handoff_kind_q ? SinceW'(HandoffDue) : SinceW'(SetupWindow);

  always_comb begin
    if (rst_ni && started_q) begin
      // A copy, a shadow write and a handoff never overlap, because each
      // starts only while the banks are idle
      assert (32'(copying) + 32'(job_writing) + 32'(job_handing) <= 1);

      // A queued handoff waits for no other job on its lane, and a queued write
      // only for a register read
      assert (!(u_dut.handoff_job_q && u_dut.wr_job_q));
      if (u_dut.handoff_job_q) begin
        if (u_dut.handoff_q.channel >= ChanW'(SlotsPerLane)) begin
          assert (u_dut.gen_lanes[1].job_q == 3'd0);
        end else begin
          assert (u_dut.gen_lanes[0].job_q == 3'd0);
        end
      end
      if (u_dut.wr_job_q) begin
        if (u_dut.wr_channel_q >= ChanW'(SlotsPerLane)) begin
          assert (u_dut.gen_lanes[1].job_q == 3'd0 || u_dut.gen_lanes[1].job_q == 3'd5);
        end else begin
          assert (u_dut.gen_lanes[0].job_q == 3'd0 || u_dut.gen_lanes[0].job_q == 3'd5);
        end
      end

      // One write job and one handoff job at a time
      assert (!(u_dut.gen_lanes[0].job_q == 3'd2 && u_dut.gen_lanes[1].job_q == 3'd2));
      assert (!((u_dut.gen_lanes[0].job_q == 3'd3 || u_dut.gen_lanes[0].job_q == 3'd4) &&
                (u_dut.gen_lanes[1].job_q == 3'd3 || u_dut.gen_lanes[1].job_q == 3'd4)));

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

  // ---------------------------------------------------------------------------
  // Data of the watched channel through the macro model
  // ---------------------------------------------------------------------------
  localparam int unsigned RowW = MacroCount * MacroW;

  function automatic chan_cfg_t handoff_bank(chan_cfg_t base, handoff_t handoff, logic mark);
    chan_cfg_t result;
    result              = base;
    result.enable       = 1'b1;
    result.prn          = handoff.prn;
    result.start_sample = handoff.start_sample;
    result.carrier_freq = handoff.carrier_freq;
    result.code_rate    = handoff.code_rate;
    result.code_chip    = handoff.code_chip;
    result.code_frac    = handoff.code_frac;
    if (mark) begin
      result.handoff = 1'b1;
    end
    return result;
  endfunction

  function automatic chan_cfg_t shadow_write(chan_cfg_t cfg, logic [4:0] word, logic [31:0] data,
                                             logic [3:0] strb);
    logic [31:0] merged;
    merged = chan_word(cfg, word);
    for (int unsigned b = 0; b < 4; b++) begin
      if (strb[b]) begin
        merged[8*b+:8] = data[8*b+:8];
      end
    end
    return chan_word_set(cfg, word, merged);
  endfunction

  function automatic logic [RowW-1:0] bank_row(chan_cfg_t cfg);
    return RowW'(cfg);
  endfunction

  function automatic chan_cfg_t row_bank(logic [RowW-1:0] row);
    return chan_cfg_t'(row[$bits(chan_cfg_t)-1:0]);
  endfunction

  // Rows of the watched slot and the registered macro output of each lane
  logic [SlotW-1:0] watch_slot;
  logic [NumLanes-1:0][3:0][RowW-1:0] lane_rows;
  logic [NumLanes-1:0][RowW-1:0] lane_rdata;

  assign watch_slot = SlotW'(watch_i - (watch_lane ? ChanW'(SlotsPerLane) : ChanW'(0)));

  logic [NumLanes-1:0][2:0] lane_job;
  logic [NumLanes-1:0][1:0] lane_phase;
  logic [NumLanes-1:0][SlotW-1:0] lane_slot;
  logic [NumLanes-1:0][1:0] lane_src;
  logic [NumLanes-1:0][1:0] lane_dst;
  logic [NumLanes-1:0][RowW-1:0] lane_row;

  for (genvar l = 0; l < NumLanes; l++) begin : gen_rows
    assign lane_job[l]   = 3'(u_dut.gen_lanes[l].job_q);
    assign lane_phase[l] = 2'(u_dut.gen_lanes[l].phase_q);
    assign lane_slot[l]  = u_dut.gen_lanes[l].slot_q;
    assign lane_src[l]   = u_dut.gen_lanes[l].src_q;
    assign lane_dst[l]   = u_dut.gen_lanes[l].dst_q;
    assign lane_row[l]   = u_dut.gen_lanes[l].row_q;

    for (genvar m = 0; m < MacroCount; m++) begin : gen_macros
      for (genvar k = 0; k < 4; k++) begin : gen_copies
        assign lane_rows[l][k][m*MacroW+:MacroW] = u_dut.gen_lanes[l].gen_macros[m].u_ram.rows_q[k];
      end
      assign lane_rdata[l][m*MacroW+:MacroW] = u_dut.gen_lanes[l].gen_macros[m].u_ram.rdata_q;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_walk_q[l] <= '0;
      end else if (u_dut.init_q[l]) begin
        since_walk_q[l] <= '0;
      end else if (since_walk_q[l] != '1) begin
        since_walk_q[l] <= since_walk_q[l] + 1'b1;
      end
    end
  end

  // Reference banks of the watched channel, from the register map rules
  chan_cfg_t ref_shadow_q;
  chan_cfg_t ref_pending_q;
  chan_cfg_t ref_active_q;
  logic shadow_write_here;

  assign shadow_write_here = wr_chan_i[watch_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_shadow_q  <= chan_reset();
      ref_pending_q <= chan_reset();
      ref_active_q  <= chan_reset();
    end else begin
      if (shadow_write_here) begin
        ref_shadow_q <= shadow_write(ref_shadow_q, wr_word_i, wr_data_i, wr_strb_i);
      end
      if (apply_here) begin
        ref_active_q <= ref_pending_q;
      end
      if (commit_here) begin
        ref_pending_q <= commit_bank(ref_shadow_q);
      end
      if (handoff_here) begin
        ref_shadow_q  <= handoff_bank(ref_shadow_q, handoff_i, 1'b0);
        ref_pending_q <= handoff_bank(pending_q ? ref_pending_q : ref_active_q, handoff_i, 1'b1);
      end
    end
  end

  // Reads of the watched channel in flight: the loop processor's two clocks
  // and the lane's slot return three clocks after a take
  logic [1:0] loop_read_q;
  chan_cfg_t [1:0] loop_want_q;
  logic [2:0] return_q;
  chan_cfg_t [2:0] return_want_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_read_q   <= '0;
      loop_want_q   <= '0;
      return_q      <= '0;
      return_want_q <= '0;
    end else begin
      loop_read_q   <= {loop_read_q[0], active_read_i && active_channel_i == watch_i};
      loop_want_q   <= {loop_want_q[0], ref_active_q};
      return_q      <= {return_q[1:0], apply_here};
      return_want_q <= {return_want_q[1:0], ref_pending_q};
    end
  end

  // Job state of the watched lane
  logic [2:0] watch_job;
  logic [1:0] watch_phase;
  logic watch_slot_busy;
  logic [RowW-1:0] rows_shadow;
  logic [RowW-1:0] rows_active;
  logic [RowW-1:0] rows_pending;
  logic [1:0] active_copy;
  logic [1:0] pending_copy;
  logic write_queued;
  logic handoff_queued;
  logic [CountW-1:0] lane_takes_left;
  logic [CountW-1:0] handoff_left;

  assign watch_job = lane_job[watch_lane];
  assign watch_phase = lane_phase[watch_lane];
  assign watch_slot_busy = watch_job != 3'd0 && lane_slot[watch_lane] == watch_slot;
  assign active_copy = u_dut.active_sel_q[watch_i] ? 2'd2 : 2'd1;
  assign pending_copy = u_dut.active_sel_q[watch_i] ? 2'd1 : 2'd2;
  assign rows_shadow = lane_rows[watch_lane][0];
  assign rows_active = lane_rows[watch_lane][active_copy];
  assign rows_pending = lane_rows[watch_lane][pending_copy];
  assign write_queued = u_dut.wr_job_q && u_dut.wr_channel_q == watch_i;
  assign handoff_queued = u_dut.handoff_job_q && u_dut.handoff_q.channel == watch_i;

  // Takes that can still delay the watched lane's port: one per due or
  // pending bank of its other channels, and the read of a take in flight
  always_comb begin
    lane_takes_left = CountW'(u_dut.lane_read_q[watch_lane]);
    for (int unsigned c = 0; c < NumChannels; c++) begin
      if ((c >= SlotsPerLane) == watch_lane && c != 32'(watch_i)) begin
        lane_takes_left = lane_takes_left + CountW'(pending_valid[c]);
      end
    end
    if (handoff_queued) begin
      handoff_left = CountW'(5);
      if (watch_job == 3'd0 && watch_phase != 2'd0) begin
        handoff_left = handoff_left + CountW'(3'd4 - 3'(watch_phase));
      end
    end else begin
      handoff_left = CountW'(3'd4 - 3'(watch_phase));
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      // Both lanes walk their rows together, and nothing else happens meanwhile
      if (u_dut.init_q != '0) begin
        assert (u_dut.init_q == '1 && u_dut.init_row_q[0] == u_dut.init_row_q[1]);
        assert (pending_valid == '0 && u_dut.ready_q == '0 && u_dut.lane_read_q == '0);
        assert (lane_job[0] == 3'd0 && lane_job[1] == 3'd0 && u_dut.copy_q == '0);
        assert (!u_dut.wr_job_q && !u_dut.handoff_job_q && u_dut.active_sel_q == '0);
        assert (!loop_read_q[0] && !loop_read_q[1] && return_q == '0);
      end
      if (u_dut.init_q[watch_lane]) begin
        assert (ref_shadow_q == chan_reset() && ref_active_q == chan_reset());
        assert (!pending_q && !u_dut.active_sel_q[watch_i]);
        for (int unsigned k = 0; k < 4; k++) begin
          if ({watch_slot, 2'(k)} < u_dut.init_row_q[watch_lane]) begin
            assert (lane_rows[watch_lane][k] == bank_row(chan_reset()));
          end
        end
      end

      // The phases run on without a job for at most three clocks after the
      // walk, and no bank is due then
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (!u_dut.init_q[l] && lane_job[l] == 3'd0 && lane_phase[l] != 2'd0) begin
          assert (since_walk_q[l] <= CountW'(3) && !u_dut.lane_read_q[l]);
          for (int unsigned c = 0; c < NumChannels; c++) begin
            if ((c >= SlotsPerLane) == (l == 1) && pending_valid[c]) begin
              assert (!u_dut.ready_q[c] && u_dut.window_q[c] > DueW'(12));
            end
          end
        end
      end

      if (!u_dut.init_q[watch_lane]) begin
        // The active copy holds the active bank at all times
        assert (rows_active == bank_row(ref_active_q));

        // The shadow row holds the shadow bank, or the bank before the
        // write or handoff that is on its way to it
        if (write_queued || (watch_slot_busy && watch_job == 3'd2)) begin
          if (watch_slot_busy && watch_phase == 2'd3) begin
            assert (lane_row[watch_lane] == bank_row(ref_shadow_q));
          end else begin
            assert (shadow_write(row_bank(rows_shadow), u_dut.wr_word_q, u_dut.wr_data_q,
                                 u_dut.wr_strb_q) == ref_shadow_q);
          end
        end else if (handoff_queued || (watch_slot_busy && (watch_job == 3'd3 ||
                                                            watch_job == 3'd4))) begin
          if (watch_slot_busy && watch_job == 3'd4 && watch_phase == 2'd3) begin
            assert (lane_row[watch_lane] == bank_row(ref_shadow_q));
          end else begin
            assert (handoff_bank(row_bank(rows_shadow), u_dut.handoff_q, 1'b0) == ref_shadow_q);
          end
        end else begin
          assert (rows_shadow == bank_row(ref_shadow_q));
        end

        // The pending copy holds the pending bank unless its copy or its
        // handoff row is on the way
        if (u_dut.copy_q[watch_i]) begin
          assert (pending_q && !handoff_kind_q && ref_pending_q == commit_bank(ref_shadow_q));
          assert (since_q == SinceW'(copy_since_q));
          assert (!write_queued && !handoff_queued);
          if (watch_slot_busy) begin
            assert (watch_job == 3'd1 && lane_src[watch_lane] == 2'd0);
            assert (lane_dst[watch_lane] == pending_copy);
            if (watch_phase == 2'd1) begin
              assert (lane_rdata[watch_lane] == rows_shadow);
            end
            if (watch_phase == 2'd2) begin
              assert (u_dut.out_q[watch_lane] == rows_shadow);
            end
            if (watch_phase == 2'd3) begin
              assert (lane_row[watch_lane] == bank_row(ref_pending_q));
            end
          end
        end else if (handoff_queued || (watch_slot_busy && watch_job == 3'd3)) begin
          assert (pending_q && handoff_kind_q);
          assert (32'(since_q) + 32'(handoff_left) + 32'(lane_takes_left) <= HandoffDue + 2);
          if (handoff_queued) begin
            assert (since_q <= SinceW'(4));
          end
          if (handoff_queued) begin
            assert (u_dut.handoff_dst_q == pending_copy);
            assert (u_dut.handoff_src_q == 2'd1 || u_dut.handoff_src_q == 2'd2);
            assert (handoff_bank(
                row_bank(lane_rows[watch_lane][u_dut.handoff_src_q]), u_dut.handoff_q, 1'b1
            ) == ref_pending_q);
          end else begin
            assert (lane_dst[watch_lane] == pending_copy);
            assert (lane_src[watch_lane] == 2'd1 || lane_src[watch_lane] == 2'd2);
            if (watch_phase == 2'd3) begin
              assert (lane_row[watch_lane] == bank_row(ref_pending_q));
            end else begin
              assert (handoff_bank(row_bank(lane_rows[watch_lane][lane_src[watch_lane]]),
                                   u_dut.handoff_q, 1'b1) == ref_pending_q);
            end
            if (watch_phase == 2'd1) begin
              assert (lane_rdata[watch_lane] == lane_rows[watch_lane][lane_src[watch_lane]]);
            end
            if (watch_phase == 2'd2) begin
              assert (u_dut.out_q[watch_lane] == lane_rows[watch_lane][lane_src[watch_lane]]);
            end
          end
        end else if (pending_q) begin
          assert (rows_pending == bank_row(ref_pending_q));
        end

        // A shadow write's job reads the shadow row through the macro output
        if (watch_slot_busy && watch_job == 3'd2 || watch_slot_busy && watch_job == 3'd4) begin
          assert (lane_src[watch_lane] == 2'd0);
          assert (lane_dst[watch_lane] == 2'd0);
          if (watch_phase == 2'd1) begin
            assert (lane_rdata[watch_lane] == rows_shadow);
          end
          if (watch_phase == 2'd2) begin
            assert (u_dut.out_q[watch_lane] == rows_shadow);
          end
        end
      end

      // What the loop processor reads is the active bank of its read clock,
      // and what the lane gets back after a take is the bank it took
      if (loop_read_q[1]) begin
        assert (active_cfg == loop_want_q[1]);
      end
      if (return_q[2]) begin
        assert (slot_return[watch_lane].valid && slot_return[watch_lane].slot == watch_slot);
        assert (slot_return[watch_lane].fields.start_sample == return_want_q[2].start_sample);
        assert (slot_return[watch_lane].fields.carrier_freq == return_want_q[2].carrier_freq);
        assert (slot_return[watch_lane].fields.code_rate == return_want_q[2].code_rate);
        assert (slot_return[watch_lane].fields.code_chip == return_want_q[2].code_chip);
        assert (slot_return[watch_lane].fields.code_frac == return_want_q[2].code_frac);
        assert (slot_return[watch_lane].fields.spacing == return_want_q[2].spacing);
        assert (slot_return[watch_lane].fields.very_early_offset ==
                return_want_q[2].very_early_offset);
        assert (slot_return[watch_lane].fields.very_late_offset ==
                return_want_q[2].very_late_offset);
      end
    end
  end

endmodule
