// Search scheduler sum stream

module bul_search_scheduler_sums
  import bul_pkg::*;
  import bul_search_scheduler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic start_i,

    input pass_desc_t [RingDepth-1:0] ring_i,
    input logic       [ RingPtrW-1:0] write_ptr_i,

    input logic        [    RegionW-1:0] region_i,
    input logic        [BufferAddrW-1:0] span_offset_i,
    input logic        [            7:0] k_ms_i,
    input logic        [            7:0] blocks_i,
    input logic signed [        HzW-1:0] step_hz_i,
    input logic        [       NcoW-1:0] step_word_i,

    // Sum banks whose forward frames are not all issued yet
    input logic [1:0] bank_busy_i,

    output logic   sum_valid_o,
    output dp_op_t sum_op_o,
    input  logic   taken_i,
    output logic   build_o,
    output logic   build_bank_o,
    output logic   active_o
);

  `include "bul_assert.svh"

  localparam int unsigned PairW = 3;
  localparam int unsigned SettleW = 3;
  // The descriptor register, the word and drift pipeline and the two data-bit
  // stages all settle within five clocks of a new descriptor, pair or block
  localparam logic [SettleW-1:0] SumSettle = 3'd5;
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

  // Cursor
  logic sum_active_q;
  logic [RingPtrW-1:0] sum_ptr_q;
  logic [7:0] sum_block_q;
  logic [PairW-1:0] sum_pair_q;
  logic [BufferAddrW-1:0] sum_offset_q;
  logic [NcoW-1:0] sum_word_q;
  logic signed [HzW-1:0] sum_doppler_q;
  logic sum_bank_q;
  // Only the sum fields of the pass descriptor are used here
  /* verilator lint_off UNUSEDSIGNAL */
  pass_desc_t sum_desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sum_build;
  logic [NcoW-1:0] sum_word;
  logic signed [HzW-1:0] sum_doppler;
  logic [SettleW-1:0] sum_settle_q;
  logic [NcoW-1:0] sum_word_r_q;
  logic [NcoW-1:0] sum_word_next_q;
  logic signed [HzW-1:0] sum_doppler_r_q;
  logic signed [HalfW:0] sum_doppler_half[2];
  logic signed [PartialW-1:0] sum_partial_q[2][Slices];
  logic signed [HalfSumW-1:0] sum_half_q[2];
  logic signed [DriftSumW-1:0] sum_drift_sum;
  logic [NcoW-1:0] sum_drift_q;
  logic sum_block_end;
  logic sum_pass_end;

  // Data bits of the block at the sum cursor
  logic signed [BitIndexW-1:0] bit_index_q;
  logic [BitMsW-1:0] bit_ms_q;
  logic signed [BitIndexW-1:0] bit_index_r_q;
  logic [BitMsW-1:0] bit_ms_r_q;
  logic [9:0] bit_ms_next_q;
  logic [9:0] bit_span_end_q;
  logic bit_at_edge_q;
  logic [5:0] bit_carry_q;
  logic signed [BitIndexW-1:0] bit_last;
  logic bit_covered;
  logic [5:0] bit_shift;
  logic [7:0] bit_signs_shifted;
  logic bit_covered_q;
  logic [7:0] data_signs_q;
  logic [4:0] bit_edge_ms_q;
  logic [CellW-1:0] bit_edge_sample_q;

  logic signed [HzW-1:0] step_hz_q;
  logic sum_valid_q;
  dp_op_t sum_op_q;

  // Copy the fine step near its adders
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_hz_q <= '0;
    end else begin
      step_hz_q <= step_hz_i;
    end
  end

  // Register the descriptor at the cursor, which the settle count covers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_desc_q <= '0;
    end else begin
      sum_desc_q <= ring_i[sum_ptr_q[RingIndexW-1:0]];
    end
  end

  assign sum_word = (sum_pair_q == '0) ? sum_desc_q.fine_word_first : sum_word_q;
  assign sum_doppler = (sum_pair_q == '0) ? sum_desc_q.doppler_sum_first : sum_doppler_q;
  // Scale the Doppler to the code drift over four clocks, from 16-bit halves of
  // the Doppler times 6-bit slices of the constant
  assign sum_doppler_half[0] = $signed({1'b0, sum_doppler_r_q[HalfW-1:0]});
  assign sum_doppler_half[1] = $signed({sum_doppler_r_q[HzW-1], sum_doppler_r_q[HzW-1:HalfW]});
  assign sum_drift_sum = (DriftSumW'(sum_half_q[1]) <<< HalfW) + DriftSumW'(sum_half_q[0]) +
      DriftSumW'(RoundShift16);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_word_r_q <= '0;
      sum_word_next_q <= '0;
      sum_doppler_r_q <= '0;
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned k = 0; k < Slices; k++) begin
          sum_partial_q[h][k] <= '0;
        end
        sum_half_q[h] <= '0;
      end
      sum_drift_q <= '0;
    end else begin
      sum_word_r_q <= sum_word;
      sum_word_next_q <= sum_word_r_q + step_word_i;
      sum_doppler_r_q <= sum_doppler;
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned k = 0; k < Slices; k++) begin
          sum_partial_q[h][k] <= sum_doppler_half[h] * DriftSlice[k];
        end
        sum_half_q[h] <= (HalfSumW'(sum_partial_q[h][2]) <<< (2 * SliceW)) +
            (HalfSumW'(sum_partial_q[h][1]) <<< SliceW) + HalfSumW'(sum_partial_q[h][0]);
      end
      sum_drift_q <= $unsigned(NcoW'(-(sum_drift_sum >>> 16)));
    end
  end
  // Place the block in the PRN's bits, restarting at block 0 of every pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_index_r_q <= '0;
      bit_ms_r_q <= '0;
      bit_ms_next_q <= '0;
      bit_span_end_q <= '0;
      bit_at_edge_q <= 1'b0;
    end else begin
      logic signed [BitIndexW-1:0] index;
      logic [BitMsW-1:0] ms;
      index = (sum_block_q == '0) ? sum_desc_q.bits.index : bit_index_q;
      ms = (sum_block_q == '0) ? sum_desc_q.bits.ms : bit_ms_q;
      bit_index_r_q <= index;
      bit_ms_r_q <= ms;
      bit_ms_next_q <= 10'(ms) + 10'(k_ms_i);
      bit_span_end_q <= 10'(ms) + 10'(k_ms_i) - 10'(sum_desc_q.bits.sample == '0);
      bit_at_edge_q <= (ms == '0) && (sum_desc_q.bits.sample == '0);
    end
  end

  assign bit_last = bit_index_r_q + BitIndexW'(per_bit(bit_span_end_q));
  assign bit_covered = (sum_desc_q.bits.count != '0) && (bit_index_r_q >= 0) && (bit_last < $signed(
      {4'd0, sum_desc_q.bits.count}
  ));

  // Period p carries bit j + p, or bit j + p - 1 when the block starts on an edge
  assign bit_shift = 6'(bit_index_r_q) + 6'(!bit_at_edge_q);
  assign bit_signs_shifted = 8'({sum_desc_q.bits.signs, 1'b0} >> bit_shift);

  // Register the fields, which settle with the fine word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_carry_q <= '0;
      bit_covered_q <= 1'b0;
      data_signs_q <= '0;
      bit_edge_ms_q <= '0;
      bit_edge_sample_q <= '0;
    end else begin
      bit_carry_q <= per_bit(bit_ms_next_q);
      bit_covered_q <= bit_covered;
      data_signs_q <= bit_covered ? {bit_signs_shifted[7:1], bit_signs_shifted[0] && !bit_at_edge_q} :
          '0;
      if (!bit_covered || bit_at_edge_q) begin
        bit_edge_ms_q <= '0;
        bit_edge_sample_q <= '0;
      end else if (sum_desc_q.bits.sample == '0) begin
        bit_edge_ms_q <= MsPerBit - bit_ms_r_q;
        bit_edge_sample_q <= '0;
      end else begin
        bit_edge_ms_q <= MsPerBit - 1'b1 - bit_ms_r_q;
        bit_edge_sample_q <= -sum_desc_q.bits.sample;
      end
    end
  end

  assign sum_block_end = ({1'b0, sum_pair_q, 1'b0} + 5'd2) >= sum_desc_q.fine_count;
  assign sum_pass_end = sum_block_end && (sum_block_q == blocks_i - 1'b1);
  assign sum_build = sum_active_q && !sum_valid_q && (sum_ptr_q != write_ptr_i) &&
      (sum_settle_q == '0) && !bank_busy_i[sum_bank_q] && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_active_q <= 1'b0;
      sum_ptr_q <= '0;
      sum_block_q <= '0;
      sum_pair_q <= '0;
      sum_offset_q <= '0;
      sum_word_q <= '0;
      sum_doppler_q <= '0;
      sum_bank_q <= 1'b0;
      sum_valid_q <= 1'b0;
      sum_op_q <= '0;
      sum_settle_q <= SumSettle;
      bit_index_q <= '0;
      bit_ms_q <= '0;
    end else if (clear_i) begin
      sum_active_q <= 1'b0;
      sum_valid_q  <= 1'b0;
    end else if (start_i) begin
      sum_active_q <= 1'b1;
      sum_ptr_q <= '0;
      sum_block_q <= '0;
      sum_pair_q <= '0;
      sum_offset_q <= span_offset_i;
      sum_bank_q <= 1'b0;
      sum_settle_q <= SumSettle;
    end else begin
      if (taken_i) begin
        sum_valid_q <= 1'b0;
      end

      // Let the word and drift pipeline settle on a new descriptor or pair
      if (sum_ptr_q == write_ptr_i) begin
        sum_settle_q <= SumSettle;
      end else if (sum_settle_q != '0) begin
        sum_settle_q <= sum_settle_q - 1'b1;
      end

      // Build the next sum
      if (sum_build) begin
        sum_valid_q <= 1'b1;
        sum_op_q <= '0;
        sum_op_q.kind <= DpOpSum;
        sum_op_q.read_port <= sum_bank_q;
        sum_op_q.region <= region_i;
        sum_op_q.start_offset <= sum_offset_q;
        sum_op_q.k_ms <= k_ms_i;
        sum_op_q.sum_bank <= sum_bank_q;
        sum_op_q.fine_freq0 <= $signed(sum_word_r_q);
        sum_op_q.fine_freq1 <= $signed(sum_word_next_q);
        sum_op_q.code_drift <= $signed(sum_drift_q);
        sum_op_q.data_signs <= data_signs_q;
        sum_op_q.bit_edge_ms <= bit_edge_ms_q;
        sum_op_q.bit_edge_sample <= bit_edge_sample_q;
        sum_op_q.prn <= sum_desc_q.prn;
        sum_bank_q <= !sum_bank_q;
        sum_word_q <= sum_word_next_q + step_word_i;
        sum_doppler_q <= sum_doppler_r_q + (step_hz_q <<< 1);
        sum_settle_q <= SumSettle;

        // Step to the next pair, block or pass
        if (!sum_block_end) begin
          sum_pair_q <= sum_pair_q + 1'b1;
        end else begin
          sum_pair_q <= '0;
          if (!sum_pass_end) begin
            sum_block_q <= sum_block_q + 1'b1;
            sum_offset_q <= sum_offset_q + BufferAddrW'({k_ms_i, 11'd0});
            bit_index_q <= bit_index_r_q + BitIndexW'(bit_carry_q);
            bit_ms_q <= BitMsW'(bit_ms_next_q - 10'(bit_carry_q) * 10'(MsPerBit));
          end else begin
            sum_block_q <= '0;
            sum_offset_q <= span_offset_i;
            sum_ptr_q <= sum_ptr_q + 1'b1;
            if (sum_desc_q.command_last) begin
              sum_active_q <= 1'b0;
            end
          end
        end
      end
    end
  end

  assign sum_valid_o = sum_valid_q;
  assign sum_op_o = sum_op_q;
  assign build_o = sum_build;
  assign build_bank_o = sum_bank_q;
  assign active_o = sum_active_q;

  `BUL_ASSERT(SumsBitMsRange, !sum_build || bit_ms_r_q < MsPerBit, clk_i, rst_ni)
  `BUL_ASSERT(SumsBitsSettled, !sum_build || (bit_covered_q == bit_covered), clk_i, rst_ni)
  `BUL_ASSERT(SumsTakenValid, !taken_i || sum_valid_q, clk_i, rst_ni)

endmodule
