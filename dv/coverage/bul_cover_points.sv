// Cover points of the top-level test plan

module bul_cover_points
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register slave
    input logic [AxilAddrW-1:0] s_axil_awaddr_i,
    input logic s_axil_awvalid_i,
    input logic s_axil_awready_o,
    input logic [AxilDataW-1:0] s_axil_wdata_i,
    input logic s_axil_wvalid_i,
    input logic s_axil_wready_o,
    input logic [AxilAddrW-1:0] s_axil_araddr_i,
    input logic s_axil_arvalid_i,
    input logic s_axil_arready_o,
    input logic [AxilDataW-1:0] s_axil_rdata_o,
    input logic s_axil_rvalid_o,
    input logic s_axil_rready_i,

    // Front end, channels and lanes
    input logic dfe_valid,
    input logic [NumChannels-1:0] chan_pending_valid,
    input bank_apply_t [NumLanes-1:0] bank_apply,
    input logic [NumLanes-1:0] dump_push_valid,
    input logic [NumLanes-1:0][SlotW-1:0] dump_push_slot,
    input logic [NumLanes-1:0] meas_valid,
    input meas_entry_t [NumLanes-1:0] meas_entry,
    input chan_status_t [NumChannels-1:0] chan_status,

    // Capture buffer
    input region_status_t [NumRegions-1:0] region_status,
    input logic dma_req_valid,
    input logic dma_req_ready,
    input logic dma_valid,
    input logic dma_ready,
    input logic dma_last,

    // Search
    input logic cmd_valid,
    input logic cmd_ready,
    input command_t command,
    input logic abort_request,
    input logic search_active,
    input logic dp_op_valid,
    input logic dp_op_ready,
    input dp_op_t dp_op,
    input logic result_valid,
    input logic result_ready,
    input result_record_t result
);

  localparam logic [AxilAddrW-1:0] CommitAddr = AxilAddrW'(16'h0008);
  localparam logic [AxilAddrW-1:0] RingBaseAddr = AxilAddrW'(16'h0400);
  localparam int RingStride = 16'h0040;
  localparam int NumRings = 4;
  localparam int SetupClocks = 512;
  localparam int EpochWindowClocks = 24;
  localparam int BitSamples = 40_960;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseSearch,
    PhaseCheck,
    PhaseVerify,
    PhaseCaptureOut
  } command_phase_e;

  // Register writes and reads as the slave accepts them
  logic [AxilAddrW-1:0] write_addr_q = '0;
  logic write_addr_held_q = 1'b0;
  logic [AxilDataW-1:0] write_data_q = '0;
  logic write_data_held_q = 1'b0;
  logic [AxilAddrW-1:0] read_addr_q = '0;
  logic write_done;
  logic [AxilAddrW-1:0] write_addr;
  logic [AxilDataW-1:0] write_data;

  always_comb begin
    write_addr = s_axil_awvalid_i && s_axil_awready_o ? s_axil_awaddr_i : write_addr_q;
    write_data = s_axil_wvalid_i && s_axil_wready_o ? s_axil_wdata_i : write_data_q;
    write_done = (write_addr_held_q || (s_axil_awvalid_i && s_axil_awready_o)) &&
        (write_data_held_q || (s_axil_wvalid_i && s_axil_wready_o));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || write_done) begin
      write_addr_held_q <= 1'b0;
      write_data_held_q <= 1'b0;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        write_addr_q <= s_axil_awaddr_i;
        write_addr_held_q <= 1'b1;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        write_data_q <= s_axil_wdata_i;
        write_data_held_q <= 1'b1;
      end
    end
    if (s_axil_arvalid_i && s_axil_arready_o) read_addr_q <= s_axil_araddr_i;
  end

  // Commit in the take point of a slot whose epoch and latch fall on that sample
  //
  // A slot s of a lane reads its pending bank 3 + s clocks after the strobe of the
  // DFE sample, so a COMMIT performed 2 + s clocks after the strobe meets the take.
  logic commit;
  int since_strobe_q = 0;
  int commit_slot_q = -1;
  int commit_age_q = EpochWindowClocks;
  longint commit_clock_q = -SetupClocks;
  longint clock_q = 0;
  logic applied_since_commit_q = 1'b1;
  logic [NumLanes-1:0] slot_pushed_q = '0;
  logic [NumLanes-1:0] slot_latched_q = '0;
  logic commit_epoch_latch;
  logic replacing_commit;

  assign commit = rst_ni && write_done && write_addr == CommitAddr;

  always_ff @(posedge clk_i) begin
    clock_q <= clock_q + 1;
    since_strobe_q <= dfe_valid ? 0 : since_strobe_q + 1;
    if (commit) begin
      commit_slot_q <= since_strobe_q - 1;
      commit_age_q <= 0;
      slot_pushed_q <= '0;
      slot_latched_q <= '0;
    end else if (commit_age_q < EpochWindowClocks) begin
      commit_age_q <= commit_age_q + 1;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (dump_push_valid[lane] && int'(dump_push_slot[lane]) == commit_slot_q)
          slot_pushed_q[lane] <= 1'b1;
        if (meas_valid[lane] && meas_entry[lane].active &&
            int'(meas_entry[lane].channel) == lane * SlotsPerLane + commit_slot_q)
          slot_latched_q[lane] <= 1'b1;
      end
    end
    if (commit) begin
      commit_clock_q <= clock_q;
      applied_since_commit_q <= 1'b0;
    end else if (bank_apply[0].valid || bank_apply[1].valid) begin
      applied_since_commit_q <= 1'b1;
    end
  end

  assign commit_epoch_latch = commit_age_q == EpochWindowClocks - 1 &&
      |(slot_pushed_q & slot_latched_q);

  // A second COMMIT inside the setup window of the first, before any bank was taken
  assign replacing_commit = commit && !applied_since_commit_q &&
      clock_q - commit_clock_q < longint'(SetupClocks) && |chan_pending_valid;

  // Bit edge inside a coherent block of a Sum
  function automatic logic edge_inside(dp_op_t op);
    longint edge_sample, block_samples;
    edge_sample = longint'(op.bit_edge_ms) * FftPoints + longint'(op.bit_edge_sample);
    block_samples = longint'(op.k_ms) * FftPoints;
    for (int period = 1; period < 8; period++) begin
      longint at = edge_sample + longint'(period - 1) * BitSamples;
      if (at > 0 && at < block_samples && op.data_signs[period] != op.data_signs[period-1])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  logic bit_edge_in_block;
  assign bit_edge_in_block = rst_ni && dp_op_valid && dp_op_ready && dp_op.kind == DpOpSum &&
      edge_inside(dp_op);

  // Detected peak on the first or last cell of the 1,023-chip code period
  logic result_taken;
  logic peak_at_wrap;
  assign result_taken = rst_ni && result_valid && result_ready;
  assign peak_at_wrap = result_taken && result.detected &&
      (result.peaks[0].peak.code_cell == CellW'(FftPoints - 1) ||
       result.peaks[0].peak.code_cell == '0);

  // Phase of the running command, from its operations and records
  command_phase_e phase_q = PhaseIdle;
  logic check_record_seen_q = 1'b0;
  logic abort_q = 1'b0;
  logic abort_edge;

  always_ff @(posedge clk_i) begin
    abort_q <= abort_request;
    if (!rst_ni) begin
      phase_q <= PhaseIdle;
      check_record_seen_q <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      phase_q <= command.opcode == CmdCaptureOut ? PhaseCaptureOut : PhaseSearch;
      check_record_seen_q <= 1'b0;
    end else if (phase_q != PhaseIdle && phase_q != PhaseCaptureOut) begin
      if (result_taken && result.phase == 2'd2) phase_q <= PhaseVerify;
      else if (phase_q == PhaseSearch && dp_op_valid && dp_op_ready && dp_op.kind == DpOpLeak)
        phase_q <= PhaseCheck;
      else if (phase_q == PhaseSearch && result_taken && result.phase == 2'd1)
        phase_q <= PhaseCheck;
      else if (phase_q == PhaseCheck && check_record_seen_q && dp_op_valid && dp_op_ready &&
               dp_op.kind == DpOpSum)
        phase_q <= PhaseVerify;
      if (result_taken && result.phase == 2'd1) check_record_seen_q <= 1'b1;
    end
  end

  assign abort_edge = rst_ni && abort_request && !abort_q && search_active;

  // Pin reset while a region captures or a DMA transfer runs
  logic rst_n_q = 1'b0;
  logic capturing_q = 1'b0;
  logic dma_busy_q = 1'b0;
  logic capturing;

  always_comb begin
    capturing = 1'b0;
    for (int region = 0; region < NumRegions; region++)
      if (region_status[region].state == RegionCapturing) capturing = 1'b1;
  end

  // Sample the reset on the clock, so that the state before its fall is still seen
  always_ff @(posedge clk_i) begin
    rst_n_q <= rst_ni;
    capturing_q <= rst_ni && capturing;
    if (!rst_ni) dma_busy_q <= 1'b0;
    else if (dma_req_valid && dma_req_ready) dma_busy_q <= 1'b1;
    else if (dma_valid && dma_ready && dma_last) dma_busy_q <= 1'b0;
  end

  // Ring full as the host sees it from PRODUCER and CONSUMER
  logic [NumRings-1:0][4:0] ring_size_log2_q = '0;
  logic [NumRings-1:0][31:0] ring_consumer_q = '0;
  logic [NumRings-1:0] ring_full;

  always_ff @(posedge clk_i) begin
    ring_full <= '0;
    for (int ring = 0; ring < NumRings; ring++) begin
      logic [AxilAddrW-1:0] base;
      base = RingBaseAddr + AxilAddrW'(ring * RingStride);
      if (!rst_ni) begin
        ring_size_log2_q[ring] <= '0;
        ring_consumer_q[ring]  <= '0;
      end else begin
        if (write_done && write_addr == base + AxilAddrW'(8))
          ring_size_log2_q[ring] <= write_data[4:0];
        if (ring > 0 && write_done && write_addr == base + AxilAddrW'(16'h14))
          ring_consumer_q[ring] <= write_data;
        if (ring == 0 && s_axil_rvalid_o && s_axil_rready_i &&
            read_addr_q == base + AxilAddrW'(16'h14))
          ring_consumer_q[ring] <= s_axil_rdata_o;

        // Output rings: the block's PRODUCER; command ring: the host's own PRODUCER
        if (ring > 0 && s_axil_rvalid_o && s_axil_rready_i &&
            read_addr_q == base + AxilAddrW'(16'h10) &&
            s_axil_rdata_o - ring_consumer_q[ring] == 32'd1 << ring_size_log2_q[ring])
          ring_full[ring] <= 1'b1;
        if (ring == 0 && write_done && write_addr == base + AxilAddrW'(16'h10) &&
            write_data - ring_consumer_q[ring] == 32'd1 << ring_size_log2_q[ring])
          ring_full[ring] <= 1'b1;
      end
    end
  end

  // Tracking mode changes of every channel
  track_mode_e mode_q[NumChannels];
  logic [NumChannels-1:0] mode_known_q = '0;

  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      mode_q[channel] <= chan_status[channel].mode;
      mode_known_q[channel] <= rst_ni;
    end
  end

  // Single events
  cover_commit_epoch_latch :
  cover property (@(posedge clk_i) commit_epoch_latch);
  cover_replacing_commit :
  cover property (@(posedge clk_i) replacing_commit);
  cover_bit_edge_in_block :
  cover property (@(posedge clk_i) bit_edge_in_block);
  cover_peak_at_wrap :
  cover property (@(posedge clk_i) peak_at_wrap);
  cover_reset_in_capture :
  cover property (@(posedge clk_i) rst_n_q && !rst_ni && capturing_q);
  cover_reset_in_dma :
  cover property (@(posedge clk_i) rst_n_q && !rst_ni && dma_busy_q);

  // Abort in each phase of a command
  covergroup cg_abort with function sample (command_phase_e phase);
    option.per_instance = 1;
    cp_abort_phase: coverpoint phase {
      bins search = {PhaseSearch};
      bins check = {PhaseCheck};
      bins verification = {PhaseVerify};
      bins capture_out = {PhaseCaptureOut};
    }
  endgroup

  // Ring full on each ring
  covergroup cg_ring with function sample (int ring);
    option.per_instance = 1;
    cp_ring_full: coverpoint ring {
      bins command = {0};
      bins result = {1};
      bins measurement = {2};
      bins dump = {3};
    }
  endgroup

  // Status of every result record
  covergroup cg_status with function sample (result_status_e status);
    option.per_instance = 1;
    cp_result_status: coverpoint status {
      bins ok = {ResultOk};
      bins malformed = {ResultMalformed};
      bins region_not_valid = {ResultRegionNotValid};
      bins no_verify_span = {ResultNoVerifySpan};
      bins aborted = {ResultAborted};
      bins bus_error = {ResultBusError};
      bins cross_rejected = {ResultCrossRejected};
      bins not_confirmed = {ResultNotConfirmed};
      bins data_bits_missing = {ResultDataBitsMissing};
    }
  endgroup

  // Tracking mode of a channel at its measurement latch
  covergroup cg_mode with function sample (track_mode_e mode);
    option.per_instance = 1;
    cp_mode: coverpoint mode {
      bins fll = {TrackFll};
      bins pll = {TrackPll};
      bins weak_signal = {TrackWeak};
      bins stopped = {TrackStopped};
    }
  endgroup

  // Mode changes of the loop processor, old mode in the upper bits
  covergroup cg_mode_change with function sample (logic [3:0] change);
    option.per_instance = 1;
    cp_mode_change: coverpoint change {
      bins fll_to_pll = {{TrackFll, TrackPll}};
      bins pll_to_fll = {{TrackPll, TrackFll}};
      bins pll_to_weak = {{TrackPll, TrackWeak}};
      bins weak_to_pll = {{TrackWeak, TrackPll}};
      bins weak_to_fll = {{TrackWeak, TrackFll}};
      bins pll_to_stopped = {{TrackPll, TrackStopped}};
      bins weak_to_stopped = {{TrackWeak, TrackStopped}};
      bins stopped_to_fll = {{TrackStopped, TrackFll}};
    }
  endgroup

  cg_abort u_cg_abort = new();
  cg_ring u_cg_ring = new();
  cg_status u_cg_status = new();
  cg_mode u_cg_mode = new();
  cg_mode_change u_cg_mode_change = new();

  // Sample the groups
  always @(posedge clk_i) begin
    if (abort_edge) u_cg_abort.sample(phase_q);
    for (int ring = 0; ring < NumRings; ring++) if (ring_full[ring]) u_cg_ring.sample(ring);
    if (result_taken) u_cg_status.sample(result_status_e'(result.header.flags));
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (rst_ni && meas_valid[lane] && meas_entry[lane].active)
        u_cg_mode.sample(chan_status[meas_entry[lane].channel].mode);
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (rst_ni && mode_known_q[channel] && chan_status[channel].mode != mode_q[channel])
        u_cg_mode_change.sample({mode_q[channel], chan_status[channel].mode});
    end
  end
endmodule

bind bul_baseband bul_cover_points u_cover_points (.*);
