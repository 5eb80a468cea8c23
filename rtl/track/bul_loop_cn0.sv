// C/N0 estimator step

module bul_loop_cn0
  import bul_pkg::*;
#(
    parameter int unsigned PowerW = 56
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    // Dump and its mode
    input  logic                     locked_i,
    input  logic                     partial_i,
    input  logic                     inside_i,
    input  logic        [       1:0] average_i,
    input  logic        [       4:0] length_i,
    input  corr_t                    prompt_i,
    // Estimator state of the channel
    input  logic signed [PowerW-1:0] signal_i,
    input  logic        [PowerW-1:0] power_i,
    input  corr_t                    previous_i,
    input  logic                     pair_i,
    input  logic        [       6:0] count_i,
    input  logic        [       4:0] count_length_i,
    input  logic        [      15:0] cn0_i,
    output logic                     done_o,
    output logic signed [PowerW-1:0] signal_o,
    output logic        [PowerW-1:0] power_o,
    output corr_t                    previous_o,
    output logic                     pair_o,
    output logic        [       6:0] count_o,
    output logic        [       4:0] count_length_o,
    output logic        [      15:0] cn0_o,
    output logic                     published_o
);

  `include "bul_assert.svh"

  localparam int unsigned HalfW = 12;
  localparam int unsigned ProductW = 2 * CorrW;
  localparam int unsigned SquareW = ProductW + 2;
  localparam int unsigned CrossW = ProductW + 2;
  localparam int unsigned MantW = 16;
  localparam int unsigned LogW = 14;
  localparam int unsigned LeadW = 6;
  localparam int unsigned FracBits = 8;
  localparam int unsigned StepW = 5;
  localparam int unsigned PowerLowW = PowerW / 2;
  localparam int unsigned PowerHighW = PowerW - PowerLowW;
  localparam logic [6:0] CountMax = 7'd64;
  localparam logic [2:0] ForgetBase = 3'd7;
  localparam logic [StepW-1:0] LastStep = StepW'(23);
  localparam int unsigned MulW = 16;
  localparam logic [MulW-1:0] LogScale = 16'd19266;
  localparam logic [31:0] ScaleRound = 32'd8192;
  localparam logic signed [31:0] Cn0Offset = 32'sd3000;
  localparam logic [15:0] Cn0Max = 16'hffff;

  typedef enum logic [3:0] {
    StIdle,
    StProduct,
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
  logic signed [PowerW-1:0] signal_q;
  logic [PowerW-1:0] power_q;
  corr_t previous_q;
  logic pair_q;
  logic [6:0] count_q;
  logic [4:0] count_length_q;
  logic [15:0] cn0_q;
  logic published_q;
  logic [2:0] forget_q;
  logic [6:0] publish_q;
  logic inside_q;
  logic signed [PowerW-1:0] difference_q;
  logic [MantW-1:0] mantissa_q;
  logic [LeadW-1:0] lead_q;
  logic [FracBits-1:0] fraction_q;
  logic signed [LogW+1:0] log_sum_q;
  logic [MulW-1:0] mul_a_q;
  logic [MulW-1:0] mul_b_q;
  logic [MulW+7:0] part_low;
  logic [MulW+7:0] part_high;
  logic [MulW+7:0] part_low_q;
  logic [MulW+7:0] part_high_q;
  logic [2*MulW-1:0] product_q;
  logic scale_negative_q;
  logic [1:0] wait_q;
  logic settle_q;
  logic carry_q;

  // Partial products in flight
  logic [StepW-1:0] issue_q;
  logic issuing_q;
  logic [StepW-1:0] step1_q;
  logic step1_valid_q;
  logic [StepW-1:0] step2_q;
  logic step2_valid_q;
  logic [StepW-1:0] step3_q;
  logic step3_valid_q;
  logic [SquareW-1:0] square_sum_q;
  logic signed [CrossW-1:0] cross_sum_q;

  // Half-word adds of the forget and accumulate steps
  logic [PowerW-1:0] sum_sel;
  logic [PowerW-1:0] forget_term;
  logic [PowerW-1:0] addend;
  logic carry_in;
  logic [PowerLowW:0] low_sum;
  logic [PowerHighW-1:0] high_sum;

  // Operands of the products
  logic [CorrW-1:0] left;
  logic [CorrW-1:0] right;
  logic [HalfW-1:0] left_half;
  logic [HalfW-1:0] right_half;
  logic [ProductW-1:0] shifted_product;
  logic [2:0] term;
  logic negate;
  logic signed [CrossW-1:0] cross_term;

  // Logarithm
  logic [PowerW-1:0] log_operand;
  logic [LeadW-1:0] lead;
  // The bits above the leading one are zero after the shift
  // verilator lint_off UNUSEDSIGNAL
  logic [PowerW-1:0] shifted;
  // verilator lint_on UNUSEDSIGNAL
  logic [MantW-1:0] normalized;
  logic [16:0] mantissa_next;
  logic signed [31:0] scaled;

  // Logarithm of a dump length, LG(L) for L = 1 to 31 by the estimator's own
  // steps, so that the third logarithm needs no squaring
  function automatic logic [LogW-1:0] length_log(logic [4:0] length);
    unique case (length)
      5'd1: return LogW'(0);
      5'd2: return LogW'(256);
      5'd3: return LogW'(405);
      5'd4: return LogW'(512);
      5'd5: return LogW'(594);
      5'd6: return LogW'(661);
      5'd7: return LogW'(718);
      5'd8: return LogW'(768);
      5'd9: return LogW'(811);
      5'd10: return LogW'(850);
      5'd11: return LogW'(885);
      5'd12: return LogW'(917);
      5'd13: return LogW'(947);
      5'd14: return LogW'(974);
      5'd15: return LogW'(1000);
      5'd16: return LogW'(1024);
      5'd17: return LogW'(1046);
      5'd18: return LogW'(1067);
      5'd19: return LogW'(1087);
      5'd20: return LogW'(1106);
      5'd21: return LogW'(1124);
      5'd22: return LogW'(1141);
      5'd23: return LogW'(1158);
      5'd24: return LogW'(1173);
      5'd25: return LogW'(1188);
      5'd26: return LogW'(1203);
      5'd27: return LogW'(1217);
      5'd28: return LogW'(1230);
      5'd29: return LogW'(1243);
      5'd30: return LogW'(1256);
      5'd31: return LogW'(1268);
      default: return '0;
    endcase
  endfunction

  function automatic logic [CorrW-1:0] abs_value(logic signed [CorrW-1:0] value);
    return value[CorrW-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  // Share one 16 x 16 unsigned multiplier in two stages, two registered
  // 16 x 8 products and their sum, because one stage misses the clock. A
  // product issued in one clock is used three clocks later. The scale step
  // multiplies the magnitude of the logarithm and restores its sign after
  // the rounding shift, which keeps the multiplier unsigned.
  assign part_low = mul_a_q * mul_b_q[7:0];
  assign part_high = mul_a_q * mul_b_q[MulW-1:8];

  // Pick the factors of a product: I I, Q Q, I' I', Q' Q', I I' and Q Q'
  always_comb begin
    term = issue_q[4:2];
    unique case (term)
      3'd0: left = abs_value(prompt_i.i);
      3'd1: left = abs_value(prompt_i.q);
      3'd2: left = abs_value(previous_q.i);
      3'd3: left = abs_value(previous_q.q);
      3'd4: left = abs_value(prompt_i.i);
      default: left = abs_value(prompt_i.q);
    endcase
    unique case (term)
      3'd0: right = abs_value(prompt_i.i);
      3'd1: right = abs_value(prompt_i.q);
      3'd2, 3'd4: right = abs_value(previous_q.i);
      default: right = abs_value(previous_q.q);
    endcase
    left_half  = issue_q[1] ? left[HalfW-1:0] : left[CorrW-1:HalfW];
    right_half = issue_q[0] ? right[HalfW-1:0] : right[CorrW-1:HalfW];
  end

  // Place a partial product by its halves, and sign a cross term by the data
  always_comb begin
    unique case (step3_q[1:0])
      2'b00: shifted_product = ProductW'(product_q[2*HalfW-1:0]) << (2 * HalfW);
      2'b11: shifted_product = ProductW'(product_q[2*HalfW-1:0]);
      default: shifted_product = ProductW'(product_q[2*HalfW-1:0]) << HalfW;
    endcase
    negate = step3_q[2] ? (prompt_i.q[CorrW-1] ^ previous_q.q[CorrW-1]) :
        (prompt_i.i[CorrW-1] ^ previous_q.i[CorrW-1]);
    cross_term = negate ? -$signed({2'b0, shifted_product}) : $signed({2'b0, shifted_product});
  end

  // Forget a share of the sum and add the new term, low half first
  assign sum_sel = component_q ? power_q : $unsigned(signal_q);
  assign forget_term = $unsigned($signed(sum_sel) >>> forget_q);
  always_comb begin
    if (state_q == StForget) begin
      addend = ~forget_term;
    end else if (component_q) begin
      addend = PowerW'(square_sum_q);
    end else if (inside_q || !cross_sum_q[CrossW-1]) begin
      addend = $unsigned(PowerW'(cross_sum_q)) << 1;
    end else begin
      addend = $unsigned(PowerW'(-cross_sum_q)) << 1;
    end
  end
  assign carry_in = settle_q ? carry_q : (state_q == StForget);
  assign low_sum = {1'b0, sum_sel[PowerLowW-1:0]} + {1'b0, addend[PowerLowW-1:0]} +
      (PowerLowW + 1)'(carry_in);
  assign high_sum = sum_sel[PowerW-1:PowerLowW] + addend[PowerW-1:PowerLowW] +
      PowerHighW'(carry_in);

  // Pick the operand of the next logarithm
  assign log_operand = log_index_q[0] ? $unsigned(difference_q) : $unsigned(signal_q);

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
  assign scaled = scale_negative_q ? -$signed(32'((product_q + ScaleRound - 32'd1) >> 14)) :
      $signed(32'((product_q + ScaleRound) >> 14));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      done_q <= 1'b0;
      component_q <= 1'b0;
      log_index_q <= '0;
      log_step_q <= '0;
      signal_q <= '0;
      power_q <= '0;
      previous_q <= '0;
      pair_q <= 1'b0;
      count_q <= '0;
      count_length_q <= '0;
      cn0_q <= '0;
      published_q <= 1'b0;
      forget_q <= ForgetBase;
      publish_q <= CountMax;
      inside_q <= 1'b0;
      difference_q <= '0;
      mantissa_q <= '0;
      lead_q <= '0;
      fraction_q <= '0;
      log_sum_q <= '0;
      mul_a_q <= '0;
      mul_b_q <= '0;
      part_low_q <= '0;
      part_high_q <= '0;
      product_q <= '0;
      scale_negative_q <= 1'b0;
      wait_q <= '0;
      settle_q <= 1'b0;
      carry_q <= 1'b0;
      issue_q <= '0;
      issuing_q <= 1'b0;
      step1_q <= '0;
      step1_valid_q <= 1'b0;
      step2_q <= '0;
      step2_valid_q <= 1'b0;
      step3_q <= '0;
      step3_valid_q <= 1'b0;
      square_sum_q <= '0;
      cross_sum_q <= '0;
    end else begin
      done_q <= 1'b0;
      part_low_q <= part_low;
      part_high_q <= part_high;
      product_q <= 32'(part_low_q) + (32'(part_high_q) << 8);
      step1_q <= issue_q;
      step1_valid_q <= issuing_q;
      step2_q <= step1_q;
      step2_valid_q <= step1_valid_q;
      step3_q <= step2_q;
      step3_valid_q <= step2_valid_q;
      unique case (state_q)
        // Sort the dump, restart the average on a new length
        StIdle: begin
          if (start_i) begin
            signal_q <= signal_i;
            power_q <= power_i;
            previous_q <= previous_i;
            pair_q <= pair_i;
            count_q <= count_i;
            count_length_q <= count_length_i;
            cn0_q <= cn0_i;
            published_q <= 1'b0;
            component_q <= 1'b0;
            forget_q <= ForgetBase - 3'(average_i);
            publish_q <= CountMax >> average_i;
            inside_q <= inside_i;
            square_sum_q <= '0;
            cross_sum_q <= '0;
            issue_q <= '0;
            if (!locked_i) begin
              signal_q <= '0;
              power_q <= '0;
              previous_q <= '0;
              pair_q <= 1'b0;
              count_q <= '0;
              count_length_q <= '0;
              cn0_q <= '0;
              state_q <= StFinish;
            end else if (partial_i) begin
              pair_q  <= 1'b0;
              state_q <= StFinish;
            end else if (length_i != count_length_i) begin
              signal_q <= '0;
              power_q <= '0;
              count_q <= '0;
              count_length_q <= length_i;
              previous_q <= prompt_i;
              pair_q <= 1'b1;
              state_q <= StFinish;
            end else if (!pair_i) begin
              previous_q <= prompt_i;
              pair_q <= 1'b1;
              state_q <= StFinish;
            end else begin
              issuing_q <= 1'b1;
              state_q   <= StProduct;
            end
          end
        end

        // Issue the 24 partial products and sum them as they return
        StProduct: begin
          if (issuing_q) begin
            mul_a_q <= MulW'(left_half);
            mul_b_q <= MulW'(right_half);
            issue_q <= issue_q + 1'b1;
            if (issue_q == LastStep) begin
              issuing_q <= 1'b0;
            end
          end
          if (step3_valid_q) begin
            if (step3_q[4]) begin
              cross_sum_q <= cross_sum_q + cross_term;
            end else begin
              square_sum_q <= square_sum_q + SquareW'(shifted_product);
            end
            if (step3_q == LastStep) begin
              previous_q <= prompt_i;
              state_q <= StForget;
            end
          end
        end

        // Forget a share of each sum and add the new term, one half-word add
        // per clock. The high half of the forget term reads only bits above
        // the low half, so writing the low half first does not change it.
        StForget, StAccumulate: begin
          settle_q <= !settle_q;
          if (!settle_q) begin
            carry_q <= low_sum[PowerLowW];
            if (component_q) begin
              power_q[PowerLowW-1:0] <= low_sum[PowerLowW-1:0];
            end else begin
              signal_q[PowerLowW-1:0] <= low_sum[PowerLowW-1:0];
            end
          end else begin
            if (component_q) begin
              power_q[PowerW-1:PowerLowW] <= high_sum;
            end else begin
              signal_q[PowerW-1:PowerLowW] <= high_sum;
            end
            if (state_q == StForget) begin
              state_q <= StAccumulate;
            end else if (component_q) begin
              count_q <= (count_q >= CountMax) ? CountMax : count_q + 7'd1;
              state_q <= StDifference;
            end else begin
              component_q <= 1'b1;
              state_q <= StForget;
            end
          end
        end

        // Publish once enough pairs of this length are counted
        StDifference: begin
          difference_q <= $signed(power_q) - signal_q;
          log_index_q <= '0;
          log_sum_q <= '0;
          if (count_q < publish_q) begin
            state_q <= StFinish;
          end else begin
            published_q <= 1'b1;
            if (signal_q <= 0) begin
              cn0_q   <= '0;
              state_q <= StFinish;
            end else if ($signed(power_q) <= signal_q) begin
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
          mul_a_q <= normalized;
          mul_b_q <= normalized;
          fraction_q <= '0;
          log_step_q <= '0;
          state_q <= StLogSquare;
        end
        StLogSquare: begin
          if (wait_q != 2'd2) begin
            wait_q <= wait_q + 2'd1;
          end else begin
            wait_q <= '0;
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
            if (log_index_q != 2'd0) begin
              log_sum_q <= log_sum_q - $signed({2'b0, lead_q, fraction_q}) -
                  $signed({2'b0, length_log(count_length_q)});
            end
            state_q <= (log_index_q != 2'd0) ? StScale : StLogStart;
          end else begin
            mul_a_q <= mantissa_q;
            mul_b_q <= mantissa_q;
            state_q <= StLogSquare;
          end
        end

        // Turn the base-2 logarithm into 0.01 dB-Hz
        StScale: begin
          mul_a_q <= log_sum_q[LogW+1] ? MulW'($unsigned(-log_sum_q)) : MulW'($unsigned(log_sum_q));
          mul_b_q <= LogScale;
          scale_negative_q <= log_sum_q[LogW+1];
          state_q <= StClamp;
        end
        StClamp: begin
          if (wait_q != 2'd2) begin
            wait_q <= wait_q + 2'd1;
          end else begin
            wait_q <= '0;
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
  assign signal_o = signal_q;
  assign power_o = power_q;
  assign previous_o = previous_q;
  assign pair_o = pair_q;
  assign count_o = count_q;
  assign count_length_o = count_length_q;
  assign cn0_o = cn0_q;
  assign published_o = published_q;

  `BUL_ASSERT(Cn0StartIdle, start_i |-> state_q == StIdle, clk_i, rst_ni)
  `BUL_ASSERT(Cn0LogOperandNonZero, state_q == StLogStart |-> log_operand != '0, clk_i, rst_ni)
  `BUL_ASSERT(Cn0MantissaRange, state_q == StLogSquare |-> mantissa_q[MantW-1], clk_i, rst_ni)
  `BUL_ASSERT(Cn0PowerNonNegative, state_q == StDifference |-> !power_q[PowerW-1], clk_i, rst_ni)

endmodule
