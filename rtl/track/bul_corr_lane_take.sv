// Correlator lane bank take and slot fields

module bul_corr_lane_take
  import bul_pkg::*;
#(
    parameter int unsigned LaneIndex = 0,
    parameter int unsigned OffsetW   = 5
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Pending banks and the coherent length in use
    input  chan_take_t   [SlotsPerLane-1:0]           pending_take_i,
    input  logic         [SlotsPerLane-1:0][GenW-1:0] pending_generation_i,
    input  logic         [SlotsPerLane-1:0]           pending_valid_i,
    input  dump_len_e    [SlotsPerLane-1:0]           dump_len_i,
    // Slot in the decision stage and its one-hot selects
    input  logic         [       SlotW-1:0]           decide_slot_i,
    input  logic         [SlotsPerLane-1:0]           decide_select_i,
    input  logic         [SlotsPerLane-1:0]           allow_i,
    input  logic         [SlotsPerLane-1:0]           allow_length_i,
    output logic         [SlotsPerLane-1:0]           take_slot_o,
    output bank_apply_t                               apply_o,
    // Slot fields of a taken bank
    input  slot_return_t                              slot_return_i,
    // Slot starting its pass
    input  logic                                      check_valid_i,
    input  logic         [       SlotW-1:0]           check_slot_i,
    output logic         [StartSampleW-1:0]           start_sample_o,
    // Slot in the phase stage
    input  logic         [       SlotW-1:0]           phase_slot_i,
    output spacing_e                                  spacing_o,
    output logic         [     OffsetW-1:0]           very_early_offset_o,
    output logic         [     OffsetW-1:0]           very_late_offset_o,
    output logic signed  [        NcoW-1:0]           start_carrier_freq_o,
    output logic         [        NcoW-1:0]           start_code_rate_o,
    output logic         [       ChipW-1:0]           start_chip_o,
    output logic         [        NcoW-1:0]           start_frac_o
);

  `include "bul_assert.svh"

  localparam int unsigned FirstChannel = LaneIndex * SlotsPerLane;

  logic [SlotsPerLane-1:0] length_kept;
  spacing_e spacing_q[SlotsPerLane];
  logic [OffsetW-1:0] very_early_offset_q[SlotsPerLane];
  logic [OffsetW-1:0] very_late_offset_q[SlotsPerLane];
  logic [StartSampleW-1:0] start_sample_q[SlotsPerLane];
  logic signed [NcoW-1:0] start_carrier_freq_q[SlotsPerLane];
  logic [NcoW-1:0] start_code_rate_q[SlotsPerLane];
  logic [ChipW-1:0] start_chip_q[SlotsPerLane];
  logic [NcoW-1:0] start_frac_q[SlotsPerLane];
  logic [SlotsPerLane-1:0] fields_wait_q;

  // Take the pending bank at an epoch, or at once when not running. The
  // allowed slot is one-hot, so pending_valid_i passes through only an AND-OR
  // on its way to apply_o. An epoch that allows a coherent-length change also
  // allows any other bank.
  always_comb begin
    for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
      length_kept[slot] = pending_take_i[slot].dump_len == dump_len_i[slot];
    end
  end
  assign take_slot_o = pending_valid_i & (allow_length_i | (length_kept & allow_i));

  // Report the taken bank in the same clock
  always_comb begin
    apply_o.valid = |take_slot_o;
    apply_o.channel = ChanW'(FirstChannel) + ChanW'(decide_slot_i);
    apply_o.generation = '0;
    for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
      apply_o.generation |= pending_generation_i[slot] & {GenW{decide_select_i[slot]}};
    end
  end

  // Write the slot fields of the new bank when they return from the host
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
        spacing_q[slot] <= Spacing1;
        very_early_offset_q[slot] <= '0;
        very_late_offset_q[slot] <= '0;
        start_sample_q[slot] <= '0;
        start_carrier_freq_q[slot] <= '0;
        start_code_rate_q[slot] <= '0;
        start_chip_q[slot] <= '0;
        start_frac_q[slot] <= '0;
      end
    end else if (slot_return_i.valid) begin
      spacing_q[slot_return_i.slot] <= slot_return_i.fields.spacing;
      very_early_offset_q[slot_return_i.slot] <= slot_return_i.fields.very_early_offset;
      very_late_offset_q[slot_return_i.slot] <= slot_return_i.fields.very_late_offset;
      start_sample_q[slot_return_i.slot] <= slot_return_i.fields.start_sample;
      start_carrier_freq_q[slot_return_i.slot] <= slot_return_i.fields.carrier_freq;
      start_code_rate_q[slot_return_i.slot] <= slot_return_i.fields.code_rate;
      start_chip_q[slot_return_i.slot] <= slot_return_i.fields.code_chip;
      start_frac_q[slot_return_i.slot] <= slot_return_i.fields.code_frac;
    end
  end

  // Follow the slot fields still on their way from the host
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_wait_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
        if (take_slot_o[slot]) begin
          fields_wait_q[slot] <= 1'b1;
        end else if (slot_return_i.valid && slot_return_i.slot == SlotW'(slot)) begin
          fields_wait_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Read the fields for the start check and the phase stage
  assign start_sample_o = start_sample_q[check_slot_i];
  assign spacing_o = spacing_q[phase_slot_i];
  assign very_early_offset_o = very_early_offset_q[phase_slot_i];
  assign very_late_offset_o = very_late_offset_q[phase_slot_i];
  assign start_carrier_freq_o = start_carrier_freq_q[phase_slot_i];
  assign start_code_rate_o = start_code_rate_q[phase_slot_i];
  assign start_chip_o = start_chip_q[phase_slot_i];
  assign start_frac_o = start_frac_q[phase_slot_i];

  // Assertions
  `BUL_ASSERT(TakeOnlyWithPending, apply_o.valid |-> pending_valid_i[decide_slot_i], clk_i, rst_ni)
  `BUL_ASSERT(TakeInPassSlot,
              take_slot_o == '0 || take_slot_o == (SlotsPerLane'(1) << decide_slot_i), clk_i,
              rst_ni)
  `BUL_ASSERT(FieldsBeforeNextPass, check_valid_i |-> !fields_wait_q[check_slot_i], clk_i, rst_ni)
  `BUL_ASSERT(FieldsOnlyAfterTake, slot_return_i.valid |-> fields_wait_q[slot_return_i.slot],
              clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ApplyKnown, apply_o.valid, clk_i, rst_ni)

endmodule
