// NCA bin result

module bul_nca_bin_result
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // final values of a last-block frame
    input logic                value_valid_i,
    input logic [    NcaW-1:0] value_i,
    input logic [   CellW-1:0] value_cell_i,
    input logic                frame_end_i,
    input logic [BinSlotW-1:0] frame_bin_i,
    input logic                frame_saturated_i,
    input logic                frame_pass_last_i,
    input logic [         3:0] cells_log2_i,
    input logic [        15:0] threshold_factor_i,

    // result
    output logic            result_valid_o,
    output nca_bin_result_t result_o,
    output logic            result_pass_last_o
);

  `include "bul_assert.svh"

  localparam int unsigned SumW = NcaW + CellW;
  localparam int unsigned NumPeaks = 4;

  // Running sum and peak list
  logic [SumW-1:0] sum_q;
  logic [SumW-1:0] sum_next;
  peak_t [NumPeaks-1:0] peaks_q;
  peak_t [NumPeaks-1:0] peaks_next;
  logic [NumPeaks-1:0] greater;

  // Finishing stages
  logic finish_valid_q;
  logic [SumW-1:0] finish_sum_q;
  peak_t [NumPeaks-1:0] finish_peaks_q;
  logic [BinSlotW-1:0] finish_bin_q;
  logic finish_saturated_q;
  logic finish_pass_last_q;
  logic [3:0] finish_cells_log2_q;
  logic [15:0] finish_factor_q;

  logic floor_valid_q;
  logic [NcaW-1:0] floor_q;
  peak_t [NumPeaks-1:0] floor_peaks_q;
  logic [BinSlotW-1:0] floor_bin_q;
  logic floor_saturated_q;
  logic floor_pass_last_q;
  logic [15:0] floor_factor_q;

  logic product_valid_q;
  logic [31:0] product_low_q;
  logic [23:0] product_high_q;
  logic [NcaW-1:0] product_floor_q;
  peak_t [NumPeaks-1:0] product_peaks_q;
  logic [BinSlotW-1:0] product_bin_q;
  logic product_saturated_q;
  logic product_pass_last_q;

  logic [39:0] threshold_full;

  // Insert the new value below every entry of equal power
  always_comb begin
    for (int i = 0; i < NumPeaks; i++) begin
      greater[i] = value_i > peaks_q[i].power;
    end
    for (int i = 0; i < NumPeaks; i++) begin
      if (!greater[i]) begin
        peaks_next[i] = peaks_q[i];
      end else if (i == 0 || !greater[i-1]) begin
        peaks_next[i].power = value_i;
        peaks_next[i].code_cell = value_cell_i;
      end else begin
        peaks_next[i] = peaks_q[i-1];
      end
    end
    if (!value_valid_i) begin
      peaks_next = peaks_q;
    end
    sum_next = sum_q + (value_valid_i ? SumW'(value_i) : '0);
  end

  // Track the frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      peaks_q <= '0;
      finish_valid_q <= 1'b0;
    end else if (clear_i) begin
      sum_q <= '0;
      peaks_q <= '0;
      finish_valid_q <= 1'b0;
    end else begin
      finish_valid_q <= frame_end_i;
      if (frame_end_i) begin
        sum_q   <= '0;
        peaks_q <= '0;
      end else begin
        sum_q   <= sum_next;
        peaks_q <= peaks_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_end_i) begin
      finish_sum_q <= sum_next;
      finish_peaks_q <= peaks_next;
      finish_bin_q <= frame_bin_i;
      finish_saturated_q <= frame_saturated_i;
      finish_pass_last_q <= frame_pass_last_i;
      finish_cells_log2_q <= cells_log2_i;
      finish_factor_q <= threshold_factor_i;
    end
  end

  // Shift the sum down to the mean
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_valid_q   <= 1'b0;
      product_valid_q <= 1'b0;
    end else if (clear_i) begin
      floor_valid_q   <= 1'b0;
      product_valid_q <= 1'b0;
    end else begin
      floor_valid_q   <= finish_valid_q;
      product_valid_q <= floor_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish_valid_q) begin
      floor_q <= NcaW'(finish_sum_q >> finish_cells_log2_q);
      floor_factor_q <= finish_factor_q;
      floor_peaks_q <= finish_peaks_q;
      floor_bin_q <= finish_bin_q;
      floor_saturated_q <= finish_saturated_q;
      floor_pass_last_q <= finish_pass_last_q;
    end
  end

  // Multiply by the factor in two halves
  always_ff @(posedge clk_i) begin
    if (floor_valid_q) begin
      product_low_q <= floor_q[15:0] * floor_factor_q;
      product_high_q <= floor_q[23:16] * floor_factor_q;
      product_floor_q <= floor_q;
      product_peaks_q <= floor_peaks_q;
      product_bin_q <= floor_bin_q;
      product_saturated_q <= floor_saturated_q;
      product_pass_last_q <= floor_pass_last_q;
    end
  end

  assign threshold_full = {product_high_q, 16'h0000} + {8'h00, product_low_q};

  // Form the result
  assign result_valid_o = product_valid_q;
  assign result_o.bin_slot = product_bin_q;
  assign result_o.floor = 32'(product_floor_q);
  assign result_o.threshold = 32'(threshold_full >> 8);
  assign result_o.peaks = product_peaks_q;
  assign result_o.saturated = product_saturated_q;
  assign result_pass_last_o = product_pass_last_q;

  `BUL_ASSERT(SumNoOverflow, !(value_valid_i && sum_next < sum_q), clk_i, rst_ni)
  `BUL_ASSERT(
      PeaksSorted,
      peaks_q[0].power >= peaks_q[1].power && peaks_q[1].power >= peaks_q[2].power && peaks_q[2].power >= peaks_q[3].power,
      clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ResultValidKnown, result_valid_o, clk_i, rst_ni)

endmodule
