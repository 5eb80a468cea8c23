// NCO update store of a correlator lane

module bul_corr_lane_updates
  import bul_pkg::*;
#(
    parameter int unsigned LaneIndex   = 0,
    parameter int unsigned EpochPhaseW = 5
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           nco_update_valid_i,
    input  nco_update_t                    nco_update_i,
    // Slot in the first stage
    input  logic                           run_i,
    input  logic        [       SlotW-1:0] slot_i,
    input  logic        [StartSampleW-1:0] sample_count_i,
    input  logic                           slot_running_i,
    input  logic        [     AssignW-1:0] slot_assignment_i,
    // Newest update of that slot, one clock later
    output logic                           due_o,
    output logic                           stop_o,
    output logic signed [        NcoW-1:0] carrier_freq_o,
    output logic        [        NcoW-1:0] code_rate_o,
    output logic                           weak_o,
    output logic                           bit_sync_o,
    output logic        [ EpochPhaseW-1:0] bit_edge_o
);

  `include "bul_assert.svh"

  localparam int unsigned FirstChannel = LaneIndex * SlotsPerLane;

  logic [SlotsPerLane-1:0] valid_q;
  logic [AssignW-1:0] assignment_q[SlotsPerLane];
  logic [SlotsPerLane-1:0] stop_q;
  logic [StartSampleW-1:0] sample_q[SlotsPerLane];
  logic signed [NcoW-1:0] carrier_freq_q[SlotsPerLane];
  logic [NcoW-1:0] code_rate_q[SlotsPerLane];
  logic [SlotsPerLane-1:0] weak_q;
  logic [SlotsPerLane-1:0] bit_sync_q;
  logic [EpochPhaseW-1:0] bit_edge_q[SlotsPerLane];

  logic [StartSampleW-1:0] distance;
  logic reached;
  logic arrival;
  logic [SlotW-1:0] arrival_slot;
  logic [ChanW:0] offset;
  logic due_q;
  logic stop_out_q;
  logic signed [NcoW-1:0] carrier_freq_out_q;
  logic [NcoW-1:0] code_rate_out_q;
  logic weak_out_q;
  logic bit_sync_out_q;
  logic [EpochPhaseW-1:0] bit_edge_out_q;
  logic due;

  // An update is due on its apply sample, for the assignment it was made for
  assign distance = sample_count_i - sample_q[slot_i];
  assign reached = run_i && valid_q[slot_i] && !distance[StartSampleW-1];
  assign due = reached && distance == '0 && slot_running_i &&
      assignment_q[slot_i] == slot_assignment_i;

  // Take updates addressed to this lane
  assign offset = {1'b0, nco_update_i.channel} - (ChanW + 1)'(FirstChannel);
  assign arrival = nco_update_valid_i && offset < (ChanW + 1)'(SlotsPerLane);
  assign arrival_slot = offset[SlotW-1:0];

  // Store arrivals ahead of the clear. An update that arrives in the clock
  // that consumes the previous one must survive it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      stop_q <= '0;
      weak_q <= '0;
      bit_sync_q <= '0;
      for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
        assignment_q[slot] <= '0;
        sample_q[slot] <= '0;
        carrier_freq_q[slot] <= '0;
        code_rate_q[slot] <= '0;
        bit_edge_q[slot] <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < SlotsPerLane; slot++) begin
        if (arrival && arrival_slot == SlotW'(slot)) begin
          valid_q[slot] <= 1'b1;
          stop_q[slot] <= nco_update_i.stop;
          assignment_q[slot] <= nco_update_i.assignment;
          sample_q[slot] <= nco_update_i.apply_sample;
          carrier_freq_q[slot] <= nco_update_i.carrier_freq;
          code_rate_q[slot] <= nco_update_i.code_rate;
          weak_q[slot] <= nco_update_i.weak_mode;
          bit_sync_q[slot] <= nco_update_i.bit_sync;
          bit_edge_q[slot] <= nco_update_i.bit_edge;
        end else if (reached && slot_i == SlotW'(slot)) begin
          valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Register the update of the slot for the next stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= 1'b0;
      stop_out_q <= 1'b0;
      carrier_freq_out_q <= '0;
      code_rate_out_q <= '0;
      weak_out_q <= 1'b0;
      bit_sync_out_q <= 1'b0;
      bit_edge_out_q <= '0;
    end else begin
      due_q <= due;
      stop_out_q <= stop_q[slot_i];
      carrier_freq_out_q <= carrier_freq_q[slot_i];
      code_rate_out_q <= code_rate_q[slot_i];
      weak_out_q <= weak_q[slot_i];
      bit_sync_out_q <= bit_sync_q[slot_i];
      bit_edge_out_q <= bit_edge_q[slot_i];
    end
  end

  assign due_o = due_q;
  assign stop_o = stop_out_q;
  assign carrier_freq_o = carrier_freq_out_q;
  assign code_rate_o = code_rate_out_q;
  assign weak_o = weak_out_q;
  assign bit_sync_o = bit_sync_out_q;
  assign bit_edge_o = bit_edge_out_q;

  `BUL_ASSERT(UpdateSlotInRange, run_i |-> slot_i < SlotW'(SlotsPerLane), clk_i, rst_ni)

endmodule
