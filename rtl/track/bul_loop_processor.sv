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
    output logic                                      active_read_o,
    output logic         [      ChanW-1:0]            active_channel_o,
    input  logic                                      active_ready_i,
    // The lane and start fields of the bank and most of the time base are not used here
    // verilator lint_off UNUSEDSIGNAL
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

  // Sequencer
  state_e state_q;
  logic launched_q;
  logic [1:0] vector_q;
  logic [WordSelW-1:0] word_q;
  logic [BudgetW-1:0] budget_q;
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
  logic dump_waiting;
  logic [ChanW-1:0] channel;
  dump_t dump;
  // The lane and start fields of the bank are not used past the intake
  // verilator lint_off UNUSEDSIGNAL
  chan_cfg_t bank;
  // verilator lint_on UNUSEDSIGNAL

  // Loop state of the channel in processing
  logic [AngleW-1:0] prev_angle;
  logic pll_lock;
  logic fll_lock;
  track_mode_e mode;
  logic lost;
  logic stop;
  logic [WordW-1:0] angle_word;
  logic [WordW-1:0] metric_word;

  // Estimator state of the channel in processing
  logic [15:0] cn0;
  logic published;
  logic signed [PowerW-1:0] signal_sum;
  logic [PowerW-1:0] power_sum;
  corr_t previous_prompt;
  logic sign_change_q;

  // Discriminator results and filter terms
  logic [AngleW-1:0] theta_q;
  logic [MagW-1:0] mag_early_q;
  logic [MagW-1:0] mag_late_q;
  logic [QuotientW-1:0] quotient_q;
  logic signed [ErrorW-1:0] phase_error_q;
  logic signed [ErrorW-1:0] freq_error_q;
  logic signed [ErrorW-1:0] code_error_q;

  // Submodule signals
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
  logic record_wait;
  logic record_push;
  logic cn0_done;
  logic locked_mode;
  logic [AngleW-1:0] angle_step;
  logic fresh;
  logic restore;
  logic bit_sync;
  logic [PhaseW-1:0] bit_edge;
  logic [WordW-1:0] bit_number;
  logic signed [SoftW-1:0] soft_i;
  logic signed [SoftW-1:0] soft_q;
  logic [WordW-1:0] hist_summary;
  logic [HistBins/2-1:0][WordW-1:0] hist_words;
  softbit_record_t softbit;
  logic soft_emit;
  logic signed [ErrorW:0] early_late;
  logic signed [ErrorW:0] quotient_signed;

  function automatic logic signed [ErrorW-1:0] fold(logic [AngleW-1:0] angle);
    return $signed({angle[AngleW-2], angle[AngleW-2:0]});
  endfunction

  // Dump intake
  bul_loop_intake u_intake (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dump_push_valid_i  (dump_push_valid_i),
      .dump_push_slot_i   (dump_push_slot_i),
      .dump_read_slot_o   (dump_read_slot_o),
      .dump_read_i        (dump_read_i),
      .active_read_o      (active_read_o),
      .active_channel_o   (active_channel_o),
      .active_ready_i     (active_ready_i),
      .active_cfg_i       (active_cfg_i),
      .pop_i              (state_q == StIdle),
      .waiting_o          (dump_waiting),
      .fetch_i            (state_q == StFetch),
      .stored_weak_i      (chan_mode_q[channel] == TrackWeak && chan_valid_q[channel]),
      .stored_assignment_i(chan_assignment_q[channel]),
      .channel_o          (channel),
      .dump_o             (dump),
      .bank_o             (bank)
  );

  // Discriminator units
  always_comb begin
    case (vector_q)
      2'd0: cordic_value = dump.prompt;
      2'd1: cordic_value = dump.early;
      default: cordic_value = dump.late;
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
      .third_order_i  (bank.pll_third_order),
      .phase_error_i  (phase_error_q),
      .freq_error_i   (freq_error_q),
      .code_error_i   (code_error_q),
      .length_i       (dump.length_ms),
      .fll_k1_i       (bank.fll_k1),
      .fll_k2_i       (bank.fll_k2),
      .pll_k1_i       (bank.pll_k1),
      .pll_k2_i       (bank.pll_k2),
      .pll_k3_i       (bank.pll_k3),
      .dll_k1_i       (bank.dll_k1),
      .dll_k2_i       (bank.dll_k2),
      .start_carrier_i(bank.carrier_freq),
      .start_code_i   (bank.code_rate),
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

  // Start a new assignment, or a live dump from the stored state
  assign fresh = (state_q == StCheck) && !dump.superseded &&
      (!chan_valid_q[channel] || chan_assignment_q[channel] != dump.assignment);
  assign restore = (state_q == StCheck) && !dump.superseded && !fresh &&
      chan_mode_q[channel] != TrackStopped;

  // Lock detectors and tracking mode
  bul_loop_mode #(
      .AngleW  (AngleW),
      .ErrorW  (ErrorW),
      .WordW   (WordW),
      .WordSelW(WordSelW)
  ) u_mode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .check_i          (state_q == StCheck),
      .fresh_i          (fresh),
      .restore_i        (restore),
      .stored_mode_i    (chan_mode_q[channel]),
      .stored_pll_lock_i(chan_pll_lock_q[channel]),
      .stored_fll_lock_i(chan_fll_lock_q[channel]),
      .load_valid_i     (state_q == StRead && read_valid2_q),
      .load_word_i      (read_word2_q),
      .load_data_i      (read_data_q),
      .metric_i         (state_q == StMetric),
      .lock_i           (state_q == StLock),
      .change_i         (state_q == StMode),
      .bank_i           (bank),
      .theta_i          (theta_q),
      .phase_error_i    (phase_error_q),
      .freq_error_i     (freq_error_q),
      .had_prev_i       (had_prev_q),
      .bit_sync_i       (bit_sync),
      .published_i      (published),
      .cn0_i            (cn0),
      .mode_o           (mode),
      .locked_mode_o    (locked_mode),
      .pll_lock_o       (pll_lock),
      .fll_lock_o       (fll_lock),
      .lost_o           (lost),
      .stop_o           (stop),
      .prev_angle_o     (prev_angle),
      .angle_word_o     (angle_word),
      .metric_word_o    (metric_word)
  );

  // Normalized early-minus-late with its sign
  assign quotient_signed = $signed({1'b0, quotient_q});
  assign early_late = (mag_early_q >= mag_late_q) ? quotient_signed : -quotient_signed;

  // C/N0 estimator
  bul_loop_estimate #(
      .PowerW  (PowerW),
      .WordW   (WordW),
      .WordSelW(WordSelW),
      .PhaseW  (PhaseW)
  ) u_estimate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .channel_i   (channel),
      .fresh_i     (fresh),
      .restore_i   (restore),
      .load_valid_i(state_q == StRead && read_valid2_q),
      .load_word_i (read_word2_q),
      .load_data_i (read_data_q),
      .estimate_i  (state_q == StEstimate),
      .launched_i  (launched_q),
      .save_i      (state_q == StSend && live_q),
      .locked_i    (locked_mode),
      .average_i   (bank.cn0_average),
      .bit_sync_i  (bit_sync),
      .bit_edge_i  (bit_edge),
      .dump_i      (dump),
      .done_o      (cn0_done),
      .cn0_o       (cn0),
      .published_o (published),
      .signal_o    (signal_sum),
      .power_o     (power_sum),
      .previous_o  (previous_prompt)
  );

  // A turn of more than a quarter cycle is a sign change
  assign angle_step = theta_q - prev_angle;

  // Bit-edge histogram, bit sync and soft bits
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
      .channel_i    (channel),
      .start_i      (state_q == StCheck),
      .clear_i      (fresh),
      .restore_i    (restore),
      .load_valid_i (state_q == StRead && read_valid2_q),
      .load_word_i  (read_word2_q),
      .load_data_i  (read_data_q),
      .histogram_i  (state_q == StHistogram),
      .share_i      (state_q == StShare),
      .decide_i     (state_q == StDecide),
      .soft_i       (state_q == StSoft),
      .save_i       (state_q == StSend && live_q),
      .dump_i       (dump),
      .had_prev_i   (had_prev_q),
      .sign_change_i(sign_change_q),
      .pll_lock_i   (pll_lock),
      .min_count_i  (bank.bit_sync_min_count),
      .threshold_i  (bank.bit_sync_threshold),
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
      5'd3:  ram_write_data = angle_word;
      5'd4:  ram_write_data = metric_word;
      5'd5:  ram_write_data = $unsigned(carrier_word);
      5'd6:  ram_write_data = code_word;
      5'd7:  ram_write_data = bit_number;
      5'd8:  ram_write_data = $unsigned(signal_sum[WordW-1:0]);
      5'd9:  ram_write_data = WordW'($unsigned(signal_sum[PowerW-1:WordW]));
      5'd10: ram_write_data = power_sum[WordW-1:0];
      5'd11: ram_write_data = WordW'(power_sum[PowerW-1:WordW]);
      5'd12: ram_write_data = $unsigned(soft_i);
      5'd13: ram_write_data = $unsigned(soft_q);
      5'd14: ram_write_data = hist_summary;
      5'd26: ram_write_data = WordW'($unsigned(previous_prompt.i));
      5'd27: ram_write_data = WordW'($unsigned(previous_prompt.q));
      default: begin
        if (word_q >= WordSelW'(HistFirstWord) && word_q < WordSelW'(HistFirstWord + HistBins / 2)) begin
          ram_write_data = hist_words[HistPairW'(word_q-WordSelW'(HistFirstWord))];
        end
      end
    endcase
  end

  assign ram_write = (state_q == StWrite);
  assign ram_write_addr = {channel, word_q};
  assign ram_read = (state_q == StRead) && read_issue_q;
  assign ram_read_addr = {channel, word_q};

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
      theta_q <= '0;
      mag_early_q <= '0;
      mag_late_q <= '0;
      quotient_q <= '0;
      phase_error_q <= '0;
      freq_error_q <= '0;
      code_error_q <= '0;
      sign_change_q <= 1'b0;
      chan_valid_q <= '0;
      chan_assignment_q <= '0;
      chan_prev_valid_q <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        chan_mode_q[c] <= TrackFll;
      end
      chan_pll_lock_q <= '0;
      chan_fll_lock_q <= '0;
    end else begin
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
          if (dump_waiting) begin
            state_q <= StSelect;
          end
        end

        // The lane registers the selected dump
        StSelect: state_q <= StFetch;

        // Register the dump and the active bank
        StFetch: state_q <= StCheck;

        // Sort stale, new and stopped dumps
        StCheck: begin
          launched_q <= 1'b0;
          vector_q <= '0;
          word_q <= '0;
          if (dump.superseded) begin
            live_q  <= 1'b0;
            state_q <= StSend;
          end else if (!chan_valid_q[channel] ||
                       chan_assignment_q[channel] != dump.assignment) begin
            live_q <= 1'b1;
            new_q <= 1'b1;
            pll_mode_q <= 1'b0;
            had_prev_q <= 1'b0;
            state_q <= StCordic;
          end else if (chan_mode_q[channel] == TrackStopped) begin
            live_q  <= 1'b0;
            state_q <= StSend;
          end else begin
            live_q <= 1'b1;
            new_q <= 1'b0;
            pll_mode_q <= (chan_mode_q[channel] == TrackPll) || (chan_mode_q[channel] == TrackWeak);
            had_prev_q <= chan_prev_valid_q[channel];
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
          if (read_valid2_q && read_word2_q == WordSelW'(ReadWords - 1)) begin
            state_q <= StCordic;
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
          freq_error_q <= fold(had_prev_q ? theta_q - prev_angle : '0);
          sign_change_q <= angle_step[AngleW-1] != angle_step[AngleW-2];
          code_error_q <= ErrorW'(early_late - (early_late >>> ({1'b0, bank.spacing} + 3'd1)));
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
        StMetric: state_q <= StLock;

        // Debounce the lock flags
        StLock: state_q <= StEstimate;

        // Estimate C/N0
        StEstimate: begin
          launched_q <= 1'b1;
          if (cn0_done) begin
            launched_q <= 1'b0;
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
            chan_valid_q[channel] <= 1'b1;
            chan_assignment_q[channel] <= dump.assignment;
            chan_prev_valid_q[channel] <= 1'b1;
            chan_mode_q[channel] <= mode;
            chan_pll_lock_q[channel] <= pll_lock;
            chan_fll_lock_q[channel] <= fll_lock;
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

  // Send the update, the records and the status
  bul_loop_send #(
      .BudgetW   (BudgetW),
      .WaitClocks(RecordWaitClocks)
  ) u_send (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .send_i               (state_q == StSend),
      .soft_send_i          (state_q == StSoftSend),
      .live_i               (live_q),
      .budget_i             (budget_q),
      .dump_i               (dump),
      .channel_i            (channel),
      .stopped_i            (chan_mode_q[channel] == TrackStopped),
      .stop_i               (stop),
      .lost_i               (lost),
      .mode_i               (mode),
      .pll_lock_i           (pll_lock),
      .fll_lock_i           (fll_lock),
      .cn0_i                (cn0),
      .bit_sync_i           (bit_sync),
      .bit_edge_i           (bit_edge),
      .carrier_word_i       (carrier_word),
      .code_word_i          (code_word),
      .softbit_i            (softbit),
      .dfe_valid_i          (dfe_valid_i),
      .sample_count_i       (sample_time_i.sample_count[StartSampleW-1:0]),
      .wait_o               (record_wait),
      .push_o               (record_push),
      .nco_update_valid_o   (nco_update_valid_o),
      .nco_update_o         (nco_update_o),
      .lock_lost_o          (lock_lost_o),
      .dump_record_valid_o  (dump_record_valid_o),
      .dump_record_ready_i  (dump_record_ready_i),
      .dump_record_o        (dump_record_o),
      .dump_record_dropped_o(dump_record_dropped_o),
      .chan_status_o        (chan_status_o)
  );

  // Invariants
  `BUL_ASSERT(DumpBudget, budget_q < BudgetW'(DumpBudgetClocks), clk_i, rst_ni)
  `BUL_ASSERT(DumpChannelMatches, (state_q == StCheck) |-> (dump.channel == channel), clk_i, rst_ni)
  `BUL_ASSERT(RecordOnlyWhenSending,
              record_push |-> (state_q == StSend) || (state_q == StSoftSend), clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)

endmodule
