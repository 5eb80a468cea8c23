// AGC histograms and gain loop

`include "bul_assert.svh"

module bul_dfe_agc
  import bul_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                enable_i,
    input  logic                                hold_i,
    input  logic [          5:0]                manual_gain_i,
    input  logic [AgcCountW-1:0]                window_i,
    input  logic [         15:0]                target_i,
    input  logic [          5:0]                gain_min_i,
    input  logic [          5:0]                gain_max_i,
    input  logic [          3:0]                step_i,
    input  logic                                valid_i,
    input  logic [          2:0]                code_i,
    output logic [          5:0]                gain_o,
    output logic [         15:0]                window_count_o,
    output logic [ AgcCodes-1:0][AgcCountW-1:0] histogram_o
);

  localparam int unsigned TargetW = 16;
  localparam int unsigned Parts = 4;
  localparam int unsigned PartW = AgcCountW / Parts;
  localparam int unsigned PartialW = TargetW + PartW;
  localparam int unsigned LargeW = AgcCountW + 1;
  localparam int unsigned ProductW = TargetW + AgcCountW;
  localparam int unsigned DistanceW = ProductW + 2;
  localparam int unsigned GainW = 6;
  localparam int unsigned WideGainW = GainW + 2;
  localparam int unsigned LargeCodeNegative = 7;
  localparam int unsigned LargeCodePositive = 3;

  // Count the codes of the running window. Whether the next counted sample
  // ends the window is known ahead, and the running counts are cleared in the
  // clock after the copy, which keeps the copy strobe short.
  logic [AgcCodes-1:0][AgcCountW-1:0] running_q;
  logic [AgcCodes-1:0][AgcCountW-1:0] running_next;
  logic [AgcCountW:0] fill_q;  // samples of the window with the next one
  logic last_q;
  logic complete;
  logic complete_q;
  logic [AgcCountW-1:0] samples_q;

  assign complete = valid_i && last_q;

  always_comb begin
    running_next = running_q;
    running_next[code_i] = running_q[code_i] + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b0;
    end else begin
      last_q <= fill_q >= (AgcCountW + 1)'(window_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
      fill_q <= (AgcCountW + 1)'(1);
      complete_q <= 1'b0;
      samples_q <= '0;
      histogram_o <= '0;
      window_count_o <= '0;
    end else begin
      complete_q <= complete;
      if (complete_q) begin
        running_q <= '0;
        fill_q <= (AgcCountW + 1)'(1);
      end else if (valid_i) begin
        running_q[code_i] <= running_next[code_i];
        fill_q <= fill_q + 1'b1;
      end
      if (complete) begin
        histogram_o <= running_next;
        samples_q <= AgcCountW'(fill_q);
        window_count_o <= window_count_o + 16'd1;
      end
    end
  end

  // Count the large codes, multiply the target by the window in four parts.
  // The parts run every clock, as the window length holds between windows.
  logic large_valid_q;
  logic [LargeW-1:0] large_q;
  logic [PartialW-1:0] target_part_q[Parts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      large_valid_q <= 1'b0;
      large_q <= '0;
      for (int unsigned part = 0; part < Parts; part++) begin
        target_part_q[part] <= '0;
      end
    end else begin
      large_valid_q <= complete_q;
      if (complete_q) begin
        large_q <= LargeW'(histogram_o[LargeCodePositive]) +
            LargeW'(histogram_o[LargeCodeNegative]);
      end
      for (int unsigned part = 0; part < Parts; part++) begin
        target_part_q[part] <= PartialW'(target_i) * PartialW'(samples_q[part*PartW+:PartW]);
      end
    end
  end

  logic [ProductW-1:0] target_sum;

  always_comb begin
    target_sum = '0;
    for (int unsigned part = 0; part < Parts; part++) begin
      target_sum = target_sum + (ProductW'(target_part_q[part]) << (part * PartW));
    end
  end

  // Scale both sides to 2^16
  logic scaled_valid_q;
  logic [ProductW:0] measured_q;
  logic [ProductW-1:0] target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_valid_q <= 1'b0;
      measured_q <= '0;
      target_q <= '0;
    end else begin
      scaled_valid_q <= large_valid_q;
      if (large_valid_q) begin
        measured_q <= {large_q, 16'h0000};
        target_q   <= target_sum;
      end
    end
  end

  // Take the difference
  logic error_valid_q;
  logic signed [DistanceW-1:0] error_q;
  logic [ProductW-1:0] band_q;
  logic [ProductW-1:0] half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_q <= '0;
      band_q <= '0;
      half_q <= '0;
    end else begin
      error_valid_q <= scaled_valid_q;
      if (scaled_valid_q) begin
        error_q <= signed'(DistanceW'(measured_q)) - signed'(DistanceW'(target_q));
        band_q  <= target_q >> 3;
        half_q  <= target_q >> 1;
      end
    end
  end

  // Choose the step and its direction
  logic step_valid_q;
  logic [3:0] step_q;
  logic lower_q;
  logic [DistanceW-1:0] distance;

  assign distance = error_q[DistanceW-1] ? DistanceW'(-error_q) : DistanceW'(error_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_q <= '0;
      lower_q <= 1'b0;
    end else begin
      step_valid_q <= error_valid_q;
      if (error_valid_q) begin
        lower_q <= error_q > 0;
        if (distance <= DistanceW'(band_q)) begin
          step_q <= '0;
        end else if (distance <= DistanceW'(half_q)) begin
          step_q <= (step_i != '0) ? 4'd1 : 4'd0;
        end else begin
          step_q <= step_i;
        end
      end
    end
  end

  // Move the gain within its limits, or follow the manual gain
  logic signed [WideGainW-1:0] moved;
  logic signed [WideGainW-1:0] limited;

  always_comb begin
    moved = lower_q ? signed'(WideGainW'(gain_o)) - signed'(WideGainW'(step_q)) :
        signed'(WideGainW'(gain_o)) + signed'(WideGainW'(step_q));
    limited = moved;
    if (limited < signed'(WideGainW'(gain_min_i))) begin
      limited = signed'(WideGainW'(gain_min_i));
    end
    if (limited > signed'(WideGainW'(gain_max_i))) begin
      limited = signed'(WideGainW'(gain_max_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_o <= '0;
    end else if (!enable_i) begin
      gain_o <= manual_gain_i;
    end else if (step_valid_q && !hold_i) begin
      gain_o <= GainW'(limited);
    end
  end

  // Check the window bookkeeping
  `BUL_ASSERT(LimitedInRange, step_valid_q |-> (limited >= 0 && limited < 64), clk_i, rst_ni)
  logic [AgcCountW+2:0] histogram_total;

  always_comb begin
    histogram_total = '0;
    for (int unsigned code = 0; code < AgcCodes; code++) begin
      histogram_total = histogram_total + (AgcCountW + 3)'(histogram_o[code]);
    end
  end

  `BUL_ASSERT(HistogramTotal, complete_q |-> histogram_total == (AgcCountW + 3)'(samples_q), clk_i,
              rst_ni)
  `BUL_ASSERT(WindowSpacing, complete |=> !complete, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(GainKnown, gain_o, clk_i, rst_ni)

endmodule
