// Loop filter program and NCO words

module bul_loop_update
  import bul_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,
    input  logic                    new_i,
    input  logic                    pll_mode_i,
    input  logic                    third_order_i,
    input  logic signed [     15:0] phase_error_i,
    input  logic signed [     15:0] freq_error_i,
    input  logic signed [     15:0] code_error_i,
    input  logic        [      4:0] length_i,
    input  logic        [CoefW-1:0] fll_k1_i,
    input  logic        [CoefW-1:0] fll_k2_i,
    input  logic        [CoefW-1:0] pll_k1_i,
    input  logic        [CoefW-1:0] pll_k2_i,
    input  logic        [CoefW-1:0] pll_k3_i,
    input  logic        [CoefW-1:0] dll_k1_i,
    input  logic        [CoefW-1:0] dll_k2_i,
    input  logic signed [ NcoW-1:0] start_carrier_i,
    input  logic        [ NcoW-1:0] start_code_i,
    input  logic                    load_i,
    input  logic        [      1:0] load_word_i,
    input  logic        [     31:0] load_data_i,
    output logic                    done_o,
    output logic signed [     31:0] freq_o,
    output logic signed [     31:0] rate_o,
    output logic signed [     31:0] code_o,
    output logic signed [ NcoW-1:0] carrier_word_o,
    output logic        [ NcoW-1:0] code_word_o
);

  `include "bul_assert.svh"

  localparam int unsigned WordW = 32;
  localparam logic [15:0] AidCoef = 16'd43577;
  localparam logic [WordW-1:0] NominalCodeRate = 32'h2000_0000;
  localparam logic signed [WordW-1:0] AidRound = 32'sd512;
  localparam logic signed [WordW-1:0] WordMax = 32'sh7fff_ffff;
  localparam logic signed [WordW-1:0] WordMin = -32'sh8000_0000;

  typedef enum logic [3:0] {
    StepAid0,
    StepCodeInit,
    StepFll2,
    StepPll3,
    StepFll1,
    StepPll2,
    StepRate,
    StepPll1,
    StepDll2,
    StepDll1,
    StepCarrier,
    StepAid,
    StepCodeSum,
    StepCodeWord
  } step_e;

  logic busy_q;
  logic done_q;
  logic launched_q;
  step_e step_q;
  logic signed [WordW-1:0] freq_q;
  logic signed [WordW-1:0] rate_q;
  logic signed [WordW-1:0] code_q;
  logic signed [WordW-1:0] prop_q;
  logic signed [WordW-1:0] code_prop_q;
  logic signed [WordW-1:0] aid_q;
  logic signed [WordW-1:0] code_sum_q;
  logic signed [NcoW-1:0] carrier_word_q;
  logic [NcoW-1:0] code_word_q;

  logic step_product;
  logic step_enabled;
  logic step_finished;
  logic filter_start;
  logic signed [WordW-1:0] filter_x;
  logic filter_scale;
  logic [CoefW-1:0] filter_coef;
  logic [4:0] filter_shift;
  logic filter_done;
  logic signed [WordW-1:0] filter_result;
  logic signed [WordW+1:0] code_offset;

  function automatic logic signed [WordW-1:0] sat_add(logic signed [WordW-1:0] a,
                                                      logic signed [WordW-1:0] b);
    logic signed [WordW:0] sum;
    sum = $signed({a[WordW-1], a}) + $signed({b[WordW-1], b});
    if (sum[WordW] != sum[WordW-1]) begin
      return sum[WordW] ? WordMin : WordMax;
    end
    return $signed(sum[WordW-1:0]);
  endfunction

  function automatic step_e next_step(step_e step);
    step_e result;
    result = StepCodeWord;
    unique case (step)
      StepAid0: result = StepCodeInit;
      StepCodeInit: result = StepFll2;
      StepFll2: result = StepPll3;
      StepPll3: result = StepFll1;
      StepFll1: result = StepPll2;
      StepPll2: result = StepRate;
      StepRate: result = StepPll1;
      StepPll1: result = StepDll2;
      StepDll2: result = StepDll1;
      StepDll1: result = StepCarrier;
      StepCarrier: result = StepAid;
      StepAid: result = StepCodeSum;
      StepCodeSum: result = StepCodeWord;
      StepCodeWord: result = StepCodeWord;
    endcase
    return result;
  endfunction

  // Decode the program step
  always_comb begin
    step_product = 1'b1;
    step_enabled = 1'b1;
    filter_x = '0;
    filter_scale = 1'b0;
    filter_coef = '0;
    filter_shift = 5'd16;
    unique case (step_q)
      StepAid0: begin
        step_enabled = new_i;
        filter_x = start_carrier_i;
        filter_coef = AidCoef;
      end
      StepCodeInit: begin
        step_enabled = new_i;
        step_product = 1'b0;
      end
      StepFll2: begin
        step_enabled = !pll_mode_i || third_order_i;
        filter_x = WordW'(freq_error_i);
        filter_coef = fll_k2_i;
        filter_shift = 5'd2;
      end
      StepPll3: begin
        step_enabled = pll_mode_i && third_order_i;
        filter_x = WordW'(phase_error_i);
        filter_scale = 1'b1;
        filter_coef = pll_k3_i;
        filter_shift = 5'd9;
      end
      StepFll1: begin
        filter_x = WordW'(freq_error_i);
        filter_coef = fll_k1_i;
        filter_shift = 5'd8;
      end
      StepPll2: begin
        step_enabled = pll_mode_i;
        filter_x = WordW'(phase_error_i);
        filter_scale = 1'b1;
        filter_coef = pll_k2_i;
        filter_shift = 5'd12;
      end
      StepRate: begin
        step_enabled = !pll_mode_i || third_order_i;
        filter_x = rate_q;
        filter_coef = {11'b0, length_i};
        filter_shift = 5'd12;
      end
      StepPll1: begin
        step_enabled = pll_mode_i;
        filter_x = WordW'(phase_error_i);
        filter_coef = pll_k1_i;
      end
      StepDll2: begin
        filter_x = WordW'(code_error_i);
        filter_scale = 1'b1;
        filter_coef = dll_k2_i;
        filter_shift = 5'd12;
      end
      StepDll1: begin
        filter_x = WordW'(code_error_i);
        filter_coef = dll_k1_i;
        filter_shift = 5'd2;
      end
      StepAid: begin
        filter_x = carrier_word_q;
        filter_coef = AidCoef;
      end
      StepCarrier, StepCodeSum, StepCodeWord: step_product = 1'b0;
    endcase
  end

  assign filter_start = busy_q && step_product && step_enabled && !launched_q;
  assign step_finished = !step_enabled || !step_product || filter_done;
  assign code_offset = $signed(
      {2'b0, start_code_i}
  ) - $signed(
      {2'b0, NominalCodeRate}
  ) - (WordW + 2)'(aid_q);

  bul_loop_filter u_filter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (filter_start),
      .x_i     (filter_x),
      .scale_i (filter_scale),
      .length_i(length_i),
      .coef_i  (filter_coef),
      .shift_i (filter_shift),
      .done_o  (filter_done),
      .result_o(filter_result)
  );

  // Run the program one step at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      launched_q <= 1'b0;
      step_q <= StepAid0;
      freq_q <= '0;
      rate_q <= '0;
      code_q <= '0;
      prop_q <= '0;
      code_prop_q <= '0;
      aid_q <= '0;
      code_sum_q <= '0;
      carrier_word_q <= '0;
      code_word_q <= '0;
    end else begin
      done_q <= 1'b0;

      // Take the stored integrators
      if (load_i) begin
        case (load_word_i)
          2'd0: freq_q <= $signed(load_data_i);
          2'd1: rate_q <= $signed(load_data_i);
          default: code_q <= $signed(load_data_i);
        endcase
      end

      if (start_i) begin
        busy_q <= 1'b1;
        launched_q <= 1'b0;
        prop_q <= '0;
        step_q <= new_i ? StepAid0 : StepFll2;

        // Restart a new assignment from the start fields
        if (new_i) begin
          if (start_carrier_i[NcoW-1:23] == '0 || start_carrier_i[NcoW-1:23] == '1) begin
            freq_q <= start_carrier_i <<< 8;
          end else begin
            freq_q <= start_carrier_i[NcoW-1] ? WordMin : WordMax;
          end
          rate_q <= '0;
        end
      end else if (busy_q) begin
        if (step_enabled && step_product) begin
          launched_q <= !filter_done;
        end

        // Apply a plain step
        if (step_enabled && !step_product) begin
          unique case (step_q)
            StepCodeInit: begin
              if (code_offset > 34'sd32767) begin
                code_q <= WordMax;
              end else if (code_offset < -34'sd32768) begin
                code_q <= WordMin;
              end else begin
                code_q <= $signed({code_offset[15:0], 16'b0});
              end
            end
            StepCarrier: carrier_word_q <= (freq_q >>> 8) + prop_q;
            StepCodeSum: code_sum_q <= sat_add(code_q, code_prop_q);
            StepCodeWord:
            code_word_q <= NominalCodeRate + $unsigned(aid_q) + $unsigned(code_sum_q >>> 16);
            StepAid0, StepFll2, StepPll3, StepFll1, StepPll2, StepRate, StepPll1, StepDll2,
                StepDll1, StepAid:
            ;
          endcase
        end

        // Apply a filter product
        if (filter_done) begin
          unique case (step_q)
            StepAid0, StepAid: aid_q <= (filter_result + AidRound) >>> 10;
            StepFll2, StepPll3: rate_q <= sat_add(rate_q, filter_result);
            StepFll1, StepPll2, StepRate: freq_q <= sat_add(freq_q, filter_result);
            StepPll1: prop_q <= filter_result;
            StepDll2: code_q <= sat_add(code_q, filter_result);
            StepDll1: code_prop_q <= filter_result;
            StepCodeInit, StepCarrier, StepCodeSum, StepCodeWord: ;
          endcase
        end

        if (step_finished) begin
          if (step_q == StepCodeWord) begin
            busy_q <= 1'b0;
            done_q <= 1'b1;
          end else begin
            step_q <= next_step(step_q);
          end
        end
      end
    end
  end

  assign done_o = done_q;
  assign freq_o = freq_q;
  assign rate_o = rate_q;
  assign code_o = code_q;
  assign carrier_word_o = carrier_word_q;
  assign code_word_o = code_word_q;

  `BUL_ASSERT(UpdateStartIdle, start_i |-> !busy_q, clk_i, rst_ni)
  `BUL_ASSERT(UpdateNoLoadWhileBusy, load_i |-> !busy_q, clk_i, rst_ni)
  `BUL_ASSERT(FilterDoneInStep, filter_done |-> busy_q && step_product && step_enabled, clk_i,
              rst_ni)

endmodule
