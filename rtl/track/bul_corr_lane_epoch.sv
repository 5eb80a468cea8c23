// Correlator lane epoch and dump boundary

module bul_corr_lane_epoch
  import bul_pkg::*;
#(
    parameter int unsigned EpochPhaseW = 5
) (
    input  logic                        running_i,
    input  logic                        code_carry_i,
    input  logic      [      ChipW-1:0] chip_i,
    input  logic                        first_seen_i,
    input  logic      [EpochPhaseW-1:0] epoch_phase_i,
    input  logic                        bit_sync_i,
    input  logic      [EpochPhaseW-1:0] bit_edge_i,
    input  logic                        weak_i,
    input  logic                        realign_i,
    input  dump_len_e                   dump_len_i,
    output logic                        epoch_o,
    output logic      [EpochPhaseW-1:0] next_epoch_phase_o,
    output logic      [EpochPhaseW-1:0] epoch_modulo_o,
    output logic                        boundary_o,
    output logic                        allow_o,
    output logic                        allow_length_o
);

  localparam logic [ChipW-1:0] LastChip = ChipW'(CaChips - 1);
  localparam logic [EpochPhaseW-1:0] EpochPhaseLast = EpochPhaseW'(19);
  localparam logic [EpochPhaseW-1:0] PhaseZero = '0;
  localparam logic [EpochPhaseW-1:0] PhaseFive = EpochPhaseW'(5);
  localparam logic [EpochPhaseW-1:0] PhaseTen = EpochPhaseW'(10);
  localparam logic [EpochPhaseW-1:0] PhaseFifteen = EpochPhaseW'(15);

  logic epoch;
  logic [EpochPhaseW-1:0] next_epoch_phase;
  logic [EpochPhaseW-1:0] epoch_modulo;
  logic [EpochPhaseW-1:0] bit_phase;
  logic [EpochPhaseW-1:0] boundary_phase;
  dump_len_e interval_length;
  logic bit_edge;

  // Test an epoch phase against the dump length
  function automatic logic on_boundary(input logic [EpochPhaseW-1:0] phase,
                                       input dump_len_e length);
    case (length)
      DumpLen1: return 1'b1;
      DumpLen2: return !phase[0];
      DumpLen4: return phase[1:0] == 2'd0;
      DumpLen5:
      return phase == PhaseZero || phase == PhaseFive || phase == PhaseTen || phase == PhaseFifteen;
      DumpLen10: return phase == PhaseZero || phase == PhaseTen;
      DumpLen20: return phase == PhaseZero;
      default: return 1'b1;
    endcase
  endfunction

  // Find the epoch and count it modulo 20
  assign epoch = code_carry_i && chip_i == LastChip;
  assign next_epoch_phase = !epoch ? epoch_phase_i :
                            (epoch_phase_i == EpochPhaseLast) ? '0 :
                            epoch_phase_i + 1'b1;
  assign epoch_modulo = (next_epoch_phase == EpochPhaseLast) ? '0 : next_epoch_phase + 1'b1;

  // Count epochs from the bit edge once it is known
  assign bit_phase = (epoch_modulo >= bit_edge_i) ? epoch_modulo - bit_edge_i :
      epoch_modulo + EpochPhaseW'(20) - bit_edge_i;
  assign boundary_phase = bit_sync_i ? bit_phase : next_epoch_phase;
  assign interval_length = weak_i ? DumpLen20 : dump_len_i;
  assign bit_edge = bit_sync_i && bit_phase == '0;

  // Close a dump on its boundary
  assign boundary_o = epoch && first_seen_i && (realign_i || on_boundary(
      boundary_phase, interval_length
  ));

  // A coherent-length change waits for a bit edge after bit sync
  assign allow_o = !running_i || (epoch && first_seen_i);
  assign allow_length_o = !running_i || (epoch && first_seen_i && (!bit_sync_i || bit_edge));

  assign epoch_o = epoch;
  assign next_epoch_phase_o = next_epoch_phase;
  assign epoch_modulo_o = epoch_modulo;

endmodule
