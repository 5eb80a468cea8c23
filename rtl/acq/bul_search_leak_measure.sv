// Search check phase: power of a tracked source in the capture

module bul_search_leak_measure
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic start_i,

    // Source, its carried cell and Doppler, and the candidate's wipe-off
    input logic          [       PrnW-1:0] source_prn_i,
    input logic          [       PrnW-1:0] prn_i,
    input logic          [      CellW-1:0] cell_i,
    input logic          [       NcoW-1:0] fine_word_i,
    input logic signed   [        HzW-1:0] doppler_hz_i,
    // Sub-bins of a candidate source around its Doppler; a channel has one at its word
    input logic                            candidate_i,
    input logic          [            5:0] bins_i,
    input logic          [       NcoW-1:0] first_offset_i,
    input logic          [       NcoW-1:0] step_i,
    input logic                            bits_i,
    input databit_plan_t                   plan_i,
    input logic          [    RegionW-1:0] region_i,
    input logic          [BufferAddrW-1:0] span_offset_i,
    input logic          [            7:0] k_ms_i,
    input logic          [            7:0] blocks_i,
    input logic          [           15:0] threshold_factor_i,
    input power_scale_t                    power_scale_i,
    input logic                            code_bank_i,
    input logic                            spectrum_bank_i,

    // Datapath operations
    output logic     dp_op_valid_o,
    input  logic     dp_op_ready_i,
    output dp_op_t   dp_op_o,
    input  logic     dp_done_valid_i,
    // The code bank of a completion is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  dp_done_t dp_done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Accumulator pass and its one bin result
    output logic            nca_pass_valid_o,
    output nca_pass_t       nca_pass_o,
    input  logic            nca_result_valid_i,
    output logic            nca_result_ready_o,
    // Only the peaks and the flag of the bin result are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  nca_bin_result_t nca_result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            nca_pass_done_i,

    output logic            busy_o,
    output logic            done_o,
    output logic [NcaW-1:0] power_o,
    output logic            saturated_o,
    output logic            forward_parity_o
);

  `include "bul_assert.svh"

  typedef enum logic [3:0] {
    MeasureIdle,
    MeasureDrift,
    MeasureRound,
    MeasureStep,
    MeasureWord,
    MeasureWordRound,
    MeasureWordOffset,
    MeasureRun,
    MeasureResult,
    MeasureDone
  } measure_state_e;

  localparam int unsigned OutW = 3;
  localparam int unsigned MaxFramesOut = 4;
  localparam int unsigned DriftConstW = 18;
  localparam logic [DriftConstW-1:0] DriftConst = 18'd178667;  // 2^48 / 1575.42 MHz
  localparam int unsigned WordConstW = 28;
  localparam logic [WordConstW-1:0] WordConst = 28'd137438953;  // 2^48 / 2.048 MHz
  localparam int unsigned ProductW = HzW + DriftConstW;
  localparam int unsigned WordProductW = 48;
  localparam int unsigned StepCountW = 5;
  localparam int unsigned SettleW = 2;
  localparam int unsigned BitSettle = 3;
  localparam logic [CellW-1:0] HalfWindow = CellW'(32);
  localparam logic [3:0] WindowLog2 = 4'd6;

  measure_state_e state_q;

  // Drift e(D) and its step per block, by shift and add
  logic signed [ProductW-1:0] product_q;
  logic signed [ProductW-1:0] addend_q;
  logic [WordConstW-1:0] multiplier_q;
  logic [WordProductW-1:0] word_product_q;
  logic [WordProductW-1:0] word_addend_q;
  logic [NcoW-1:0] word_q;
  logic [5:0] pass_q;
  logic pass_base_q;
  logic forward_parity_q;
  logic [StepCountW-1:0] step_count_q;
  logic signed [HzW-1:0] drift_q;
  logic [NcoW-1:0] block_step_q;

  // Operation cursors
  logic code_issued_q;
  logic code_full_q;
  logic [7:0] sum_block_q;
  logic [7:0] fwd_block_q;
  logic [7:0] inv_block_q;
  logic [1:0] sum_busy_q;
  logic [1:0] sum_full_q;
  logic [1:0] spec_full_q;
  logic pass_started_q;
  logic [OutW-1:0] frames_out_q;
  logic [1:0] sums_out_q;
  logic [BufferAddrW-1:0] sum_offset_q;
  logic [NcoW-1:0] inv_offset_q;
  logic op_valid_q;
  dp_op_t op_q;
  logic pass_valid_q;
  logic result_taken_q;
  logic pass_done_q;
  logic [NcaW-1:0] power_q;
  logic saturated_q;

  // Data bits of the block at the sum cursor
  logic signed [BitIndexW-1:0] bit_index_q;
  logic [BitMsW-1:0] bit_ms_q;
  logic [SettleW-1:0] settle_q;
  logic [7:0] k_ms_q;
  logic [CellW-1:0] cell_q;
  logic [9:0] bit_ms_next_q;
  logic [5:0] bit_carry_q;
  logic [9:0] bit_span_end;
  logic signed [BitIndexW-1:0] bit_last_q;
  logic bit_at_edge;
  logic bit_covered;
  logic [5:0] bit_shift;
  logic [7:0] bit_signs_shifted;
  logic [7:0] data_signs_q;
  logic [BitMsW-1:0] bit_edge_ms_q;
  logic [CellW-1:0] bit_edge_sample_q;

  logic op_accept;
  logic owned_done;
  logic frame_done;
  logic fwd_turn;
  logic code_build;
  logic fwd_build;
  logic pass_build;
  logic inv_build;
  logic sum_build;
  logic frame_build;
  logic running;

  // Near power of the bin result: registered peaks, then pair maxima
  peak_t [3:0] peaks_q;
  logic peaks_valid_q;
  logic [3:0][NcaW-1:0] qualified;
  logic [1:0][NcaW-1:0] pair_power_q;
  logic pair_valid_q;
  logic [NcaW-1:0] near_power;

  assign op_accept = op_valid_q && dp_op_ready_i;
  assign owned_done = dp_done_valid_i && (state_q != MeasureIdle);
  assign frame_done = owned_done && (dp_done_i.kind != DpOpSum);
  assign running = (state_q == MeasureRun) && !clear_i;

  // Place the block in the candidate's bits, as the search phase does
  assign bit_at_edge = (bit_ms_q == '0) && (plan_i.sample == '0);
  assign bit_span_end = bit_ms_next_q - 10'(plan_i.sample == '0);
  assign bit_covered = bits_i && (plan_i.count != '0) && (bit_index_q >= 0) && (bit_last_q < $signed(
      {4'd0, plan_i.count}
  ));
  assign bit_shift = 6'(bit_index_q) + 6'(!bit_at_edge);
  assign bit_signs_shifted = 8'({plan_i.signs, 1'b0} >> bit_shift);

  // Frames go in the order C, F0, F1, I0, F2, I1 and so on
  assign fwd_turn = (fwd_block_q < blocks_i) && (fwd_block_q <= inv_block_q + 1'b1);
  assign code_build = running && !code_issued_q && !op_valid_q &&
      (frames_out_q < OutW'(MaxFramesOut));
  assign fwd_build = running && code_issued_q && fwd_turn && sum_full_q[fwd_block_q[0]] &&
      !op_valid_q && (frames_out_q < OutW'(MaxFramesOut));
  assign pass_build = running && code_issued_q && !fwd_turn && (inv_block_q < blocks_i) &&
      !pass_started_q && !pass_valid_q;
  assign inv_build = running && code_issued_q && !fwd_turn && (inv_block_q < blocks_i) &&
      pass_started_q && spec_full_q[inv_block_q[0]] && code_full_q && !op_valid_q &&
      (frames_out_q < OutW'(MaxFramesOut));
  assign frame_build = code_build || fwd_build || inv_build;
  assign sum_build = running && !frame_build && (sum_block_q < blocks_i) &&
      !sum_busy_q[sum_block_q[0]] && (settle_q == '0) && !op_valid_q;

  // Keep the peaks within two cells of the carried cell
  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      logic [CellW-1:0] distance;
      distance = peaks_q[i].code_cell - cell_q;
      qualified[i] = (distance <= CellW'(NearCells) || distance >= -CellW'(NearCells)) ?
          peaks_q[i].power : '0;
    end
  end

  assign near_power = (pair_power_q[1] > pair_power_q[0]) ? pair_power_q[1] : pair_power_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MeasureIdle;
      product_q <= '0;
      addend_q <= '0;
      multiplier_q <= '0;
      word_product_q <= '0;
      word_addend_q <= '0;
      word_q <= '0;
      pass_q <= '0;
      pass_base_q <= 1'b0;
      forward_parity_q <= 1'b0;
      step_count_q <= '0;
      drift_q <= '0;
      block_step_q <= '0;
      code_issued_q <= 1'b0;
      code_full_q <= 1'b0;
      sum_block_q <= '0;
      fwd_block_q <= '0;
      inv_block_q <= '0;
      sum_busy_q <= '0;
      sum_full_q <= '0;
      spec_full_q <= '0;
      pass_started_q <= 1'b0;
      frames_out_q <= '0;
      sums_out_q <= '0;
      sum_offset_q <= '0;
      inv_offset_q <= '0;
      op_valid_q <= 1'b0;
      op_q <= '0;
      pass_valid_q <= 1'b0;
      result_taken_q <= 1'b0;
      pass_done_q <= 1'b0;
      power_q <= '0;
      saturated_q <= 1'b0;
      peaks_q <= '0;
      peaks_valid_q <= 1'b0;
      pair_power_q <= '0;
      pair_valid_q <= 1'b0;
      bit_index_q <= '0;
      bit_ms_q <= '0;
      k_ms_q <= '0;
      cell_q <= '0;
      bit_ms_next_q <= '0;
      bit_carry_q <= '0;
      bit_last_q <= '0;
      settle_q <= '0;
      data_signs_q <= '0;
      bit_edge_ms_q <= '0;
      bit_edge_sample_q <= '0;
    end else if (clear_i) begin
      state_q <= MeasureIdle;
      op_valid_q <= 1'b0;
      pass_valid_q <= 1'b0;
      frames_out_q <= '0;
      sums_out_q <= '0;
      peaks_valid_q <= 1'b0;
      pair_valid_q <= 1'b0;
    end else begin
      pass_valid_q  <= 1'b0;

      // Take the largest near peak two clocks after the bin result
      peaks_valid_q <= 1'b0;
      pair_valid_q  <= peaks_valid_q;
      for (int unsigned h = 0; h < 2; h++) begin
        pair_power_q[h] <= (qualified[2*h+1] > qualified[2*h]) ? qualified[2*h+1] : qualified[2*h];
      end
      if (pair_valid_q && near_power > power_q) begin
        power_q <= near_power;
      end

      if (op_accept) begin
        op_valid_q <= 1'b0;
      end

      case (state_q)
        MeasureIdle: begin
          if (start_i) begin
            product_q <= '0;
            addend_q <= ProductW'(doppler_hz_i);
            multiplier_q <= WordConstW'(DriftConst);
            word_addend_q <= WordProductW'(doppler_hz_i);
            pass_q <= '0;
            pass_base_q <= spectrum_bank_i;
            forward_parity_q <= 1'b0;
            power_q <= '0;
            saturated_q <= 1'b0;
            step_count_q <= '0;
            code_issued_q <= 1'b0;
            code_full_q <= 1'b0;
            sum_block_q <= '0;
            fwd_block_q <= '0;
            inv_block_q <= '0;
            sum_busy_q <= '0;
            sum_full_q <= '0;
            spec_full_q <= '0;
            pass_started_q <= 1'b0;
            sum_offset_q <= span_offset_i;
            inv_offset_q <= '0;
            result_taken_q <= 1'b0;
            pass_done_q <= 1'b0;
            bit_index_q <= plan_i.index;
            bit_ms_q <= plan_i.ms;
            settle_q <= SettleW'(BitSettle);
            state_q <= MeasureDrift;
          end
        end

        // Multiply the Doppler by 2^48 / 1575.42 MHz one constant bit per clock
        MeasureDrift: begin
          if (multiplier_q[0]) begin
            product_q <= product_q + addend_q;
          end
          addend_q <= addend_q <<< 1;
          multiplier_q <= multiplier_q >> 1;
          step_count_q <= step_count_q + 1'b1;
          if (step_count_q == StepCountW'(DriftConstW - 1)) begin
            state_q <= MeasureRound;
          end
        end

        // Round e(D), then form K e(D), the cell drift of one block, modulo 2^32.
        // The addend carries e(D) shifted to the multiplier bit.
        MeasureRound: begin
          drift_q <= HzW'((product_q + ProductW'(RoundShift16)) >>> 16);
          addend_q <= ProductW'(signed'(HzW'((product_q + ProductW'(RoundShift16)) >>> 16)));
          block_step_q <= '0;
          multiplier_q <= WordConstW'(k_ms_i);
          step_count_q <= '0;
          state_q <= MeasureStep;
        end

        MeasureStep: begin
          if (multiplier_q[0]) begin
            block_step_q <= block_step_q + NcoW'(addend_q);
          end
          addend_q <= addend_q <<< 1;
          multiplier_q <= multiplier_q >> 1;
          step_count_q <= step_count_q + 1'b1;
          if (step_count_q == StepCountW'(7)) begin
            if (candidate_i) begin
              word_product_q <= '0;
              multiplier_q <= WordConst;
              step_count_q <= '0;
              state_q <= MeasureWord;
            end else begin
              word_q  <= fine_word_i;
              state_q <= MeasureRun;
            end
          end
        end

        // Fine word of a candidate source's Doppler, D x 2^48 / 2.048 MHz modulo 2^48
        MeasureWord: begin
          if (multiplier_q[0]) begin
            word_product_q <= word_product_q + word_addend_q;
          end
          word_addend_q <= word_addend_q << 1;
          multiplier_q  <= multiplier_q >> 1;
          step_count_q  <= step_count_q + 1'b1;
          if (step_count_q == StepCountW'(WordConstW - 1)) begin
            state_q <= MeasureWordRound;
          end
        end

        // Round to the word, then step down to sub-bin 0
        MeasureWordRound: begin
          word_q  <= NcoW'((word_product_q + WordProductW'(RoundShift16)) >> 16);
          state_q <= MeasureWordOffset;
        end

        MeasureWordOffset: begin
          word_q  <= word_q - first_offset_i;
          state_q <= MeasureRun;
        end

        MeasureRun: begin
          // Code frame of the source
          if (code_build) begin
            op_valid_q <= 1'b1;
            op_q <= '0;
            op_q.kind <= DpOpCode;
            op_q.prn <= source_prn_i;
            op_q.code_bank <= code_bank_i;
            code_issued_q <= 1'b1;
          end

          // Forward frame of the next block
          if (fwd_build) begin
            op_valid_q <= 1'b1;
            op_q <= '0;
            op_q.kind <= DpOpForward;
            op_q.sum_lane <= 1'b0;
            op_q.sum_bank <= fwd_block_q[0];
            op_q.spectrum_bank <= pass_base_q ^ fwd_block_q[0];
            op_q.prn <= source_prn_i;
            fwd_block_q <= fwd_block_q + 1'b1;
          end

          // Open the pass before the first inverse frame
          if (pass_build) begin
            pass_valid_q   <= 1'b1;
            pass_started_q <= 1'b1;
          end

          // Inverse frame of the next block
          if (inv_build) begin
            op_valid_q <= 1'b1;
            op_q <= '0;
            op_q.kind <= DpOpInverse;
            op_q.spectrum_bank <= pass_base_q ^ inv_block_q[0];
            op_q.code_bank <= code_bank_i;
            op_q.prn <= source_prn_i;
            op_q.cell_offset <= CellW'((inv_offset_q + NcoW'(RoundShift21)) >> 21);
            op_q.first_block <= (inv_block_q == '0);
            op_q.last_block <= (inv_block_q == blocks_i - 1'b1);
            op_q.power_scale <= power_scale_i;
            inv_offset_q <= inv_offset_q + block_step_q;
            inv_block_q <= inv_block_q + 1'b1;
          end

          // Sum of the next block, with the fields settled for it
          if (sum_build) begin
            op_valid_q <= 1'b1;
            op_q <= '0;
            op_q.kind <= DpOpSum;
            op_q.read_port <= sum_block_q[0];
            op_q.region <= region_i;
            op_q.start_offset <= sum_offset_q;
            op_q.k_ms <= k_ms_i;
            op_q.sum_bank <= sum_block_q[0];
            op_q.fine_freq0 <= $signed(word_q);
            op_q.fine_freq1 <= $signed(word_q);
            op_q.code_drift <= -drift_q;
            op_q.prn <= prn_i;
            op_q.data_signs <= data_signs_q;
            op_q.bit_edge_ms <= bit_edge_ms_q;
            op_q.bit_edge_sample <= bit_edge_sample_q;
            sum_block_q <= sum_block_q + 1'b1;
            sum_offset_q <= sum_offset_q + BufferAddrW'({k_ms_i, 11'd0});
            bit_index_q <= bit_index_q + BitIndexW'(bit_carry_q);
            bit_ms_q <= BitMsW'(bit_ms_next_q - 10'(bit_carry_q) * 10'(MsPerBit));
            settle_q <= SettleW'(BitSettle);
          end else if (settle_q != '0) begin
            settle_q <= settle_q - 1'b1;
          end

          if (inv_block_q == blocks_i && !op_valid_q) begin
            state_q <= MeasureResult;
          end
        end

        // Take the bin result and wait for the end of the pass and of every frame
        MeasureResult: begin
          if (nca_result_valid_i && !result_taken_q) begin
            result_taken_q <= 1'b1;
            peaks_q <= nca_result_i.peaks;
            peaks_valid_q <= 1'b1;
            saturated_q <= saturated_q | nca_result_i.saturated;
          end
          if (nca_pass_done_i) begin
            pass_done_q <= 1'b1;
          end

          // Run the next sub-bin with the same code frame, or finish, once the power has settled
          if (result_taken_q && !peaks_valid_q && !pair_valid_q && pass_done_q &&
              frames_out_q == '0 && sums_out_q == '0) begin
            if (candidate_i && 6'(pass_q + 1'b1) < bins_i) begin
              pass_q <= pass_q + 1'b1;
              word_q <= word_q + step_i;
              pass_base_q <= spectrum_bank_i ^ forward_parity_q;
              sum_block_q <= '0;
              fwd_block_q <= '0;
              inv_block_q <= '0;
              sum_busy_q <= '0;
              sum_full_q <= '0;
              spec_full_q <= '0;
              pass_started_q <= 1'b0;
              sum_offset_q <= span_offset_i;
              inv_offset_q <= '0;
              result_taken_q <= 1'b0;
              pass_done_q <= 1'b0;
              bit_index_q <= plan_i.index;
              bit_ms_q <= plan_i.ms;
              settle_q <= SettleW'(BitSettle);
              state_q <= MeasureRun;
            end else begin
              state_q <= MeasureDone;
            end
          end
        end

        MeasureDone: begin
          state_q <= MeasureIdle;
        end

        default: begin
          state_q <= MeasureIdle;
        end
      endcase

      // Settle the data-bit fields of the block at the sum cursor over three
      // clocks: the end of its K ms, the bits it carries over, then the fields
      k_ms_q <= k_ms_i;
      cell_q <= cell_i;
      bit_ms_next_q <= 10'(bit_ms_q) + 10'(k_ms_q);
      bit_carry_q <= per_bit(bit_ms_next_q);
      bit_last_q <= bit_index_q + BitIndexW'(per_bit(bit_span_end));
      data_signs_q <= bit_covered ? {bit_signs_shifted[7:1], bit_signs_shifted[0] && !bit_at_edge} :
          '0;
      if (!bit_covered || bit_at_edge) begin
        bit_edge_ms_q <= '0;
        bit_edge_sample_q <= '0;
      end else if (plan_i.sample == '0) begin
        bit_edge_ms_q <= MsPerBit - bit_ms_q;
        bit_edge_sample_q <= '0;
      end else begin
        bit_edge_ms_q <= MsPerBit - 1'b1 - bit_ms_q;
        bit_edge_sample_q <= -plan_i.sample;
      end

      // Track the banks that the issued and finished operations fill
      if (op_accept && op_q.kind == DpOpSum) begin
        sum_busy_q[op_q.sum_bank] <= 1'b1;
      end
      if (op_accept && op_q.kind == DpOpForward) begin
        forward_parity_q <= !forward_parity_q;
        sum_busy_q[op_q.sum_bank] <= 1'b0;
        sum_full_q[op_q.sum_bank] <= 1'b0;
        spec_full_q[op_q.sum_bank] <= 1'b0;
      end
      if (owned_done) begin
        case (dp_done_i.kind)
          DpOpSum: sum_full_q[dp_done_i.sum_bank] <= 1'b1;
          DpOpForward: spec_full_q[dp_done_i.spectrum_bank^pass_base_q] <= 1'b1;
          DpOpCode: code_full_q <= 1'b1;
          default: begin
          end
        endcase
      end

      // Count the operations in flight
      frames_out_q <= frames_out_q + OutW'(op_accept && op_q.kind != DpOpSum) - OutW'(frame_done);
      sums_out_q <= sums_out_q + 2'(op_accept && op_q.kind == DpOpSum) -
          2'(owned_done && dp_done_i.kind == DpOpSum);
    end
  end

  assign busy_o = (state_q != MeasureIdle) || start_i;
  assign done_o = (state_q == MeasureDone);
  assign power_o = power_q;
  assign saturated_o = saturated_q;
  assign forward_parity_o = forward_parity_q;
  assign dp_op_valid_o = op_valid_q;
  assign dp_op_o = op_q;
  assign nca_pass_valid_o = pass_valid_q;
  assign nca_result_ready_o = (state_q == MeasureResult) && !result_taken_q && !clear_i;

  always_comb begin
    nca_pass_o = '0;
    nca_pass_o.num_bins = (BinSlotW + 1)'(1);
    nca_pass_o.cells_log2 = WindowLog2;
    nca_pass_o.window_start = cell_q - HalfWindow;
    nca_pass_o.threshold_factor = threshold_factor_i;
  end

  `BUL_ASSERT(MeasureOpStable, (op_valid_q && !dp_op_ready_i && !clear_i) |=> (op_valid_q && $stable
                               (op_q)), clk_i, rst_ni)
  `BUL_ASSERT(MeasureFramesBound, frames_out_q <= OutW'(MaxFramesOut), clk_i, rst_ni)
  `BUL_ASSERT(MeasureSumsBound, sums_out_q <= 2'd2, clk_i, rst_ni)
  `BUL_ASSERT(MeasureInverseReady,
              !(op_valid_q && op_q.kind == DpOpInverse) || (code_full_q && pass_started_q), clk_i,
              rst_ni)
  `BUL_ASSERT(MeasureDoneExpected, !frame_done || frames_out_q != '0, clk_i, rst_ni)
  `BUL_ASSERT(MeasureSumDoneExpected,
              !(owned_done && dp_done_i.kind == DpOpSum) || sums_out_q != '0, clk_i, rst_ni)
  `BUL_ASSERT(MeasurePassesInRange, (state_q == MeasureIdle) || !candidate_i || (pass_q < bins_i),
              clk_i, rst_ni)
  `BUL_ASSERT(MeasureCarrySettled,
              !sum_build || (bit_ms_next_q == 10'(bit_ms_q) + 10'(k_ms_i) && bit_carry_q == per_bit(
              bit_ms_next_q) && cell_q == cell_i), clk_i, rst_ni)
  `BUL_ASSERT(MeasurePowerSettled, !done_o || (!peaks_valid_q && !pair_valid_q), clk_i, rst_ni)
  `BUL_ASSERT(MeasureBlocks, (state_q == MeasureIdle) || (blocks_i != '0), clk_i, rst_ni)

endmodule
