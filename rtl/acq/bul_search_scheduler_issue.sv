// Search scheduler operation issue

module bul_search_scheduler_issue
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic start_i,

    input pass_desc_t [RingDepth-1:0] ring_i,
    input logic       [ RingPtrW-1:0] write_ptr_i,

    input logic         [    RegionW-1:0] region_i,
    input logic         [BufferAddrW-1:0] span_offset_i,
    input logic         [            7:0] k_ms_i,
    input power_scale_t                   power_scale_i,
    input logic         [            7:0] blocks_i,
    input logic signed  [        HzW-1:0] step_hz_i,
    input logic         [       NcoW-1:0] step_word_i,
    input logic         [           15:0] threshold_factor_i,
    input logic         [       GenW-1:0] generation_i,
    input logic                           final_release_i,

    output logic     dp_op_valid_o,
    input  logic     dp_op_ready_i,
    output dp_op_t   dp_op_o,
    input  logic     dp_done_valid_i,
    input  dp_done_t dp_done_i,

    output logic      nca_pass_valid_o,
    output nca_pass_t nca_pass_o,
    input  logic      nca_pass_done_i,
    input  logic      nca_idle_i,

    output logic idle_o
);

  `include "bul_assert.svh"

  localparam int unsigned MaxFramesOut = 4;
  localparam int unsigned MaxFinalOut = 32;
  localparam int unsigned NcaSets = 2;
  localparam int unsigned OpenW = 2;
  localparam int unsigned OutW = 6;
  localparam int unsigned BlockMs = 16;
  localparam int unsigned SettleW = 3;
  localparam logic [SettleW-1:0] InvSettle = 3'd7;
  localparam int unsigned SliceW = 6;
  localparam int unsigned Slices = 3;
  localparam int unsigned HalfW = HzW / 2;
  localparam int unsigned PartialW = HalfW + SliceW + 2;
  localparam int unsigned HalfSumW = HalfW + Slices * SliceW + 2;
  localparam int unsigned DriftSumW = HzW + Slices * SliceW + 1;
  localparam logic signed [SliceW:0] DriftSlice[Slices] = '{
      (SliceW + 1)'(CodeDriftPerHz[5:0]),
      (SliceW + 1)'(CodeDriftPerHz[11:6]),
      (SliceW + 1)'(CodeDriftPerHz[17:12])
  };

  typedef enum logic [1:0] {
    FrameIdle,
    FrameForward,
    FrameInverse
  } frame_state_e;

  // Sum stream
  logic sum_valid;
  dp_op_t sum_op;
  logic sum_build;
  logic sum_build_bank;
  logic sum_active;
  // Each stream reads only its own fields of the shared pass descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  pass_desc_t fwd_desc;
  pass_desc_t inv_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // Frame stream
  frame_state_e frame_state_q;
  logic fwd_active_q;
  logic [RingPtrW-1:0] fwd_ptr_q;
  logic [7:0] fwd_block_q;
  logic [FineCountW-1:0] fwd_hyp_q;
  logic fwd_code_done_q;
  logic fwd_sum_bank_q;
  logic fwd_spec_bank_q;
  logic code_bank_next_q;
  logic [1:0] pending_q;
  logic fwd_avail;
  logic fwd_need_code;
  logic fwd_last_lane;
  logic fwd_block_end;
  logic fwd_pass_end;

  logic [RingPtrW-1:0] inv_ptr_q;
  logic [7:0] inv_block_q;
  logic [FineCountW-1:0] inv_hyp_q;
  logic [CoarseW-1:0] inv_coarse_q;
  logic [BinSlotW-1:0] inv_slot_q;
  logic [BlockMs-1:0] inv_block_ms_q;
  logic inv_spec_bank_q;
  logic inv_code_bank_q;
  logic pass_started_q;
  logic [SettleW-1:0] inv_settle_q;
  logic signed [HzW-1:0] inv_first_hz_q;
  logic signed [HalfW:0] inv_doppler_half[2];
  logic signed [PartialW-1:0] inv_partial_q[2][Slices];
  logic signed [HalfSumW-1:0] inv_half_q[2];
  logic signed [DriftSumW-1:0] inv_drift_sum;
  logic [HzW-1:0] inv_offset_part_q[4];
  logic [CellW-1:0] inv_offset_round;
  logic [CellW-1:0] inv_offset_q;
  logic signed [HzW-1:0] step_hz_q;
  logic signed [HzW-1:0] inv_hyp_hz_q;
  logic signed [HzW-1:0] inv_bin_hz_q;
  logic signed [HzW-1:0] inv_doppler_q;
  logic signed [HzW-1:0] inv_drift_q;
  logic inv_pass_first;
  logic inv_last_block;
  logic inv_group_end;
  logic inv_block_end;
  logic inv_pass_end;

  logic frame_valid_q;
  dp_op_t frame_op_q;
  logic code_build;
  logic fwd_build;
  logic inv_build;
  logic pass_start;

  // Scoreboard
  logic [1:0] sum_busy_q;
  logic [1:0] sum_full_q;
  logic [1:0] spec_full_q;
  logic [1:0] code_full_q;
  logic [OutW-1:0] frames_out_q;
  logic [OutW-1:0] final_out_q;
  logic [OpenW-1:0] passes_open_q;
  logic phase_first_q;
  logic nca_set_free;
  logic nca_pass_valid_q;
  nca_pass_t nca_pass_q;

  // Port arbitration
  logic hold_q;
  logic hold_frame_q;
  logic select_frame;
  logic accept;
  logic frame_done;

  // ---------------------------------------------------------------------------
  // Sum stream
  // ---------------------------------------------------------------------------

  // Copy the fine step near its adders
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_hz_q <= '0;
    end else begin
      step_hz_q <= step_hz_i;
    end
  end

  bul_search_scheduler_sums u_sums (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (start_i),
      .ring_i       (ring_i),
      .write_ptr_i  (write_ptr_i),
      .region_i     (region_i),
      .span_offset_i(span_offset_i),
      .k_ms_i       (k_ms_i),
      .blocks_i     (blocks_i),
      .step_hz_i    (step_hz_i),
      .step_word_i  (step_word_i),
      .bank_busy_i  (sum_busy_q),
      .sum_valid_o  (sum_valid),
      .sum_op_o     (sum_op),
      .taken_i      (accept && !select_frame),
      .build_o      (sum_build),
      .build_bank_o (sum_build_bank),
      .active_o     (sum_active)
  );

  // ---------------------------------------------------------------------------
  // Frame stream
  // ---------------------------------------------------------------------------

  assign fwd_desc = ring_i[fwd_ptr_q[RingIndexW-1:0]];
  assign fwd_avail = (fwd_ptr_q != write_ptr_i);
  assign fwd_need_code = fwd_desc.job_first && (fwd_block_q == '0) && (fwd_hyp_q == '0) &&
      !fwd_code_done_q;
  assign fwd_block_end = (fwd_hyp_q + 1'b1) == fwd_desc.fine_count;
  assign fwd_last_lane = fwd_hyp_q[0] || fwd_block_end;
  assign fwd_pass_end = fwd_block_end && (fwd_block_q == blocks_i - 1'b1);

  assign inv_desc = ring_i[inv_ptr_q[RingIndexW-1:0]];
  assign inv_pass_first = (inv_block_q == '0) && (inv_hyp_q == '0) && (inv_coarse_q == '0);
  assign inv_last_block = (inv_block_q == blocks_i - 1'b1);
  assign inv_group_end = (inv_coarse_q + 1'b1) == inv_desc.coarse_count;
  assign inv_block_end = inv_group_end && ((inv_hyp_q + 1'b1) == inv_desc.fine_count);
  assign inv_pass_end = inv_block_end && inv_last_block;

  // Doppler, drift and cell offset of the bin at the inverse cursor, seven clocks to settle
  assign inv_doppler_half[0] = $signed({1'b0, inv_doppler_q[HalfW-1:0]});
  assign inv_doppler_half[1] = $signed({inv_doppler_q[HzW-1], inv_doppler_q[HzW-1:HalfW]});
  assign inv_drift_sum = (DriftSumW'(inv_half_q[1]) <<< HalfW) + DriftSumW'(inv_half_q[0]) +
      DriftSumW'(RoundShift16);

  // The offset is bits 31:21 of the rounded product, so the product is formed
  // modulo 2^32 from 16 x 8 slices of the drift
  assign inv_offset_round = CellW'((inv_offset_part_q[0] + (inv_offset_part_q[1] << 8) +
                                    (inv_offset_part_q[2] << 16) + (inv_offset_part_q[3] << 24) +
                                    HzW'(RoundShift21)) >> 21);

  assign code_build = (frame_state_q == FrameForward) && fwd_active_q && fwd_avail &&
      fwd_need_code && !frame_valid_q && (frames_out_q < OutW'(MaxFramesOut)) && !clear_i;
  assign fwd_build = (frame_state_q == FrameForward) && fwd_active_q && fwd_avail &&
      !fwd_need_code && sum_full_q[fwd_sum_bank_q] && !frame_valid_q &&
      (frames_out_q < OutW'(MaxFramesOut)) && !clear_i;
  // A pass opens while the accumulator has a free result set. The first pass
  // of a phase waits for the accumulator to be idle, so passes of two phases
  // or two commands never overlap.
  assign nca_set_free = phase_first_q ? nca_idle_i : (passes_open_q < OpenW'(NcaSets));
  assign pass_start = (frame_state_q == FrameInverse) && inv_pass_first && !pass_started_q &&
      nca_set_free && !clear_i;
  assign inv_build = (frame_state_q == FrameInverse) && (pass_started_q || !inv_pass_first) &&
      (inv_settle_q == '0) && spec_full_q[inv_spec_bank_q] && code_full_q[inv_code_bank_q] &&
      !frame_valid_q && (frames_out_q < OutW'(MaxFramesOut)) &&
      (!inv_last_block || final_out_q < OutW'(MaxFinalOut)) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_state_q <= FrameIdle;
      fwd_active_q <= 1'b0;
      fwd_ptr_q <= '0;
      fwd_block_q <= '0;
      fwd_hyp_q <= '0;
      fwd_code_done_q <= 1'b0;
      fwd_sum_bank_q <= 1'b0;
      fwd_spec_bank_q <= 1'b0;
      code_bank_next_q <= 1'b0;
      pending_q <= '0;
      inv_ptr_q <= '0;
      inv_block_q <= '0;
      inv_hyp_q <= '0;
      inv_coarse_q <= '0;
      inv_slot_q <= '0;
      inv_hyp_hz_q <= '0;
      inv_bin_hz_q <= '0;
      inv_block_ms_q <= '0;
      inv_spec_bank_q <= 1'b0;
      inv_code_bank_q <= 1'b0;
      pass_started_q <= 1'b0;
      inv_settle_q <= '0;
      inv_doppler_q <= '0;
      inv_drift_q <= '0;
      inv_first_hz_q <= '0;
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned k = 0; k < Slices; k++) begin
          inv_partial_q[h][k] <= '0;
        end
        inv_half_q[h] <= '0;
      end
      for (int unsigned k = 0; k < 4; k++) begin
        inv_offset_part_q[k] <= '0;
      end
      inv_offset_q <= '0;
      frame_valid_q <= 1'b0;
      frame_op_q <= '0;
      nca_pass_valid_q <= 1'b0;
      nca_pass_q <= '0;
    end else if (clear_i) begin
      frame_state_q <= FrameIdle;
      fwd_active_q <= 1'b0;
      frame_valid_q <= 1'b0;
      nca_pass_valid_q <= 1'b0;
    end else if (start_i) begin
      frame_state_q <= FrameForward;
      fwd_active_q <= 1'b1;
      fwd_ptr_q <= '0;
      fwd_block_q <= '0;
      fwd_hyp_q <= '0;
      fwd_code_done_q <= 1'b0;
      fwd_sum_bank_q <= 1'b0;
      fwd_spec_bank_q <= 1'b0;
      code_bank_next_q <= 1'b0;
      pending_q <= '0;
      inv_ptr_q <= '0;
      inv_block_q <= '0;
      inv_hyp_q <= '0;
      inv_coarse_q <= '0;
      inv_slot_q <= '0;
      inv_hyp_hz_q <= '0;
      inv_bin_hz_q <= '0;
      inv_block_ms_q <= '0;
      inv_spec_bank_q <= 1'b0;
      inv_code_bank_q <= 1'b0;
      pass_started_q <= 1'b0;
      inv_settle_q <= InvSettle;
    end else begin
      if (accept && select_frame) begin
        frame_valid_q <= 1'b0;
      end
      nca_pass_valid_q <= 1'b0;

      // Track the Doppler and drift of the bin at the inverse cursor
      inv_first_hz_q <= inv_desc.doppler_first;
      inv_doppler_q <= inv_first_hz_q + inv_bin_hz_q;
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned k = 0; k < Slices; k++) begin
          inv_partial_q[h][k] <= inv_doppler_half[h] * DriftSlice[k];
        end
        inv_half_q[h] <= (HalfSumW'(inv_partial_q[h][2]) <<< (2 * SliceW)) +
            (HalfSumW'(inv_partial_q[h][1]) <<< SliceW) + HalfSumW'(inv_partial_q[h][0]);
      end
      inv_drift_q <= HzW'(inv_drift_sum >>> 16);
      for (int unsigned k = 0; k < 4; k++) begin
        inv_offset_part_q[k] <= HzW'(inv_block_ms_q) * HzW'(inv_drift_q[8*k+:8]);
      end
      inv_offset_q <= inv_offset_round;
      if (inv_settle_q != '0) begin
        inv_settle_q <= inv_settle_q - 1'b1;
      end

      // Code frame of the job at the forward cursor
      if (code_build) begin
        frame_valid_q <= 1'b1;
        frame_op_q <= '0;
        frame_op_q.kind <= DpOpCode;
        frame_op_q.prn <= fwd_desc.prn;
        frame_op_q.code_bank <= code_bank_next_q;
        code_bank_next_q <= !code_bank_next_q;
        fwd_code_done_q <= 1'b1;
      end

      // Forward frame of the hypothesis at the forward cursor
      if (fwd_build) begin
        frame_valid_q <= 1'b1;
        frame_op_q <= '0;
        frame_op_q.kind <= DpOpForward;
        frame_op_q.sum_lane <= fwd_hyp_q[0];
        frame_op_q.sum_bank <= fwd_sum_bank_q;
        frame_op_q.spectrum_bank <= fwd_spec_bank_q;
        frame_op_q.prn <= fwd_desc.prn;
        fwd_spec_bank_q <= !fwd_spec_bank_q;
        if (fwd_last_lane) begin
          fwd_sum_bank_q <= !fwd_sum_bank_q;
        end
        if (!fwd_block_end) begin
          fwd_hyp_q <= fwd_hyp_q + 1'b1;
        end else begin
          fwd_hyp_q <= '0;
          if (!fwd_pass_end) begin
            fwd_block_q <= fwd_block_q + 1'b1;
          end else begin
            fwd_block_q <= '0;
            fwd_ptr_q <= fwd_ptr_q + 1'b1;
            fwd_code_done_q <= 1'b0;
            if (fwd_desc.command_last) begin
              fwd_active_q <= 1'b0;
            end
          end
        end

        // Run the inverse frames of the previous hypothesis next
        pending_q <= pending_q + 1'b1;
        if (pending_q == 2'd1 || (fwd_pass_end && fwd_desc.command_last)) begin
          frame_state_q <= FrameInverse;
        end
      end

      // Open the accumulator pass before its first inverse frame
      if (pass_start) begin
        nca_pass_valid_q <= 1'b1;
        nca_pass_q.num_bins <= inv_desc.num_bins;
        nca_pass_q.cells_log2 <= inv_desc.cells_log2;
        nca_pass_q.window_start <= inv_desc.window_start;
        nca_pass_q.threshold_factor <= threshold_factor_i;
        pass_started_q <= 1'b1;
      end

      // Inverse frame of the bin at the inverse cursor
      if (inv_build) begin
        frame_valid_q <= 1'b1;
        frame_op_q <= '0;
        frame_op_q.kind <= DpOpInverse;
        frame_op_q.spectrum_bank <= inv_spec_bank_q;
        frame_op_q.code_bank <= inv_code_bank_q;
        frame_op_q.prn <= inv_desc.prn;
        frame_op_q.rotate_bins <= inv_desc.rotate_first - signed'(inv_coarse_q);
        frame_op_q.bin_slot <= inv_slot_q;
        frame_op_q.cell_offset <= inv_offset_q;
        frame_op_q.first_block <= (inv_block_q == '0);
        frame_op_q.last_block <= inv_last_block;
        frame_op_q.power_scale <= power_scale_i;
        frame_op_q.generation <= generation_i;
        inv_settle_q <= InvSettle;
        if (!inv_group_end) begin
          inv_coarse_q <= inv_coarse_q + 1'b1;
          inv_slot_q   <= inv_slot_q + 1'b1;
          inv_bin_hz_q <= inv_bin_hz_q + CoarseHz;
        end else begin
          inv_coarse_q <= '0;
          inv_spec_bank_q <= !inv_spec_bank_q;
          if (!inv_block_end) begin
            inv_hyp_q <= inv_hyp_q + 1'b1;
            inv_slot_q <= inv_slot_q + 1'b1;
            inv_hyp_hz_q <= inv_hyp_hz_q + step_hz_q;
            inv_bin_hz_q <= inv_hyp_hz_q + step_hz_q;
          end else begin
            inv_hyp_q <= '0;
            inv_slot_q <= '0;
            inv_hyp_hz_q <= '0;
            inv_bin_hz_q <= '0;
            if (!inv_pass_end) begin
              inv_block_q <= inv_block_q + 1'b1;
              inv_block_ms_q <= inv_block_ms_q + BlockMs'(k_ms_i);
            end else begin
              inv_block_q <= '0;
              inv_block_ms_q <= '0;
              inv_ptr_q <= inv_ptr_q + 1'b1;
              pass_started_q <= 1'b0;
              if (inv_desc.job_last) begin
                inv_code_bank_q <= !inv_code_bank_q;
              end
            end
          end

          // Return to the forward cursor after each inverse group
          pending_q <= pending_q - 1'b1;
          if (fwd_active_q) begin
            frame_state_q <= FrameForward;
          end else if (pending_q == 2'd1) begin
            frame_state_q <= FrameIdle;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  assign frame_done = dp_done_valid_i && (dp_done_i.kind != DpOpSum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_busy_q <= '0;
      sum_full_q <= '0;
      spec_full_q <= '0;
      code_full_q <= '0;
      frames_out_q <= '0;
      final_out_q <= '0;
      passes_open_q <= '0;
      phase_first_q <= 1'b1;
    end else if (clear_i || start_i) begin
      sum_busy_q <= '0;
      sum_full_q <= '0;
      spec_full_q <= '0;
      code_full_q <= '0;
      frames_out_q <= '0;
      final_out_q <= '0;
      passes_open_q <= '0;
      phase_first_q <= 1'b1;
    end else begin
      // Mark banks filled by completed operations
      if (dp_done_valid_i) begin
        case (dp_done_i.kind)
          DpOpSum: sum_full_q[dp_done_i.sum_bank] <= 1'b1;
          DpOpForward: spec_full_q[dp_done_i.spectrum_bank] <= 1'b1;
          DpOpCode: code_full_q[dp_done_i.code_bank] <= 1'b1;
          DpOpInverse, DpOpLeak: ;
          default: ;
        endcase
      end

      // Mark banks claimed by new operations
      if (sum_build) begin
        sum_busy_q[sum_build_bank] <= 1'b1;
      end
      if (fwd_build) begin
        spec_full_q[fwd_spec_bank_q] <= 1'b0;
        if (fwd_last_lane) begin
          sum_busy_q[fwd_sum_bank_q] <= 1'b0;
          sum_full_q[fwd_sum_bank_q] <= 1'b0;
        end
      end
      if (code_build) begin
        code_full_q[code_bank_next_q] <= 1'b0;
      end

      // Count frames in flight and results not yet written
      frames_out_q <= frames_out_q + OutW'(code_build || fwd_build || inv_build) -
          OutW'(frame_done);
      final_out_q <= final_out_q + OutW'(inv_build && inv_last_block) - OutW'(final_release_i);

      // Count the phase's passes open in the accumulator
      phase_first_q <= phase_first_q && !pass_start;
      if (phase_first_q) begin
        passes_open_q <= OpenW'(pass_start);
      end else begin
        passes_open_q <= passes_open_q + OpenW'(pass_start) - OpenW'(nca_pass_done_i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------

  // Keep the presented operation until it is taken, because the ready
  // depends on the kind.
  assign select_frame = hold_q ? hold_frame_q : frame_valid_q;
  assign dp_op_valid_o = select_frame ? frame_valid_q : sum_valid;
  assign dp_op_o = select_frame ? frame_op_q : sum_op;
  assign accept = dp_op_valid_o && dp_op_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_frame_q <= 1'b0;
    end else if (clear_i) begin
      hold_q <= 1'b0;
      hold_frame_q <= 1'b0;
    end else begin
      hold_q <= dp_op_valid_o && !dp_op_ready_i;
      hold_frame_q <= select_frame;
    end
  end

  assign nca_pass_valid_o = nca_pass_valid_q;
  assign nca_pass_o = nca_pass_q;
  assign idle_o = !sum_active && !sum_valid && (frame_state_q == FrameIdle) && !frame_valid_q;

  `BUL_ASSERT(
      IssueOpStable, (dp_op_valid_o && !dp_op_ready_i && !clear_i) |=> (dp_op_valid_o && $stable
                     (dp_op_o)), clk_i, rst_ni)
  `BUL_ASSERT(IssueFramesBound, frames_out_q <= OutW'(MaxFramesOut), clk_i, rst_ni)
  `BUL_ASSERT(IssueFinalBound, final_out_q <= OutW'(MaxFinalOut), clk_i, rst_ni)
  `BUL_ASSERT(IssueFrameDoneExpected, !frame_done || frames_out_q != '0 || clear_i, clk_i, rst_ni)
  `BUL_ASSERT(IssuePassesOpen, passes_open_q <= OpenW'(NcaSets), clk_i, rst_ni)
  `BUL_ASSERT(IssuePassDoneExpected, !(nca_pass_done_i && !phase_first_q) || passes_open_q != '0,
              clk_i, rst_ni)
  `BUL_ASSERT(IssueRotateRange, !(frame_valid_q && frame_op_q.kind == DpOpInverse) || ($signed
              (frame_op_q.rotate_bins) >= -16 && $signed(frame_op_q.rotate_bins) <= 15), clk_i,
              rst_ni)
  `BUL_ASSERT(IssueForwardReady, !(fwd_build) || sum_full_q[fwd_sum_bank_q], clk_i, rst_ni)
  `BUL_ASSERT(IssueInverseReady,
              !(inv_build) || (spec_full_q[inv_spec_bank_q] && code_full_q[inv_code_bank_q]),
              clk_i, rst_ni)

endmodule
