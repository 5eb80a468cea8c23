// Correlator lane interval checks, bound into every lane

module bul_corr_lane_interval_checks
  import bul_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    dfe_valid_i,
    input logic                    decide_valid_i,
    input logic [       SlotW-1:0] decide_slot_i,
    input logic                    decide_running_i,
    input logic                    decide_run_i,
    input logic                    decide_restart_i,
    input logic                    decide_take_i,
    input logic                    decide_close_i,
    input logic                    decide_epoch_i,
    input logic                    decide_first_seen_i,
    input logic [             4:0] decide_epoch_phase_i,
    input logic [             4:0] decide_length_i,
    input logic [ EpochCountW-1:0] decide_epoch_count_i,
    input logic [SlotsPerLane-1:0] running_i,
    input logic [ EpochCountW-1:0] epochs_i            [SlotsPerLane],
    input logic [             4:0] interval_epochs_i   [SlotsPerLane],
    input logic [SlotsPerLane-1:0] bit_sync_i,
    input logic [             4:0] bit_edge_i          [SlotsPerLane],
    input logic [SlotsPerLane-1:0] realign_i
);

  // Check every slot with its own counters
  for (genvar slot = 0; slot < SlotsPerLane; slot++) begin : gen_slot
    bul_corr_lane_interval_check u_check (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .slot_i              (SlotW'(slot)),
        .dfe_valid_i         (dfe_valid_i),
        .decide_valid_i      (decide_valid_i),
        .decide_slot_i       (decide_slot_i),
        .decide_running_i    (decide_running_i),
        .decide_run_i        (decide_run_i),
        .decide_restart_i    (decide_restart_i),
        .decide_take_i       (decide_take_i),
        .decide_close_i      (decide_close_i),
        .decide_epoch_i      (decide_epoch_i),
        .decide_first_seen_i (decide_first_seen_i),
        .decide_epoch_phase_i(decide_epoch_phase_i),
        .decide_length_i     (decide_length_i),
        .decide_epoch_count_i(decide_epoch_count_i),
        .running_i           (running_i[slot]),
        .epochs_i            (epochs_i[slot]),
        .interval_epochs_i   (interval_epochs_i[slot]),
        .bit_sync_i          (bit_sync_i[slot]),
        .bit_edge_i          (bit_edge_i[slot]),
        .realign_i           (realign_i[slot])
    );
  end

endmodule

bind bul_corr_lane bul_corr_lane_interval_checks u_interval_checks (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .dfe_valid_i(dfe_valid_i),
    .decide_valid_i(s2_valid_q),
    .decide_slot_i(s2_slot_q),
    .decide_running_i(s2_running),
    .decide_run_i(s2_run),
    .decide_restart_i(s2_restart),
    .decide_take_i(s2_take),
    .decide_close_i(s2_close),
    .decide_epoch_i(s2_epoch),
    .decide_first_seen_i(s2_first_seen_q),
    .decide_epoch_phase_i(s2_epoch_modulo_q),
    .decide_length_i(s2_next_interval_epochs),
    .decide_epoch_count_i(s2_next_epochs),
    .running_i({
      mode_q[11] == SlotRunning,
      mode_q[10] == SlotRunning,
      mode_q[9] == SlotRunning,
      mode_q[8] == SlotRunning,
      mode_q[7] == SlotRunning,
      mode_q[6] == SlotRunning,
      mode_q[5] == SlotRunning,
      mode_q[4] == SlotRunning,
      mode_q[3] == SlotRunning,
      mode_q[2] == SlotRunning,
      mode_q[1] == SlotRunning,
      mode_q[0] == SlotRunning
    }),
    .epochs_i(epochs_q),
    .interval_epochs_i(interval_epochs_q),
    .bit_sync_i(bit_sync_q),
    .bit_edge_i(bit_edge_q),
    .realign_i(realign_q)
);
