// Correlator lane carrier mix and tap placement

module bul_corr_lane_mix
  import bul_pkg::*;
#(
    parameter int unsigned NumTaps    = 5,
    parameter int unsigned TapPhaseW  = 6,
    parameter int unsigned WipeW      = 7,
    parameter int unsigned OffsetW    = 5,
    parameter int unsigned TableIndex = 4
) (
    input  dfe_sample_t                                 sample_i,
    input  logic        [TableIndex-1:0]                carrier_index_i,
    input  logic        [TableIndex-1:0]                code_sixteenth_i,
    input  spacing_e                                    spacing_i,
    input  logic        [   OffsetW-1:0]                very_early_offset_i,
    input  logic        [   OffsetW-1:0]                very_late_offset_i,
    output logic signed [     WipeW-1:0]                wipe_i_o,
    output logic signed [     WipeW-1:0]                wipe_q_o,
    output logic        [   NumTaps-1:0][TapPhaseW-1:0] tap_phase_o
);

  localparam int unsigned TableW = 3;
  localparam logic [OffsetW-1:0] MaxOffset = OffsetW'(16);

  // Tap order shared with the accumulator
  localparam int unsigned TapVeryEarly = 0;
  localparam int unsigned TapEarly = 1;
  localparam int unsigned TapPrompt = 2;
  localparam int unsigned TapLate = 3;
  localparam int unsigned TapVeryLate = 4;

  // Carrier table, round(3.5 cos) and round(3.5 sin) at the centre of each sixteenth
  localparam logic signed [TableW-1:0] CosTable[16] = '{
      3'sd3,
      3'sd3,
      3'sd2,
      3'sd1,
      -3'sd1,
      -3'sd2,
      -3'sd3,
      -3'sd3,
      -3'sd3,
      -3'sd3,
      -3'sd2,
      -3'sd1,
      3'sd1,
      3'sd2,
      3'sd3,
      3'sd3
  };
  localparam logic signed [TableW-1:0] SinTable[16] = '{
      3'sd1,
      3'sd2,
      3'sd3,
      3'sd3,
      3'sd3,
      3'sd3,
      3'sd2,
      3'sd1,
      -3'sd1,
      -3'sd2,
      -3'sd3,
      -3'sd3,
      -3'sd3,
      -3'sd3,
      -3'sd2,
      -3'sd1
  };

  // Remove the carrier
  always_comb begin
    logic signed [WipeW-1:0] in_i;
    logic signed [WipeW-1:0] in_q;
    logic signed [WipeW-1:0] cosine;
    logic signed [WipeW-1:0] sine;
    in_i = WipeW'(sample_i.i);
    in_q = WipeW'(sample_i.q);
    cosine = WipeW'(CosTable[carrier_index_i]);
    sine = WipeW'(SinTable[carrier_index_i]);
    wipe_i_o = in_i * cosine + in_q * sine;
    wipe_q_o = in_q * cosine - in_i * sine;
  end

  // Place the taps in sixteenths of a chip
  always_comb begin
    logic [TapPhaseW-1:0] base;
    logic [TapPhaseW-1:0] very_early;
    logic [TapPhaseW-1:0] very_late;
    logic [TapPhaseW-1:0] half_spacing;
    base = TapPhaseW'(code_sixteenth_i);
    very_early = TapPhaseW'((very_early_offset_i > MaxOffset) ? MaxOffset : very_early_offset_i);
    very_late = TapPhaseW'((very_late_offset_i > MaxOffset) ? MaxOffset : very_late_offset_i);
    case (spacing_i)
      Spacing1: half_spacing = TapPhaseW'(8);
      SpacingHalf: half_spacing = TapPhaseW'(4);
      SpacingQuarter: half_spacing = TapPhaseW'(2);
      SpacingEighth: half_spacing = TapPhaseW'(1);
      default: half_spacing = TapPhaseW'(1);
    endcase
    tap_phase_o[TapVeryEarly] = base + very_early;
    tap_phase_o[TapEarly] = base + half_spacing;
    tap_phase_o[TapPrompt] = base;
    tap_phase_o[TapLate] = base - half_spacing;
    tap_phase_o[TapVeryLate] = base - very_late;
  end

endmodule
