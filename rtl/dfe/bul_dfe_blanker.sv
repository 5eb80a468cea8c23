// Pulse blanker

`include "bul_assert.svh"

module bul_dfe_blanker (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        enable_i,
    input  logic [15:0] threshold_i,
    input  logic [15:0] window_i,
    input  logic [15:0] hold_i,
    input  logic        valid_i,
    input  logic        large_i,
    output logic        blank_o,
    output logic [31:0] blanked_count_o
);

  localparam int unsigned MaxWindow = 64;
  localparam int unsigned HistoryW = MaxWindow - 1;
  localparam int unsigned GroupW = 8;
  localparam int unsigned Groups = (HistoryW + GroupW - 1) / GroupW;
  localparam int unsigned GroupCountW = $clog2(GroupW + 1);
  localparam int unsigned CountW = $clog2(MaxWindow + 1);
  localparam int unsigned WindowW = $clog2(MaxWindow + 1);

  // Keep the large flags of the previous samples, newest in bit 0
  logic [HistoryW-1:0] history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (valid_i) begin
      history_q <= {history_q[HistoryW-2:0], large_i};
    end
  end

  // Mask the history to the window less the current sample
  logic [WindowW-1:0] window;
  logic [Groups*GroupW-1:0] masked;

  always_comb begin
    if (window_i == '0) begin
      window = WindowW'(1);
    end else if (window_i > 16'(MaxWindow)) begin
      window = WindowW'(MaxWindow);
    end else begin
      window = WindowW'(window_i);
    end
    masked = '0;
    for (int unsigned bit_index = 0; bit_index < HistoryW; bit_index++) begin
      masked[bit_index] = history_q[bit_index] && (bit_index + 1 < int'(window));
    end
  end

  // Count the masked flags in two clocks between samples
  logic [GroupCountW-1:0] group_count_q[Groups];
  logic [CountW-1:0] previous_count_q;
  logic [CountW-1:0] group_sum;

  always_comb begin
    group_sum = '0;
    for (int unsigned group = 0; group < Groups; group++) begin
      group_sum = group_sum + CountW'(group_count_q[group]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        group_count_q[group] <= '0;
      end
      previous_count_q <= '0;
    end else begin
      for (int unsigned group = 0; group < Groups; group++) begin
        group_count_q[group] <= GroupCountW'($countones(masked[group*GroupW+:GroupW]));
      end
      previous_count_q <= group_sum;
    end
  end

  // Decide ahead for both values of the new flag, then declare a pulse and
  // stretch it by the hold count
  logic enable_q;
  logic detect_large_q;
  logic detect_small_q;
  logic detect;
  logic [15:0] hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      detect_large_q <= 1'b0;
      detect_small_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
      detect_large_q <= enable_i && (threshold_i != '0) &&
          (16'(previous_count_q) + 16'd1 >= threshold_i);
      detect_small_q <= enable_i && (threshold_i != '0) && (16'(previous_count_q) >= threshold_i);
    end
  end

  assign detect  = large_i ? detect_large_q : detect_small_q;
  assign blank_o = enable_q && (detect || hold_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      blanked_count_o <= '0;
    end else if (valid_i) begin
      if (!enable_q) begin
        hold_q <= '0;
      end else if (detect) begin
        hold_q <= hold_i;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 16'd1;
      end
      if (blank_o) begin
        blanked_count_o <= blanked_count_o + 32'd1;
      end
    end
  end

  // Check the sample spacing that the two-clock count needs
  logic [2:0] since_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_valid_q <= 3'd7;
    end else if (valid_i) begin
      since_valid_q <= '0;
    end else if (since_valid_q != 3'd7) begin
      since_valid_q <= since_valid_q + 3'd1;
    end
  end

  `BUL_ASSERT(CountSettled, valid_i |-> since_valid_q >= 3'd3, clk_i, rst_ni)
  `BUL_ASSERT(CountInWindow, valid_i |-> previous_count_q < CountW'(window), clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(BlankKnown, blank_o, clk_i, rst_ni)

endmodule
