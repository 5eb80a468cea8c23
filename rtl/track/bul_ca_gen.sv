// C/A code window lookup

module bul_ca_gen
  import bul_pkg::*;
#(
    parameter int unsigned WindowChips = 4
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic [       PrnW-1:0] prn_i,
    input  logic [      ChipW-1:0] chip_i,
    output logic [WindowChips-1:0] window_o
);

  `include "bul_assert.svh"

  localparam int unsigned ExtChips = CaChips + WindowChips - 1;
  localparam int unsigned StageCount = 10;

  // Feedback stages of G1 (3, 10) and G2 (2, 3, 6, 8, 9, 10), bit k = stage k + 1
  localparam logic [StageCount-1:0] G1Feedback = 10'b10_0000_0100;
  localparam logic [StageCount-1:0] G2Feedback = 10'b11_1010_0110;

  // G2 delay per PRN, equal to the standard phase-tap selection
  localparam logic [ChipW-1:0] G2Delay[NumPrns] = '{
      10'd5,
      10'd6,
      10'd7,
      10'd8,
      10'd17,
      10'd18,
      10'd139,
      10'd140,
      10'd141,
      10'd251,
      10'd252,
      10'd254,
      10'd255,
      10'd256,
      10'd257,
      10'd258,
      10'd469,
      10'd470,
      10'd471,
      10'd472,
      10'd473,
      10'd474,
      10'd509,
      10'd512,
      10'd513,
      10'd514,
      10'd515,
      10'd516,
      10'd859,
      10'd860,
      10'd861,
      10'd862
  };

  // Run a register from all ones, output of stage 10, then repeat the first chips
  function automatic logic [ExtChips-1:0] stage_sequence(input logic [StageCount-1:0] feedback);
    logic [StageCount-1:0] state;
    logic [  ExtChips-1:0] sequence_bits;
    state = '1;
    sequence_bits = '0;
    for (int unsigned i = 0; i < CaChips; i++) begin
      sequence_bits[i] = state[StageCount-1];
      state = {state[StageCount-2:0], ^(state & feedback)};
    end
    for (int unsigned i = CaChips; i < ExtChips; i++) begin
      sequence_bits[i] = sequence_bits[i-CaChips];
    end
    return sequence_bits;
  endfunction

  localparam logic [ExtChips-1:0] G1Sequence = stage_sequence(G1Feedback);
  localparam logic [ExtChips-1:0] G2Sequence = stage_sequence(G2Feedback);

  logic [ChipW-1:0] g1_index;
  logic [ChipW:0] g2_difference;
  logic [ChipW-1:0] g2_index;
  logic [WindowChips-1:0] g1_window;
  logic [WindowChips-1:0] g2_window;

  // Index of the chip before prompt
  assign g1_index = (chip_i == '0) ? ChipW'(CaChips - 1) : chip_i - 1'b1;

  // Delay G2 modulo the code length
  assign g2_difference = {1'b0, g1_index} - {1'b0, G2Delay[prn_i]};
  assign g2_index = g2_difference[ChipW] ? ChipW'(g2_difference + (ChipW + 1)'(CaChips))
                                         : g2_difference[ChipW-1:0];

  // Look up four chips of each sequence
  assign g1_window = G1Sequence[{1'b0, g1_index}+:WindowChips];
  assign g2_window = G2Sequence[{1'b0, g2_index}+:WindowChips];

  // Register the code window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_o <= '0;
    end else if (valid_i) begin
      window_o <= g1_window ^ g2_window;
    end
  end

  `BUL_ASSERT(ChipInRange, valid_i |-> chip_i < ChipW'(CaChips), clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(WindowKnown, window_o, clk_i, rst_ni)

endmodule
