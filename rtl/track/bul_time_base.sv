// Receiver time base

module bul_time_base
  import bul_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  time_cfg_t    cfg_i,
    input  logic         meas_request_i,
    input  logic         latch_request_i,
    input  logic         time_mark_i,
    input  logic         dfe_valid_i,
    output sample_time_t sample_time_o,
    output time_status_t status_o,
    output logic         epoch_event_o,
    output logic         time_mark_event_o,
    output logic         pps_o,
    output logic         pps_event_o
);

  `include "bul_assert.svh"

  localparam int unsigned MsPosW = $clog2(DfeSamplesPerMs);
  localparam int unsigned PeriodW = 16;
  localparam logic [MsPosW-1:0] LastMsPos = MsPosW'(DfeSamplesPerMs - 1);
  localparam logic [SampleCountW-1:0] CountStep = 2;
  localparam logic [MsPosW-1:0] MsPosStep = 1;
  localparam logic [PeriodW-1:0] PeriodStep = 1;
  localparam logic [MsW-1:0] MsStep = 1;
  localparam logic [EpochCountW-1:0] EpochStep = 1;

  logic [SampleCountW-1:0] count_d, count_q;
  logic [MsW-1:0] ms_d, ms_q;
  logic [MsPosW-1:0] ms_pos_d, ms_pos_q;
  logic [PeriodW-1:0] period_pos_d, period_pos_q;
  logic [EpochCountW-1:0] epoch_number_d, epoch_number_q;
  logic request_d, request_q;
  logic latch_held_d, latch_held_q;
  logic mark_armed_d, mark_armed_q;
  logic mark_prev_q;
  logic [SampleCountW-1:0] mark_count_d, mark_count_q;
  logic mark_valid_d, mark_valid_q;
  logic epoch_event_d, epoch_event_q;
  logic mark_event_d, mark_event_q;
  logic [SampleCountW-1:0] pps_next_d, pps_next_q;
  logic [SampleCountW-1:0] pps_end_d, pps_end_q;
  logic pps_d, pps_q;
  logic pps_event_d, pps_event_q;

  logic mark_sync;
  logic mark_edge;
  logic ms_start;
  logic period_epoch;
  logic epoch;
  logic [PeriodW-1:0] period_len;
  logic [SampleCountW:0] pps_diff;
  logic pps_reached;
  logic pps_take;

  // Synchronize the time-mark pin
  bul_sync u_mark_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (time_mark_i),
      .q_o   (mark_sync)
  );

  assign mark_edge = mark_sync & ~mark_prev_q;

  // Decode the next sample
  assign ms_start = (ms_pos_q == '0);
  assign period_epoch = cfg_i.epoch_enable & ms_start & (period_pos_q == '0);
  assign epoch = period_epoch | request_q | latch_held_q |
      (mark_armed_q & cfg_i.epoch_on_time_mark);
  assign period_len = (cfg_i.epoch_period_ms == '0) ? PeriodStep : cfg_i.epoch_period_ms;

  // Compare the sample with the next PPS edge
  assign pps_diff = {1'b0, count_q} - {1'b0, pps_next_q};
  assign pps_reached = ~pps_diff[SampleCountW];
  assign pps_take = pps_reached & (pps_diff[SampleCountW-1:1] == '0);

  // Advance the counters on each DFE sample
  always_comb begin
    count_d = count_q;
    ms_d = ms_q;
    ms_pos_d = ms_pos_q;
    period_pos_d = period_pos_q;
    epoch_number_d = epoch_number_q;
    request_d = request_q | meas_request_i;
    latch_held_d = latch_held_q | latch_request_i;
    mark_armed_d = mark_armed_q | mark_edge;
    mark_count_d = mark_count_q;
    mark_valid_d = mark_valid_q;
    epoch_event_d = 1'b0;
    mark_event_d = 1'b0;
    pps_next_d = pps_next_q;
    pps_end_d = pps_end_q;
    pps_d = pps_q;
    pps_event_d = 1'b0;

    if (dfe_valid_i) begin
      count_d = count_q + CountStep;
      if (ms_pos_q == LastMsPos) begin
        ms_pos_d = '0;
        ms_d = ms_q + MsStep;
        period_pos_d = (period_pos_q + PeriodStep >= period_len) ? '0 : period_pos_q + PeriodStep;
      end else begin
        ms_pos_d = ms_pos_q + MsPosStep;
      end

      // Merge every pending request into this sample
      request_d = meas_request_i;
      latch_held_d = latch_request_i;
      if (epoch) begin
        epoch_number_d = epoch_number_q + EpochStep;
        epoch_event_d  = 1'b1;
      end

      // Latch the time mark
      mark_armed_d = mark_edge;
      if (mark_armed_q) begin
        mark_count_d = count_q;
        mark_valid_d = 1'b1;
        mark_event_d = 1'b1;
      end

      // Step the PPS edge
      if (cfg_i.pps_enable) begin
        if (pps_reached) begin
          pps_next_d = pps_next_q + {16'b0, cfg_i.pps_period};
        end
        if (pps_take) begin
          pps_d = 1'b1;
          pps_event_d = 1'b1;
          pps_end_d = pps_next_q + {16'b0, cfg_i.pps_width};
        end else if (count_q >= pps_end_q) begin
          pps_d = 1'b0;
        end
      end
    end

    // Hold PPS idle while disabled
    if (!cfg_i.pps_enable) begin
      pps_next_d = {16'b0, cfg_i.pps_phase};
      pps_end_d = '0;
      pps_d = 1'b0;
      pps_event_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ms_q <= '0;
      ms_pos_q <= '0;
      period_pos_q <= '0;
      epoch_number_q <= '0;
      request_q <= 1'b0;
      latch_held_q <= 1'b0;
      mark_armed_q <= 1'b0;
      mark_prev_q <= 1'b0;
      mark_count_q <= '0;
      mark_valid_q <= 1'b0;
      epoch_event_q <= 1'b0;
      mark_event_q <= 1'b0;
      pps_next_q <= '0;
      pps_end_q <= '0;
      pps_q <= 1'b0;
      pps_event_q <= 1'b0;
    end else begin
      count_q <= count_d;
      ms_q <= ms_d;
      ms_pos_q <= ms_pos_d;
      period_pos_q <= period_pos_d;
      epoch_number_q <= epoch_number_d;
      request_q <= request_d;
      latch_held_q <= latch_held_d;
      mark_armed_q <= mark_armed_d;
      mark_prev_q <= mark_sync;
      mark_count_q <= mark_count_d;
      mark_valid_q <= mark_valid_d;
      epoch_event_q <= epoch_event_d;
      mark_event_q <= mark_event_d;
      pps_next_q <= pps_next_d;
      pps_end_q <= pps_end_d;
      pps_q <= pps_d;
      pps_event_q <= pps_event_d;
    end
  end

  // Outputs
  assign sample_time_o.sample_count = count_q;
  assign sample_time_o.ms_count = ms_q;
  assign sample_time_o.ms_start = ms_start;
  assign sample_time_o.meas_epoch = epoch;
  assign sample_time_o.epoch_number = epoch_number_q;

  assign status_o.sample_count = count_q;
  assign status_o.ms_count = ms_q;
  assign status_o.time_mark_count = mark_count_q;
  assign status_o.time_mark_valid = mark_valid_q;
  assign status_o.epoch_number = epoch_number_q;

  assign epoch_event_o = epoch_event_q;
  assign time_mark_event_o = mark_event_q;
  assign pps_o = pps_q;
  assign pps_event_o = pps_event_q;

  // Invariants
  `BUL_ASSERT(MsPosInRange, ms_pos_q <= LastMsPos, clk_i, rst_ni)
  `BUL_ASSERT(CountEven, count_q[0] == 1'b0, clk_i, rst_ni)
  `BUL_ASSERT(PpsEventWithRise, pps_event_q |-> pps_q, clk_i, rst_ni)
  `BUL_ASSERT(LatchServed, (latch_held_q && dfe_valid_i) |-> sample_time_o.meas_epoch, clk_i,
              rst_ni)
  `BUL_ASSERT(LatchHeld, (latch_held_q && !dfe_valid_i) |=> latch_held_q, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(SampleTimeKnown, sample_time_o, clk_i, rst_ni)

endmodule
