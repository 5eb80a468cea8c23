// NCA bin results and pass floor

module bul_nca_bin_result
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // pass opened in a result set
    input logic open_i,
    input logic open_set_i,

    // every sample power of the pass, for the floor
    input logic            power_valid_i,
    input logic            power_set_i,
    input logic [NcaW-1:0] power_i,

    // final values of a last-block frame
    input logic                        value_valid_i,
    input logic         [    NcaW-1:0] value_i,
    input logic         [   CellW-1:0] value_cell_i,
    input logic                        frame_end_i,
    input logic         [BinSlotW-1:0] frame_bin_i,
    input logic                        frame_set_i,
    input logic         [  BinSlotW:0] pass_bins_i,
    input logic                        pass_saturated_i,
    input logic                        frame_pass_last_i,
    input logic         [        15:0] threshold_factor_i,
    input power_scale_t                tag_scale_i,
    input logic         [    GenW-1:0] tag_generation_i,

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
  localparam int unsigned NumSets = 2;
  localparam int unsigned CountW = EntryPtrW + 1;

  typedef struct packed {
    logic [BinSlotW-1:0]  bin;
    peak_t [NumPeaks-1:0] peaks;
    logic                 set;
    logic                 pass_last;
  } entry_t;

  // Running pass sums and peak list
  logic power_valid_q;
  logic power_set_q;
  logic [NcaW-1:0] power_q;
  logic pass_end_q;
  logic pass_end_set_q;
  logic [NumSets-1:0][TotalW-1:0] total_q;
  logic [NumSets-1:0][TotalW-1:0] total_next;
  peak_t [NumPeaks-1:0] peaks_q;
  peak_t [NumPeaks-1:0] peaks_next;
  logic [NumPeaks-1:0] greater;

  // Finished bin
  logic finish_valid_q;
  entry_t finish_entry_q;
  logic finish_saturated_q;
  logic [15:0] finish_factor_q;
  logic [BinsW-1:0] finish_bins_q;
  power_scale_t finish_scale_q;
  logic [GenW-1:0] finish_generation_q;

  // Result store, shared by the sets in arrival order
  entry_t [MaxBins-1:0] store_q;
  logic [EntryPtrW-1:0] write_ptr_q;
  logic [EntryPtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;

  // Pass being formed
  logic [TotalW-CellW-1:0] pass_mean_q;
  logic [BinsW-1:0] pass_bins_q;
  logic [15:0] pass_factor_q;
  logic floor_set_q;

  // Formed results per set
  logic [NumSets-1:0] ready_q;
  logic [NumSets-1:0][NcaW-1:0] set_floor_q;
  logic [NumSets-1:0][31:0] set_threshold_q;
  logic [NumSets-1:0] set_saturated_q;
  power_scale_t [NumSets-1:0] set_scale_q;
  logic [NumSets-1:0][GenW-1:0] set_generation_q;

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
  logic out_valid_q;
  entry_t out_entry_q;
  logic [31:0] out_floor_q;
  logic [31:0] out_threshold_q;
  logic out_saturated_q;
  power_scale_t out_scale_q;
  logic [GenW-1:0] out_generation_q;
  logic pass_done_q;
  logic result_pop;
  logic floor_done;
  entry_t head_entry;
  logic head_load;
  logic store_push;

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
    for (int k = 0; k < NumSets; k++) begin
      total_next[k] = total_q[k] + ((power_valid_q && power_set_q == k[0]) ? TotalW'(power_q) : '0);
    end
  end

  // Track the frame and the pass. The pass sums add each power one clock after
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
      for (int k = 0; k < NumSets; k++) begin
        total_q[k] <= (open_i && open_set_i == k[0]) ? '0 : total_next[k];
      end
      peaks_q <= frame_end_i ? '0 : peaks_next;
    end
  end

  always_ff @(posedge clk_i) begin
    power_q <= power_i;
    power_set_q <= power_set_i;
    if (pass_end_q) begin
      pass_mean_q <= total_next[pass_end_set_q][TotalW-1:CellW];
    end
    if (frame_end_i) begin
      pass_end_set_q <= frame_set_i;
      finish_entry_q.bin <= frame_bin_i;
      finish_entry_q.peaks <= peaks_next;
      finish_entry_q.set <= frame_set_i;
      finish_entry_q.pass_last <= frame_pass_last_i;
      finish_saturated_q <= pass_saturated_i;
      finish_factor_q <= threshold_factor_i;
      finish_bins_q <= BinsW'(pass_bins_i);
      finish_scale_q <= tag_scale_i;
      finish_generation_q <= tag_generation_i;
    end
  end

  // Store the bin at the tail of the ring
  assign store_push = finish_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q   <= '0;
      floor_stage_q <= '0;
    end else if (clear_i) begin
      write_ptr_q   <= '0;
      floor_stage_q <= '0;
    end else begin
      floor_stage_q <= {
        floor_stage_q[FloorPipeDepth-2:0], finish_valid_q && finish_entry_q.pass_last
      };
      if (store_push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_push) begin
      store_q[write_ptr_q] <= finish_entry_q;
    end
    if (finish_valid_q && finish_entry_q.pass_last) begin
      pass_bins_q   <= finish_bins_q;
      pass_factor_q <= finish_factor_q;
      floor_set_q   <= finish_entry_q.set;
    end
  end

  // Keep the flags and tag of a finished pass in its set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_saturated_q  <= '0;
      set_scale_q      <= '0;
      set_generation_q <= '0;
    end else if (finish_valid_q && finish_entry_q.pass_last) begin
      set_saturated_q[finish_entry_q.set]  <= finish_saturated_q;
      set_scale_q[finish_entry_q.set]      <= finish_scale_q;
      set_generation_q[finish_entry_q.set] <= finish_generation_q;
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

  // Hold the floor and threshold of a formed pass in its set
  assign floor_done = floor_stage_q[6];

  always_ff @(posedge clk_i) begin
    if (floor_done) begin
      set_floor_q[floor_set_q] <= floor_hold_q;
      set_threshold_q[floor_set_q] <= 32'(threshold_full >> 8);
    end
  end

  // Offer the stored results in arrival order, each once its pass is formed
  assign result_pop = out_valid_q && result_ready_i;
  assign head_entry = store_q[read_ptr_q];
  assign head_load  = count_q != '0 && ready_q[head_entry.set] && (!out_valid_q || result_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      count_q     <= '0;
      ready_q     <= '0;
      out_valid_q <= 1'b0;
      pass_done_q <= 1'b0;
    end else if (clear_i) begin
      read_ptr_q  <= '0;
      count_q     <= '0;
      ready_q     <= '0;
      out_valid_q <= 1'b0;
      pass_done_q <= 1'b0;
    end else begin
      count_q <= count_q + CountW'(store_push) - CountW'(head_load);
      if (head_load) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end

      // Close the set with the last result of its pass
      pass_done_q <= result_pop && out_entry_q.pass_last;
      for (int k = 0; k < NumSets; k++) begin
        if (floor_done && floor_set_q == k[0]) begin
          ready_q[k] <= 1'b1;
        end else if (result_pop && out_entry_q.pass_last && out_entry_q.set == k[0]) begin
          ready_q[k] <= 1'b0;
        end
      end
      if (head_load) begin
        out_valid_q <= 1'b1;
      end else if (result_pop) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      out_entry_q <= head_entry;
      out_floor_q <= 32'(set_floor_q[head_entry.set]);
      out_threshold_q <= set_threshold_q[head_entry.set];
      out_saturated_q <= set_saturated_q[head_entry.set];
      out_scale_q <= set_scale_q[head_entry.set];
      out_generation_q <= set_generation_q[head_entry.set];
    end
  end

  assign result_valid_o = out_valid_q;
  assign result_o.bin_slot = out_entry_q.bin;
  assign result_o.floor = out_floor_q;
  assign result_o.threshold = out_threshold_q;
  assign result_o.peaks = out_entry_q.peaks;
  assign result_o.saturated = out_saturated_q;
  assign result_o.power_scale = out_scale_q;
  assign result_o.generation = out_generation_q;
  assign pass_done_o = pass_done_q;
  assign busy_o = finish_valid_q || floor_stage_q != '0 || count_q != '0 || out_valid_q ||
      pass_done_q;

  `BUL_ASSERT(TotalNoOverflow, !(power_valid_q && total_next[power_set_q] < total_q[power_set_q]),
              clk_i, rst_ni)
  `BUL_ASSERT(
      PeaksSorted,
      peaks_q[0].power >= peaks_q[1].power && peaks_q[1].power >= peaks_q[2].power && peaks_q[2].power >= peaks_q[3].power,
      clk_i, rst_ni)
  `BUL_ASSERT(StoreNoOverflow, !(store_push && !head_load && count_q == CountW'(MaxBins)), clk_i,
              rst_ni)
  `BUL_ASSERT(FloorPipeFree, !(finish_valid_q && finish_entry_q.pass_last && floor_stage_q != '0),
              clk_i, rst_ni)
  `BUL_ASSERT(FormedSetFree, !(floor_done && ready_q[floor_set_q]), clk_i, rst_ni)
  `BUL_ASSERT(OpenSetDrained, !(open_i && ready_q[open_set_i]), clk_i, rst_ni)
  `BUL_ASSERT(FloorFitsPower,
              !floor_stage_q[4] || (product_sum >> ReciprocalShift) <= ProductW'({NcaW{1'b1}}),
              clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ResultValidKnown, result_valid_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(PassDoneKnown, pass_done_o, clk_i, rst_ni)
  `BUL_ASSERT(
      ResultStable, result_valid_o && !result_ready_i && !clear_i |=> result_valid_o && $stable
                    (result_o), clk_i, rst_ni)

endmodule
