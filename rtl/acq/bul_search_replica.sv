// C/A replica at 2,048 samples per ms

module bul_search_replica
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Start phase of the next frame, prepared while the previous frame is fed
    input  logic                     prepare_i,
    input  logic [ReplicaPhaseW-1:0] phase_i,
    input  logic                     flush_i,
    output logic                     ready_o,

    input logic            start_i,
    input logic [PrnW-1:0] prn_i,
    input logic            step_i,

    output logic chip_o
);

  `include "bul_assert.svh"

  localparam int unsigned RegW = 10;
  localparam int unsigned FracW = 11;
  localparam int unsigned JumpW = 4;
  localparam logic [FracW-1:0] ChipsPerSample = 11'd1023;

  typedef logic [RegW-1:0][RegW-1:0] jump_t;

  // One chip step of each register
  function automatic logic [RegW-1:0] g1_step(logic [RegW-1:0] state);
    return {state[RegW-2:0], state[2] ^ state[9]};
  endfunction

  function automatic logic [RegW-1:0] g2_step(logic [RegW-1:0] state);
    return {state[RegW-2:0], state[1] ^ state[2] ^ state[5] ^ state[7] ^ state[8] ^ state[9]};
  endfunction

  // Columns of the 2^b-chip step, evaluated at elaboration
  function automatic jump_t jump_matrix(int unsigned b, bit second);
    jump_t columns;
    for (int unsigned j = 0; j < RegW; j++) begin
      logic [RegW-1:0] state;
      state = RegW'(1) << j;
      for (int unsigned s = 0; s < (32'd1 << b); s++) begin
        state = second ? g2_step(state) : g1_step(state);
      end
      columns[j] = state;
    end
    return columns;
  endfunction

  function automatic logic [RegW-1:0] apply(jump_t columns, logic [RegW-1:0] state);
    logic [RegW-1:0] result;
    result = '0;
    for (int unsigned j = 0; j < RegW; j++) begin
      if (state[j]) begin
        result = result ^ columns[j];
      end
    end
    return result;
  endfunction

  logic [RegW-1:0] g1_q;
  logic [RegW-1:0] g2_q;
  logic [FracW-1:0] frac_q;
  logic [FracW:0] frac_sum;
  logic [PrnW-1:0] prn_q;
  logic [3:0] tap_a;
  logic [3:0] tap_b;
  logic g2_out;

  jump_t [RegW-1:0] g1_jump;
  jump_t [RegW-1:0] g2_jump;
  logic [ChipW-1:0] start_chip;
  logic seeking_q;
  logic prepared_q;
  logic [JumpW-1:0] seek_bit_q;
  logic [ChipW-1:0] seek_chip_q;
  logic [RegW-1:0] seek_g1_q;
  logic [RegW-1:0] seek_g2_q;

  for (genvar b = 0; b < RegW; b++) begin : gen_jump
    localparam jump_t G1Jump = jump_matrix(b, 1'b0);
    localparam jump_t G2Jump = jump_matrix(b, 1'b1);
    assign g1_jump[b] = G1Jump;
    assign g2_jump[b] = G2Jump;
  end

  // G2 phase-select taps, stage numbers 1 to 10
  always_comb begin
    case (prn_q)
      5'd0: {tap_a, tap_b} = {4'd2, 4'd6};
      5'd1: {tap_a, tap_b} = {4'd3, 4'd7};
      5'd2: {tap_a, tap_b} = {4'd4, 4'd8};
      5'd3: {tap_a, tap_b} = {4'd5, 4'd9};
      5'd4: {tap_a, tap_b} = {4'd1, 4'd9};
      5'd5: {tap_a, tap_b} = {4'd2, 4'd10};
      5'd6: {tap_a, tap_b} = {4'd1, 4'd8};
      5'd7: {tap_a, tap_b} = {4'd2, 4'd9};
      5'd8: {tap_a, tap_b} = {4'd3, 4'd10};
      5'd9: {tap_a, tap_b} = {4'd2, 4'd3};
      5'd10: {tap_a, tap_b} = {4'd3, 4'd4};
      5'd11: {tap_a, tap_b} = {4'd5, 4'd6};
      5'd12: {tap_a, tap_b} = {4'd6, 4'd7};
      5'd13: {tap_a, tap_b} = {4'd7, 4'd8};
      5'd14: {tap_a, tap_b} = {4'd8, 4'd9};
      5'd15: {tap_a, tap_b} = {4'd9, 4'd10};
      5'd16: {tap_a, tap_b} = {4'd1, 4'd4};
      5'd17: {tap_a, tap_b} = {4'd2, 4'd5};
      5'd18: {tap_a, tap_b} = {4'd3, 4'd6};
      5'd19: {tap_a, tap_b} = {4'd4, 4'd7};
      5'd20: {tap_a, tap_b} = {4'd5, 4'd8};
      5'd21: {tap_a, tap_b} = {4'd6, 4'd9};
      5'd22: {tap_a, tap_b} = {4'd1, 4'd3};
      5'd23: {tap_a, tap_b} = {4'd4, 4'd6};
      5'd24: {tap_a, tap_b} = {4'd5, 4'd7};
      5'd25: {tap_a, tap_b} = {4'd6, 4'd8};
      5'd26: {tap_a, tap_b} = {4'd7, 4'd9};
      5'd27: {tap_a, tap_b} = {4'd8, 4'd10};
      5'd28: {tap_a, tap_b} = {4'd1, 4'd6};
      5'd29: {tap_a, tap_b} = {4'd2, 4'd7};
      5'd30: {tap_a, tap_b} = {4'd3, 4'd8};
      default: {tap_a, tap_b} = {4'd4, 4'd9};
    endcase
  end

  // Stage s of the specification is bit s - 1
  assign g2_out = g2_q[tap_a-1] ^ g2_q[tap_b-1];
  assign chip_o = g1_q[RegW-1] ^ g2_out;

  // Step the registers when the chip index advances
  assign frac_sum = {1'b0, frac_q} + {1'b0, ChipsPerSample};

  // Seek the start chip in ten jumps of 2^b chips, so a frame that starts at chip 0 never waits
  assign start_chip = phase_i[ReplicaPhaseW-1:FracW];
  assign ready_o = !prepare_i || prepared_q || (start_chip == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeking_q   <= 1'b0;
      prepared_q  <= 1'b0;
      seek_bit_q  <= '0;
      seek_chip_q <= '0;
      seek_g1_q   <= '1;
      seek_g2_q   <= '1;
    end else if (flush_i || start_i) begin
      seeking_q  <= 1'b0;
      prepared_q <= 1'b0;
    end else if (seeking_q) begin
      if (seek_chip_q[seek_bit_q]) begin
        seek_g1_q <= apply(g1_jump[seek_bit_q], seek_g1_q);
        seek_g2_q <= apply(g2_jump[seek_bit_q], seek_g2_q);
      end
      seek_bit_q <= seek_bit_q + 1'b1;
      if (seek_bit_q == JumpW'(RegW - 1)) begin
        seeking_q  <= 1'b0;
        prepared_q <= 1'b1;
      end
    end else if (prepare_i && !prepared_q && start_chip != '0) begin
      seeking_q   <= 1'b1;
      seek_bit_q  <= '0;
      seek_chip_q <= start_chip;
      seek_g1_q   <= '1;
      seek_g2_q   <= '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_q   <= '1;
      g2_q   <= '1;
      frac_q <= '0;
      prn_q  <= '0;
    end else if (start_i) begin
      g1_q   <= (start_chip == '0) ? '1 : seek_g1_q;
      g2_q   <= (start_chip == '0) ? '1 : seek_g2_q;
      frac_q <= phase_i[FracW-1:0];
      prn_q  <= prn_i;
    end else if (step_i) begin
      frac_q <= frac_sum[FracW-1:0];
      if (frac_sum[FracW]) begin
        g1_q <= g1_step(g1_q);
        g2_q <= g2_step(g2_q);
      end
    end
  end

  `BUL_ASSERT_KNOWN(ChipKnown, chip_o, clk_i, rst_ni)
  `BUL_ASSERT(StartWhenReady, !start_i || !prepare_i || ready_o, clk_i, rst_ni)
  `BUL_ASSERT(PhaseInRange, !prepare_i || start_chip < ChipW'(CaChips), clk_i, rst_ni)

endmodule
