// Correlator lane measurement latch

module bul_corr_lane_meas
  import bul_pkg::*;
#(
    parameter int unsigned LaneIndex = 0,
    parameter int unsigned MeasFracW = 10
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic                           run_i,
    input  logic         [      SlotW-1:0] slot_i,
    // Only the sample count, epoch number and measurement flag are latched
    // verilator lint_off UNUSEDSIGNAL
    input  sample_time_t                   time_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [       PrnW-1:0] prn_i,
    input  logic         [       GenW-1:0] generation_i,
    input  logic         [    AssignW-1:0] assignment_i,
    input  logic         [      ChipW-1:0] chip_i,
    input  logic         [  MeasFracW-1:0] frac_i,
    input  logic         [EpochCountW-1:0] epochs_i,
    input  logic         [       NcoW-1:0] carrier_cycles_i,
    input  logic         [  MeasFracW-1:0] carrier_phase_i,
    input  logic signed  [       NcoW-1:0] carrier_freq_i,
    input  logic         [       NcoW-1:0] code_rate_i,
    output logic                           meas_valid_o,
    output meas_entry_t                    meas_entry_o
);

  `include "bul_assert.svh"

  localparam int unsigned FirstChannel = LaneIndex * SlotsPerLane;

  logic latch;

  assign latch = valid_i && time_i.meas_epoch;

  // Latch the slot on a measurement epoch, its NCOs only while it runs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_valid_o <= 1'b0;
      meas_entry_o <= '0;
    end else begin
      meas_valid_o <= latch;
      if (latch) begin
        meas_entry_o <= '0;
        meas_entry_o.active <= run_i;
        meas_entry_o.channel <= ChanW'(FirstChannel) + ChanW'(slot_i);
        meas_entry_o.prn <= prn_i;
        meas_entry_o.generation <= generation_i;
        meas_entry_o.assignment <= assignment_i;
        meas_entry_o.epoch_number <= time_i.epoch_number;
        meas_entry_o.sample_count <= time_i.sample_count;
        if (run_i) begin
          meas_entry_o.code_chip <= chip_i;
          meas_entry_o.code_frac_1024 <= frac_i;
          meas_entry_o.code_epochs <= epochs_i;
          meas_entry_o.carrier_phase_1024 <= $signed({carrier_cycles_i, carrier_phase_i});
          meas_entry_o.carrier_freq <= carrier_freq_i;
          meas_entry_o.code_rate <= code_rate_i;
        end
      end
    end
  end

  `BUL_ASSERT(MeasSlotInRange, latch |-> slot_i < SlotW'(SlotsPerLane), clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(MeasValidKnown, meas_valid_o, clk_i, rst_ni)

endmodule
