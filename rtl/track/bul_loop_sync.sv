// Bit-edge histogram, bit sync and soft bits

module bul_loop_sync
  import bul_pkg::*;
#(
    parameter int unsigned HistBins = 20,
    parameter int unsigned HistW = 16,
    parameter int unsigned PhaseW = 5,
    parameter int unsigned SoftW = 32,
    parameter int unsigned WordW = 32,
    parameter int unsigned WordSelW = 5,
    parameter int unsigned HistFirstWord = 16
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic            [           ChanW-1:0]     channel_i,
    // Sequencer steps
    input  logic                                       start_i,
    input  logic                                       clear_i,
    input  logic                                       restore_i,
    input  logic                                       load_valid_i,
    input  logic            [        WordSelW-1:0]     load_word_i,
    input  logic            [           WordW-1:0]     load_data_i,
    input  logic                                       histogram_i,
    input  logic                                       share_i,
    input  logic                                       decide_i,
    input  logic                                       soft_i,
    input  logic                                       save_i,
    // Dump and settings. The taps other than the prompt are not used here.
    // verilator lint_off UNUSEDSIGNAL
    input  dump_t                                      dump_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                       had_prev_i,
    input  logic                                       sign_change_i,
    input  logic                                       pll_lock_i,
    input  logic            [                15:0]     min_count_i,
    input  logic            [                 7:0]     threshold_i,
    // State of the channel in processing
    output logic                                       bit_sync_o,
    output logic            [          PhaseW-1:0]     bit_edge_o,
    output logic            [           WordW-1:0]     bit_number_o,
    output logic signed     [           SoftW-1:0]     soft_i_o,
    output logic signed     [           SoftW-1:0]     soft_q_o,
    output logic            [           WordW-1:0]     summary_o,
    output logic            [  HistBins/2-1:0][WordW-1:0] hist_words_o,
    output softbit_record_t                            softbit_o,
    output logic                                       emit_o
);

  `include "bul_assert.svh"

  localparam logic [PhaseW-1:0] PhaseLast = PhaseW'(HistBins - 1);
  localparam logic [PhaseW-1:0] PhaseBins = PhaseW'(HistBins);
  localparam logic [HistW-1:0] HistStep = 1;
  localparam logic [WordW-1:0] BitStep = 1;
  localparam logic [WordSelW-1:0] WordBitNumber = 5'd7;
  localparam logic [WordSelW-1:0] WordSoftI = 5'd12;
  localparam logic [WordSelW-1:0] WordSoftQ = 5'd13;
  localparam logic [WordSelW-1:0] WordSummary = 5'd14;

  // Per-channel flops
  logic [NumChannels-1:0] chan_bit_sync_q;
  logic [NumChannels-1:0][PhaseW-1:0] chan_bit_edge_q;
  logic [NumChannels-1:0][PhaseW-1:0] chan_hist_bin_q;
  logic [NumChannels-1:0] chan_prev_one_q;
  logic [NumChannels-1:0] chan_soft_armed_q;
  logic [NumChannels-1:0] chan_soft_split_q;
  logic [NumChannels-1:0][4:0] chan_soft_length_q;

  // State of the channel in processing
  logic bit_sync_q;
  logic [PhaseW-1:0] bit_edge_q;
  logic [WordW-1:0] bit_number_q;
  logic [HistBins-1:0][HistW-1:0] hist_q;
  logic [HistW-1:0] hist_total_q;
  logic [HistW-1:0] hist_max_q;
  logic [PhaseW-1:0] hist_bin_q;
  logic prev_one_q;
  logic decide_q;
  logic [23:0] share_q;
  logic soft_armed_q;
  logic soft_split_q;
  logic [4:0] soft_length_q;
  logic signed [SoftW-1:0] soft_i_q;
  logic signed [SoftW-1:0] soft_q_q;
  logic soft_emit_q;
  softbit_record_t softbit_q;

  // Staged histogram step
  logic change_counted_q;
  logic [PhaseW-1:0] change_bin_q;
  logic [HistW-1:0] change_value_q;
  logic [HistW-1:0] bin_next_q;
  logic bin_new_max_q;

  logic [PhaseW-1:0] change_bin;
  logic [PhaseW-1:0] edge_distance;
  logic [PhaseW-1:0] edge_span;
  logic on_edge;
  logic [23:0] share;

  // Two histogram bins per RAM word
  for (genvar pair = 0; pair < HistBins / 2; pair++) begin : gen_hist_words
    assign hist_words_o[pair] = {hist_q[2*pair+1], hist_q[2*pair]};
  end

  // Share of the changes that the strongest bin must hold
  assign share = 24'(threshold_i) * 24'(hist_total_q);

  // Bin of a sign change, at the epoch that closed the previous dump
  assign change_bin = (dump_i.epoch_phase == '0) ? PhaseLast : dump_i.epoch_phase - 1'b1;

  // Stage the histogram step over two clocks. Its inputs hold from the
  // metric step on, and the lock and estimator steps take at least two
  // clocks, so the staged values are those of the dump when the histogram
  // step uses them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_counted_q <= 1'b0;
      change_bin_q <= '0;
      change_value_q <= '0;
      bin_next_q <= '0;
      bin_new_max_q <= 1'b0;
    end else begin
      change_counted_q <= !bit_sync_q && min_count_i != '0 && had_prev_i && prev_one_q &&
          dump_i.length_ms == 5'd1 && sign_change_i;
      change_bin_q <= change_bin;
      change_value_q <= hist_q[change_bin];
      bin_next_q <= (change_value_q == '1) ? change_value_q : change_value_q + HistStep;
      bin_new_max_q <= ((change_value_q == '1) ? change_value_q : change_value_q + HistStep) >
          hist_max_q;
    end
  end

  // Distance of the closing epoch from the last bit edge
  assign edge_distance = (dump_i.epoch_phase >= bit_edge_q) ? dump_i.epoch_phase - bit_edge_q :
      dump_i.epoch_phase + PhaseBins - bit_edge_q;
  assign on_edge = edge_distance == '0;
  assign edge_span = on_edge ? PhaseBins : edge_distance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_bit_sync_q <= '0;
      chan_bit_edge_q <= '0;
      chan_hist_bin_q <= '0;
      chan_prev_one_q <= '0;
      chan_soft_armed_q <= '0;
      chan_soft_split_q <= '0;
      chan_soft_length_q <= '0;
      bit_sync_q <= 1'b0;
      bit_edge_q <= '0;
      bit_number_q <= '0;
      hist_q <= '0;
      hist_total_q <= '0;
      hist_max_q <= '0;
      hist_bin_q <= '0;
      prev_one_q <= 1'b0;
      decide_q <= 1'b0;
      share_q <= '0;
      soft_armed_q <= 1'b0;
      soft_split_q <= 1'b0;
      soft_length_q <= '0;
      soft_i_q <= '0;
      soft_q_q <= '0;
      soft_emit_q <= 1'b0;
      softbit_q <= '0;
    end else begin
      // Start a dump empty or from the channel's flops
      if (start_i) begin
        soft_emit_q <= 1'b0;
        decide_q <= 1'b0;
      end
      if (clear_i) begin
        bit_sync_q <= 1'b0;
        bit_edge_q <= '0;
        bit_number_q <= '0;
        hist_q <= '0;
        hist_total_q <= '0;
        hist_max_q <= '0;
        hist_bin_q <= '0;
        prev_one_q <= 1'b0;
        soft_armed_q <= 1'b0;
        soft_split_q <= 1'b0;
        soft_length_q <= '0;
        soft_i_q <= '0;
        soft_q_q <= '0;
      end
      if (restore_i) begin
        bit_sync_q <= chan_bit_sync_q[channel_i];
        bit_edge_q <= chan_bit_edge_q[channel_i];
        hist_bin_q <= chan_hist_bin_q[channel_i];
        prev_one_q <= chan_prev_one_q[channel_i];
        soft_armed_q <= chan_soft_armed_q[channel_i];
        soft_split_q <= chan_soft_split_q[channel_i];
        soft_length_q <= chan_soft_length_q[channel_i];
      end

      // Take the stored words
      if (load_valid_i) begin
        if (load_word_i == WordBitNumber) begin
          bit_number_q <= load_data_i;
        end
        if (load_word_i == WordSoftI) begin
          soft_i_q <= $signed(load_data_i);
        end
        if (load_word_i == WordSoftQ) begin
          soft_q_q <= $signed(load_data_i);
        end
        if (load_word_i == WordSummary) begin
          {hist_max_q, hist_total_q} <= load_data_i;
        end
        for (int unsigned pair = 0; pair < HistBins / 2; pair++) begin
          if (load_word_i == WordSelW'(HistFirstWord + pair)) begin
            {hist_q[2*pair+1], hist_q[2*pair]} <= load_data_i;
          end
        end
      end

      // Count sign changes between consecutive 1 ms dumps
      if (histogram_i) begin
        if (change_counted_q) begin
          hist_q[change_bin_q] <= bin_next_q;
          hist_total_q <= (hist_total_q == '1) ? hist_total_q : hist_total_q + HistStep;
          if (bin_new_max_q) begin
            hist_max_q <= bin_next_q;
            hist_bin_q <= change_bin_q;
          end
          decide_q <= 1'b1;
        end
        prev_one_q <= dump_i.length_ms == 5'd1;
      end

      // Multiply the threshold by the changes
      if (share_i) begin
        share_q <= share;
      end

      // Declare bit sync once the strongest bin holds its share
      if (decide_i && decide_q && hist_total_q >= min_count_i) begin
        if ({hist_max_q, 8'b0} >= share_q) begin
          bit_sync_q <= 1'b1;
          bit_edge_q <= hist_bin_q;
        end else begin
          hist_q <= '0;
          hist_total_q <= '0;
          hist_max_q <= '0;
          hist_bin_q <= '0;
        end
      end

      // Add the prompt into the soft bit
      if (soft_i) begin
        if (bit_sync_q) begin
          if (!soft_armed_q || dump_i.length_ms > edge_span) begin
            soft_armed_q <= on_edge;
            soft_i_q <= '0;
            soft_q_q <= '0;
            soft_length_q <= '0;
            soft_split_q <= 1'b0;
          end else begin
            soft_i_q <= soft_i_q + SoftW'(dump_i.prompt.i);
            soft_q_q <= soft_q_q + SoftW'(dump_i.prompt.q);
            soft_length_q <= soft_length_q + dump_i.length_ms;
            if (on_edge || dump_i.partial) begin
              soft_emit_q <= 1'b1;
              soft_i_q <= '0;
              soft_q_q <= '0;
              soft_length_q <= '0;
              soft_split_q <= dump_i.partial;
            end
          end
          if (on_edge) begin
            bit_number_q <= bit_number_q + BitStep;
          end
        end
        softbit_q <= '0;
        softbit_q.header.flags <= {5'b0, pll_lock_i, soft_split_q || dump_i.partial, 1'b0};
        softbit_q.header.record_type <= RecordSoftBit;
        softbit_q.header.generation <= dump_i.generation;
        softbit_q.epoch_count <= dump_i.epoch_count;
        softbit_q.channel <= {3'b0, dump_i.channel};
        softbit_q.prn <= {3'b0, dump_i.prn};
        softbit_q.assignment <= dump_i.assignment;
        softbit_q.length_ms <= soft_length_q + dump_i.length_ms;
        softbit_q.prompt.i <= soft_i_q + SoftW'(dump_i.prompt.i);
        softbit_q.prompt.q <= soft_q_q + SoftW'(dump_i.prompt.q);
        softbit_q.close_sample <= dump_i.close_sample;
        softbit_q.bit_number <= bit_number_q;
      end

      // Keep the channel's flops
      if (save_i) begin
        chan_bit_sync_q[channel_i] <= bit_sync_q;
        chan_bit_edge_q[channel_i] <= bit_edge_q;
        chan_hist_bin_q[channel_i] <= hist_bin_q;
        chan_prev_one_q[channel_i] <= prev_one_q;
        chan_soft_armed_q[channel_i] <= soft_armed_q;
        chan_soft_split_q[channel_i] <= soft_split_q;
        chan_soft_length_q[channel_i] <= soft_length_q;
      end
    end
  end

  assign bit_sync_o = bit_sync_q;
  assign bit_edge_o = bit_edge_q;
  assign bit_number_o = bit_number_q;
  assign soft_i_o = soft_i_q;
  assign soft_q_o = soft_q_q;
  assign summary_o = {hist_max_q, hist_total_q};
  assign softbit_o = softbit_q;
  assign emit_o = soft_emit_q;

  `BUL_ASSERT(HistogramStageHolds,
              histogram_i |-> (change_bin_q == change_bin && change_value_q == hist_q[change_bin]),
              clk_i, rst_ni)
  `BUL_ASSERT(SyncOneStep, $onehot0({histogram_i, share_i, decide_i, soft_i, save_i}), clk_i, rst_ni)
  `BUL_ASSERT(SyncClearOrRestore, !(clear_i && restore_i), clk_i, rst_ni)
  `BUL_ASSERT(SyncChannelRange, (clear_i || restore_i || save_i) |-> channel_i < ChanW'(NumChannels),
              clk_i, rst_ni)

endmodule
