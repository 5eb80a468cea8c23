// Correlator lane

module bul_corr_lane
  import bul_pkg::*;
#(
    parameter int unsigned LaneIndex = 0
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      dfe_valid_i,
    input  dfe_sample_t                               dfe_sample_i,
    input  sample_time_t                              sample_time_i,
    input  chan_take_t   [SlotsPerLane-1:0]           pending_take_i,
    input  logic         [SlotsPerLane-1:0][GenW-1:0] pending_generation_i,
    input  logic         [SlotsPerLane-1:0]           pending_valid_i,
    output bank_apply_t                               apply_o,
    input  slot_return_t                              slot_return_i,
    input  logic                                      nco_update_valid_i,
    input  nco_update_t                               nco_update_i,
    output logic                                      dump_push_valid_o,
    output logic         [       SlotW-1:0]           dump_push_slot_o,
    input  logic         [       SlotW-1:0]           dump_read_slot_i,
    output dump_t                                     dump_read_o,
    output logic                                      meas_valid_o,
    output meas_entry_t                               meas_entry_o
);

  `include "bul_assert.svh"

  localparam int unsigned NumTaps = 5;
  localparam int unsigned TapPhaseW = 6;
  localparam int unsigned WipeW = 7;
  localparam int unsigned WindowChips = 4;
  localparam int unsigned WeightFracW = 7;
  localparam int unsigned TableIndexW = 4;
  localparam int unsigned IntervalW = 5;
  localparam int unsigned EpochPhaseW = 5;
  localparam int unsigned OffsetW = 5;
  localparam int unsigned MeasFracW = 10;
  localparam logic [ChipW-1:0] LastChip = ChipW'(CaChips - 1);
  localparam logic [EpochPhaseW-1:0] EpochPhaseLast = EpochPhaseW'(19);

  typedef enum logic [1:0] {
    SlotDisabled = 2'd0,
    SlotWaiting  = 2'd1,
    SlotRunning  = 2'd2,
    SlotStopped  = 2'd3
  } slot_mode_e;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  slot_mode_e mode_q[SlotsPerLane];
  logic [GenW-1:0] generation_q[SlotsPerLane];
  logic [AssignW-1:0] assignment_q[SlotsPerLane];

  // Configuration taken from the pending bank
  logic [PrnW-1:0] prn_q[SlotsPerLane];
  dump_len_e [SlotsPerLane-1:0] dump_len_q;

  // NCOs and epoch counters
  logic [NcoW-1:0] carrier_phase_q[SlotsPerLane];
  logic [NcoW-1:0] carrier_cycles_q[SlotsPerLane];
  logic signed [NcoW-1:0] carrier_freq_q[SlotsPerLane];
  logic [ChipW-1:0] code_chip_q[SlotsPerLane];
  logic [NcoW-1:0] code_frac_q[SlotsPerLane];
  logic [NcoW-1:0] code_rate_q[SlotsPerLane];
  logic [EpochCountW-1:0] epochs_q[SlotsPerLane];
  logic [SlotsPerLane-1:0] first_seen_q;
  logic [EpochPhaseW-1:0] epoch_phase_q[SlotsPerLane];
  logic [IntervalW-1:0] interval_epochs_q[SlotsPerLane];

  // Bit edges and weak-signal intervals from the loop processor
  logic [SlotsPerLane-1:0] bit_sync_q;
  logic [EpochPhaseW-1:0] bit_edge_q[SlotsPerLane];
  logic [SlotsPerLane-1:0] weak_q;
  logic [SlotsPerLane-1:0] realign_q;

  // ---------------------------------------------------------------------------
  // Sample hold and slot sequence
  // ---------------------------------------------------------------------------
  logic run_q;
  logic [SlotW-1:0] slot_q;
  dfe_sample_t hold_sample_q;
  sample_time_t hold_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      slot_q <= '0;
      hold_sample_q <= '0;
      hold_time_q <= '0;
    end else if (dfe_valid_i) begin
      run_q <= 1'b1;
      slot_q <= '0;
      hold_sample_q <= dfe_sample_i;
      hold_time_q <= sample_time_i;
    end else if (run_q) begin
      run_q  <= slot_q != SlotW'(SlotsPerLane - 1);
      slot_q <= slot_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: update and start checks
  // ---------------------------------------------------------------------------
  logic [StartSampleW-1:0] start_sample;
  logic [StartSampleW-1:0] start_distance;
  logic s1_due;
  logic s1_stop;
  logic signed [NcoW-1:0] s1_update_carrier_freq;
  logic [NcoW-1:0] s1_update_code_rate;
  logic s1_update_weak;
  logic s1_update_bit_sync;
  logic [EpochPhaseW-1:0] s1_update_bit_edge;
  logic restart_candidate;

  // Newest NCO update per slot, registered into stage 1
  bul_corr_lane_updates #(
      .LaneIndex  (LaneIndex),
      .EpochPhaseW(EpochPhaseW)
  ) u_updates (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .nco_update_valid_i(nco_update_valid_i),
      .nco_update_i      (nco_update_i),
      .run_i             (run_q),
      .slot_i            (slot_q),
      .sample_count_i    (hold_time_q.sample_count[StartSampleW-1:0]),
      .slot_running_i    (mode_q[slot_q] == SlotRunning),
      .slot_assignment_i (assignment_q[slot_q]),
      .due_o             (s1_due),
      .stop_o            (s1_stop),
      .carrier_freq_o    (s1_update_carrier_freq),
      .code_rate_o       (s1_update_code_rate),
      .weak_o            (s1_update_weak),
      .bit_sync_o        (s1_update_bit_sync),
      .bit_edge_o        (s1_update_bit_edge)
  );

  assign start_distance = hold_time_q.sample_count[StartSampleW-1:0] - start_sample;
  assign restart_candidate = mode_q[slot_q] == SlotWaiting && !start_distance[StartSampleW-1];

  // Stage 0 to stage 1 registers
  logic s1_valid_q;
  logic [SlotW-1:0] s1_slot_q;
  dfe_sample_t s1_sample_q;
  sample_time_t s1_time_q;
  logic s1_candidate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_slot_q <= '0;
      s1_sample_q <= '0;
      s1_time_q <= '0;
      s1_candidate_q <= 1'b0;
    end else begin
      s1_valid_q <= run_q;
      s1_slot_q <= slot_q;
      s1_sample_q <= hold_sample_q;
      s1_time_q <= hold_time_q;
      s1_candidate_q <= run_q && restart_candidate;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: phases of the sample, advance, wipe-off and tap positions
  // ---------------------------------------------------------------------------
  logic [ChipW-1:0] s1_chip;
  logic [NcoW-1:0] s1_frac;
  logic [NcoW-1:0] s1_carrier_phase;
  logic [NcoW-1:0] s1_carrier_cycles;
  logic signed [NcoW-1:0] s1_carrier_freq;
  logic [NcoW-1:0] s1_code_rate;
  logic signed [NcoW-1:0] s1_advance_carrier_freq;
  logic [NcoW-1:0] s1_advance_code_rate;
  logic [EpochCountW-1:0] s1_epochs;
  logic s1_first_seen;
  logic [EpochPhaseW-1:0] s1_epoch_phase;
  logic [IntervalW-1:0] s1_interval_epochs;
  logic [NcoW:0] s1_code_sum;
  logic [NcoW:0] s1_carrier_sum;
  logic signed [WipeW-1:0] s1_wipe_i;
  logic signed [WipeW-1:0] s1_wipe_q;
  logic [NumTaps-1:0][TapPhaseW-1:0] s1_tap_phase;
  logic s1_running;
  logic s1_epoch;
  logic [EpochPhaseW-1:0] s1_next_epoch_phase;
  logic [EpochPhaseW-1:0] s1_epoch_modulo;
  logic s1_boundary;
  logic s1_allow;
  logic s1_allow_length;
  spacing_e s1_spacing;
  logic [OffsetW-1:0] s1_very_early_offset;
  logic [OffsetW-1:0] s1_very_late_offset;
  logic signed [NcoW-1:0] s1_start_carrier_freq;
  logic [NcoW-1:0] s1_start_code_rate;
  logic [ChipW-1:0] s1_start_chip;
  logic [NcoW-1:0] s1_start_frac;

  // Select start values on a restart candidate
  always_comb begin
    if (s1_candidate_q) begin
      s1_chip = (s1_start_chip > LastChip) ? '0 : s1_start_chip;
      s1_frac = s1_start_frac;
      s1_carrier_phase = '0;
      s1_carrier_cycles = '0;
      s1_carrier_freq = s1_start_carrier_freq;
      s1_code_rate = s1_start_code_rate;
      s1_epochs = '0;
      s1_first_seen = 1'b0;
      s1_epoch_phase = EpochPhaseLast;
      s1_interval_epochs = '0;
    end else begin
      s1_chip = code_chip_q[s1_slot_q];
      s1_frac = code_frac_q[s1_slot_q];
      s1_carrier_phase = carrier_phase_q[s1_slot_q];
      s1_carrier_cycles = carrier_cycles_q[s1_slot_q];
      s1_carrier_freq = carrier_freq_q[s1_slot_q];
      s1_code_rate = code_rate_q[s1_slot_q];
      s1_epochs = epochs_q[s1_slot_q];
      s1_first_seen = first_seen_q[s1_slot_q];
      s1_epoch_phase = epoch_phase_q[s1_slot_q];
      s1_interval_epochs = interval_epochs_q[s1_slot_q];
    end
  end

  // Advance with the new words when an update is due
  assign s1_advance_carrier_freq = (s1_due && !s1_stop) ? s1_update_carrier_freq : s1_carrier_freq;
  assign s1_advance_code_rate = (s1_due && !s1_stop) ? s1_update_code_rate : s1_code_rate;
  assign s1_code_sum = {1'b0, s1_frac} + {1'b0, s1_advance_code_rate};
  assign s1_carrier_sum = {1'b0, s1_carrier_phase} + {1'b0, unsigned'(s1_advance_carrier_freq)};

  // Remove the carrier and place the taps
  bul_corr_lane_mix #(
      .NumTaps   (NumTaps),
      .TapPhaseW (TapPhaseW),
      .WipeW     (WipeW),
      .OffsetW   (OffsetW),
      .TableIndex(TableIndexW)
  ) u_mix (
      .sample_i           (s1_sample_q),
      .carrier_index_i    (s1_carrier_phase[NcoW-1-:TableIndexW]),
      .code_sixteenth_i   (s1_frac[NcoW-1-:TableIndexW]),
      .spacing_i          (s1_spacing),
      .very_early_offset_i(s1_very_early_offset),
      .very_late_offset_i (s1_very_late_offset),
      .wipe_i_o           (s1_wipe_i),
      .wipe_q_o           (s1_wipe_q),
      .tap_phase_o        (s1_tap_phase)
  );

  // Find the epoch and the dump boundary ahead of the decision stage
  assign s1_running = mode_q[s1_slot_q] == SlotRunning;

  bul_corr_lane_epoch #(
      .EpochPhaseW(EpochPhaseW)
  ) u_epoch (
      .running_i         (s1_running),
      .code_carry_i      (s1_code_sum[NcoW]),
      .chip_i            (s1_chip),
      .first_seen_i      (s1_first_seen),
      .epoch_phase_i     (s1_epoch_phase),
      .bit_sync_i        (bit_sync_q[s1_slot_q]),
      .bit_edge_i        (bit_edge_q[s1_slot_q]),
      .weak_i            (weak_q[s1_slot_q]),
      .realign_i         (realign_q[s1_slot_q]),
      .dump_len_i        (dump_len_q[s1_slot_q]),
      .epoch_o           (s1_epoch),
      .next_epoch_phase_o(s1_next_epoch_phase),
      .epoch_modulo_o    (s1_epoch_modulo),
      .boundary_o        (s1_boundary),
      .allow_o           (s1_allow),
      .allow_length_o    (s1_allow_length)
  );

  // Stage 1 to stage 2 registers
  logic s2_valid_q;
  logic [SlotW-1:0] s2_slot_q;
  sample_time_t s2_time_q;
  logic s2_candidate_q;
  logic s2_due_q;
  logic s2_stop_q;
  logic [ChipW-1:0] s2_chip_q;
  logic [MeasFracW-1:0] s2_frac_top_q;
  logic [MeasFracW-1:0] s2_carrier_phase_top_q;
  logic [NcoW:0] s2_code_sum_q;
  logic [NcoW:0] s2_carrier_sum_q;
  logic [NcoW-1:0] s2_carrier_cycles_q;
  logic signed [NcoW-1:0] s2_carrier_freq_q;
  logic [NcoW-1:0] s2_code_rate_q;
  logic signed [NcoW-1:0] s2_advance_carrier_freq_q;
  logic [NcoW-1:0] s2_advance_code_rate_q;
  logic [EpochCountW-1:0] s2_epochs_q;
  logic s2_first_seen_q;
  logic [IntervalW-1:0] s2_interval_epochs_q;
  logic signed [WipeW-1:0] s2_wipe_i_q;
  logic signed [WipeW-1:0] s2_wipe_q_q;
  logic [NumTaps-1:0][TapPhaseW-1:0] s2_tap_phase_q;
  logic [WeightFracW-1:0] s2_weight_frac_q;
  logic s2_epoch_q;
  logic [EpochPhaseW-1:0] s2_next_epoch_phase_q;
  logic [EpochPhaseW-1:0] s2_epoch_modulo_q;
  logic s2_boundary_q;
  logic [SlotsPerLane-1:0] s2_slot_select_q;
  logic [SlotsPerLane-1:0] s2_allow_q;
  logic [SlotsPerLane-1:0] s2_allow_length_q;
  logic s2_allow_one_q;
  logic s2_allow_length_one_q;
  logic s2_update_weak_q;
  logic s2_update_bit_sync_q;
  logic [EpochPhaseW-1:0] s2_update_bit_edge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_slot_q <= '0;
      s2_time_q <= '0;
      s2_candidate_q <= 1'b0;
      s2_due_q <= 1'b0;
      s2_stop_q <= 1'b0;
      s2_chip_q <= '0;
      s2_frac_top_q <= '0;
      s2_carrier_phase_top_q <= '0;
      s2_code_sum_q <= '0;
      s2_carrier_sum_q <= '0;
      s2_carrier_cycles_q <= '0;
      s2_carrier_freq_q <= '0;
      s2_code_rate_q <= '0;
      s2_advance_carrier_freq_q <= '0;
      s2_advance_code_rate_q <= '0;
      s2_epochs_q <= '0;
      s2_first_seen_q <= 1'b0;
      s2_interval_epochs_q <= '0;
      s2_wipe_i_q <= '0;
      s2_wipe_q_q <= '0;
      s2_tap_phase_q <= '0;
      s2_weight_frac_q <= '0;
      s2_epoch_q <= 1'b0;
      s2_next_epoch_phase_q <= '0;
      s2_epoch_modulo_q <= '0;
      s2_boundary_q <= 1'b0;
      s2_slot_select_q <= '0;
      s2_allow_q <= '0;
      s2_allow_length_q <= '0;
      s2_allow_one_q <= 1'b0;
      s2_allow_length_one_q <= 1'b0;
      s2_update_weak_q <= 1'b0;
      s2_update_bit_sync_q <= 1'b0;
      s2_update_bit_edge_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_slot_q <= s1_slot_q;
      s2_time_q <= s1_time_q;
      s2_candidate_q <= s1_candidate_q;
      s2_due_q <= s1_due;
      s2_stop_q <= s1_stop;
      s2_chip_q <= s1_chip;
      s2_frac_top_q <= s1_frac[NcoW-1-:MeasFracW];
      s2_carrier_phase_top_q <= s1_carrier_phase[NcoW-1-:MeasFracW];
      s2_code_sum_q <= s1_code_sum;
      s2_carrier_sum_q <= s1_carrier_sum;
      s2_carrier_cycles_q <= s1_carrier_cycles;
      s2_carrier_freq_q <= s1_carrier_freq;
      s2_code_rate_q <= s1_code_rate;
      s2_advance_carrier_freq_q <= s1_advance_carrier_freq;
      s2_advance_code_rate_q <= s1_advance_code_rate;
      s2_epochs_q <= s1_epochs;
      s2_first_seen_q <= s1_first_seen;
      s2_interval_epochs_q <= s1_interval_epochs;
      s2_wipe_i_q <= s1_wipe_i;
      s2_wipe_q_q <= s1_wipe_q;
      s2_tap_phase_q <= s1_tap_phase;
      s2_weight_frac_q <= s1_frac[NcoW-5-:WeightFracW];
      s2_epoch_q <= s1_epoch;
      s2_next_epoch_phase_q <= s1_next_epoch_phase;
      s2_epoch_modulo_q <= s1_epoch_modulo;
      s2_boundary_q <= s1_boundary;
      s2_update_weak_q <= s1_update_weak;
      s2_update_bit_sync_q <= s1_update_bit_sync;
      s2_update_bit_edge_q <= s1_update_bit_edge;

      s2_allow_one_q <= s1_allow;
      s2_allow_length_one_q <= s1_allow_length;

      // One-hot slot select, so that the pending inputs need no multiplexer
      for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
        s2_slot_select_q[slot] <= s1_valid_q && s1_slot_q == SlotW'(slot);
        s2_allow_q[slot] <= s1_valid_q && s1_slot_q == SlotW'(slot) && s1_allow;
        s2_allow_length_q[slot] <= s1_valid_q && s1_slot_q == SlotW'(slot) && s1_allow_length;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: epoch, commit, dump decisions and write-back
  // ---------------------------------------------------------------------------
  slot_mode_e s2_mode;
  chan_take_t s2_pending;
  logic s2_epoch;
  logic s2_running;
  logic [SlotsPerLane-1:0] s2_take_slot;
  logic s2_take;
  logic s2_restart;
  logic s2_run;
  logic s2_reassign;
  logic s2_boundary;
  logic s2_stop_now;
  logic s2_close;
  logic s2_partial;
  logic s2_superseded;
  logic [ChipW-1:0] s2_next_chip;
  logic [NcoW-1:0] s2_next_cycles;
  logic [EpochCountW-1:0] s2_next_epochs;
  logic [IntervalW-1:0] s2_next_interval_epochs;
  slot_mode_e s2_next_mode;


  assign s2_mode = mode_q[s2_slot_q];
  assign s2_pending = pending_take_i[s2_slot_q];
  assign s2_running = s2_mode == SlotRunning;
  assign s2_epoch = s2_epoch_q;

  // Take pending banks and hold the slot fields they return
  bul_corr_lane_take #(
      .LaneIndex(LaneIndex),
      .OffsetW  (OffsetW)
  ) u_take (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pending_take_i      (pending_take_i),
      .pending_generation_i(pending_generation_i),
      .pending_valid_i     (pending_valid_i),
      .dump_len_i          (dump_len_q),
      .decide_slot_i       (s2_slot_q),
      .decide_select_i     (s2_slot_select_q),
      .allow_i             (s2_allow_q),
      .allow_length_i      (s2_allow_length_q),
      .take_slot_o         (s2_take_slot),
      .apply_o             (apply_o),
      .slot_return_i       (slot_return_i),
      .check_valid_i       (run_q),
      .check_slot_i        (slot_q),
      .start_sample_o      (start_sample),
      .phase_slot_i        (s1_slot_q),
      .spacing_o           (s1_spacing),
      .very_early_offset_o (s1_very_early_offset),
      .very_late_offset_o  (s1_very_late_offset),
      .start_carrier_freq_o(s1_start_carrier_freq),
      .start_code_rate_o   (s1_start_code_rate),
      .start_chip_o        (s1_start_chip),
      .start_frac_o        (s1_start_frac)
  );

  // Decide the take a second time through the slot multiplexer for the slot
  // state, so that its fanout does not load the apply_o path
  assign s2_take = s2_valid_q && pending_valid_i[s2_slot_q] &&
      (s2_allow_length_one_q ||
       (s2_allow_one_q && s2_pending.dump_len == dump_len_q[s2_slot_q]));
  assign s2_restart = s2_candidate_q && !s2_take;
  assign s2_run = s2_valid_q && (s2_running || s2_restart);
  assign s2_reassign = s2_pending.enable && (s2_mode == SlotDisabled ||
                                             s2_pending.prn != prn_q[s2_slot_q] ||
                                             s2_pending.reload || s2_pending.handoff);

  // Advance the epoch counters
  assign s2_next_chip = !s2_code_sum_q[NcoW] ? s2_chip_q :
                        (s2_chip_q == LastChip) ? '0 : s2_chip_q + 1'b1;
  assign s2_next_epochs = s2_epochs_q + EpochCountW'(s2_epoch);
  assign s2_next_interval_epochs = s2_interval_epochs_q + IntervalW'(s2_epoch);

  // Carry or borrow into the carrier cycle count
  always_comb begin
    s2_next_cycles = s2_carrier_cycles_q;
    if (s2_carrier_sum_q[NcoW] && !s2_advance_carrier_freq_q[NcoW-1]) begin
      s2_next_cycles = s2_carrier_cycles_q + 1'b1;
    end else if (!s2_carrier_sum_q[NcoW] && s2_advance_carrier_freq_q[NcoW-1]) begin
      s2_next_cycles = s2_carrier_cycles_q - 1'b1;
    end
  end

  // Decide the dump
  assign s2_boundary = s2_boundary_q;
  assign s2_stop_now = s2_due_q && s2_stop_q;
  assign s2_close = s2_valid_q && s2_running && (s2_boundary || s2_take || s2_stop_now);
  assign s2_partial = s2_take && !s2_boundary;
  assign s2_superseded = s2_stop_now || (s2_take && (s2_reassign || !s2_pending.enable));

  // Choose the next mode
  always_comb begin
    s2_next_mode = s2_mode;
    if (s2_take) begin
      if (!s2_pending.enable) begin
        s2_next_mode = SlotDisabled;
      end else if (s2_reassign) begin
        s2_next_mode = SlotWaiting;
      end else if (s2_stop_now) begin
        s2_next_mode = SlotStopped;
      end
    end else if (s2_restart) begin
      s2_next_mode = SlotRunning;
    end else if (s2_stop_now) begin
      s2_next_mode = SlotStopped;
    end
  end

  // Write back the slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_seen_q <= '0;
      for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
        mode_q[slot] <= SlotDisabled;
        generation_q[slot] <= '0;
        assignment_q[slot] <= '0;
        prn_q[slot] <= '0;
        dump_len_q[slot] <= DumpLen1;
        carrier_phase_q[slot] <= '0;
        carrier_cycles_q[slot] <= '0;
        carrier_freq_q[slot] <= '0;
        code_chip_q[slot] <= '0;
        code_frac_q[slot] <= '0;
        code_rate_q[slot] <= '0;
        epochs_q[slot] <= '0;
        epoch_phase_q[slot] <= '0;
        interval_epochs_q[slot] <= '0;
        bit_edge_q[slot] <= '0;
      end
      bit_sync_q <= '0;
      weak_q <= '0;
      realign_q <= '0;
    end else if (s2_valid_q) begin
      mode_q[s2_slot_q] <= s2_next_mode;

      if (s2_run) begin
        carrier_phase_q[s2_slot_q] <= s2_carrier_sum_q[NcoW-1:0];
        carrier_cycles_q[s2_slot_q] <= s2_next_cycles;
        carrier_freq_q[s2_slot_q] <= s2_advance_carrier_freq_q;
        code_chip_q[s2_slot_q] <= s2_next_chip;
        code_frac_q[s2_slot_q] <= s2_code_sum_q[NcoW-1:0];
        code_rate_q[s2_slot_q] <= s2_advance_code_rate_q;
        epochs_q[s2_slot_q] <= s2_next_epochs;
        first_seen_q[s2_slot_q] <= s2_first_seen_q || s2_epoch;
        epoch_phase_q[s2_slot_q] <= s2_next_epoch_phase_q;
        interval_epochs_q[s2_slot_q] <= s2_close ? '0 : s2_next_interval_epochs;

        // Take bit sync and weak-signal intervals with the update
        if (s2_restart) begin
          bit_sync_q[s2_slot_q] <= 1'b0;
          bit_edge_q[s2_slot_q] <= '0;
          weak_q[s2_slot_q] <= 1'b0;
          realign_q[s2_slot_q] <= 1'b0;
        end else if (s2_due_q) begin
          bit_sync_q[s2_slot_q] <= s2_update_bit_sync_q;
          bit_edge_q[s2_slot_q] <= s2_update_bit_edge_q;
          weak_q[s2_slot_q] <= s2_update_weak_q;

          // Keep a pending realignment through a later update before the epoch
          if (s2_update_bit_sync_q && !bit_sync_q[s2_slot_q]) begin
            realign_q[s2_slot_q] <= 1'b1;
          end else if (s2_epoch) begin
            realign_q[s2_slot_q] <= 1'b0;
          end
        end else if (s2_epoch) begin
          realign_q[s2_slot_q] <= 1'b0;
        end
      end

      if (s2_take) begin
        generation_q[s2_slot_q] <= pending_generation_i[s2_slot_q];
        assignment_q[s2_slot_q] <= assignment_q[s2_slot_q] + AssignW'(s2_reassign);
        prn_q[s2_slot_q] <= s2_pending.prn;
        dump_len_q[s2_slot_q] <= s2_pending.dump_len;
      end
    end
  end

  // Latch the measurement entry
  bul_corr_lane_meas #(
      .LaneIndex(LaneIndex),
      .MeasFracW(MeasFracW)
  ) u_meas (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (s2_valid_q),
      .run_i           (s2_run),
      .slot_i          (s2_slot_q),
      .time_i          (s2_time_q),
      .prn_i           (prn_q[s2_slot_q]),
      .generation_i    (generation_q[s2_slot_q]),
      .assignment_i    (assignment_q[s2_slot_q]),
      .chip_i          (s2_chip_q),
      .frac_i          (s2_frac_top_q),
      .epochs_i        (s2_epochs_q),
      .carrier_cycles_i(s2_carrier_cycles_q),
      .carrier_phase_i (s2_carrier_phase_top_q),
      .carrier_freq_i  (s2_carrier_freq_q),
      .code_rate_i     (s2_code_rate_q),
      .meas_valid_o    (meas_valid_o),
      .meas_entry_o    (meas_entry_o)
  );

  // ---------------------------------------------------------------------------
  // Stages 3 to 5: code window, replica, products and accumulators
  // ---------------------------------------------------------------------------
  logic [WindowChips-1:0] s3_window;

  bul_ca_gen #(
      .WindowChips(WindowChips)
  ) u_ca_gen (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (s2_valid_q),
      .prn_i   (prn_q[s2_slot_q]),
      .chip_i  (s2_chip_q),
      .window_o(s3_window)
  );

  bul_corr_lane_accum #(
      .LaneIndex  (LaneIndex),
      .NumTaps    (NumTaps),
      .TapPhaseW  (TapPhaseW),
      .WipeW      (WipeW),
      .WindowChips(WindowChips),
      .WeightFracW(WeightFracW)
  ) u_accum (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (s2_run),
      .slot_i           (s2_slot_q),
      .fresh_i          (s2_restart),
      .close_i          (s2_close),
      .prn_i            (prn_q[s2_slot_q]),
      .generation_i     (generation_q[s2_slot_q]),
      .assignment_i     (assignment_q[s2_slot_q]),
      .length_ms_i      (s2_next_interval_epochs),
      .partial_i        (s2_partial),
      .superseded_i     (s2_superseded),
      .epoch_count_i    (s2_next_epochs),
      .epoch_phase_i    (s2_epoch_modulo_q),
      .close_sample_i   (s2_time_q.sample_count),
      .wipe_i_i         (s2_wipe_i_q),
      .wipe_q_i         (s2_wipe_q_q),
      .tap_phase_i      (s2_tap_phase_q),
      .weight_frac_i    (s2_weight_frac_q),
      .window_i         (s3_window),
      .dump_push_valid_o(dump_push_valid_o),
      .dump_push_slot_o (dump_push_slot_o),
      .dump_read_slot_i (dump_read_slot_i),
      .dump_read_o      (dump_read_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BUL_ASSERT(DfeSpacing, dfe_valid_i |-> !run_q || slot_q == SlotW'(SlotsPerLane - 1), clk_i,
              rst_ni)
  `BUL_ASSERT(TakeDecidedTwiceAlike, s2_take == |s2_take_slot, clk_i, rst_ni)
  `BUL_ASSERT(
      LengthWaitsForBitEdge,
      s2_take && s2_running && bit_sync_q[s2_slot_q] && s2_pending.dump_len != dump_len_q[s2_slot_q] |-> s2_epoch_modulo_q == bit_edge_q[s2_slot_q],
      clk_i, rst_ni)
  `BUL_ASSERT(RunningTakesAtEpoch, s2_take && s2_running |-> s2_epoch, clk_i, rst_ni)
  `BUL_ASSERT(CloseOnlyWhenRunning, s2_close |-> s2_running, clk_i, rst_ni)
  `BUL_ASSERT(RestartNeverCloses, !(s2_restart && s2_close), clk_i, rst_ni)
  `BUL_ASSERT(UpdateDueWhenRunning, s2_due_q && s2_valid_q |-> s2_running, clk_i, rst_ni)
  `BUL_ASSERT(SlotInRange, run_q |-> slot_q < SlotW'(SlotsPerLane), clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(PushValidKnown, dump_push_valid_o, clk_i, rst_ni)

endmodule
