// C/N0 estimator step

module bul_loop_cn0
  import bul_pkg::*;
#(
    parameter int unsigned PowerW = 54
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    // Dump and its mode
    input  logic               locked_i,
    input  logic               partial_i,
    input  logic  [       4:0] length_i,
    input  corr_t              prompt_i,
    // Estimator state of the channel
    input  logic  [PowerW-1:0] power_i_i,
    input  logic  [PowerW-1:0] power_q_i,
    input  logic  [       6:0] count_i,
    input  logic  [       4:0] count_length_i,
    input  logic  [      15:0] cn0_i,
    output logic               done_o,
    output logic  [PowerW-1:0] power_i_o,
    output logic  [PowerW-1:0] power_q_o,
    output logic  [       6:0] count_o,
    output logic  [       4:0] count_length_o,
    output logic  [      15:0] cn0_o,
    output logic               published_o
);

  `include "bul_assert.svh"

  localparam int unsigned HalfW = 12;
  localparam int unsigned MantW = 16;
  localparam int unsigned LogW = 14;
  localparam int unsigned LeadW = 6;
  localparam int unsigned FracBits = 8;
  localparam int unsigned ForgetShift = 7;
  localparam int unsigned PowerLowW = PowerW / 2;
  localparam int unsigned PowerHighW = PowerW - PowerLowW;
  localparam logic [6:0] PublishCount = 7'd64;
  localparam logic signed [17:0] LogScale = 18'sd19266;
  localparam logic signed [31:0] ScaleRound = 32'sd8192;
  localparam logic signed [31:0] Cn0Offset = 32'sd2699;
  localparam logic [15:0] Cn0Max = 16'hffff;

  typedef enum logic [4:0] {
    StIdle,
    StSquareHigh,
    StSquareCross,
    StSquareLow,
    StSquareLast,
    StForget,
    StAccumulate,
    StDifference,
    StLogStart,
    StLogSquare,
    StLogNext,
    StScale,
    StClamp,
    StFinish
  } state_e;

  state_e state_q;
  logic done_q;
  logic component_q;
  logic [1:0] log_index_q;
  logic [3:0] log_step_q;
  logic [PowerW-1:0] power_i_q;
  logic [PowerW-1:0] power_q_q;
  logic [PowerW-1:0] square_q;
  logic [6:0] count_q;
  logic [4:0] count_length_q;
  logic [15:0] cn0_q;
  logic published_q;
  logic [PowerW-1:0] difference_q;
  logic [MantW-1:0] mantissa_q;
  logic [LeadW-1:0] lead_q;
  logic [FracBits-1:0] fraction_q;
  logic signed [LogW+1:0] log_sum_q;
  logic signed [16:0] mul_a_q;
  logic signed [17:0] mul_b_q;
  logic signed [31:0] product;
  logic signed [31:0] product_q;
  logic settle_q;
  logic carry_q;

  // Half-word adds of the forget and accumulate steps
  logic [PowerW-1:0] power_sel;
  logic [PowerW-1:0] addend;
  logic carry_in;
  logic [PowerLowW:0] low_sum;
  logic [PowerHighW-1:0] high_sum;

  // Magnitudes of the prompt
  logic [CorrW-1:0] magnitude;
  logic [PowerW-1:0] log_operand;
  logic [LeadW-1:0] lead;
  // The bits above the leading one are zero after the shift
  // verilator lint_off UNUSEDSIGNAL
  logic [PowerW-1:0] shifted;
  // verilator lint_on UNUSEDSIGNAL
  logic [MantW-1:0] normalized;
  logic [16:0] mantissa_next;
  logic signed [31:0] scaled;

  function automatic logic [CorrW-1:0] abs_value(logic signed [CorrW-1:0] value);
    return value[CorrW-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  assign magnitude = component_q ? abs_value(prompt_i.q) : abs_value(prompt_i.i);

  // Share one 17 x 18 signed multiplier. Its product is registered, so a
  // state that uses it waits one clock after the operands were loaded.
  assign product = 32'(mul_a_q * mul_b_q);

  // Subtract the forget term or add the square, low half first
  assign power_sel = component_q ? power_q_q : power_i_q;
  assign addend = (state_q == StForget) ? ~(power_sel >> ForgetShift) : square_q;
  assign carry_in = settle_q ? carry_q : (state_q == StForget);
  assign low_sum = {1'b0, power_sel[PowerLowW-1:0]} + {1'b0, addend[PowerLowW-1:0]} +
      (PowerLowW + 1)'(carry_in);
  assign high_sum = power_sel[PowerW-1:PowerLowW] + addend[PowerW-1:PowerLowW] +
      PowerHighW'(carry_in);

  // Pick the operand of the next logarithm
  always_comb begin
    case (log_index_q)
      2'd0: log_operand = difference_q;
      2'd1: log_operand = power_q_q;
      default: log_operand = PowerW'(count_length_q);
    endcase
  end

  // Find the leading one and bring it to bit 15
  always_comb begin
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < PowerW; bit_index++) begin
      if (log_operand[bit_index]) begin
        lead = LeadW'(bit_index);
      end
    end
    if (lead >= LeadW'(MantW - 1)) begin
      shifted = log_operand >> (lead - LeadW'(MantW - 1));
    end else begin
      shifted = log_operand << (LeadW'(MantW - 1) - lead);
    end
    normalized = shifted[MantW-1:0];
  end

  // One squaring step of the fraction
  assign mantissa_next = product_q[31:15];
  assign scaled = (product_q + ScaleRound) >>> 14;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      done_q <= 1'b0;
      component_q <= 1'b0;
      log_index_q <= '0;
      log_step_q <= '0;
      power_i_q <= '0;
      power_q_q <= '0;
      square_q <= '0;
      count_q <= '0;
      count_length_q <= '0;
      cn0_q <= '0;
      published_q <= 1'b0;
      difference_q <= '0;
      mantissa_q <= '0;
      lead_q <= '0;
      fraction_q <= '0;
      log_sum_q <= '0;
      mul_a_q <= '0;
      mul_b_q <= '0;
      product_q <= '0;
      settle_q <= 1'b0;
      carry_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      product_q <= product;
      unique case (state_q)
        // Sort the dump, restart the average on a new length
        StIdle: begin
          if (start_i) begin
            power_i_q <= power_i_i;
            power_q_q <= power_q_i;
            count_q <= count_i;
            count_length_q <= count_length_i;
            cn0_q <= cn0_i;
            published_q <= 1'b0;
            component_q <= 1'b0;
            if (!locked_i) begin
              power_i_q <= '0;
              power_q_q <= '0;
              count_q <= '0;
              count_length_q <= '0;
              cn0_q <= '0;
              state_q <= StFinish;
            end else if (partial_i) begin
              state_q <= StFinish;
            end else begin
              if (length_i != count_length_i) begin
                power_i_q <= '0;
                power_q_q <= '0;
                count_q <= '0;
                count_length_q <= length_i;
              end
              state_q <= StSquareHigh;
            end
          end
        end

        // Square a 24-bit magnitude from its two 12-bit halves
        StSquareHigh: begin
          mul_a_q <= $signed({5'b0, magnitude[CorrW-1:HalfW]});
          mul_b_q <= $signed({6'b0, magnitude[CorrW-1:HalfW]});
          state_q <= StSquareCross;
        end
        StSquareCross: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else begin
            settle_q <= 1'b0;
            square_q <= PowerW'(product_q[31:0]) << (2 * HalfW);
            mul_b_q  <= $signed({6'b0, magnitude[HalfW-1:0]});
            state_q  <= StSquareLow;
          end
        end
        StSquareLow: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else begin
            settle_q <= 1'b0;
            square_q <= square_q + (PowerW'(product_q[31:0]) << (HalfW + 1));
            mul_a_q  <= $signed({5'b0, magnitude[HalfW-1:0]});
            state_q  <= StSquareLast;
          end
        end
        StSquareLast: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else begin
            settle_q <= 1'b0;
            square_q <= square_q + PowerW'(product_q[31:0]);
            state_q  <= StForget;
          end
        end

        // Forget one part in 128 and add the square, one half-word add per
        // clock. The high half of the forget term reads only bits above the
        // low half, so writing the low half first does not change it.
        StForget, StAccumulate: begin
          settle_q <= !settle_q;
          if (!settle_q) begin
            carry_q <= low_sum[PowerLowW];
            if (component_q) begin
              power_q_q[PowerLowW-1:0] <= low_sum[PowerLowW-1:0];
            end else begin
              power_i_q[PowerLowW-1:0] <= low_sum[PowerLowW-1:0];
            end
          end else begin
            if (component_q) begin
              power_q_q[PowerW-1:PowerLowW] <= high_sum;
            end else begin
              power_i_q[PowerW-1:PowerLowW] <= high_sum;
            end
            if (state_q == StForget) begin
              state_q <= StAccumulate;
            end else if (component_q) begin
              count_q <= (count_q >= PublishCount) ? PublishCount : count_q + 7'd1;
              state_q <= StDifference;
            end else begin
              component_q <= 1'b1;
              state_q <= StSquareHigh;
            end
          end
        end

        // Publish once 64 dumps of this length are counted
        StDifference: begin
          difference_q <= power_i_q - power_q_q;
          log_index_q <= '0;
          log_sum_q <= '0;
          if (count_q < PublishCount) begin
            state_q <= StFinish;
          end else begin
            published_q <= 1'b1;
            if (power_i_q <= power_q_q) begin
              cn0_q   <= '0;
              state_q <= StFinish;
            end else if (power_q_q == '0) begin
              cn0_q   <= Cn0Max;
              state_q <= StFinish;
            end else begin
              state_q <= StLogStart;
            end
          end
        end

        // Logarithm by leading one and repeated squaring
        StLogStart: begin
          lead_q <= lead;
          mantissa_q <= normalized;
          mul_a_q <= $signed({1'b0, normalized});
          mul_b_q <= $signed({2'b0, normalized});
          fraction_q <= '0;
          log_step_q <= '0;
          state_q <= StLogSquare;
        end
        StLogSquare: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else begin
            settle_q <= 1'b0;
            if (mantissa_next[MantW]) begin
              mantissa_q <= mantissa_next[MantW:1];
              fraction_q <= {fraction_q[FracBits-2:0], 1'b1};
            end else begin
              mantissa_q <= mantissa_next[MantW-1:0];
              fraction_q <= {fraction_q[FracBits-2:0], 1'b0};
            end
            log_step_q <= log_step_q + 4'd1;
            state_q <= StLogNext;
          end
        end
        StLogNext: begin
          if (log_step_q == 4'(FracBits)) begin
            log_sum_q <= (log_index_q == 2'd0) ? log_sum_q + $signed(
                {2'b0, lead_q, fraction_q}
            ) : log_sum_q - $signed(
                {2'b0, lead_q, fraction_q}
            );
            log_index_q <= log_index_q + 2'd1;
            state_q <= (log_index_q == 2'd2) ? StScale : StLogStart;
          end else begin
            mul_a_q <= $signed({1'b0, mantissa_q});
            mul_b_q <= $signed({2'b0, mantissa_q});
            state_q <= StLogSquare;
          end
        end

        // Turn the base-2 logarithm into 0.01 dB-Hz
        StScale: begin
          mul_a_q <= 17'(log_sum_q);
          mul_b_q <= LogScale;
          state_q <= StClamp;
        end
        StClamp: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else begin
            settle_q <= 1'b0;
            if (scaled + Cn0Offset < 0) begin
              cn0_q <= '0;
            end else if (scaled + Cn0Offset > 32'(Cn0Max)) begin
              cn0_q <= Cn0Max;
            end else begin
              cn0_q <= 16'(scaled + Cn0Offset);
            end
            state_q <= StFinish;
          end
        end

        StFinish: begin
          done_q  <= 1'b1;
          state_q <= StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign done_o = done_q;
  assign power_i_o = power_i_q;
  assign power_q_o = power_q_q;
  assign count_o = count_q;
  assign count_length_o = count_length_q;
  assign cn0_o = cn0_q;
  assign published_o = published_q;

  `BUL_ASSERT(Cn0StartIdle, start_i |-> state_q == StIdle, clk_i, rst_ni)
  `BUL_ASSERT(Cn0LogOperandNonZero, state_q == StLogStart |-> log_operand != '0, clk_i, rst_ni)
  `BUL_ASSERT(Cn0MantissaRange, state_q == StLogSquare |-> mantissa_q[MantW-1], clk_i, rst_ni)

endmodule
