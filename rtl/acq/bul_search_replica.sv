// C/A replica at 2,048 samples per ms

module bul_search_replica
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            start_i,
    input logic [PrnW-1:0] prn_i,
    input logic            step_i,

    output logic chip_o
);

  `include "bul_assert.svh"

  localparam int unsigned RegW = 10;
  localparam int unsigned FracW = 11;
  localparam logic [FracW-1:0] ChipsPerSample = 11'd1023;

  logic [RegW-1:0] g1_q;
  logic [RegW-1:0] g2_q;
  logic [FracW-1:0] frac_q;
  logic [FracW:0] frac_sum;
  logic [PrnW-1:0] prn_q;
  logic [3:0] tap_a;
  logic [3:0] tap_b;
  logic g2_out;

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
  assign g2_out   = g2_q[tap_a-1] ^ g2_q[tap_b-1];
  assign chip_o   = g1_q[RegW-1] ^ g2_out;

  // Step the registers when the chip index advances
  assign frac_sum = {1'b0, frac_q} + {1'b0, ChipsPerSample};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_q   <= '1;
      g2_q   <= '1;
      frac_q <= '0;
      prn_q  <= '0;
    end else if (start_i) begin
      g1_q   <= '1;
      g2_q   <= '1;
      frac_q <= '0;
      prn_q  <= prn_i;
    end else if (step_i) begin
      frac_q <= frac_sum[FracW-1:0];
      if (frac_sum[FracW]) begin
        g1_q <= {g1_q[RegW-2:0], g1_q[2] ^ g1_q[9]};
        g2_q <= {g2_q[RegW-2:0], g2_q[1] ^ g2_q[2] ^ g2_q[5] ^ g2_q[7] ^ g2_q[8] ^ g2_q[9]};
      end
    end
  end

  `BUL_ASSERT_KNOWN(ChipKnown, chip_o, clk_i, rst_ni)

endmodule
