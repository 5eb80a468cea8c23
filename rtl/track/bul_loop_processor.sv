// Tracking loop processor

module bul_loop_processor
  import bul_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic         [   NumLanes-1:0]            dump_push_valid_i,
    input  logic         [   NumLanes-1:0][SlotW-1:0] dump_push_slot_i,
    output logic         [   NumLanes-1:0][SlotW-1:0] dump_read_slot_o,
    input  dump_t        [   NumLanes-1:0]            dump_read_i,
    // The lane and start fields of the bank and most of the time base are not used here
    // verilator lint_off UNUSEDSIGNAL
    output logic                                      active_read_o,
    output logic         [      ChanW-1:0]            active_channel_o,
    input  chan_cfg_t                                 active_cfg_i,
    input  logic                                      dfe_valid_i,
    input  sample_time_t                              sample_time_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                      nco_update_valid_o,
    output nco_update_t                               nco_update_o,
    output logic                                      dump_record_valid_o,
    input  logic                                      dump_record_ready_i,
    output dump_record_t                              dump_record_o,
    output chan_status_t [NumChannels-1:0]            chan_status_o,
    output logic         [NumChannels-1:0]            lock_lost_o,
    output logic                                      dump_record_dropped_o
);

  `include "bul_assert.svh"

  localparam int unsigned WordW = 32;
  localparam int unsigned AngleW = 16;
  localparam int unsigned ErrorW = 16;
  localparam int unsigned MagW = CorrW + 3;
  localparam int unsigned QuotientW = 16;
  localparam int unsigned WordSelW = 5;
  localparam int unsigned RamAddrW = ChanW + WordSelW;
  localparam int unsigned RamDepth = 1024;
  localparam int unsigned StateWords = 28;
  localparam int unsigned ReadWords = 28;
  localparam int unsigned PowerW = 56;
  localparam int unsigned HistBins = 20;
  localparam int unsigned HistW = 16;
  localparam int unsigned PhaseW = 5;
  localparam int unsigned SoftW = 32;
  localparam int unsigned HistFirstWord = 16;
  localparam int unsigned HistPairW = 4;
  localparam int unsigned BudgetW = 9;
  localparam int unsigned DumpBudgetClocks = 400;
  localparam int unsigned RecordWaitClocks = DumpBudgetClocks - 16;

  localparam logic [ChanW-1:0] LaneChannels = ChanW'(SlotsPerLane);
  localparam logic [15:0] MetricInit = 16'd16384;
  localparam logic [StartSampleW-1:0] ApplyDelay = 2 * NcoUpdateDelay;
  localparam logic [WordSelW-1:0] WordStep = 1;
  localparam logic [WordSelW-1:0] IntegratorWords = 3;
  localparam logic [BudgetW-1:0] BudgetStep = 1;

  typedef enum logic [4:0] {
    StIdle,
    StSelect,
    StFetch,
    StCheck,
    StRead,
    StCordic,
    StDivide,
    StError,
    StStep,
    StMetric,
    StLock,
    StEstimate,
    StHistogram,
    StShare,
    StDecide,
    StSoft,
    StMode,
    StWrite,
    StSend,
    StSoftSend
  } state_e;

  // Control flops per channel
  logic [NumChannels-1:0] chan_valid_q;
  logic [NumChannels-1:0][AssignW-1:0] chan_assignment_q;
  logic [NumChannels-1:0] chan_prev_valid_q;
  track_mode_e [NumChannels-1:0] chan_mode_q;
  logic [NumChannels-1:0] chan_pll_lock_q;
  logic [NumChannels-1:0] chan_fll_lock_q;
  logic [NumChannels-1:0][15:0] chan_cn0_q;
  logic [NumChannels-1:0][6:0] chan_cn0_count_q;
  logic [NumChannels-1:0][4:0] chan_cn0_length_q;
  logic [NumChannels-1:0] chan_cn0_pair_q;

  // Sequencer
  state_e state_q;
  logic launched_q;
  logic [1:0] vector_q;
  logic [WordSelW-1:0] word_q;
  logic [BudgetW-1:0] budget_q;
  logic [ChanW-1:0] channel_q;
  logic lane_q;
  logic [NumLanes-1:0][SlotW-1:0] read_slot_q;
  logic live_q;
  logic new_q;
  logic pll_mode_q;
  logic had_prev_q;

  // RAM read pipeline
  logic read_issue_q;
  logic [WordSelW-1:0] read_word1_q;
  logic read_valid1_q;
  logic [WordSelW-1:0] read_word2_q;
  logic read_valid2_q;
  logic [WordW-1:0] read_data_q;

  // Dump and bank of the channel
  dump_t dump_q;
  logic signed [NcoW-1:0] start_carrier_q;
  logic [NcoW-1:0] start_code_q;
  logic [CoefW-1:0] fll_k1_q;
  logic [CoefW-1:0] fll_k2_q;
  logic [CoefW-1:0] pll_k1_q;
  logic [CoefW-1:0] pll_k2_q;
  logic [CoefW-1:0] pll_k3_q;
  logic [CoefW-1:0] dll_k1_q;
  logic [CoefW-1:0] dll_k2_q;
  logic [CoefW-1:0] pll_threshold_q;
  logic [CoefW-1:0] fll_threshold_q;
  logic [7:0] lock_count_q;
  logic [2:0] lock_average_q;
  logic [1:0] cn0_average_q;
  logic third_order_q;
  logic fallback_stop_q;
  spacing_e spacing_q;
  logic [15:0] sync_min_count_q;
  logic [7:0] sync_threshold_q;
  logic weak_enable_q;
  logic [15:0] weak_enter_q;
  logic [15:0] weak_exit_q;

  // Loop state of the channel in processing
  logic [AngleW-1:0] prev_angle_q;
  logic [15:0] pll_metric_q;
  logic [15:0] fll_metric_q;
  logic [7:0] pll_count_q;
  logic [7:0] fll_count_q;
  logic pll_lock_q;
  logic fll_lock_q;
  track_mode_e mode_q;
  logic lost_q;
  logic stop_q;

  // Estimator, histogram and soft-bit state of the channel in processing
  logic [15:0] cn0_q;
  logic [6:0] cn0_count_q;
  logic [4:0] cn0_length_q;
  logic signed [PowerW-1:0] signal_sum_q;
  logic [PowerW-1:0] power_sum_q;
  corr_t previous_prompt_q;
  logic cn0_pair_q;
  logic published_q;
  logic sign_change_q;

  // Discriminator results and filter terms
  logic [AngleW-1:0] theta_q;
  logic [MagW-1:0] mag_early_q;
  logic [MagW-1:0] mag_late_q;
  logic [QuotientW-1:0] quotient_q;
  logic signed [ErrorW-1:0] phase_error_q;
  logic signed [ErrorW-1:0] freq_error_q;
  logic signed [ErrorW-1:0] code_error_q;

  // Outputs
  logic nco_valid_q;
  nco_update_t nco_update_q;
  logic [NumChannels-1:0] lock_lost_q;

  // Submodule signals
  logic queue_empty;
  logic [ChanW-1:0] queue_head;
  logic queue_pop;
  logic [NumLanes-1:0][ChanW-1:0] push_channel;
  logic cordic_start;
  corr_t cordic_value;
  logic cordic_done;
  logic [AngleW-1:0] cordic_angle;
  logic [MagW-1:0] cordic_magnitude;
  logic divider_start;
  logic [MagW-1:0] divider_dividend;
  logic [MagW:0] divider_divisor;
  logic divider_done;
  logic [QuotientW-1:0] divider_quotient;
  logic update_start;
  logic update_done;
  logic update_load;
  logic signed [WordW-1:0] freq;
  logic signed [WordW-1:0] rate;
  logic signed [WordW-1:0] code;
  logic signed [NcoW-1:0] carrier_word;
  logic [NcoW-1:0] code_word;
  logic ram_write;
  logic [RamAddrW-1:0] ram_write_addr;
  logic [WordW-1:0] ram_write_data;
  logic ram_read;
  logic [RamAddrW-1:0] ram_read_addr;
  logic [WordW-1:0] ram_read_data;
  logic record_push;
  logic record_room;
  logic record_wait;
  dump_record_t record;
  dump_record_t record_in;
  logic cn0_start;
  logic cn0_done;
  logic signed [PowerW-1:0] cn0_signal;
  logic [PowerW-1:0] cn0_power;
  corr_t cn0_previous;
  logic cn0_pair;
  logic cn0_inside;
  logic signed [7:0] pair_edge_distance;
  logic [6:0] cn0_count;
  logic [4:0] cn0_length;
  logic [15:0] cn0_value;
  logic cn0_published;
  logic status_stage;
  chan_status_t status_value;
  logic locked_mode;
  logic [AngleW-1:0] angle_step;
  logic sync_clear;
  logic sync_restore;
  logic bit_sync;
  logic [PhaseW-1:0] bit_edge;
  logic [WordW-1:0] bit_number;
  logic signed [SoftW-1:0] soft_i;
  logic signed [SoftW-1:0] soft_q;
  logic [WordW-1:0] hist_summary;
  logic [HistBins/2-1:0][WordW-1:0] hist_words;
  softbit_record_t softbit;
  logic soft_emit;

  // Detector results
  logic [15:0] pll_metric_next;
  logic [15:0] fll_metric_next;
  logic pll_lock_next;
  logic fll_lock_next;
  logic [7:0] pll_count_next;
  logic [7:0] fll_count_next;
  logic lock_lost;
  logic signed [ErrorW:0] early_late;
  logic signed [ErrorW:0] quotient_signed;

  function automatic logic signed [ErrorW-1:0] fold(logic [AngleW-1:0] angle);
    return $signed({angle[AngleW-2], angle[AngleW-2:0]});
  endfunction


  function automatic logic signed [CorrW+7:0] sign_extend_sum(logic signed [CorrW-1:0] value);
    return $signed({{8{value[CorrW-1]}}, value});
  endfunction

  // Queue the channels of closed dumps
  assign push_channel[0] = {1'b0, dump_push_slot_i[0]};
  assign push_channel[1] = {1'b0, dump_push_slot_i[1]} + LaneChannels;

  bul_loop_dump_queue u_dump_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_valid_i  (dump_push_valid_i),
      .push_channel_i(push_channel),
      .pop_i         (queue_pop),
      .empty_o       (queue_empty),
      .head_o        (queue_head)
  );

  assign queue_pop = (state_q == StIdle) && !queue_empty;

  // Read the channel's active bank as it is popped, for the fetch
  assign active_read_o = queue_pop;
  assign active_channel_o = queue_head;

  // Discriminator units
  always_comb begin
    case (vector_q)
      2'd0: cordic_value = dump_q.prompt;
      2'd1: cordic_value = dump_q.early;
      default: cordic_value = dump_q.late;
    endcase
  end

  assign cordic_start = (state_q == StCordic) && !launched_q;

  bul_loop_cordic u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (cordic_start),
      .value_i    (cordic_value),
      .done_o     (cordic_done),
      .angle_o    (cordic_angle),
      .magnitude_o(cordic_magnitude)
  );

  assign divider_start = (state_q == StDivide) && !launched_q;
  assign divider_dividend = (mag_early_q >= mag_late_q) ? mag_early_q - mag_late_q :
      mag_late_q - mag_early_q;
  assign divider_divisor = {1'b0, mag_early_q} + {1'b0, mag_late_q};

  bul_loop_divider #(
      .DividendW(MagW),
      .QuotientW(QuotientW)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (divider_start),
      .dividend_i(divider_dividend),
      .divisor_i (divider_divisor),
      .done_o    (divider_done),
      .quotient_o(divider_quotient)
  );

  // Loop filters and NCO words
  assign update_start = (state_q == StStep) && !launched_q;
  assign update_load  = read_valid2_q && (read_word2_q < IntegratorWords);

  bul_loop_update u_update (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (update_start),
      .new_i          (new_q),
      .pll_mode_i     (pll_mode_q),
      .third_order_i  (third_order_q),
      .phase_error_i  (phase_error_q),
      .freq_error_i   (freq_error_q),
      .code_error_i   (code_error_q),
      .length_i       (dump_q.length_ms),
      .fll_k1_i       (fll_k1_q),
      .fll_k2_i       (fll_k2_q),
      .pll_k1_i       (pll_k1_q),
      .pll_k2_i       (pll_k2_q),
      .pll_k3_i       (pll_k3_q),
      .dll_k1_i       (dll_k1_q),
      .dll_k2_i       (dll_k2_q),
      .start_carrier_i(start_carrier_q),
      .start_code_i   (start_code_q),
      .load_i         (update_load),
      .load_word_i    (read_word2_q[1:0]),
      .load_data_i    (read_data_q),
      .done_o         (update_done),
      .freq_o         (freq),
      .rate_o         (rate),
      .code_o         (code),
      .carrier_word_o (carrier_word),
      .code_word_o    (code_word)
  );

  // Lock detectors
  assign locked_mode = (mode_q == TrackPll) || (mode_q == TrackWeak);

  bul_loop_lock #(
      .ErrorW (ErrorW),
      .MetricW(16),
      .CountW (8)
  ) u_lock (
      .pll_metric_i   (pll_metric_q),
      .fll_metric_i   (fll_metric_q),
      .phase_error_i  (phase_error_q),
      .freq_error_i   (freq_error_q),
      .average_i      (lock_average_q),
      .pll_metric_o   (pll_metric_next),
      .fll_metric_o   (fll_metric_next),
      .pll_threshold_i(pll_threshold_q),
      .fll_threshold_i(fll_threshold_q),
      .lock_count_i   (lock_count_q),
      .had_prev_i     (had_prev_q),
      .locked_mode_i  (locked_mode),
      .pll_lock_i     (pll_lock_q),
      .fll_lock_i     (fll_lock_q),
      .pll_count_i    (pll_count_q),
      .fll_count_i    (fll_count_q),
      .pll_lock_o     (pll_lock_next),
      .fll_lock_o     (fll_lock_next),
      .pll_count_o    (pll_count_next),
      .fll_count_o    (fll_count_next),
      .lost_o         (lock_lost)
  );

  // Normalized early-minus-late with its sign
  assign quotient_signed = $signed({1'b0, quotient_q});
  assign early_late = (mag_early_q >= mag_late_q) ? quotient_signed : -quotient_signed;


  // C/N0 from the prompt power of phase-locked dumps
  assign cn0_start = (state_q == StEstimate) && !launched_q;

  // A pair lies inside one data bit when bit sync places no bit edge on the
  // epoch that closed the previous dump
  assign pair_edge_distance = $signed({3'b0, dump_q.epoch_phase}) -
      $signed({3'b0, dump_q.length_ms}) - $signed({3'b0, bit_edge});
  assign cn0_inside = bit_sync && pair_edge_distance != 8'sd0 &&
      pair_edge_distance != -8'sd20 && pair_edge_distance != -8'sd40;

  bul_loop_cn0 #(
      .PowerW(PowerW)
  ) u_cn0 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (cn0_start),
      .locked_i      (locked_mode),
      .partial_i     (dump_q.partial),
      .inside_i      (cn0_inside),
      .average_i     (cn0_average_q),
      .length_i      (dump_q.length_ms),
      .prompt_i      (dump_q.prompt),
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

  // A turn of more than a quarter cycle is a sign change
  assign angle_step = theta_q - prev_angle_q;

  // Bit-edge histogram, bit sync and soft bits
  assign sync_clear = (state_q == StCheck) && !dump_q.superseded &&
      (!chan_valid_q[channel_q] || chan_assignment_q[channel_q] != dump_q.assignment);
  assign sync_restore = (state_q == StCheck) && !dump_q.superseded && !sync_clear &&
      chan_mode_q[channel_q] != TrackStopped;

  bul_loop_sync #(
      .HistBins     (HistBins),
      .HistW        (HistW),
      .PhaseW       (PhaseW),
      .SoftW        (SoftW),
      .WordW        (WordW),
      .WordSelW     (WordSelW),
      .HistFirstWord(HistFirstWord)
  ) u_sync (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .channel_i    (channel_q),
      .start_i      (state_q == StCheck),
      .clear_i      (sync_clear),
      .restore_i    (sync_restore),
      .load_valid_i (state_q == StRead && read_valid2_q),
      .load_word_i  (read_word2_q),
      .load_data_i  (read_data_q),
      .histogram_i  (state_q == StHistogram),
      .share_i      (state_q == StShare),
      .decide_i     (state_q == StDecide),
      .soft_i       (state_q == StSoft),
      .save_i       (state_q == StSend && live_q),
      .dump_i       (dump_q),
      .had_prev_i   (had_prev_q),
      .sign_change_i(sign_change_q),
      .pll_lock_i   (pll_lock_q),
      .min_count_i  (sync_min_count_q),
      .threshold_i  (sync_threshold_q),
      .bit_sync_o   (bit_sync),
      .bit_edge_o   (bit_edge),
      .bit_number_o (bit_number),
      .soft_i_o     (soft_i),
      .soft_q_o     (soft_q),
      .summary_o    (hist_summary),
      .hist_words_o (hist_words),
      .softbit_o    (softbit),
      .emit_o       (soft_emit)
  );

  // Loop state RAM, 32 words per channel
  always_comb begin
    ram_write_data = '0;
    case (word_q)
      5'd0:  ram_write_data = $unsigned(freq);
      5'd1:  ram_write_data = $unsigned(rate);
      5'd2:  ram_write_data = $unsigned(code);
      5'd3:  ram_write_data = {prev_angle_q, pll_metric_q};
      5'd4:  ram_write_data = {fll_metric_q, pll_count_q, fll_count_q};
      5'd5:  ram_write_data = $unsigned(carrier_word);
      5'd6:  ram_write_data = code_word;
      5'd7:  ram_write_data = bit_number;
      5'd8:  ram_write_data = $unsigned(signal_sum_q[WordW-1:0]);
      5'd9:  ram_write_data = WordW'($unsigned(signal_sum_q[PowerW-1:WordW]));
      5'd10: ram_write_data = power_sum_q[WordW-1:0];
      5'd11: ram_write_data = WordW'(power_sum_q[PowerW-1:WordW]);
      5'd12: ram_write_data = $unsigned(soft_i);
      5'd13: ram_write_data = $unsigned(soft_q);
      5'd14: ram_write_data = hist_summary;
      5'd26: ram_write_data = WordW'($unsigned(previous_prompt_q.i));
      5'd27: ram_write_data = WordW'($unsigned(previous_prompt_q.q));
      default: begin
        if (word_q >= WordSelW'(HistFirstWord) && word_q < WordSelW'(HistFirstWord + HistBins / 2)) begin
          ram_write_data = hist_words[HistPairW'(word_q-WordSelW'(HistFirstWord))];
        end
      end
    endcase
  end

  assign ram_write = (state_q == StWrite);
  assign ram_write_addr = {channel_q, word_q};
  assign ram_read = (state_q == StRead) && read_issue_q;
  assign ram_read_addr = {channel_q, word_q};

  bul_sram_2p #(
      .Depth(RamDepth),
      .Width(WordW)
  ) u_state_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ram_write),
      .wr_addr_i(ram_write_addr),
      .wr_data_i(ram_write_data),
      .rd_en_i  (ram_read),
      .rd_addr_i(ram_read_addr),
      .rd_data_o(ram_read_data)
  );

  // Sequence one dump
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      launched_q <= 1'b0;
      vector_q <= '0;
      word_q <= '0;
      budget_q <= '0;
      channel_q <= '0;
      lane_q <= 1'b0;
      read_slot_q <= '0;
      live_q <= 1'b0;
      new_q <= 1'b0;
      pll_mode_q <= 1'b0;
      had_prev_q <= 1'b0;
      read_issue_q <= 1'b0;
      read_word1_q <= '0;
      read_valid1_q <= 1'b0;
      read_word2_q <= '0;
      read_valid2_q <= 1'b0;
      read_data_q <= '0;
      dump_q <= '0;
      start_carrier_q <= '0;
      start_code_q <= '0;
      fll_k1_q <= '0;
      fll_k2_q <= '0;
      pll_k1_q <= '0;
      pll_k2_q <= '0;
      pll_k3_q <= '0;
      dll_k1_q <= '0;
      dll_k2_q <= '0;
      pll_threshold_q <= '0;
      fll_threshold_q <= '0;
      lock_count_q <= '0;
      lock_average_q <= '0;
      cn0_average_q <= '0;
      third_order_q <= 1'b0;
      fallback_stop_q <= 1'b0;
      spacing_q <= Spacing1;
      prev_angle_q <= '0;
      pll_metric_q <= '0;
      fll_metric_q <= '0;
      pll_count_q <= '0;
      fll_count_q <= '0;
      pll_lock_q <= 1'b0;
      fll_lock_q <= 1'b0;
      mode_q <= TrackFll;
      lost_q <= 1'b0;
      stop_q <= 1'b0;
      theta_q <= '0;
      mag_early_q <= '0;
      mag_late_q <= '0;
      quotient_q <= '0;
      phase_error_q <= '0;
      freq_error_q <= '0;
      code_error_q <= '0;
      nco_valid_q <= 1'b0;
      nco_update_q <= '0;
      lock_lost_q <= '0;
      sync_min_count_q <= '0;
      sync_threshold_q <= '0;
      weak_enable_q <= 1'b0;
      weak_enter_q <= '0;
      weak_exit_q <= '0;
      cn0_q <= '0;
      cn0_count_q <= '0;
      cn0_length_q <= '0;
      signal_sum_q <= '0;
      power_sum_q <= '0;
      previous_prompt_q <= '0;
      cn0_pair_q <= 1'b0;
      published_q <= 1'b0;
      sign_change_q <= 1'b0;
      chan_valid_q <= '0;
      chan_assignment_q <= '0;
      chan_prev_valid_q <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        chan_mode_q[c] <= TrackFll;
      end
      chan_pll_lock_q <= '0;
      chan_fll_lock_q <= '0;
      chan_cn0_q <= '0;
      chan_cn0_count_q <= '0;
      chan_cn0_length_q <= '0;
      chan_cn0_pair_q <= '0;
    end else begin
      nco_valid_q <= 1'b0;
      lock_lost_q <= '0;
      budget_q <= (state_q == StIdle) ? '0 : budget_q + BudgetStep;

      // Register the RAM output before use
      read_valid1_q <= ram_read;
      read_word1_q <= word_q;
      read_valid2_q <= read_valid1_q;
      read_word2_q <= read_word1_q;
      read_data_q <= ram_read_data;

      unique case (state_q)
        // Pop a channel and show its slot to the lane
        StIdle: begin
          if (!queue_empty) begin
            channel_q <= queue_head;
            if (queue_head >= LaneChannels) begin
              lane_q <= 1'b1;
              read_slot_q[1] <= SlotW'(queue_head - LaneChannels);
            end else begin
              lane_q <= 1'b0;
              read_slot_q[0] <= SlotW'(queue_head);
            end
            state_q <= StSelect;
          end
        end

        // The lane registers the selected dump
        StSelect: state_q <= StFetch;

        // Register the dump and the active bank
        StFetch: begin
          dump_q <= dump_read_i[lane_q];
          start_carrier_q <= active_cfg_i.carrier_freq;
          start_code_q <= active_cfg_i.code_rate;
          fll_k1_q <= active_cfg_i.fll_k1;
          fll_k2_q <= active_cfg_i.fll_k2;
          pll_k3_q <= active_cfg_i.pll_k3;
          // A new assignment starts in FLL pull-in and never uses the weak set
          if (chan_mode_q[channel_q] == TrackWeak && chan_valid_q[channel_q] &&
              chan_assignment_q[channel_q] == dump_read_i[lane_q].assignment) begin
            pll_k1_q <= active_cfg_i.weak_pll_k1;
            pll_k2_q <= active_cfg_i.weak_pll_k2;
            dll_k1_q <= active_cfg_i.weak_dll_k1;
            dll_k2_q <= active_cfg_i.weak_dll_k2;
          end else begin
            pll_k1_q <= active_cfg_i.pll_k1;
            pll_k2_q <= active_cfg_i.pll_k2;
            dll_k1_q <= active_cfg_i.dll_k1;
            dll_k2_q <= active_cfg_i.dll_k2;
          end
          sync_min_count_q <= active_cfg_i.bit_sync_min_count;
          sync_threshold_q <= active_cfg_i.bit_sync_threshold;
          weak_enable_q <= active_cfg_i.weak_enable;
          weak_enter_q <= active_cfg_i.weak_enter_cn0;
          weak_exit_q <= active_cfg_i.weak_exit_cn0;
          pll_threshold_q <= active_cfg_i.pll_lock_threshold;
          fll_threshold_q <= active_cfg_i.fll_lock_threshold;
          lock_count_q <= active_cfg_i.lock_count;
          lock_average_q <= active_cfg_i.lock_average;
          cn0_average_q <= active_cfg_i.cn0_average;
          third_order_q <= active_cfg_i.pll_third_order;
          fallback_stop_q <= active_cfg_i.fallback_stop;
          spacing_q <= active_cfg_i.spacing;
          state_q <= StCheck;
        end

        // Sort stale, new and stopped dumps
        StCheck: begin
          lost_q <= 1'b0;
          stop_q <= 1'b0;
          launched_q <= 1'b0;
          vector_q <= '0;
          word_q <= '0;
          if (dump_q.superseded) begin
            live_q  <= 1'b0;
            state_q <= StSend;
          end else if (!chan_valid_q[channel_q] ||
                       chan_assignment_q[channel_q] != dump_q.assignment) begin
            live_q <= 1'b1;
            new_q <= 1'b1;
            pll_mode_q <= 1'b0;
            had_prev_q <= 1'b0;
            mode_q <= TrackFll;
            pll_lock_q <= 1'b0;
            fll_lock_q <= 1'b0;
            prev_angle_q <= '0;
            pll_metric_q <= MetricInit;
            fll_metric_q <= MetricInit;
            pll_count_q <= '0;
            fll_count_q <= '0;
            cn0_q <= '0;
            cn0_count_q <= '0;
            cn0_length_q <= '0;
            signal_sum_q <= '0;
            power_sum_q <= '0;
            previous_prompt_q <= '0;
            cn0_pair_q <= 1'b0;
            state_q <= StCordic;
          end else if (chan_mode_q[channel_q] == TrackStopped) begin
            live_q  <= 1'b0;
            state_q <= StSend;
          end else begin
            live_q <= 1'b1;
            new_q <= 1'b0;
            pll_mode_q <= (chan_mode_q[channel_q] == TrackPll) ||
                (chan_mode_q[channel_q] == TrackWeak);
            had_prev_q <= chan_prev_valid_q[channel_q];
            mode_q <= chan_mode_q[channel_q];
            pll_lock_q <= chan_pll_lock_q[channel_q];
            fll_lock_q <= chan_fll_lock_q[channel_q];
            cn0_q <= chan_cn0_q[channel_q];
            cn0_count_q <= chan_cn0_count_q[channel_q];
            cn0_length_q <= chan_cn0_length_q[channel_q];
            cn0_pair_q <= chan_cn0_pair_q[channel_q];
            read_issue_q <= 1'b1;
            state_q <= StRead;
          end
        end

        // Read the stored loop state
        StRead: begin
          if (read_issue_q) begin
            word_q <= word_q + WordStep;
            if (word_q == WordSelW'(ReadWords - 1)) begin
              read_issue_q <= 1'b0;
            end
          end
          if (read_valid2_q) begin
            case (read_word2_q)
              5'd0, 5'd1, 5'd2, 5'd5, 5'd6, 5'd15: ;
              5'd3: {prev_angle_q, pll_metric_q} <= read_data_q;
              5'd4: {fll_metric_q, pll_count_q, fll_count_q} <= read_data_q;
              5'd8: signal_sum_q[WordW-1:0] <= read_data_q;
              5'd9: signal_sum_q[PowerW-1:WordW] <= read_data_q[PowerW-WordW-1:0];
              5'd10: power_sum_q[WordW-1:0] <= read_data_q;
              5'd11: power_sum_q[PowerW-1:WordW] <= read_data_q[PowerW-WordW-1:0];
              5'd26: previous_prompt_q.i <= read_data_q[CorrW-1:0];
              5'd27: previous_prompt_q.q <= read_data_q[CorrW-1:0];
              default: ;
            endcase
            if (read_word2_q == WordSelW'(ReadWords - 1)) begin
              state_q <= StCordic;
            end
          end
        end

        // Angle of the prompt, magnitudes of early and late
        StCordic: begin
          launched_q <= 1'b1;
          if (cordic_done) begin
            launched_q <= 1'b0;
            vector_q   <= vector_q + 2'd1;
            case (vector_q)
              2'd0: theta_q <= cordic_angle;
              2'd1: mag_early_q <= cordic_magnitude;
              default: begin
                mag_late_q <= cordic_magnitude;
                state_q <= StDivide;
              end
            endcase
          end
        end

        StDivide: begin
          launched_q <= 1'b1;
          if (divider_done) begin
            launched_q <= 1'b0;
            quotient_q <= divider_quotient;
            state_q <= StError;
          end
        end

        // Form the three errors
        StError: begin
          phase_error_q <= fold(theta_q);
          freq_error_q <= fold(had_prev_q ? theta_q - prev_angle_q : '0);
          sign_change_q <= angle_step[AngleW-1] != angle_step[AngleW-2];
          code_error_q <= ErrorW'(early_late - (early_late >>> ({1'b0, spacing_q} + 3'd1)));
          state_q <= StStep;
        end

        // Run the filter program
        StStep: begin
          launched_q <= 1'b1;
          if (update_done) begin
            launched_q <= 1'b0;
            state_q <= StMetric;
          end
        end

        // Filter the error magnitudes
        StMetric: begin
          pll_metric_q <= pll_metric_next;
          if (had_prev_q) begin
            fll_metric_q <= fll_metric_next;
          end
          prev_angle_q <= theta_q;
          state_q <= StLock;
        end

        // Debounce the lock flags
        StLock: begin
          pll_lock_q <= pll_lock_next;
          fll_lock_q <= fll_lock_next;
          pll_count_q <= pll_count_next;
          fll_count_q <= fll_count_next;
          lost_q <= lock_lost;
          state_q <= StEstimate;
        end

        // Estimate C/N0
        StEstimate: begin
          launched_q <= 1'b1;
          if (cn0_done) begin
            launched_q <= 1'b0;
            cn0_q <= cn0_value;
            cn0_count_q <= cn0_count;
            cn0_length_q <= cn0_length;
            signal_sum_q <= cn0_signal;
            power_sum_q <= cn0_power;
            previous_prompt_q <= cn0_previous;
            cn0_pair_q <= cn0_pair;
            published_q <= cn0_published;
            state_q <= StHistogram;
          end
        end

        // Bit-edge histogram, bit sync and soft bit, one step a clock
        StHistogram: state_q <= StShare;
        StShare: state_q <= StDecide;
        StDecide: state_q <= StSoft;
        StSoft: state_q <= StMode;

        // Change mode
        StMode: begin
          if (mode_q == TrackFll && fll_lock_q) begin
            mode_q <= TrackPll;
          end else if (lost_q && fallback_stop_q) begin
            mode_q <= TrackStopped;
            stop_q <= 1'b1;
          end else if (lost_q) begin
            mode_q <= TrackFll;
            pll_lock_q <= 1'b0;
            fll_lock_q <= 1'b0;
            pll_count_q <= '0;
            fll_count_q <= '0;
            pll_metric_q <= MetricInit;
            fll_metric_q <= MetricInit;
          end else if (mode_q == TrackPll && weak_enable_q && bit_sync && published_q &&
                       cn0_q < weak_enter_q) begin
            mode_q <= TrackWeak;
          end else if (mode_q == TrackWeak &&
                       (!weak_enable_q || (published_q && cn0_q > weak_exit_q))) begin
            mode_q <= TrackPll;
          end
          word_q  <= '0;
          state_q <= StWrite;
        end

        // Write the loop state back
        StWrite: begin
          word_q <= word_q + WordStep;
          if (word_q == WordSelW'(StateWords - 1)) begin
            state_q <= StSend;
          end
        end

        // Send the update and take the record
        StSend: begin
          if (live_q) begin
            nco_valid_q <= 1'b1;
            nco_update_q.channel <= channel_q;
            nco_update_q.assignment <= dump_q.assignment;
            nco_update_q.stop <= stop_q;
            nco_update_q.apply_sample <= dump_q.close_sample[StartSampleW-1:0] + ApplyDelay;
            nco_update_q.carrier_freq <= carrier_word;
            nco_update_q.code_rate <= code_word;
            nco_update_q.weak_mode <= mode_q == TrackWeak;
            nco_update_q.bit_sync <= bit_sync;
            nco_update_q.bit_edge <= bit_edge;
            lock_lost_q[channel_q] <= lost_q;
            chan_valid_q[channel_q] <= 1'b1;
            chan_assignment_q[channel_q] <= dump_q.assignment;
            chan_prev_valid_q[channel_q] <= 1'b1;
            chan_mode_q[channel_q] <= mode_q;
            chan_pll_lock_q[channel_q] <= pll_lock_q;
            chan_fll_lock_q[channel_q] <= fll_lock_q;
            chan_cn0_q[channel_q] <= cn0_q;
            chan_cn0_count_q[channel_q] <= cn0_count_q;
            chan_cn0_length_q[channel_q] <= cn0_length_q;
            chan_cn0_pair_q[channel_q] <= cn0_pair_q;
          end
          if (!record_wait) begin
            state_q <= (live_q && soft_emit) ? StSoftSend : StIdle;
          end
        end

        // Queue the soft bit after the dump record
        StSoftSend: state_q <= StIdle;

      endcase
    end
  end

  // Build the dump record
  always_comb begin
    record = '0;
    record.header.flags = {6'b0, dump_q.partial, dump_q.superseded};
    record.header.record_type = RecordDump;
    record.header.generation = dump_q.generation;
    record.header.seq_number = '0;
    record.epoch_count = dump_q.epoch_count;
    record.channel = {3'b0, dump_q.channel};
    record.prn = {3'b0, dump_q.prn};
    record.assignment = dump_q.assignment;
    record.length_ms = dump_q.length_ms;
    record.very_early.i = sign_extend_sum(dump_q.very_early.i);
    record.very_early.q = sign_extend_sum(dump_q.very_early.q);
    record.early.i = sign_extend_sum(dump_q.early.i);
    record.early.q = sign_extend_sum(dump_q.early.q);
    record.prompt.i = sign_extend_sum(dump_q.prompt.i);
    record.prompt.q = sign_extend_sum(dump_q.prompt.q);
    record.late.i = sign_extend_sum(dump_q.late.i);
    record.late.q = sign_extend_sum(dump_q.late.q);
    record.very_late.i = sign_extend_sum(dump_q.very_late.i);
    record.very_late.q = sign_extend_sum(dump_q.very_late.q);
    record.close_sample = dump_q.close_sample;
  end

  // Hold a dump that sends no update until its record has room. A burst of
  // stale dumps, such as every channel disabled at once, is processed in a
  // few clocks each and would otherwise overrun the FIFO. The wait ends within
  // the dump budget, so the dumps behind it still meet their deadlines.
  assign record_wait = (state_q == StSend) && !live_q && !record_room &&
      (budget_q < BudgetW'(RecordWaitClocks));

  // Queue the dump record, then the soft bit that the dump ends
  assign record_push = ((state_q == StSend) && !record_wait) || (state_q == StSoftSend);
  assign record_in = (state_q == StSoftSend) ? dump_record_t'(softbit) : record;

  bul_loop_record_fifo u_record_fifo (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .push_i   (record_push),
      .record_i (record_in),
      .valid_o  (dump_record_valid_o),
      .ready_i  (dump_record_ready_i),
      .record_o (dump_record_o),
      .dropped_o(dump_record_dropped_o),
      .room_o   (record_room)
  );

  // Stage the status with the update, or the reset status with a stale dump
  assign status_stage = (state_q == StSend) && !record_wait &&
      (live_q || (dump_q.superseded && chan_mode_q[channel_q] != TrackStopped));

  always_comb begin
    status_value = '{mode: TrackFll, default: '0};
    if (live_q) begin
      status_value.mode = mode_q;
      status_value.pll_lock = pll_lock_q;
      status_value.fll_lock = fll_lock_q;
      status_value.cn0 = cn0_q;
      status_value.bit_sync = bit_sync;
      status_value.bit_edge_ms = bit_edge;
    end
  end

  bul_loop_status u_status (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stage_i        (status_stage),
      .stage_channel_i(channel_q),
      .stage_status_i (status_value),
      .stage_sample_i (dump_q.close_sample[StartSampleW-1:0] + ApplyDelay),
      .dfe_valid_i    (dfe_valid_i),
      .sample_count_i (sample_time_i.sample_count[StartSampleW-1:0]),
      .status_o       (chan_status_o)
  );

  // Outputs
  assign dump_read_slot_o = read_slot_q;
  assign nco_update_valid_o = nco_valid_q;
  assign nco_update_o = nco_update_q;
  assign lock_lost_o = lock_lost_q;


  // Invariants
  `BUL_ASSERT(DumpBudget, budget_q < BudgetW'(DumpBudgetClocks), clk_i, rst_ni)
  `BUL_ASSERT(OnlyStaleRecordsWait, record_wait |-> !live_q && !nco_valid_q, clk_i, rst_ni)
  `BUL_ASSERT(UpdateBeforeApply,
              nco_valid_q |-> $signed
              (nco_update_q.apply_sample - sample_time_i.sample_count[StartSampleW-1:0]) > 0,
              clk_i, rst_ni)
  `BUL_ASSERT(DumpChannelMatches, (state_q == StCheck) |-> (dump_q.channel == channel_q), clk_i,
              rst_ni)
  `BUL_ASSERT(
      DumpSlotInRange,
      (!dump_push_valid_i[0] || dump_push_slot_i[0] < SlotW'(SlotsPerLane)) && (!dump_push_valid_i[1] || dump_push_slot_i[1] < SlotW'(SlotsPerLane)),
      clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(UpdateKnown, nco_valid_q ? nco_update_q : '0, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)

endmodule
