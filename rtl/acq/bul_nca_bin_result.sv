// NCA bin results and pass floor

module bul_nca_bin_result
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // every sample power of the pass, for the floor
    input logic            power_valid_i,
    input logic [NcaW-1:0] power_i,

    // final values of a last-block frame
    input logic                value_valid_i,
    input logic [    NcaW-1:0] value_i,
    input logic [   CellW-1:0] value_cell_i,
    input logic                frame_end_i,
    input logic [BinSlotW-1:0] frame_bin_i,
    input logic                pass_saturated_i,
    input logic                frame_pass_last_i,
    input logic [        15:0] threshold_factor_i,

    // results of the pass
    output logic            result_valid_o,
    input  logic            result_ready_i,
    output nca_bin_result_t result_o,
    output logic            pass_done_o,
    output logic            busy_o
);

  `include "bul_assert.svh"

  localparam int unsigned NumPeaks = 4;
  localparam int unsigned MaxBins = 32;
  localparam int unsigned EntryPtrW = $clog2(MaxBins);
  localparam int unsigned BinsW = EntryPtrW + 2;
  localparam int unsigned TotalW = 48;
  localparam int unsigned MeanW = NcaW + EntryPtrW;
  localparam int unsigned ReciprocalW = 35;
  localparam int unsigned ReciprocalShift = 34;
  localparam int unsigned SliceW = 16;
  localparam int unsigned ProductW = 64;
  localparam int unsigned FloorPipeDepth = 7;

  typedef struct packed {
    logic [BinSlotW-1:0]  bin;
    peak_t [NumPeaks-1:0] peaks;
  } entry_t;

  // Running pass sum and peak list
  logic power_valid_q;
  logic [NcaW-1:0] power_q;
  logic pass_end_q;
  logic [TotalW-1:0] total_q;
  logic [TotalW-1:0] total_next;
  peak_t [NumPeaks-1:0] peaks_q;
  peak_t [NumPeaks-1:0] peaks_next;
  logic [NumPeaks-1:0] greater;

  // Finished bin
  logic finish_valid_q;
  entry_t finish_entry_q;
  logic finish_pass_last_q;
  logic finish_saturated_q;
  logic [15:0] finish_factor_q;

  // Result store and pass sum
  entry_t [MaxBins-1:0] store_q;
  logic [EntryPtrW-1:0] write_ptr_q;
  logic [TotalW-CellW-1:0] pass_mean_q;
  logic [BinsW-1:0] pass_bins_q;
  logic [EntryPtrW-1:0] pass_last_entry_q;
  logic pass_saturated_q;
  logic [15:0] pass_factor_q;

  // Floor pipeline, stage 0 holds the completed pass sum
  logic [FloorPipeDepth-1:0] floor_stage_q;
  logic [MeanW-1:0] mean_limit;
  logic [MeanW-1:0] mean_q;
  logic [ReciprocalW-1:0] reciprocal;
  logic [ReciprocalW-1:0] reciprocal_q;
  logic [1:0][2:0][2*SliceW-1:0] partial_q;
  logic [2:0][ProductW-1:0] pair_sum_q;
  logic [ProductW-1:0] low_sum_q;
  logic [ProductW-1:0] high_sum_q;
  logic [ProductW-1:0] product_sum;
  logic [NcaW-1:0] floor_q;
  logic [31:0] threshold_low_q;
  logic [23:0] threshold_high_q;
  logic [NcaW-1:0] floor_hold_q;
  logic [39:0] threshold_full;

  // Drain
  logic draining_q;
  logic [EntryPtrW-1:0] read_ptr_q;
  logic [EntryPtrW-1:0] last_entry_q;
  logic out_valid_q;
  entry_t out_entry_q;
  logic [31:0] out_floor_q;
  logic [31:0] out_threshold_q;
  logic out_saturated_q;
  logic pass_done_q;
  logic result_pop;
  logic drain_start;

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
    total_next = total_q + (power_valid_q ? TotalW'(power_q) : '0);
  end

  // Track the frame and the pass. The pass sum adds each power one clock after
  // it arrives, to keep the 48-bit adder off the input path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= 1'b0;
      pass_end_q <= 1'b0;
      total_q <= '0;
      peaks_q <= '0;
      finish_valid_q <= 1'b0;
    end else if (clear_i) begin
      power_valid_q <= 1'b0;
      pass_end_q <= 1'b0;
      total_q <= '0;
      peaks_q <= '0;
      finish_valid_q <= 1'b0;
    end else begin
      power_valid_q <= power_valid_i;
      pass_end_q <= frame_end_i && frame_pass_last_i;
      finish_valid_q <= frame_end_i;
      total_q <= pass_end_q ? '0 : total_next;
      peaks_q <= frame_end_i ? '0 : peaks_next;
    end
  end

  always_ff @(posedge clk_i) begin
    power_q <= power_i;
    if (pass_end_q) begin
      pass_mean_q <= total_next[TotalW-1:CellW];
    end
    if (frame_end_i) begin
      finish_entry_q.bin <= frame_bin_i;
      finish_entry_q.peaks <= peaks_next;
      finish_saturated_q <= pass_saturated_i;
      finish_pass_last_q <= frame_pass_last_i;
      finish_factor_q <= threshold_factor_i;
    end
  end

  // Store the bin
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q   <= '0;
      floor_stage_q <= '0;
    end else if (clear_i) begin
      write_ptr_q   <= '0;
      floor_stage_q <= '0;
    end else begin
      floor_stage_q <= {floor_stage_q[FloorPipeDepth-2:0], finish_valid_q && finish_pass_last_q};
      if (finish_valid_q) begin
        write_ptr_q <= finish_pass_last_q ? '0 : write_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish_valid_q) begin
      store_q[write_ptr_q] <= finish_entry_q;
    end
    if (finish_valid_q && finish_pass_last_q) begin
      pass_bins_q <= BinsW'(write_ptr_q) + 1'b1;
      pass_last_entry_q <= write_ptr_q;
      pass_factor_q <= finish_factor_q;
      pass_saturated_q <= finish_saturated_q;
    end
  end

  // Divide by the cells of the pass: shift by the 2,048 cells of a bin, limit
  // the mean below 2^24 per bin, then multiply by the reciprocal of the bin count
  assign mean_limit = MeanW'(((MeanW + 1)'(pass_bins_q) << NcaW) - 1'b1);

  bul_nca_reciprocal u_reciprocal (
      .bins_i      (pass_bins_q),
      .reciprocal_o(reciprocal)
  );

  always_ff @(posedge clk_i) begin
    if (floor_stage_q[0]) begin
      mean_q <= (pass_mean_q > (TotalW - CellW)'(mean_limit)) ? mean_limit : MeanW'(pass_mean_q);
      reciprocal_q <= reciprocal;
    end
  end

  // Form the six slice products
  always_ff @(posedge clk_i) begin
    if (floor_stage_q[1]) begin
      for (int m = 0; m < 2; m++) begin
        for (int r = 0; r < 3; r++) begin
          partial_q[m][r] <= (2 * SliceW)'(SliceW'(mean_q >> (m * SliceW)) *
                                           SliceW'(reciprocal_q >> (r * SliceW)));
        end
      end
    end
  end

  // Add the products in two steps
  always_ff @(posedge clk_i) begin
    if (floor_stage_q[2]) begin
      pair_sum_q[0] <= ProductW'(partial_q[0][0]) + (ProductW'(partial_q[0][1]) << SliceW);
      pair_sum_q[1] <= (ProductW'(partial_q[1][0]) << SliceW) +
          (ProductW'(partial_q[0][2]) << (2 * SliceW));
      pair_sum_q[2] <= (ProductW'(partial_q[1][1]) << (2 * SliceW)) +
          (ProductW'(partial_q[1][2]) << (3 * SliceW));
    end
  end

  always_ff @(posedge clk_i) begin
    if (floor_stage_q[3]) begin
      low_sum_q  <= pair_sum_q[0] + pair_sum_q[1];
      high_sum_q <= pair_sum_q[2];
    end
  end

  assign product_sum = low_sum_q + high_sum_q;

  always_ff @(posedge clk_i) begin
    if (floor_stage_q[4]) begin
      floor_q <= NcaW'(product_sum >> ReciprocalShift);
    end
  end

  // Multiply the floor by the factor in two halves
  always_ff @(posedge clk_i) begin
    if (floor_stage_q[5]) begin
      threshold_low_q <= floor_q[15:0] * pass_factor_q;
      threshold_high_q <= floor_q[23:16] * pass_factor_q;
      floor_hold_q <= floor_q;
    end
  end

  assign threshold_full = {threshold_high_q, 16'h0000} + {8'h00, threshold_low_q};

  // Offer the stored results of the pass in arrival order
  assign drain_start = floor_stage_q[6];
  assign result_pop = out_valid_q && result_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q   <= 1'b0;
      read_ptr_q   <= '0;
      last_entry_q <= '0;
      out_valid_q  <= 1'b0;
      pass_done_q  <= 1'b0;
    end else if (clear_i) begin
      draining_q   <= 1'b0;
      read_ptr_q   <= '0;
      last_entry_q <= '0;
      out_valid_q  <= 1'b0;
      pass_done_q  <= 1'b0;
    end else begin
      pass_done_q <= 1'b0;
      if (drain_start) begin
        draining_q   <= 1'b1;
        read_ptr_q   <= '0;
        last_entry_q <= pass_last_entry_q;
        out_valid_q  <= 1'b1;
      end else if (result_pop) begin
        if (read_ptr_q == last_entry_q) begin
          draining_q  <= 1'b0;
          out_valid_q <= 1'b0;
          pass_done_q <= 1'b1;
        end else begin
          read_ptr_q <= read_ptr_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_start) begin
      out_entry_q <= store_q[0];
      out_floor_q <= 32'(floor_hold_q);
      out_threshold_q <= 32'(threshold_full >> 8);
      out_saturated_q <= pass_saturated_q;
    end else if (result_pop && read_ptr_q != last_entry_q) begin
      out_entry_q <= store_q[read_ptr_q+1'b1];
    end
  end

  assign result_valid_o = out_valid_q;
  assign result_o.bin_slot = out_entry_q.bin;
  assign result_o.floor = out_floor_q;
  assign result_o.threshold = out_threshold_q;
  assign result_o.peaks = out_entry_q.peaks;
  assign result_o.saturated = out_saturated_q;
  assign pass_done_o = pass_done_q;
  assign busy_o = finish_valid_q || floor_stage_q != '0 || draining_q || pass_done_q;

  `BUL_ASSERT(TotalNoOverflow, !(power_valid_q && total_next < total_q), clk_i, rst_ni)
  `BUL_ASSERT(
      PeaksSorted,
      peaks_q[0].power >= peaks_q[1].power && peaks_q[1].power >= peaks_q[2].power && peaks_q[2].power >= peaks_q[3].power,
      clk_i, rst_ni)
  `BUL_ASSERT(StoreNotOverwritten, !(finish_valid_q && (draining_q || floor_stage_q != '0)), clk_i,
              rst_ni)
  `BUL_ASSERT(StoreNoWrap, !(finish_valid_q && !finish_pass_last_q && write_ptr_q == '1), clk_i,
              rst_ni)
  `BUL_ASSERT(FloorFitsPower,
              !floor_stage_q[4] || (product_sum >> ReciprocalShift) <= ProductW'({NcaW{1'b1}}),
              clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ResultValidKnown, result_valid_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(PassDoneKnown, pass_done_o, clk_i, rst_ni)
  `BUL_ASSERT(
      ResultStable, result_valid_o && !result_ready_i && !clear_i |=> result_valid_o && $stable
                    (result_o), clk_i, rst_ni)

endmodule
