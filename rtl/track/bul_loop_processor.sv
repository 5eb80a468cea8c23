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
    input  chan_cfg_t    [NumChannels-1:0]            active_cfg_i,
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
  localparam int unsigned WordSelW = 3;
  localparam int unsigned RamAddrW = ChanW + WordSelW;
  localparam int unsigned RamDepth = 256;
  localparam int unsigned StateWords = 7;
  localparam int unsigned ReadWords = 5;
  localparam int unsigned BudgetW = 9;
  localparam int unsigned DumpBudgetClocks = 400;

  localparam logic [ChanW-1:0] LaneChannels = ChanW'(SlotsPerLane);
  localparam logic [15:0] MetricInit = 16'd16384;
  localparam logic [StartSampleW-1:0] ApplyDelay = 2 * NcoUpdateDelay;
  localparam logic [WordSelW-1:0] WordStep = 1;
  localparam logic [WordSelW-1:0] IntegratorWords = 3;
  localparam logic [BudgetW-1:0] BudgetStep = 1;
  localparam logic [7:0] CountStep = 1;

  typedef enum logic [3:0] {
    StIdle,
    StSelect,
    StCheck,
    StRead,
    StCordic,
    StDivide,
    StError,
    StStep,
    StMetric,
    StLock,
    StWrite,
    StSend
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
  logic third_order_q;
  logic fallback_stop_q;
  spacing_e spacing_q;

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
  dump_record_t record;

  // Detector results
  logic [7:0] lock_needed;
  logic pll_in;
  logic fll_in;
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

  function automatic logic [15:0] metric_step(logic [15:0] metric, logic signed [ErrorW-1:0] error);
    logic [15:0] magnitude;
    logic signed [16:0] delta;
    magnitude = error[ErrorW-1] ? $unsigned(-error) : $unsigned(error);
    delta = $signed({1'b0, magnitude}) - $signed({1'b0, metric});
    return $unsigned(16'($signed({1'b0, metric}) + (delta >>> 3)));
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

  // Lock detectors with debounce
  assign lock_needed = (lock_count_q == '0) ? CountStep : lock_count_q;
  assign pll_in = (pll_metric_q < pll_threshold_q);
  assign fll_in = (fll_metric_q < fll_threshold_q);

  always_comb begin
    pll_lock_next  = pll_lock_q;
    pll_count_next = '0;
    if (pll_in != pll_lock_q) begin
      pll_count_next = pll_count_q + CountStep;
      if (pll_count_next >= lock_needed) begin
        pll_lock_next  = pll_in;
        pll_count_next = '0;
      end
    end

    fll_lock_next  = fll_lock_q;
    fll_count_next = fll_count_q;
    if (had_prev_q) begin
      fll_count_next = '0;
      if (fll_in != fll_lock_q) begin
        fll_count_next = fll_count_q + CountStep;
        if (fll_count_next >= lock_needed) begin
          fll_lock_next  = fll_in;
          fll_count_next = '0;
        end
      end
    end
  end

  // Normalized early-minus-late with its sign
  assign quotient_signed = $signed({1'b0, quotient_q});
  assign early_late = (mag_early_q >= mag_late_q) ? quotient_signed : -quotient_signed;

  assign lock_lost = (mode_q == TrackPll) &&
      ((pll_lock_q && !pll_lock_next) || (fll_lock_q && !fll_lock_next));

  // Loop state RAM, eight words per channel
  always_comb begin
    ram_write_data = '0;
    case (word_q)
      3'd0: ram_write_data = $unsigned(freq);
      3'd1: ram_write_data = $unsigned(rate);
      3'd2: ram_write_data = $unsigned(code);
      3'd3: ram_write_data = {prev_angle_q, pll_metric_q};
      3'd4: ram_write_data = {fll_metric_q, pll_count_q, fll_count_q};
      3'd5: ram_write_data = $unsigned(carrier_word);
      3'd6: ram_write_data = code_word;
      default: ram_write_data = '0;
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
      chan_valid_q <= '0;
      chan_assignment_q <= '0;
      chan_prev_valid_q <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        chan_mode_q[c] <= TrackFll;
      end
      chan_pll_lock_q <= '0;
      chan_fll_lock_q <= '0;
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

        // Register the dump and the active bank
        StSelect: begin
          dump_q <= dump_read_i[lane_q];
          start_carrier_q <= active_cfg_i[channel_q].carrier_freq;
          start_code_q <= active_cfg_i[channel_q].code_rate;
          fll_k1_q <= active_cfg_i[channel_q].fll_k1;
          fll_k2_q <= active_cfg_i[channel_q].fll_k2;
          pll_k1_q <= active_cfg_i[channel_q].pll_k1;
          pll_k2_q <= active_cfg_i[channel_q].pll_k2;
          pll_k3_q <= active_cfg_i[channel_q].pll_k3;
          dll_k1_q <= active_cfg_i[channel_q].dll_k1;
          dll_k2_q <= active_cfg_i[channel_q].dll_k2;
          pll_threshold_q <= active_cfg_i[channel_q].pll_lock_threshold;
          fll_threshold_q <= active_cfg_i[channel_q].fll_lock_threshold;
          lock_count_q <= active_cfg_i[channel_q].lock_count;
          third_order_q <= active_cfg_i[channel_q].pll_third_order;
          fallback_stop_q <= active_cfg_i[channel_q].fallback_stop;
          spacing_q <= active_cfg_i[channel_q].spacing;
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
            state_q <= StCordic;
          end else if (chan_mode_q[channel_q] == TrackStopped) begin
            live_q  <= 1'b0;
            state_q <= StSend;
          end else begin
            live_q <= 1'b1;
            new_q <= 1'b0;
            pll_mode_q <= (chan_mode_q[channel_q] == TrackPll);
            had_prev_q <= chan_prev_valid_q[channel_q];
            mode_q <= chan_mode_q[channel_q];
            pll_lock_q <= chan_pll_lock_q[channel_q];
            fll_lock_q <= chan_fll_lock_q[channel_q];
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
              3'd0, 3'd1, 3'd2: ;
              3'd3: {prev_angle_q, pll_metric_q} <= read_data_q;
              default: {fll_metric_q, pll_count_q, fll_count_q} <= read_data_q;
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
          pll_metric_q <= metric_step(pll_metric_q, phase_error_q);
          if (had_prev_q) begin
            fll_metric_q <= metric_step(fll_metric_q, freq_error_q);
          end
          prev_angle_q <= theta_q;
          state_q <= StLock;
        end

        // Debounce the lock flags and change mode
        StLock: begin
          pll_lock_q <= pll_lock_next;
          fll_lock_q <= fll_lock_next;
          pll_count_q <= pll_count_next;
          fll_count_q <= fll_count_next;
          lost_q <= lock_lost;
          if (mode_q == TrackFll && fll_lock_next) begin
            mode_q <= TrackPll;
          end else if (lock_lost && fallback_stop_q) begin
            mode_q <= TrackStopped;
            stop_q <= 1'b1;
          end else if (lock_lost) begin
            mode_q <= TrackFll;
            pll_lock_q <= 1'b0;
            fll_lock_q <= 1'b0;
            pll_count_q <= '0;
            fll_count_q <= '0;
            pll_metric_q <= MetricInit;
            fll_metric_q <= MetricInit;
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
            lock_lost_q[channel_q] <= lost_q;
            chan_valid_q[channel_q] <= 1'b1;
            chan_assignment_q[channel_q] <= dump_q.assignment;
            chan_prev_valid_q[channel_q] <= 1'b1;
            chan_mode_q[channel_q] <= mode_q;
            chan_pll_lock_q[channel_q] <= pll_lock_q;
            chan_fll_lock_q[channel_q] <= fll_lock_q;
          end
          state_q <= StIdle;
        end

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

  assign record_push = (state_q == StSend);

  bul_loop_record_fifo u_record_fifo (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .push_i  (record_push),
      .record_i(record),
      .valid_o (dump_record_valid_o),
      .ready_i (dump_record_ready_i),
      .record_o(dump_record_o)
  );

  // Outputs
  assign dump_read_slot_o = read_slot_q;
  assign nco_update_valid_o = nco_valid_q;
  assign nco_update_o = nco_update_q;
  assign lock_lost_o = lock_lost_q;

  // Drop report to the dump ring, not built yet
  assign dump_record_dropped_o = 1'b0;

  for (genvar c = 0; c < NumChannels; c++) begin : gen_status
    assign chan_status_o[c].mode = chan_mode_q[c];
    assign chan_status_o[c].pll_lock = chan_pll_lock_q[c];
    assign chan_status_o[c].fll_lock = chan_fll_lock_q[c];
    assign chan_status_o[c].cn0 = '0;
  end

  // Invariants
  `BUL_ASSERT(DumpBudget, budget_q < BudgetW'(DumpBudgetClocks), clk_i, rst_ni)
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
