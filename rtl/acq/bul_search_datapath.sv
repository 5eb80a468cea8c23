// Search datapath

module bul_search_datapath
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input  logic   op_valid_i,
    output logic   op_ready_o,
    input  dp_op_t op_i,

    output logic     done_valid_o,
    output dp_done_t done_o,
    output logic     idle_o,

    output logic        [1:0]                  read_req_valid_o,
    input  logic        [1:0]                  read_req_ready_i,
    output logic        [1:0][    RegionW-1:0] read_req_region_o,
    output logic        [1:0][BufferAddrW-1:0] read_req_offset_o,
    output logic        [1:0][ BufferLenW-1:0] read_req_length_o,
    input  logic        [1:0]                  read_valid_i,
    output logic        [1:0]                  read_ready_o,
    input  acq_sample_t [1:0]                  read_sample_i,
    input  logic        [1:0]                  read_last_i,

    output logic      fft_in_valid_o,
    output logic      fft_in_first_o,
    output fft_cplx_t fft_in_data_o,
    output fft_tag_t  fft_in_tag_o,

    input logic                      fft_out_valid_i,
    input logic                      fft_out_first_i,
    input logic                      fft_out_last_i,
    input logic      [FftIndexW-1:0] fft_out_index_i,
    input fft_cplx_t                 fft_out_data_i,
    input fft_tag_t                  fft_out_tag_i,

    output logic        nca_valid_o,
    output nca_sample_t nca_sample_o,

    // Leakage power of the last Leak, valid with its done pulse
    output logic [NcaW-1:0] leak_power_o
);

  `include "bul_assert.svh"

  localparam int unsigned NumUnits = 2;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned SumAddrW = 10;
  localparam int unsigned MemW = 64;
  localparam int unsigned MagW = 16;
  localparam int unsigned BitsW = 5;
  localparam int unsigned SeqW = 4;
  localparam int unsigned EpochW = 4;
  localparam int unsigned SumDepth = 2;
  localparam int unsigned FrameDepth = 4;
  localparam int unsigned NumDoneSources = 4;
  localparam int unsigned PowerLatency = 7;
  // Leakage scale, 2^20 finer than the old common scale and fixed for every pass
  localparam power_scale_t LeakPowerScale = '{shift: PowerShiftW'(29), mult: PowerMultW'(128)};

  // Queues
  dp_op_t [SumDepth-1:0] sum_queue_q;
  logic [SumDepth-1:0] sum_full_q;
  logic op_accept;
  logic sum_accept;
  logic frame_accept;
  logic sum_pop;
  dp_op_t frame_head;
  dp_op_t feed_head;

  // Frame queue and product stage
  logic frame_full;
  logic frame_empty;
  logic head_product_bank;
  logic [3:0] head_mag_bits;
  logic signed [FftExpW-1:0] head_exponent;
  logic prep_busy;
  logic product_read;
  logic product_read_bank;
  logic [FftIndexW-1:0] product_read_index;
  fft_cplx_t product_read_data;
  logic product_half_read;

  // Bank state
  logic [NumBanks-1:0] sum_filled_q;
  logic [NumBanks-1:0] spectrum_filled_q;
  logic [NumBanks-1:0] code_filled_q;
  logic [NumBanks-1:0][FrameDepth:0] forward_pending_q;
  logic [NumLanes-1:0][NumBanks-1:0][MagW-1:0] sum_max_q;

  // Abort and reset
  logic out_of_reset_q;
  logic aborting_q;
  logic [EpochW-1:0] epoch_q;
  logic everything_stopped;

  // Summing units
  logic [NumUnits-1:0] unit_start;
  logic [NumUnits-1:0] unit_busy;
  logic [NumUnits-1:0] unit_done;
  logic [NumUnits-1:0] unit_bank_q;
  logic [NumUnits-1:0] unit_req;
  logic [NumUnits-1:0] unit_we;
  logic [NumUnits-1:0][SumAddrW-1:0] unit_addr;
  logic [NumUnits-1:0][NumLanes-1:0][MemW-1:0] unit_wdata;
  logic [NumUnits-1:0][NumLanes-1:0][MemW-1:0] unit_rdata;
  logic [NumUnits-1:0][NumLanes-1:0][MagW-1:0] unit_max;
  logic sum_dispatch;
  logic dispatch_unit;

  // Frame feed
  logic feed_start;
  logic [SeqW-1:0] feed_seq;
  logic feed_req;
  logic feed_lane;
  logic feed_bank;
  logic [SumAddrW-1:0] feed_addr;
  logic [MemW-1:0] feed_rdata;
  logic spectrum_read;
  logic spectrum_read_bank;
  logic [FftIndexW-1:0] spectrum_read_index;
  fft_cplx_t spectrum_read_data;
  logic code_read;
  logic code_read_bank;
  logic [FftIndexW-1:0] code_read_index;
  fft_cplx_t code_read_data;
  logic forward_fed;
  logic forward_fed_bank;
  logic feed_busy;
  logic feed_head_valid;

  // Output side
  logic spectrum_write;
  logic spectrum_write_bank;
  logic [FftIndexW-1:0] spectrum_write_index;
  fft_cplx_t spectrum_write_data;
  logic code_write;
  logic code_write_bank;
  logic [FftIndexW-1:0] code_write_index;
  fft_cplx_t code_write_data;
  logic [NumBanks-1:0][BitsW-1:0] spectrum_bits;
  logic signed [NumBanks-1:0][FftExpW-1:0] spectrum_exponent;
  logic [NumBanks-1:0][BitsW-1:0] code_bits;
  logic signed [NumBanks-1:0][FftExpW-1:0] code_exponent;
  logic power_valid;
  fft_cplx_t power_data;
  logic signed [FftExpW-1:0] power_exponent;
  logic [FftIndexW-1:0] power_index;
  logic power_last;
  dp_op_t power_op;
  power_scale_t power_scale;
  logic power_nca_valid;
  nca_sample_t power_nca_sample;
  logic [PowerLatency:1] leak_sample_q;
  logic [NcaW-1:0] leak_power_q;
  logic sink_done_valid;
  dp_done_t sink_done;
  logic sink_pending;
  logic power_done_valid;
  dp_done_t power_done;
  logic power_busy;

  // Done merge
  logic [NumDoneSources-1:0] done_pending_q;
  dp_done_t [NumDoneSources-1:0] done_info_q;
  logic [NumDoneSources-1:0] done_raise;
  dp_done_t [NumDoneSources-1:0] done_raise_info;
  logic [NumDoneSources-1:0] done_take;

  // Hold op_ready_o low in reset and in the first clock after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Accept an operation when its engine has room
  always_comb begin
    if (op_i.kind == DpOpSum) begin
      op_ready_o = out_of_reset_q && !aborting_q && !sum_full_q[SumDepth-1];
    end else begin
      op_ready_o = out_of_reset_q && !aborting_q && !frame_full;
    end
  end

  assign op_accept = op_valid_i && op_ready_o;
  assign sum_accept = op_accept && op_i.kind == DpOpSum;
  assign frame_accept = op_accept && op_i.kind != DpOpSum;

  // Read engine queue, entry 0 is the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_full_q <= '0;
    end else if (abort_i) begin
      sum_full_q <= '0;
    end else if (sum_pop) begin
      sum_full_q[0] <= sum_full_q[1] || sum_accept;
      sum_full_q[1] <= sum_full_q[1] && sum_accept;
    end else if (sum_accept) begin
      sum_full_q[0] <= 1'b1;
      sum_full_q[1] <= sum_full_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_pop) begin
      sum_queue_q[0] <= sum_full_q[1] ? sum_queue_q[1] : op_i;
      sum_queue_q[1] <= op_i;
    end else if (sum_accept) begin
      if (!sum_full_q[0]) begin
        sum_queue_q[0] <= op_i;
      end else begin
        sum_queue_q[1] <= op_i;
      end
    end
  end

  // Start the head Sum when its port is free and no Forward still reads its bank
  assign dispatch_unit = sum_queue_q[0].read_port;
  assign sum_dispatch = sum_full_q[0] && !aborting_q && !abort_i && !unit_busy[dispatch_unit] &&
      !(unit_busy[!dispatch_unit] && unit_bank_q[!dispatch_unit] == sum_queue_q[0].sum_bank) &&
      forward_pending_q[sum_queue_q[0].sum_bank] == '0;
  assign sum_pop = sum_dispatch;

  always_comb begin
    unit_start = '0;
    unit_start[dispatch_unit] = sum_dispatch;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_bank_q <= '0;
    end else if (sum_dispatch) begin
      unit_bank_q[dispatch_unit] <= sum_queue_q[0].sum_bank;
    end
  end

  for (genvar u = 0; u < NumUnits; u++) begin : gen_unit
    bul_search_summing_unit u_unit (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .abort_i          (abort_i),
        .start_i          (unit_start[u]),
        .op_i             (sum_queue_q[0]),
        .busy_o           (unit_busy[u]),
        .done_o           (unit_done[u]),
        .read_req_valid_o (read_req_valid_o[u]),
        .read_req_ready_i (read_req_ready_i[u]),
        .read_req_region_o(read_req_region_o[u]),
        .read_req_offset_o(read_req_offset_o[u]),
        .read_req_length_o(read_req_length_o[u]),
        .read_valid_i     (read_valid_i[u]),
        .read_ready_o     (read_ready_o[u]),
        .read_sample_i    (read_sample_i[u]),
        .read_last_i      (read_last_i[u]),
        .mem_req_o        (unit_req[u]),
        .mem_we_o         (unit_we[u]),
        .mem_addr_o       (unit_addr[u]),
        .mem_wdata_o      (unit_wdata[u]),
        .mem_rdata_i      (unit_rdata[u]),
        .max_o            (unit_max[u])
    );
  end

  bul_search_sum_store u_sum_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .unit_active_i(unit_busy),
      .unit_bank_i  (unit_bank_q),
      .unit_req_i   (unit_req),
      .unit_we_i    (unit_we),
      .unit_addr_i  (unit_addr),
      .unit_wdata_i (unit_wdata),
      .unit_rdata_o (unit_rdata),
      .feed_req_i   (feed_req),
      .feed_lane_i  (feed_lane),
      .feed_bank_i  (feed_bank),
      .feed_addr_i  (feed_addr),
      .feed_rdata_o (feed_rdata)
  );

  bul_search_frame_queue u_frame_queue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .abort_i            (abort_i),
      .hold_i             (aborting_q),
      .push_i             (frame_accept),
      .push_op_i          (op_i),
      .full_o             (frame_full),
      .empty_o            (frame_empty),
      .head_valid_o       (feed_head_valid),
      .head_op_o          (frame_head),
      .pop_i              (feed_start),
      .head_product_bank_o(head_product_bank),
      .head_mag_bits_o    (head_mag_bits),
      .head_exponent_o    (head_exponent),
      .busy_o             (prep_busy),
      .spectrum_bits_i    (spectrum_bits),
      .spectrum_exponent_i(spectrum_exponent),
      .code_bits_i        (code_bits),
      .code_exponent_i    (code_exponent),
      .spectrum_read_o    (spectrum_read),
      .spectrum_bank_o    (spectrum_read_bank),
      .spectrum_index_o   (spectrum_read_index),
      .spectrum_data_i    (spectrum_read_data),
      .code_read_o        (code_read),
      .code_bank_o        (code_read_bank),
      .code_index_o       (code_read_index),
      .code_data_i        (code_read_data),
      .product_read_i     (product_read),
      .product_bank_i     (product_read_bank),
      .product_index_i    (product_read_index),
      .product_data_o     (product_read_data),
      .product_half_read_i(product_half_read)
  );

  // The feed builds a Replica like a Code frame and a Leak like an Inverse frame
  always_comb begin
    feed_head = frame_head;
    if (frame_head.kind == DpOpReplica) begin
      feed_head.kind = DpOpCode;
    end else if (frame_head.kind == DpOpLeak) begin
      feed_head.kind = DpOpInverse;
    end
  end

  bul_search_frame_feed u_feed (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .head_valid_i       (feed_head_valid),
      .head_op_i          (feed_head),
      .hold_i             (aborting_q || abort_i),
      .pop_o              (feed_start),
      .start_seq_o        (feed_seq),
      .sum_max_i          (sum_max_q),
      .head_product_bank_i(head_product_bank),
      .head_mag_bits_i    (head_mag_bits),
      .head_exponent_i    (head_exponent),
      .epoch_i            (epoch_q),
      .feed_req_o         (feed_req),
      .feed_lane_o        (feed_lane),
      .feed_bank_o        (feed_bank),
      .feed_addr_o        (feed_addr),
      .feed_rdata_i       (feed_rdata),
      .product_read_o     (product_read),
      .product_bank_o     (product_read_bank),
      .product_index_o    (product_read_index),
      .product_data_i     (product_read_data),
      .product_half_read_o(product_half_read),
      .forward_fed_o      (forward_fed),
      .forward_fed_bank_o (forward_fed_bank),
      .busy_o             (feed_busy),
      .fft_in_valid_o     (fft_in_valid_o),
      .fft_in_first_o     (fft_in_first_o),
      .fft_in_data_o      (fft_in_data_o),
      .fft_in_tag_o       (fft_in_tag_o)
  );

  bul_search_spectrum_store u_spectrum_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (spectrum_write),
      .write_bank_i (spectrum_write_bank),
      .write_index_i(spectrum_write_index),
      .write_data_i (spectrum_write_data),
      .read_i       (spectrum_read),
      .read_bank_i  (spectrum_read_bank),
      .read_index_i (spectrum_read_index),
      .read_data_o  (spectrum_read_data)
  );

  bul_search_spectrum_store u_code_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (code_write),
      .write_bank_i (code_write_bank),
      .write_index_i(code_write_index),
      .write_data_i (code_write_data),
      .read_i       (code_read),
      .read_bank_i  (code_read_bank),
      .read_index_i (code_read_index),
      .read_data_o  (code_read_data)
  );

  bul_search_fft_sink u_sink (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .abort_i            (abort_i),
      .epoch_i            (epoch_q),
      .push_i             (feed_start),
      .push_op_i          (frame_head),
      .push_seq_i         (feed_seq),
      .fft_out_valid_i    (fft_out_valid_i),
      .fft_out_first_i    (fft_out_first_i),
      .fft_out_last_i     (fft_out_last_i),
      .fft_out_index_i    (fft_out_index_i),
      .fft_out_data_i     (fft_out_data_i),
      .fft_out_tag_i      (fft_out_tag_i),
      .spectrum_write_o   (spectrum_write),
      .spectrum_bank_o    (spectrum_write_bank),
      .spectrum_index_o   (spectrum_write_index),
      .spectrum_data_o    (spectrum_write_data),
      .code_write_o       (code_write),
      .code_bank_o        (code_write_bank),
      .code_index_o       (code_write_index),
      .code_data_o        (code_write_data),
      .spectrum_bits_o    (spectrum_bits),
      .spectrum_exponent_o(spectrum_exponent),
      .code_bits_o        (code_bits),
      .code_exponent_o    (code_exponent),
      .power_valid_o      (power_valid),
      .power_data_o       (power_data),
      .power_exponent_o   (power_exponent),
      .power_index_o      (power_index),
      .power_last_o       (power_last),
      .power_op_o         (power_op),
      .done_valid_o       (sink_done_valid),
      .done_o             (sink_done),
      .pending_o          (sink_pending)
  );

  bul_search_power u_power (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .abort_i     (abort_i),
      .valid_i     (power_valid),
      .data_i      (power_data),
      .exponent_i  (power_exponent),
      .scale_i     (power_scale),
      .index_i     (power_index),
      .last_i      (power_last),
      .op_i        (power_op),
      .nca_valid_o (power_nca_valid),
      .nca_sample_o(power_nca_sample),
      .done_valid_o(power_done_valid),
      .done_o      (power_done),
      .busy_o      (power_busy)
  );

  // Track which banks hold finished data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_filled_q <= '0;
      spectrum_filled_q <= '0;
      code_filled_q <= '0;
      forward_pending_q <= '0;
      sum_max_q <= '0;
    end else if (abort_i) begin
      sum_filled_q <= '0;
      spectrum_filled_q <= '0;
      code_filled_q <= '0;
      forward_pending_q <= '0;
    end else begin
      if (sum_dispatch) begin
        sum_filled_q[sum_queue_q[0].sum_bank] <= 1'b0;
      end
      for (int u = 0; u < NumUnits; u++) begin
        if (unit_done[u]) begin
          sum_filled_q[unit_bank_q[u]] <= 1'b1;
          for (int l = 0; l < NumLanes; l++) begin
            sum_max_q[l][unit_bank_q[u]] <= unit_max[u][l];
          end
        end
      end
      if (frame_accept && (op_i.kind == DpOpForward || op_i.kind == DpOpReplica)) begin
        spectrum_filled_q[op_i.spectrum_bank] <= 1'b0;
      end
      if (frame_accept && op_i.kind == DpOpCode) begin
        code_filled_q[op_i.code_bank] <= 1'b0;
      end
      if (sink_done_valid && (sink_done.kind == DpOpForward || sink_done.kind == DpOpReplica)) begin
        spectrum_filled_q[sink_done.spectrum_bank] <= 1'b1;
      end
      if (sink_done_valid && sink_done.kind == DpOpCode) begin
        code_filled_q[sink_done.code_bank] <= 1'b1;
      end
      // A frame that finishes after an abort was already cleared from the count
      for (int b = 0; b < NumBanks; b++) begin
        forward_pending_q[b] <= forward_pending_q[b] +
            (FrameDepth + 1)'(frame_accept && op_i.kind == DpOpForward && op_i.sum_bank == b[0]) -
            (FrameDepth + 1)'(forward_fed && forward_fed_bank == b[0] && !aborting_q);
      end
    end
  end

  // Merge the done pulses, one per clock, lowest source first
  always_comb begin
    done_raise = {power_done_valid, sink_done_valid, unit_done};
    for (int u = 0; u < NumUnits; u++) begin
      done_raise_info[u] = '{
          kind: DpOpSum,
          sum_bank: unit_bank_q[u],
          spectrum_bank: 1'b0,
          code_bank: 1'b0
      };
    end
    done_raise_info[2] = sink_done;
    done_raise_info[3] = power_done;
    done_take = '0;
    for (int s = NumDoneSources - 1; s >= 0; s--) begin
      if (done_pending_q[s]) begin
        done_take = '0;
        done_take[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pending_q <= '0;
      done_info_q <= '0;
      done_valid_o <= 1'b0;
      done_o <= '0;
    end else if (abort_i) begin
      done_pending_q <= '0;
      done_valid_o   <= 1'b0;
    end else begin
      done_valid_o <= done_take != '0;
      for (int s = 0; s < NumDoneSources; s++) begin
        if (done_take[s]) begin
          done_o <= done_info_q[s];
        end
        if (done_raise[s]) begin
          done_pending_q[s] <= 1'b1;
          done_info_q[s] <= done_raise_info[s];
        end else if (done_take[s]) begin
          done_pending_q[s] <= 1'b0;
        end
      end
    end
  end

  // Scale Inverse frames by their pass, and keep one sample of a Leak frame
  assign power_scale = (power_op.kind == DpOpLeak) ? LeakPowerScale : power_op.power_scale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_sample_q <= '0;
      leak_power_q  <= '0;
    end else if (abort_i) begin
      leak_sample_q <= '0;
    end else begin
      leak_sample_q <= {leak_sample_q[PowerLatency-1:1], power_valid && power_op.kind == DpOpLeak};
      if (leak_sample_q[PowerLatency] && power_nca_sample.code_cell == '0) begin
        leak_power_q <= power_nca_sample.power;
      end
    end
  end

  assign nca_valid_o = power_nca_valid && !leak_sample_q[PowerLatency];
  assign nca_sample_o = power_nca_sample;
  assign leak_power_o = leak_power_q;

  // Abort: drain the streams and finish the frame being fed
  assign everything_stopped = unit_busy == '0 && !feed_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_q <= 1'b0;
      epoch_q <= '0;
    end else if (abort_i) begin
      aborting_q <= 1'b1;
      epoch_q <= epoch_q + 1'b1;
    end else if (aborting_q && everything_stopped) begin
      aborting_q <= 1'b0;
    end
  end

  assign idle_o = !aborting_q && sum_full_q == '0 && frame_empty && unit_busy == '0 &&
      !prep_busy && !feed_busy && !sink_pending && !power_busy && done_pending_q == '0 && !done_valid_o;

  `BUL_ASSERT(ForwardAfterSum,
              !(frame_accept && op_i.kind == DpOpForward) || sum_filled_q[op_i.sum_bank], clk_i,
              rst_ni)
  `BUL_ASSERT(
      InverseAfterForwardAndCode,
      !(frame_accept && (op_i.kind == DpOpInverse || op_i.kind == DpOpLeak)) || (spectrum_filled_q[op_i.spectrum_bank] && code_filled_q[op_i.code_bank]),
      clk_i, rst_ni)
  `BUL_ASSERT(SumLengthNonZero, !sum_accept || op_i.k_ms != '0, clk_i, rst_ni)
  `BUL_ASSERT(
      RotateInRange,
      !(frame_accept && (op_i.kind == DpOpInverse || op_i.kind == DpOpLeak)) || (op_i.rotate_bins >= -6'sd16 && op_i.rotate_bins <= 6'sd15),
      clk_i, rst_ni)
  `BUL_ASSERT(LeakSampleAligned, !leak_sample_q[PowerLatency] || power_nca_valid, clk_i, rst_ni)
  `BUL_ASSERT(
      FeedOnlyWhenNoSumOnBank,
      !(feed_req && unit_busy[0] && unit_bank_q[0] == feed_bank) && !(feed_req && unit_busy[1] && unit_bank_q[1] == feed_bank),
      clk_i, rst_ni)
  `BUL_ASSERT(ForwardCountNoUnderflow,
              !(forward_fed && !aborting_q && forward_pending_q[forward_fed_bank] == '0), clk_i,
              rst_ni)
  `BUL_ASSERT(DoneNotLost, (done_raise & done_pending_q & ~done_take) == '0, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(OpReadyKnown, op_ready_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(DoneValidKnown, done_valid_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(IdleKnown, idle_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(NcaValidKnown, nca_valid_o, clk_i, rst_ni)

endmodule
