// Correlator lane dump interval proof

module formal_corr_lane_intervals
  import bul_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      dfe_valid_i,
    input dfe_sample_t                               dfe_sample_i,
    input sample_time_t                              sample_time_i,
    input chan_take_t   [SlotsPerLane-1:0]           pending_take_i,
    input logic         [SlotsPerLane-1:0][GenW-1:0] pending_generation_i,
    input logic         [SlotsPerLane-1:0]           pending_valid_i,
    input slot_fields_t                              return_fields_i,
    input logic                                      nco_update_valid_i,
    input nco_update_t                               nco_update_i,
    input logic         [       SlotW-1:0]           dump_read_slot_i
);

  localparam int unsigned ReturnDelay = 3;

  bank_apply_t apply;
  slot_return_t slot_return;
  logic dump_push_valid;
  logic [SlotW-1:0] dump_push_slot;
  dump_t dump_read;
  logic meas_valid;
  meas_entry_t meas_entry;

  bul_corr_lane #(
      .LaneIndex(0)
  ) u_lane (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .dfe_valid_i         (dfe_valid_i),
      .dfe_sample_i        (dfe_sample_i),
      .sample_time_i       (sample_time_i),
      .pending_take_i      (pending_take_i),
      .pending_generation_i(pending_generation_i),
      .pending_valid_i     (pending_valid_i),
      .apply_o             (apply),
      .slot_return_i       (slot_return),
      .nco_update_valid_i  (nco_update_valid_i),
      .nco_update_i        (nco_update_i),
      .dump_push_valid_o   (dump_push_valid),
      .dump_push_slot_o    (dump_push_slot),
      .dump_read_slot_i    (dump_read_slot_i),
      .dump_read_o         (dump_read),
      .meas_valid_o        (meas_valid),
      .meas_entry_o        (meas_entry)
  );

  // Start in reset and stay out of it
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Keep DFE samples at least 12 clocks apart
  always_comb begin
    assume (!dfe_valid_i || !u_lane.run_q || u_lane.slot_q == SlotW'(SlotsPerLane - 1));
  end

  // Return the slot fields of a take three clocks later, as the host interface does
  logic [ReturnDelay-1:0] return_valid_q;
  logic [ReturnDelay-1:0][SlotW-1:0] return_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= '0;
      return_slot_q  <= '0;
    end else begin
      return_valid_q <= {return_valid_q[ReturnDelay-2:0], apply.valid};
      return_slot_q  <= {return_slot_q[ReturnDelay-2:0], SlotW'(apply.channel)};
    end
  end

  assign slot_return = '{
          valid: return_valid_q[ReturnDelay-1],
          slot: return_slot_q[ReturnDelay-1],
          fields: return_fields_i
      };

  // Check one slot, any of the twelve
  logic [SlotW-1:0] watch_slot_q;

  always_ff @(posedge clk_i) begin
    watch_slot_q <= watch_slot_q;
  end

  always_comb begin
    assume (watch_slot_q < SlotW'(SlotsPerLane));
  end

  // Keep the bit edge of an assignment once bit sync is set, as the loop
  // processor does, and give it as an epoch count modulo 20
  always_comb begin
    if (rst_ni && u_lane.s1_valid_q && u_lane.s1_due) begin
      assume (u_lane.s1_update_bit_edge < 5'd20);
      if (u_lane.bit_sync_q[u_lane.s1_slot_q]) begin
        assume (u_lane.s1_update_bit_sync);
        assume (u_lane.s1_update_bit_edge == u_lane.bit_edge_q[u_lane.s1_slot_q]);
      end
    end
  end

  // Bound the open interval by the epoch phase, as lemmas for the induction
  logic watch_running;
  logic [4:0] watch_phase;
  logic [4:0] watch_edge;
  logic [4:0] watch_length;
  logic [4:0] watch_next_phase;
  logic [4:0] watch_edge_distance;

  assign watch_running = u_lane.mode_q[watch_slot_q] == 2'd2;
  assign watch_phase = u_lane.epoch_phase_q[watch_slot_q];
  assign watch_edge = u_lane.bit_edge_q[watch_slot_q];
  assign watch_length = u_lane.interval_epochs_q[watch_slot_q];
  assign watch_next_phase = (watch_phase == 5'd19) ? 5'd0 : watch_phase + 5'd1;
  assign watch_edge_distance = (watch_next_phase >= watch_edge) ? watch_next_phase - watch_edge :
      watch_next_phase + 5'd20 - watch_edge;

  always_comb begin
    if (rst_ni) begin
      if (u_lane.run_q) assert (u_lane.slot_q < SlotW'(SlotsPerLane));
      for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
        assert ((u_lane.run_q && u_lane.slot_q == SlotW'(slot)) == u_check.strobe_history_q[slot]);
        assert ((u_lane.s1_valid_q && u_lane.s1_slot_q == SlotW'(slot)) ==
                u_check.strobe_history_q[slot+1]);
        assert ((u_lane.s2_valid_q && u_lane.s2_slot_q == SlotW'(slot)) ==
                u_check.strobe_history_q[slot+2]);
      end
      if (watch_running) begin
        assert (watch_phase <= 5'd19);
        if (!u_lane.first_seen_q[watch_slot_q]) assert (watch_phase == 5'd19 && watch_length == '0);
        if (!u_lane.bit_sync_q[watch_slot_q]) assert (watch_length <= watch_phase + 5'd1);
        if (u_lane.bit_sync_q[watch_slot_q]) assert (watch_edge <= 5'd19);
        if (u_lane.realign_q[watch_slot_q]) assert (watch_length <= 5'd20);
        if (u_lane.bit_sync_q[watch_slot_q] && !u_lane.realign_q[watch_slot_q]) begin
          assert (u_lane.first_seen_q[watch_slot_q]);
          assert (watch_length <= watch_edge_distance + 5'd1);
        end
      end
    end
  end

  bul_corr_lane_interval_check u_check (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .slot_i              (watch_slot_q),
      .dfe_valid_i         (dfe_valid_i),
      .decide_valid_i      (u_lane.s2_valid_q),
      .decide_slot_i       (u_lane.s2_slot_q),
      .decide_running_i    (u_lane.s2_running),
      .decide_run_i        (u_lane.s2_run),
      .decide_restart_i    (u_lane.s2_restart),
      .decide_take_i       (u_lane.s2_take),
      .decide_close_i      (u_lane.s2_close),
      .decide_epoch_i      (u_lane.s2_epoch),
      .decide_first_seen_i (u_lane.s2_first_seen_q),
      .decide_epoch_phase_i(u_lane.s2_epoch_modulo_q),
      .decide_length_i     (u_lane.s2_next_interval_epochs),
      .decide_epoch_count_i(u_lane.s2_next_epochs),
      .running_i           (u_lane.mode_q[watch_slot_q] == 2'd2),
      .epochs_i            (u_lane.epochs_q[watch_slot_q]),
      .interval_epochs_i   (u_lane.interval_epochs_q[watch_slot_q]),
      .bit_sync_i          (u_lane.bit_sync_q[watch_slot_q]),
      .bit_edge_i          (u_lane.bit_edge_q[watch_slot_q]),
      .realign_i           (u_lane.realign_q[watch_slot_q])
  );

endmodule
