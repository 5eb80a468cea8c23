// Host channel banks in SRAM

`include "bul_assert.svh"

module bul_host_chan_banks
  import bul_pkg::*;
  import bul_host_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Shadow writes and commits, in the clock the slave performs them
    input  logic [NumChannels-1:0] wr_chan_i,
    input  logic [            4:0] wr_word_i,
    input  logic [  AxilDataW-1:0] wr_data_i,
    input  logic [            3:0] wr_strb_i,
    input  logic                   commit_i,
    input  logic [       GenW-1:0] commit_gen_i,
    input  logic [       GenW-1:0] last_gen_i,
    input  logic [NumChannels-1:0] pool_busy_i,
    output logic [NumChannels-1:0] refuse_o,
    output logic                   busy_o,
    output logic                   copying_o,

    // Register reads of bank words
    input  logic                 rd_req_i,
    input  logic [          1:0] rd_bank_i,
    input  logic [    ChanW-1:0] rd_channel_i,
    input  logic [          4:0] rd_word_i,
    output logic                 rd_valid_o,
    output logic [AxilDataW-1:0] rd_data_o,

    // Handoffs from the scheduler
    input logic     handoff_take_i,
    input handoff_t handoff_i,

    // Lanes, the slot fields of a taken bank three clocks after the take
    output chan_take_t   [NumChannels-1:0]           chan_take_o,
    output logic         [NumChannels-1:0][GenW-1:0] chan_pending_generation_o,
    output logic         [NumChannels-1:0]           chan_pending_ready_o,
    input  bank_apply_t  [   NumLanes-1:0]           bank_apply_i,
    output slot_return_t [   NumLanes-1:0]           slot_return_o,

    // Loop processor, the active bank of one channel two clocks after a read
    // taken while active_ready_o is high
    input  logic                  active_read_i,
    input  logic      [ChanW-1:0] active_channel_i,
    output logic                  active_ready_o,
    output chan_cfg_t             active_cfg_o,

    // Register state
    output logic [NumChannels-1:0]           dirty_o,
    output logic [NumChannels-1:0]           pending_valid_o,
    output logic [NumChannels-1:0]           pending_due_o,
    output logic [NumChannels-1:0][GenW-1:0] pending_gen_o,
    output logic [NumChannels-1:0][GenW-1:0] active_gen_o
);

  localparam int unsigned RowW = MacroCount * MacroW;
  localparam int unsigned RowAddrW = 6;
  localparam int unsigned CfgW = $bits(chan_cfg_t);

  // A handoff's pending row is written within this many clocks of its
  // handshake, with up to 12 lane reads ahead of each of its two accesses
  localparam int unsigned HandoffDue = 16;

  // Row of one copy of a slot's bank
  function automatic logic [RowAddrW-1:0] row_address(logic [SlotW-1:0] slot, logic [1:0] copy);
    return {slot, copy};
  endfunction

  // Copy of the pair that the select names
  function automatic logic [1:0] pair_copy(logic select);
    return select ? 2'd2 : 2'd1;
  endfunction

  function automatic logic [RowW-1:0] cfg_row(chan_cfg_t cfg);
    return RowW'(cfg);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chan_cfg_t row_cfg(logic [RowW-1:0] row);
    return chan_cfg_t'(row[CfgW-1:0]);
  endfunction

  // Fields that a handoff replaces, the channel is decoded apart
  function automatic chan_cfg_t handoff_fields(chan_cfg_t cfg, handoff_t handoff, logic mark);
    chan_cfg_t result;
    result              = cfg;
    result.prn          = handoff.prn;
    result.start_sample = handoff.start_sample;
    result.carrier_freq = handoff.carrier_freq;
    result.code_rate    = handoff.code_rate;
    result.code_chip    = handoff.code_chip;
    result.code_frac    = handoff.code_frac;
    result.enable       = 1'b1;
    if (mark) begin
      result.handoff = 1'b1;
    end
    return result;
  endfunction

  // Fields that decide a take
  function automatic chan_take_t take_fields(chan_cfg_t cfg);
    chan_take_t result;
    result.enable   = cfg.enable;
    result.reload   = cfg.reload;
    result.handoff  = cfg.handoff;
    result.prn      = cfg.prn;
    result.dump_len = cfg.dump_len;
    return result;
  endfunction

  // Fields that a lane keeps per slot
  function automatic slot_fields_t slot_fields(chan_cfg_t cfg);
    slot_fields_t result;
    result.spacing           = cfg.spacing;
    result.very_early_offset = cfg.very_early_offset;
    result.very_late_offset  = cfg.very_late_offset;
    result.start_sample      = cfg.start_sample;
    result.carrier_freq      = cfg.carrier_freq;
    result.code_rate         = cfg.code_rate;
    result.code_chip         = cfg.code_chip;
    result.code_frac         = cfg.code_frac;
    return result;
  endfunction

  // Take fields of a handoff's bank
  function automatic chan_take_t handoff_take(chan_take_t take, handoff_t handoff);
    chan_take_t result;
    result         = take;
    result.prn     = handoff.prn;
    result.enable  = 1'b1;
    result.handoff = 1'b1;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] strobe_merge(logic [31:0] old_data, logic [31:0] new_data,
                                               logic [3:0] strb);
    logic [31:0] data;
    for (int unsigned b = 0; b < 4; b++) begin
      data[8*b+:8] = strb[b] ? new_data[8*b+:8] : old_data[8*b+:8];
    end
    return data;
  endfunction

  localparam chan_take_t TakeReset = take_fields(chan_reset());

  // Channel state
  logic       [NumChannels-1:0]                   dirty_q;
  logic       [NumChannels-1:0]                   pending_valid_q;
  logic       [NumChannels-1:0][        GenW-1:0] pending_gen_q;
  logic       [NumChannels-1:0][        GenW-1:0] active_gen_q;
  logic       [NumChannels-1:0]                   active_sel_q;
  logic       [NumChannels-1:0][        DueW-1:0] window_q;
  logic       [NumChannels-1:0]                   ready_q;
  logic       [NumChannels-1:0]                   copy_q;
  chan_take_t [NumChannels-1:0]                   take_q;
  logic       [NumChannels-1:0]                   apply;
  logic       [NumChannels-1:0]                   handoff_here;
  logic       [NumChannels-1:0]                   refuse;
  logic       [NumChannels-1:0]                   take_commit;
  logic       [NumChannels-1:0]                   copied;
  logic       [   NumLanes-1:0][SlotsPerLane-1:0] copied_lane;

  // Requests waiting for a lane's port
  logic                                           wr_job_q;
  logic       [      ChanW-1:0]                   wr_channel_q;
  logic       [            4:0]                   wr_word_q;
  logic       [  AxilDataW-1:0]                   wr_data_q;
  logic       [            3:0]                   wr_strb_q;
  logic                                           rd_job_q;
  logic       [      ChanW-1:0]                   rd_channel_q;
  logic       [            1:0]                   rd_copy_q;
  logic       [            4:0]                   rd_word_q;
  logic                                           handoff_job_q;
  handoff_t                                       handoff_q;
  logic       [            1:0]                   handoff_src_q;
  logic       [            1:0]                   handoff_dst_q;
  logic                                           active_lane_q;
  logic                                           active_lane_out_q;

  // Lane reads of a taken bank, from the apply to the registered macro output
  logic       [   NumLanes-1:0]                   lane_read_q;
  logic       [   NumLanes-1:0][       SlotW-1:0] lane_read_slot_q;
  logic       [   NumLanes-1:0]                   lane_access_q;
  logic       [   NumLanes-1:0][       SlotW-1:0] lane_access_slot_q;
  logic       [   NumLanes-1:0]                   lane_return_q;
  logic       [   NumLanes-1:0][       SlotW-1:0] lane_return_slot_q;
  logic       [   NumLanes-1:0]                   handoff_row_busy;

  // Per-lane results
  logic       [   NumLanes-1:0]                   lane_busy;
  logic       [   NumLanes-1:0]                   init_q;
  logic       [   NumLanes-1:0][    RowAddrW-1:0] init_row_q;
  logic       [   NumLanes-1:0]                   wr_taken;
  logic       [   NumLanes-1:0]                   handoff_taken;
  logic       [   NumLanes-1:0][        RowW-1:0] out_q;
  logic       [   NumLanes-1:0][        RowW-1:0] copy_row;
  logic       [   NumLanes-1:0]                   rd_valid;
  logic       [   NumLanes-1:0][            31:0] rd_data;

  // Decode the apply, handoff and refusal of each channel
  always_comb begin
    apply        = '0;
    handoff_here = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (bank_apply_i[l].valid) begin
        apply[bank_apply_i[l].channel] = 1'b1;
      end
    end
    if (handoff_take_i) begin
      handoff_here[handoff_i.channel] = 1'b1;
    end
    refuse      = commit_i ? dirty_q & (pool_busy_i | handoff_here) : '0;
    take_commit = commit_i ? dirty_q & ~refuse : '0;
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lanes
    localparam int unsigned First = l * SlotsPerLane;
    localparam logic [ChanW-1:0] FirstChannel = ChanW'(First);

    typedef enum logic [2:0] {
      JobNone,
      JobCopy,
      JobWrite,
      JobHandoffPending,
      JobHandoffShadow,
      JobRead
    } job_e;

    typedef enum logic [1:0] {
      PhaseRead,
      PhaseAccess,
      PhaseCapture,
      PhaseWrite
    } phase_e;

    job_e                         job_q;
    phase_e                       phase_q;
    logic      [       SlotW-1:0] slot_q;
    logic      [             1:0] src_q;
    logic      [             1:0] dst_q;
    logic      [        RowW-1:0] row_q;
    logic                         lp_read;
    logic      [       SlotW-1:0] lp_slot;
    logic                         port_taken;
    logic      [       ChanW-1:0] lane_channel;
    logic                         req;
    logic                         we;
    logic      [    RowAddrW-1:0] addr;
    logic      [        RowW-1:0] rdata;
    logic      [        RowW-1:0] wdata;
    logic                         read_last_q;
    logic      [SlotsPerLane-1:0] copy_wait;
    logic      [SlotsPerLane-1:0] copy_pick;
    logic                         start;
    logic                         mine_wr;
    logic                         mine_rd;
    logic                         mine_handoff;
    chan_cfg_t                    captured;

    assign copy_wait = copy_q[First+:SlotsPerLane];
    assign copy_pick = copy_wait & ~(copy_wait - 1'b1);

    // The lane's read of a taken bank has the port first, then the loop
    // processor's read, so both return at a fixed clock
    assign lp_read = active_read_i && (active_channel_i >= ChanW'(SlotsPerLane)) == (l == 1);
    assign lp_slot = SlotW'(active_channel_i - FirstChannel);
    assign lane_channel = FirstChannel + ChanW'(lane_read_slot_q[l]);
    assign port_taken = lane_read_q[l] || lp_read;

    assign mine_wr = wr_job_q && (wr_channel_q >= ChanW'(SlotsPerLane)) == (l == 1);
    assign mine_rd = rd_job_q && (rd_channel_q >= ChanW'(SlotsPerLane)) == (l == 1);
    assign mine_handoff = handoff_job_q && (handoff_q.channel >= ChanW'(SlotsPerLane)) == (l == 1);
    assign start = job_q == JobNone && !init_q[l];

    // Drive the macro port. RAM contents are never assumed, so every row is
    // written with the reset bank before the first job.
    always_comb begin
      req   = 1'b0;
      we    = 1'b0;
      addr  = row_address(slot_q, src_q);
      wdata = row_q;
      if (lane_read_q[l]) begin
        req  = 1'b1;
        addr = row_address(lane_read_slot_q[l], pair_copy(active_sel_q[lane_channel]));
      end else if (init_q[l]) begin
        req   = !lp_read;
        we    = 1'b1;
        addr  = init_row_q[l];
        wdata = cfg_row(chan_reset());
      end else if (lp_read) begin
        req  = 1'b1;
        addr = row_address(lp_slot, pair_copy(active_sel_q[active_channel_i]));
      end else if (job_q != JobNone && phase_q == PhaseRead) begin
        req = 1'b1;
      end else if (job_q != JobNone && phase_q == PhaseWrite) begin
        req  = 1'b1;
        we   = 1'b1;
        addr = row_address(slot_q, dst_q);
      end
    end

    for (genvar m = 0; m < MacroCount; m++) begin : gen_macros
      bul_sram_1p #(
          .Depth(1 << RowAddrW),
          .Width(MacroW)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (req),
          .we_i   (we),
          .addr_i (addr),
          .wdata_i(wdata[m*MacroW+:MacroW]),
          .rdata_o(rdata[m*MacroW+:MacroW])
      );
    end

    // Register the macro output after every read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_last_q <= 1'b0;
      end else begin
        read_last_q <= req && !we;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_last_q) begin
        out_q[l] <= rdata;
      end
    end

    assign captured = row_cfg(out_q[l]);

    // Run one job at a time, each a read and a write of one row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_q   <= JobNone;
        phase_q <= PhaseRead;
        slot_q  <= '0;
        src_q   <= '0;
        dst_q   <= '0;
        row_q   <= '0;
      end else begin
        unique case (phase_q)
          PhaseRead: begin
            if (start) begin
              // Take the next job: a handoff, a copy, a read, then a write
              if (mine_handoff) begin
                job_q  <= JobHandoffPending;
                slot_q <= SlotW'(handoff_q.channel - FirstChannel);
                src_q  <= handoff_src_q;
                dst_q  <= handoff_dst_q;
              end else if (copy_pick != '0) begin
                job_q <= JobCopy;
                src_q <= CopyShadow;
                for (int unsigned s = 0; s < SlotsPerLane; s++) begin
                  if (copy_pick[s]) begin
                    slot_q <= SlotW'(s);
                    dst_q  <= pair_copy(!active_sel_q[First+s]);
                  end
                end
              end else if (mine_rd) begin
                job_q  <= JobRead;
                slot_q <= SlotW'(rd_channel_q - FirstChannel);
                src_q  <= rd_copy_q;
              end else if (mine_wr) begin
                job_q  <= JobWrite;
                slot_q <= SlotW'(wr_channel_q - FirstChannel);
                src_q  <= CopyShadow;
                dst_q  <= CopyShadow;
              end
            end else if (!port_taken) begin
              phase_q <= PhaseAccess;
            end
          end

          PhaseAccess: phase_q <= PhaseCapture;

          // Form the row to write from the registered macro output
          PhaseCapture: begin
            unique case (job_q)
              JobCopy: row_q <= cfg_row(commit_bank(captured));
              JobWrite: begin
                row_q <= cfg_row(
                    chan_word_set(
                        captured,
                        wr_word_q,
                        strobe_merge(
                            chan_word(captured, wr_word_q), wr_data_q, wr_strb_q))
                );
              end
              JobHandoffPending: row_q <= cfg_row(handoff_fields(captured, handoff_q, 1'b1));
              JobHandoffShadow: row_q <= cfg_row(handoff_fields(captured, handoff_q, 1'b0));
              default: row_q <= out_q[l];
            endcase
            if (job_q == JobRead) begin
              job_q   <= JobNone;
              phase_q <= PhaseRead;
            end else begin
              phase_q <= PhaseWrite;
            end
          end

          PhaseWrite: begin
            if (!port_taken) begin
              phase_q <= PhaseRead;
              if (job_q == JobHandoffPending) begin
                job_q <= JobHandoffShadow;
                src_q <= CopyShadow;
                dst_q <= CopyShadow;
              end else begin
                job_q <= JobNone;
              end
            end
          end

          default: phase_q <= PhaseRead;
        endcase
      end
    end

    // Report the jobs taken and the copies written
    assign wr_taken[l] = start && phase_q == PhaseRead && mine_wr && !mine_handoff &&
        copy_pick == '0 && !mine_rd;
    assign handoff_taken[l] = start && phase_q == PhaseRead && mine_handoff;

    always_comb begin
      copied_lane[l] = '0;
      if (job_q == JobCopy && phase_q == PhaseWrite && !port_taken) begin
        copied_lane[l][slot_q] = 1'b1;
      end
    end

    assign copy_row[l] = row_q;
    assign rd_valid[l] = job_q == JobRead && phase_q == PhaseCapture;
    assign rd_data[l] = chan_word(captured, rd_word_q);
    assign lane_busy[l] = job_q != JobNone || init_q[l];
    assign handoff_row_busy[l] = mine_handoff || job_q == JobHandoffPending;

    // Walk every row once after reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        init_q[l]     <= 1'b1;
        init_row_q[l] <= '0;
      end else if (init_q[l] && !port_taken) begin
        init_row_q[l] <= init_row_q[l] + 1'b1;
        if (init_row_q[l] == '1) begin
          init_q[l] <= 1'b0;
        end
      end
    end

    `BUL_ASSERT(LaneReadAfterInit, lane_read_q[l] |-> !init_q[l], clk_i, rst_ni)
    `BUL_ASSERT(LaneReadAfterHandoffRow,
                lane_read_q[l] && job_q == JobHandoffPending |-> lane_read_slot_q[l] != slot_q,
                clk_i, rst_ni)
    `BUL_ASSERT(
        CopyNeverWritesActive,
        we && job_q == JobCopy |-> dst_q != pair_copy(active_sel_q[FirstChannel+ChanW'(slot_q)]),
        clk_i, rst_ni)
  end

  // Hold each request until a lane takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_job_q           <= 1'b0;
      wr_channel_q       <= '0;
      wr_word_q          <= '0;
      wr_data_q          <= '0;
      wr_strb_q          <= '0;
      rd_job_q           <= 1'b0;
      rd_channel_q       <= '0;
      rd_copy_q          <= '0;
      rd_word_q          <= '0;
      handoff_job_q      <= 1'b0;
      handoff_q          <= '0;
      handoff_src_q      <= '0;
      handoff_dst_q      <= '0;
      active_lane_q      <= 1'b0;
      active_lane_out_q  <= 1'b0;
      lane_read_q        <= '0;
      lane_read_slot_q   <= '0;
      lane_access_q      <= '0;
      lane_access_slot_q <= '0;
      lane_return_q      <= '0;
      lane_return_slot_q <= '0;
    end else begin
      if (wr_taken != '0) begin
        wr_job_q <= 1'b0;
      end
      if (wr_chan_i != '0) begin
        wr_job_q  <= 1'b1;
        wr_word_q <= wr_word_i;
        wr_data_q <= wr_data_i;
        wr_strb_q <= wr_strb_i;
        for (int unsigned c = 0; c < NumChannels; c++) begin
          if (wr_chan_i[c]) begin
            wr_channel_q <= ChanW'(c);
          end
        end
      end

      // A pending bank that is not valid reads as the active bank, which it
      // equals in a block without the pair
      if (rd_valid != '0) begin
        rd_job_q <= 1'b0;
      end
      if (rd_req_i) begin
        rd_job_q     <= 1'b1;
        rd_channel_q <= rd_channel_i;
        rd_word_q    <= rd_word_i;
        if (rd_bank_i == 2'(BankShadow)) begin
          rd_copy_q <= CopyShadow;
        end else if (rd_bank_i == 2'(BankPending) && pending_valid_q[rd_channel_i]) begin
          rd_copy_q <= pair_copy(!active_sel_q[rd_channel_i]);
        end else begin
          rd_copy_q <= pair_copy(active_sel_q[rd_channel_i]);
        end
      end

      // Build the handoff's bank on its base copy, which is the pending copy
      // if one is valid and the active copy otherwise. An apply in the same
      // clock flips the pair, so the copies are chosen now.
      if (handoff_taken != '0) begin
        handoff_job_q <= 1'b0;
      end
      if (handoff_take_i) begin
        handoff_job_q <= 1'b1;
        handoff_q <= handoff_i;
        handoff_src_q <= pair_copy(
            active_sel_q[handoff_i.channel] ^ pending_valid_q[handoff_i.channel]
        );
        handoff_dst_q <= pair_copy(!(active_sel_q[handoff_i.channel] ^ apply[handoff_i.channel]));
      end

      // Follow each read's lane to its output clock, so reads can come in
      // every clock
      if (active_read_i) begin
        active_lane_q <= active_channel_i >= ChanW'(SlotsPerLane);
      end
      active_lane_out_q <= active_lane_q;

      // Read the new active row of each taken bank in the clock after the take
      for (int unsigned l = 0; l < NumLanes; l++) begin
        lane_read_q[l]        <= bank_apply_i[l].valid;
        lane_read_slot_q[l]   <= SlotW'(bank_apply_i[l].channel - ChanW'(l * SlotsPerLane));
        lane_access_q[l]      <= lane_read_q[l];
        lane_access_slot_q[l] <= lane_read_slot_q[l];
        lane_return_q[l]      <= lane_access_q[l];
        lane_return_slot_q[l] <= lane_access_slot_q[l];
      end
    end
  end

  // Channel state. Later assignments win, so a commit or a handoff replaces
  // the bank that an apply takes in the same clock.
  for (genvar c = 0; c < NumChannels; c++) begin : gen_channels
    localparam int unsigned Lane = c / SlotsPerLane;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dirty_q[c]         <= 1'b0;
        pending_valid_q[c] <= 1'b0;
        pending_gen_q[c]   <= '0;
        active_gen_q[c]    <= '0;
        active_sel_q[c]    <= 1'b0;
        window_q[c]        <= '0;
        ready_q[c]         <= 1'b0;
        copy_q[c]          <= 1'b0;
        take_q[c]          <= TakeReset;
      end else begin
        // Flip the pair at the apply, so the epoch writes no RAM
        if (apply[c]) begin
          active_sel_q[c]    <= !active_sel_q[c];
          active_gen_q[c]    <= pending_gen_q[c];
          pending_valid_q[c] <= 1'b0;
          ready_q[c]         <= 1'b0;
        end

        if (wr_chan_i[c]) begin
          dirty_q[c] <= 1'b1;
        end

        // Count the setup window down, ready from the clock after the due clock
        if (window_q[c] != '0) begin
          window_q[c] <= window_q[c] - 1'b1;
          if (window_q[c] == DueW'(1) && pending_valid_q[c] && !apply[c]) begin
            ready_q[c] <= 1'b1;
          end
        end

        // Mark the commit pending at once and copy its bank later
        if (take_commit[c]) begin
          pending_gen_q[c]   <= commit_gen_i;
          pending_valid_q[c] <= 1'b1;
          dirty_q[c]         <= 1'b0;
          window_q[c]        <= DueW'(SetupWindow);
          ready_q[c]         <= 1'b0;
          copy_q[c]          <= 1'b1;
        end

        // Keep the take fields of the copied bank
        if (copied[c]) begin
          copy_q[c] <= 1'b0;
          take_q[c] <= take_fields(row_cfg(copy_row[Lane]));
        end

        // A handoff is due once its pending row is written
        if (handoff_here[c]) begin
          pending_gen_q[c]   <= last_gen_i;
          pending_valid_q[c] <= 1'b1;
          window_q[c]        <= DueW'(HandoffDue);
          ready_q[c]         <= 1'b0;
          take_q[c]          <= handoff_take(take_q[c], handoff_i);
        end
      end
    end
  end

  assign copied = copied_lane;

  // Measure the copy against its bound
  logic [7:0] copy_clocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_clocks_q <= '0;
    end else if (copy_q == '0) begin
      copy_clocks_q <= '0;
    end else if (copy_clocks_q != '1) begin
      copy_clocks_q <= copy_clocks_q + 1'b1;
    end
  end

  // Outputs
  assign busy_o = lane_busy != '0 || copy_q != '0 || wr_job_q || rd_job_q || handoff_job_q;
  assign copying_o = copy_q != '0;
  assign refuse_o = refuse;
  assign rd_valid_o = rd_valid != '0;
  assign rd_data_o = rd_valid[1] ? rd_data[1] : rd_data[0];
  assign active_cfg_o = row_cfg(out_q[active_lane_out_q]);
  assign active_ready_o = lane_read_q == '0 && handoff_row_busy == '0;

  for (genvar l = 0; l < NumLanes; l++) begin : gen_returns
    assign slot_return_o[l].valid  = lane_return_q[l];
    assign slot_return_o[l].slot   = lane_return_slot_q[l];
    assign slot_return_o[l].fields = slot_fields(row_cfg(out_q[l]));
  end
  assign chan_take_o = take_q;
  assign chan_pending_generation_o = pending_gen_q;
  assign chan_pending_ready_o = ready_q;
  assign dirty_o = dirty_q;
  assign pending_valid_o = pending_valid_q;
  assign pending_due_o = ready_q;
  assign pending_gen_o = pending_gen_q;
  assign active_gen_o = active_gen_q;

  `BUL_ASSERT(LoopReadAfterInit, active_read_i |-> init_q == '0, clk_i, rst_ni)
  `BUL_ASSERT(LoopReadWhenReady, active_read_i |-> active_ready_o, clk_i, rst_ni)
  `BUL_ASSERT(ApplyOnlyReady, (apply & ~ready_q) == '0, clk_i, rst_ni)
  `BUL_ASSERT(CopyEndsInTime, copy_clocks_q < 8'(CopyClocks), clk_i, rst_ni)
  `BUL_ASSERT(HandoffNotDuringJob, handoff_take_i |-> !busy_o, clk_i, rst_ni)
  `BUL_ASSERT(WriteNotDuringJob, wr_chan_i != '0 |-> !busy_o, clk_i, rst_ni)
  `BUL_ASSERT(CommitNotDuringJob, commit_i |-> !busy_o, clk_i, rst_ni)

endmodule
