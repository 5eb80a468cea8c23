// Loop processor C/N0 estimator state

module bul_loop_estimate
  import bul_pkg::*;
#(
    parameter int unsigned PowerW   = 56,
    parameter int unsigned WordW    = 32,
    parameter int unsigned WordSelW = 5,
    parameter int unsigned PhaseW   = 5
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic        [   ChanW-1:0] channel_i,
    input  logic                       fresh_i,
    input  logic                       restore_i,
    input  logic                       load_valid_i,
    input  logic        [WordSelW-1:0] load_word_i,
    input  logic        [   WordW-1:0] load_data_i,
    input  logic                       estimate_i,
    input  logic                       launched_i,
    input  logic                       save_i,
    input  logic                       locked_i,
    input  logic        [         1:0] average_i,
    input  logic                       bit_sync_i,
    input  logic        [  PhaseW-1:0] bit_edge_i,
    // Only the prompt, length, phase and partial flag of the dump are used
    // verilator lint_off UNUSEDSIGNAL
    input  dump_t                      dump_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       done_o,
    output logic        [        15:0] cn0_o,
    output logic                       published_o,
    output logic signed [  PowerW-1:0] signal_o,
    output logic        [  PowerW-1:0] power_o,
    output corr_t                      previous_o
);

  `include "bul_assert.svh"

  localparam logic [WordSelW-1:0] SignalLowWord = WordSelW'(8);
  localparam logic [WordSelW-1:0] SignalHighWord = WordSelW'(9);
  localparam logic [WordSelW-1:0] PowerLowWord = WordSelW'(10);
  localparam logic [WordSelW-1:0] PowerHighWord = WordSelW'(11);
  localparam logic [WordSelW-1:0] PreviousIWord = WordSelW'(26);
  localparam logic [WordSelW-1:0] PreviousQWord = WordSelW'(27);

  // Estimator flops per channel
  logic [NumChannels-1:0][15:0] chan_cn0_q;
  logic [NumChannels-1:0][6:0] chan_cn0_count_q;
  logic [NumChannels-1:0][4:0] chan_cn0_length_q;
  logic [NumChannels-1:0] chan_cn0_pair_q;

  // Estimator state of the channel in processing
  logic [15:0] cn0_q;
  logic [6:0] cn0_count_q;
  logic [4:0] cn0_length_q;
  logic signed [PowerW-1:0] signal_sum_q;
  logic [PowerW-1:0] power_sum_q;
  corr_t previous_prompt_q;
  logic cn0_pair_q;
  logic published_q;

  logic cn0_start;
  logic cn0_done;
  logic cn0_inside;
  logic signed [7:0] pair_edge_distance;
  logic signed [PowerW-1:0] cn0_signal;
  logic [PowerW-1:0] cn0_power;
  corr_t cn0_previous;
  logic cn0_pair;
  logic [6:0] cn0_count;
  logic [4:0] cn0_length;
  logic [15:0] cn0_value;
  logic cn0_published;

  // C/N0 from the prompt power of phase-locked dumps
  assign cn0_start = estimate_i && !launched_i;

  // A pair lies inside one data bit when bit sync places no bit edge on the
  // epoch that closed the previous dump
  assign pair_edge_distance = $signed(
      {3'b0, dump_i.epoch_phase} - {3'b0, dump_i.length_ms} - {3'b0, bit_edge_i}
  );
  assign cn0_inside = bit_sync_i && pair_edge_distance != 8'sd0 &&
      pair_edge_distance != -8'sd20 && pair_edge_distance != -8'sd40;

  bul_loop_cn0 #(
      .PowerW(PowerW)
  ) u_cn0 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (cn0_start),
      .locked_i      (locked_i),
      .partial_i     (dump_i.partial),
      .inside_i      (cn0_inside),
      .average_i     (average_i),
      .length_i      (dump_i.length_ms),
      .prompt_i      (dump_i.prompt),
      .signal_i      (signal_sum_q),
      .power_i       (power_sum_q),
      .previous_i    (previous_prompt_q),
      .pair_i        (cn0_pair_q),
      .count_i       (cn0_count_q),
      .count_length_i(cn0_length_q),
      .cn0_i         (cn0_q),
      .done_o        (cn0_done),
      .signal_o      (cn0_signal),
      .power_o       (cn0_power),
      .previous_o    (cn0_previous),
      .pair_o        (cn0_pair),
      .count_o       (cn0_count),
      .count_length_o(cn0_length),
      .cn0_o         (cn0_value),
      .published_o   (cn0_published)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cn0_q <= '0;
      cn0_count_q <= '0;
      cn0_length_q <= '0;
      signal_sum_q <= '0;
      power_sum_q <= '0;
      previous_prompt_q <= '0;
      cn0_pair_q <= 1'b0;
      published_q <= 1'b0;
      chan_cn0_q <= '0;
      chan_cn0_count_q <= '0;
      chan_cn0_length_q <= '0;
      chan_cn0_pair_q <= '0;
    end else begin
      // Start empty on a new assignment, or from the channel flops
      if (fresh_i) begin
        cn0_q <= '0;
        cn0_count_q <= '0;
        cn0_length_q <= '0;
        signal_sum_q <= '0;
        power_sum_q <= '0;
        previous_prompt_q <= '0;
        cn0_pair_q <= 1'b0;
      end
      if (restore_i) begin
        cn0_q <= chan_cn0_q[channel_i];
        cn0_count_q <= chan_cn0_count_q[channel_i];
        cn0_length_q <= chan_cn0_length_q[channel_i];
        cn0_pair_q <= chan_cn0_pair_q[channel_i];
      end

      // Take the sums and the previous prompt from the state RAM
      if (load_valid_i) begin
        case (load_word_i)
          SignalLowWord: signal_sum_q[WordW-1:0] <= load_data_i;
          SignalHighWord: signal_sum_q[PowerW-1:WordW] <= load_data_i[PowerW-WordW-1:0];
          PowerLowWord: power_sum_q[WordW-1:0] <= load_data_i;
          PowerHighWord: power_sum_q[PowerW-1:WordW] <= load_data_i[PowerW-WordW-1:0];
          PreviousIWord: previous_prompt_q.i <= load_data_i[CorrW-1:0];
          PreviousQWord: previous_prompt_q.q <= load_data_i[CorrW-1:0];
          default: ;
        endcase
      end

      // Take the estimator step
      if (estimate_i && cn0_done) begin
        cn0_q <= cn0_value;
        cn0_count_q <= cn0_count;
        cn0_length_q <= cn0_length;
        signal_sum_q <= cn0_signal;
        power_sum_q <= cn0_power;
        previous_prompt_q <= cn0_previous;
        cn0_pair_q <= cn0_pair;
        published_q <= cn0_published;
      end

      // Keep the estimator of a live dump
      if (save_i) begin
        chan_cn0_q[channel_i] <= cn0_q;
        chan_cn0_count_q[channel_i] <= cn0_count_q;
        chan_cn0_length_q[channel_i] <= cn0_length_q;
        chan_cn0_pair_q[channel_i] <= cn0_pair_q;
      end
    end
  end

  assign done_o = cn0_done;
  assign cn0_o = cn0_q;
  assign published_o = published_q;
  assign signal_o = signal_sum_q;
  assign power_o = power_sum_q;
  assign previous_o = previous_prompt_q;

  `BUL_ASSERT(OneStartKind, !(fresh_i && restore_i), clk_i, rst_ni)
  `BUL_ASSERT(DoneWhileEstimating, cn0_done |-> estimate_i, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(Cn0Known, cn0_q, clk_i, rst_ni)

endmodule
