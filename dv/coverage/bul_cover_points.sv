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
    input logic [AxilDataW/8-1:0] s_axil_wstrb_i,
    input logic s_axil_wvalid_i,
    input logic s_axil_wready_o,
    input logic [1:0] s_axil_bresp_o,
    input logic s_axil_bvalid_o,
    input logic [AxilAddrW-1:0] s_axil_araddr_i,
    input logic s_axil_arvalid_i,
    input logic s_axil_arready_o,
    input logic [AxilDataW-1:0] s_axil_rdata_o,
    input logic [1:0] s_axil_rresp_o,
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
    input logic handoff_valid,
    input logic handoff_ready,
    input handoff_t handoff,
    input logic [NumChannels-1:0] pool_busy,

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
    input logic search_take,
    input logic dp_op_valid,
    input logic dp_op_ready,
    input dp_op_t dp_op,
    input logic nca_pass_valid,
    input logic nca_pass_done,
    input logic result_valid,
    input logic result_ready,
    input result_record_t result
);

  localparam logic [AxilAddrW-1:0] CommitAddr = AxilAddrW'(16'h0008);
  localparam logic [AxilAddrW-1:0] RingBaseAddr = AxilAddrW'(16'h0400);
  localparam logic [AxilAddrW-1:0] ShadowBankAddr = AxilAddrW'(16'h2000);
  localparam int RingStride = 'h40;
  localparam int SizeLog2Offset = 'h08;
  localparam int ProducerOffset = 'h10;
  localparam int ConsumerOffset = 'h14;
  localparam int ShadowBankStride = 'h80;
  localparam int NumRings = 4;
  localparam int RingSizeLog2Reset = 4;
  localparam int RingSizeLog2Max = 16;
  localparam int ReadPerformClock = 3;
  localparam int EpochWindowClocks = 24;
  localparam int BitSamples = 40_960;
  localparam int MsSamples = 2_048;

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
  logic [AxilDataW/8-1:0] write_strb_q = '0;
  logic write_data_held_q = 1'b0;
  logic [AxilAddrW-1:0] read_addr_q = '0;
  logic write_done;
  logic [AxilAddrW-1:0] write_addr;
  logic [AxilDataW-1:0] write_data;
  logic [AxilDataW/8-1:0] write_strb;

  always_comb begin
    write_addr = s_axil_awvalid_i && s_axil_awready_o ? s_axil_awaddr_i : write_addr_q;
    write_data = s_axil_wvalid_i && s_axil_wready_o ? s_axil_wdata_i : write_data_q;
    write_strb = s_axil_wvalid_i && s_axil_wready_o ? s_axil_wstrb_i : write_strb_q;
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
        write_strb_q <= s_axil_wstrb_i;
        write_data_held_q <= 1'b1;
      end
    end
    if (s_axil_arvalid_i && s_axil_arready_o) read_addr_q <= s_axil_araddr_i;
  end

  // Writes as the slave performs them
  //
  // BVALID rises at the end of the clock in which the slave performs a write, which can
  // come long after the handshakes for a write held behind a bank copy. The monitor sees the
  // write one clock late, so the bank and ring state below runs one clock behind the design
  // on registered copies of the other events.
  logic [AxilAddrW-1:0] accepted_addr_q = '0;
  logic [AxilDataW-1:0] accepted_data_q = '0;
  logic [AxilDataW/8-1:0] accepted_strb_q = '0;
  logic bvalid_q = 1'b0;
  logic performed;

  always_ff @(posedge clk_i) begin
    bvalid_q <= rst_ni && s_axil_bvalid_o;
    if (write_done) begin
      accepted_addr_q <= write_addr;
      accepted_data_q <= write_data;
      accepted_strb_q <= write_strb;
    end
  end

  // Keep only writes that took effect, an unmapped address gets SLVERR
  assign performed = rst_ni && s_axil_bvalid_o && !bvalid_q && s_axil_bresp_o == 2'b00;

  // Commit in the take point of a slot whose epoch and latch fall on that sample
  //
  // A slot s of a lane reads its pending bank 3 + s clocks after the strobe of the
  // DFE sample, so a COMMIT performed 2 + s clocks after the strobe meets the take.
  logic commit;
  int since_strobe_q = 0;
  int commit_slot_q = -1;
  int commit_age_q = EpochWindowClocks;
  logic [NumLanes-1:0] slot_pushed_q = '0;
  logic [NumLanes-1:0] slot_latched_q = '0;
  logic commit_epoch_latch;

  assign commit = rst_ni && write_done && write_addr == CommitAddr;

  always_ff @(posedge clk_i) begin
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
  end

  assign commit_epoch_latch = commit_age_q == EpochWindowClocks - 1 &&
      |(slot_pushed_q & slot_latched_q);

  // Dirty and pending channel banks, one clock behind the design
  bank_apply_t [NumLanes-1:0] apply_q = '0;
  logic handoff_taken_q = 1'b0;
  logic [ChanW-1:0] handoff_channel_q = '0;
  logic [NumChannels-1:0] pool_busy_q = '0;
  logic [NumChannels-1:0] shadow_dirty_q = '0;
  logic [NumChannels-1:0] bank_pending_q = '0;
  logic [NumChannels-1:0] shadow_written;
  logic [NumChannels-1:0] committed;
  logic [NumChannels-1:0] taken;
  logic [NumChannels-1:0] handed_off;
  logic [NumChannels-1:0] replaced;
  logic replacing_commit;

  always_ff @(posedge clk_i) begin
    apply_q <= bank_apply;
    handoff_taken_q <= rst_ni && handoff_valid && handoff_ready;
    handoff_channel_q <= handoff.channel;
    pool_busy_q <= pool_busy;
  end

  always_comb begin
    int bank_offset;
    shadow_written = '0;
    taken = '0;
    handed_off = '0;

    // Mark the channel whose shadow bank was written
    bank_offset = int'(accepted_addr_q) - int'(ShadowBankAddr);
    if (performed && bank_offset >= 0 && bank_offset < NumChannels * ShadowBankStride)
      shadow_written[bank_offset/ShadowBankStride] = 1'b1;

    // Collect takes and handoffs
    for (int lane = 0; lane < NumLanes; lane++)
      if (apply_q[lane].valid && int'(apply_q[lane].channel) < NumChannels)
        taken[apply_q[lane].channel] = 1'b1;
    if (handoff_taken_q && int'(handoff_channel_q) < NumChannels)
      handed_off[handoff_channel_q] = 1'b1;

    // Commit every dirty channel outside the busy handoff pool
    committed = performed && accepted_addr_q == CommitAddr ? shadow_dirty_q & ~pool_busy_q : '0;

    // A take in the clock of the commit makes the older bank active, so it is not replaced
    replaced = committed & bank_pending_q & ~taken;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_dirty_q <= '0;
      bank_pending_q <= '0;
    end else begin
      shadow_dirty_q <= (shadow_dirty_q & ~committed) | shadow_written;
      bank_pending_q <= (bank_pending_q & ~taken) | committed | handed_off;
    end
  end

  assign replacing_commit = |replaced;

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

  // Phase of the running command
  //
  // The check phase starts when the last search record is formed. The monitor takes that
  // from one observable, the pass_done of the accumulator that leaves no pass open while no
  // forward frame waits for its inverse frames. The frame stream issues the first forward
  // frame of the next search pass before the inverse frames that end the current pass, so
  // this holds first at the last search pass.
  //
  // The verification phase starts with the first Sum outside the search span, since every
  // Sum of the check phase reads the search span and a verification span that overlaps it
  // is refused. A verification record, as of a phase that only refuses, also moves it there.
  command_t queued_commands[$];
  command_t running_command = '0;
  command_phase_e phase_q = PhaseIdle;
  logic search_take_q = 1'b0;
  int open_passes_q = 0;
  logic [1:0] spectrum_waiting_q = '0;
  logic abort_q = 1'b0;
  logic op_taken;
  logic abort_edge;

  assign op_taken = rst_ni && dp_op_valid && dp_op_ready;

  function automatic logic in_search_span(command_t search_command, dp_op_t op);
    longint first_sample, end_sample;
    first_sample = longint'(search_command.search_start_ms) * MsSamples;
    end_sample = first_sample + longint'(search_command.search_length_ms) * MsSamples;
    return op.region == search_command.search_region && longint'(op.start_offset) >= first_sample &&
        longint'(op.start_offset) < end_sample;
  endfunction

  always @(posedge clk_i) begin
    command_t started;
    logic [1:0] waiting;
    int open;
    abort_q <= abort_request;
    search_take_q <= rst_ni && search_take;
    if (!rst_ni) begin
      queued_commands.delete();
      phase_q <= PhaseIdle;
      open_passes_q <= 0;
      spectrum_waiting_q <= '0;
    end else begin
      // Queue the commands the scheduler accepts
      if (cmd_valid && cmd_ready) queued_commands.push_back(command);

      // Count open passes and forward frames waiting for their inverse frames
      waiting = spectrum_waiting_q;
      open = open_passes_q;
      if (op_taken && dp_op.kind == DpOpForward) waiting[dp_op.spectrum_bank] = 1'b1;
      if (op_taken && dp_op.kind == DpOpInverse) waiting[dp_op.spectrum_bank] = 1'b0;
      if (nca_pass_valid) open++;
      if (nca_pass_done && open > 0) open--;

      // Start the oldest queued command when search_take rises
      if (search_take && !search_take_q) begin
        if (queued_commands.size() == 0) begin
          running_command <= '0;
          phase_q <= PhaseIdle;
        end else begin
          started = queued_commands.pop_front();
          running_command <= started;
          phase_q <= started.opcode == CmdCaptureOut ? PhaseCaptureOut : PhaseSearch;
        end
        open = 0;
        waiting = '0;
      end else if (phase_q == PhaseSearch && nca_pass_done && open == 0 && waiting == '0) begin
        phase_q <= PhaseCheck;
      end else if ((phase_q == PhaseSearch || phase_q == PhaseCheck) &&
                   ((result_taken && result.phase == 2'd2) ||
                    (op_taken && dp_op.kind == DpOpSum && !in_search_span(running_command, dp_op))))
      begin
        phase_q <= PhaseVerify;
      end
      open_passes_q <= open;
      spectrum_waiting_q <= waiting;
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

  // Ring indices and sizes, one clock behind the design
  //
  // A ring is full when PRODUCER - CONSUMER equals its size. The command ring's PRODUCER is
  // written by the host and its CONSUMER advances with every command taken, so its fill is
  // known in every clock. A refused capture-out command also advances CONSUMER, and the
  // monitor learns of that only when the host reads CONSUMER. The block's PRODUCER of an
  // output ring is seen only when the host reads it.
  logic [NumRings-1:0][4:0] ring_size_log2_q = '0;
  logic [31:0] command_producer_q = '0;
  logic [NumRings-1:0][31:0] ring_consumer_q = '0;
  logic command_taken_q = 1'b0;
  int read_age_q = 0;
  logic [31:0] read_consumer_q = '0;
  logic [4:0] read_size_log2_q = '0;
  logic command_full_q = 1'b0;
  logic [NumRings-1:0] seen_full_q = '0;
  logic [NumRings-1:0] ring_full = '0;

  // Give the number of records, SIZE_LOG2 of 0 acts as 1 and above 16 as 16
  function automatic logic [31:0] ring_size(logic [4:0] size_log2);
    int effective;
    effective = size_log2 == 0 ? 1 : int'(size_log2) > RingSizeLog2Max ? RingSizeLog2Max :
        int'(size_log2);
    return 32'd1 << effective;
  endfunction

  // Give the ring of a register address, or -1
  function automatic int ring_of(logic [AxilAddrW-1:0] addr);
    int offset;
    offset = int'(addr) - int'(RingBaseAddr);
    return offset >= 0 && offset < NumRings * RingStride ? offset / RingStride : -1;
  endfunction

  function automatic logic [31:0] merge_bytes(logic [31:0] word, logic [31:0] data,
                                              logic [3:0] strobes);
    for (int lane = 0; lane < 4; lane++) if (strobes[lane]) word[8*lane+:8] = data[8*lane+:8];
    return word;
  endfunction

  always_ff @(posedge clk_i) begin
    logic [NumRings-1:0][4:0] size_log2;
    logic [31:0] producer;
    logic [NumRings-1:0][31:0] consumer;
    logic [NumRings-1:0] rewritten;
    logic [NumRings-1:0] seen_full;
    logic full;
    logic command_full;
    int write_ring, read_ring, word;

    command_taken_q <= rst_ni && cmd_valid && cmd_ready;
    ring_full <= '0;
    if (!rst_ni) begin
      ring_size_log2_q <= {NumRings{5'(RingSizeLog2Reset)}};
      command_producer_q <= '0;
      ring_consumer_q <= '0;
      read_age_q <= 0;
      command_full_q <= 1'b0;
      seen_full_q <= '0;
    end else begin
      size_log2 = ring_size_log2_q;
      producer = command_producer_q;
      consumer = ring_consumer_q;
      rewritten = '0;
      seen_full = seen_full_q;

      // Apply the write performed in the previous clock, strobes on the writable index only
      write_ring = performed ? ring_of(accepted_addr_q) : -1;
      word = int'(accepted_addr_q) % RingStride;
      if (write_ring >= 0 && word == SizeLog2Offset) begin
        size_log2[write_ring] = accepted_data_q[4:0];
        rewritten[write_ring] = 1'b1;
      end
      if (write_ring == 0 && word == ProducerOffset)
        producer = merge_bytes(producer, accepted_data_q, accepted_strb_q);
      if (write_ring > 0 && word == ConsumerOffset) begin
        consumer[write_ring] = merge_bytes(consumer[write_ring], accepted_data_q, accepted_strb_q);
        rewritten[write_ring] = 1'b1;
      end

      // Advance the command ring's CONSUMER with every command taken
      if (command_taken_q) consumer[0] = consumer[0] + 32'd1;

      // Keep CONSUMER and SIZE_LOG2 of the read ring as the read saw them
      read_ring = ring_of(read_addr_q);
      word = int'(read_addr_q) % RingStride;
      if (s_axil_arvalid_i && s_axil_arready_o) read_age_q <= 1;
      else if (read_age_q > ReadPerformClock) read_age_q <= 0;
      else if (read_age_q > 0) read_age_q <= read_age_q + 1;
      if (read_age_q == ReadPerformClock + 1 && read_ring >= 0) begin
        read_consumer_q <= ring_consumer_q[read_ring];
        read_size_log2_q <= ring_size_log2_q[read_ring];
      end

      // Correct the command ring's CONSUMER by the host's read of it
      if (s_axil_rvalid_o && s_axil_rready_i && s_axil_rresp_o == 2'b00) begin
        if (read_ring == 0 && word == ConsumerOffset)
          consumer[0] = consumer[0] + (s_axil_rdata_o - read_consumer_q);

        // Count an output ring full when the host reads its PRODUCER
        if (read_ring > 0 && word == ProducerOffset) begin
          full = s_axil_rdata_o - read_consumer_q == ring_size(read_size_log2_q);
          if (full && !seen_full[read_ring]) ring_full[read_ring] <= 1'b1;
          seen_full[read_ring] = full;
        end
      end

      // Forget a full ring seen before its CONSUMER or size was written
      seen_full_q <= seen_full & ~rewritten;

      // Count the command ring full when it becomes full
      command_full = producer - consumer[0] == ring_size(size_log2[0]);
      if (command_full && !command_full_q) ring_full[0] <= 1'b1;
      command_full_q <= command_full;

      ring_size_log2_q <= size_log2;
      command_producer_q <= producer;
      ring_consumer_q <= consumer;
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
