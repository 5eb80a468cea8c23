// Loop processor update, record and status send

module bul_loop_send
  import bul_pkg::*;
#(
    parameter int unsigned BudgetW    = 9,
    parameter int unsigned WaitClocks = 384
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               send_i,
    input  logic                               soft_send_i,
    input  logic                               live_i,
    input  logic            [     BudgetW-1:0] budget_i,
    // The epoch phase of the dump is used only by the sequencer
    // verilator lint_off UNUSEDSIGNAL
    input  dump_t                              dump_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [       ChanW-1:0] channel_i,
    input  logic                               stopped_i,
    input  logic                               stop_i,
    input  logic                               lost_i,
    input  track_mode_e                        mode_i,
    input  logic                               pll_lock_i,
    input  logic                               fll_lock_i,
    input  logic            [            15:0] cn0_i,
    input  logic                               bit_sync_i,
    input  logic            [             4:0] bit_edge_i,
    input  logic signed     [        NcoW-1:0] carrier_word_i,
    input  logic            [        NcoW-1:0] code_word_i,
    input  softbit_record_t                    softbit_i,
    input  logic                               dfe_valid_i,
    input  logic            [StartSampleW-1:0] sample_count_i,
    output logic                               wait_o,
    output logic                               push_o,
    output logic                               nco_update_valid_o,
    output nco_update_t                        nco_update_o,
    output logic            [ NumChannels-1:0] lock_lost_o,
    output logic                               dump_record_valid_o,
    input  logic                               dump_record_ready_i,
    output dump_record_t                       dump_record_o,
    output logic                               dump_record_dropped_o,
    output chan_status_t    [ NumChannels-1:0] chan_status_o
);

  `include "bul_assert.svh"

  localparam logic [StartSampleW-1:0] ApplyDelay = 2 * NcoUpdateDelay;

  logic nco_valid_q;
  nco_update_t nco_update_q;
  logic [NumChannels-1:0] lock_lost_q;
  logic [StartSampleW-1:0] apply_sample;
  logic record_wait;
  logic record_push;
  logic record_room;
  dump_record_t record;
  dump_record_t record_in;
  logic status_stage;
  chan_status_t status_value;

  function automatic logic signed [CorrW+7:0] sign_extend_sum(logic signed [CorrW-1:0] value);
    return $signed({{8{value[CorrW-1]}}, value});
  endfunction

  assign apply_sample = dump_i.close_sample[StartSampleW-1:0] + ApplyDelay;

  // Send the NCO update of a live dump
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_valid_q  <= 1'b0;
      nco_update_q <= '0;
      lock_lost_q  <= '0;
    end else begin
      nco_valid_q <= 1'b0;
      lock_lost_q <= '0;
      if (send_i && live_i) begin
        nco_valid_q <= 1'b1;
        nco_update_q.channel <= channel_i;
        nco_update_q.assignment <= dump_i.assignment;
        nco_update_q.stop <= stop_i;
        nco_update_q.apply_sample <= apply_sample;
        nco_update_q.carrier_freq <= carrier_word_i;
        nco_update_q.code_rate <= code_word_i;
        nco_update_q.weak_mode <= mode_i == TrackWeak;
        nco_update_q.bit_sync <= bit_sync_i;
        nco_update_q.bit_edge <= bit_edge_i;
        lock_lost_q[channel_i] <= lost_i;
      end
    end
  end

  // Build the dump record
  always_comb begin
    record = '0;
    record.header.flags = {6'b0, dump_i.partial, dump_i.superseded};
    record.header.record_type = RecordDump;
    record.header.generation = dump_i.generation;
    record.header.seq_number = '0;
    record.epoch_count = dump_i.epoch_count;
    record.channel = {3'b0, dump_i.channel};
    record.prn = {3'b0, dump_i.prn};
    record.assignment = dump_i.assignment;
    record.length_ms = dump_i.length_ms;
    record.very_early.i = sign_extend_sum(dump_i.very_early.i);
    record.very_early.q = sign_extend_sum(dump_i.very_early.q);
    record.early.i = sign_extend_sum(dump_i.early.i);
    record.early.q = sign_extend_sum(dump_i.early.q);
    record.prompt.i = sign_extend_sum(dump_i.prompt.i);
    record.prompt.q = sign_extend_sum(dump_i.prompt.q);
    record.late.i = sign_extend_sum(dump_i.late.i);
    record.late.q = sign_extend_sum(dump_i.late.q);
    record.very_late.i = sign_extend_sum(dump_i.very_late.i);
    record.very_late.q = sign_extend_sum(dump_i.very_late.q);
    record.close_sample = dump_i.close_sample;
  end

  // Hold a dump that sends no update until its record has room. A burst of
  // stale dumps, such as every channel disabled at once, is processed in a
  // few clocks each and would otherwise overrun the FIFO. The wait ends within
  // the dump budget, so the dumps behind it still meet their deadlines.
  assign record_wait = send_i && !live_i && !record_room && (budget_i < BudgetW'(WaitClocks));

  // Queue the dump record, then the soft bit that the dump ends
  assign record_push = (send_i && !record_wait) || soft_send_i;
  assign record_in   = soft_send_i ? dump_record_t'(softbit_i) : record;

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
  assign status_stage = send_i && !record_wait && (live_i || (dump_i.superseded && !stopped_i));

  always_comb begin
    status_value = '{mode: TrackFll, default: '0};
    if (live_i) begin
      status_value.mode = mode_i;
      status_value.pll_lock = pll_lock_i;
      status_value.fll_lock = fll_lock_i;
      status_value.cn0 = cn0_i;
      status_value.bit_sync = bit_sync_i;
      status_value.bit_edge_ms = bit_edge_i;
    end
  end

  bul_loop_status u_status (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stage_i        (status_stage),
      .stage_channel_i(channel_i),
      .stage_status_i (status_value),
      .stage_sample_i (apply_sample),
      .dfe_valid_i    (dfe_valid_i),
      .sample_count_i (sample_count_i),
      .status_o       (chan_status_o)
  );

  assign wait_o = record_wait;
  assign push_o = record_push;
  assign nco_update_valid_o = nco_valid_q;
  assign nco_update_o = nco_update_q;
  assign lock_lost_o = lock_lost_q;

  `BUL_ASSERT(OnlyStaleRecordsWait, record_wait |-> !live_i && !nco_valid_q, clk_i, rst_ni)
  `BUL_ASSERT(UpdateBeforeApply, nco_valid_q |-> $signed
                                 (nco_update_q.apply_sample - sample_count_i) > 0, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(UpdateKnown, nco_valid_q ? nco_update_q : '0, clk_i, rst_ni)

endmodule
