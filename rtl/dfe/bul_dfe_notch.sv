// Adaptive notch filter

`include "bul_assert.svh"

module bul_dfe_notch
  import bul_pkg::*;
#(
    parameter int unsigned SampleW = 12
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  notch_cfg_t                  cfg_i,
    input  logic                        valid_i,
    input  logic signed   [SampleW-1:0] in_i_i,
    input  logic signed   [SampleW-1:0] in_q_i,
    input  logic signed   [SampleW-1:0] cascade_i_i,
    input  logic signed   [SampleW-1:0] cascade_q_i,
    output logic                        valid_o,
    output logic signed   [SampleW-1:0] out_i_o,
    output logic signed   [SampleW-1:0] out_q_o,
    output notch_status_t               status_o
);

  localparam int unsigned CisW = 18;
  localparam int unsigned CisShift = 16;
  localparam int unsigned ErrorW = SampleW + 1;
  localparam int unsigned NarrowW = SampleW + 2;
  localparam int unsigned SumW = SampleW + 3;
  localparam int unsigned ProductW = ErrorW + CisW;
  localparam int unsigned RotatedW = ProductW + 1;
  localparam int unsigned GradientW = 26;
  localparam int unsigned NarrowSquareW = 2 * NarrowW;
  localparam int unsigned PartW = 7;
  localparam int unsigned InputSquareW = 2 * SampleW - 1;
  localparam int unsigned NarrowPowerW = 38;
  localparam int unsigned InputPowerW = 34;
  localparam int unsigned PowerShift = 10;
  localparam int unsigned BandwidthW = 4;
  localparam int unsigned MaxBandwidth = 12;
  localparam int unsigned SweepBase = 26;
  localparam int unsigned SlewLog2 = 14;
  localparam int unsigned Stages = 11;
  localparam logic signed [SampleW-1:0] SampleMax = {1'b0, {(SampleW - 1) {1'b1}}};

  // Add the half step of a rounding shift, halves away from zero
  function automatic logic signed [GradientW:0] round_bias(input logic signed [GradientW-1:0] value,
                                                           input logic [3:0] shift);
    if (shift == '0) begin
      return (GradientW + 1)'(value);
    end
    return (GradientW + 1)'(value) + ((GradientW + 1)'(1) <<< (shift - 1'b1)) -
        ((value < 0) ? (GradientW + 1)'(1) : (GradientW + 1)'(0));
  endfunction

  function automatic logic signed [GradientW-1:0] round_shift(
      input logic signed [GradientW-1:0] value, input logic [3:0] shift);
    return GradientW'(round_bias(value, shift) >>> shift);
  endfunction

  function automatic logic signed [NarrowW-1:0] round_product(
      input logic signed [RotatedW-1:0] value);
    logic signed [RotatedW-1:0] biased;
    biased = value + RotatedW'(1 << (CisShift - 1)) - ((value < 0) ? RotatedW'(1) : RotatedW'(0));
    return NarrowW'(biased >>> CisShift);
  endfunction

  function automatic logic signed [SampleW-1:0] saturate(input logic signed [SumW-1:0] value);
    if (value > SumW'(SampleMax)) begin
      return SampleMax;
    end
    if (value < -SumW'(SampleMax)) begin
      return -SampleMax;
    end
    return SampleW'(value);
  endfunction

  // Limit the bandwidth exponent, and register it for the pole feedback, which
  // reads it long after a bank change
  logic [BandwidthW-1:0] bandwidth;
  logic [BandwidthW-1:0] bandwidth_q;

  assign bandwidth = (cfg_i.bandwidth_log2 > BandwidthW'(MaxBandwidth)) ?
      BandwidthW'(MaxBandwidth) : cfg_i.bandwidth_log2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bandwidth_q <= '0;
    end else begin
      bandwidth_q <= bandwidth;
    end
  end

  // Stage strobes, index = clock after the output register
  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], valid_i};
    end
  end

  // Remove the narrowband estimate
  logic signed [NarrowW-1:0] narrow_i_q;
  logic signed [NarrowW-1:0] narrow_q_q;
  logic engaged_q;
  logic signed [SampleW-1:0] notched_i;
  logic signed [SampleW-1:0] notched_q;
  logic signed [SampleW-1:0] x_i_q;
  logic signed [SampleW-1:0] x_q_q;
  logic signed [SampleW-1:0] y_i_q;
  logic signed [SampleW-1:0] y_q_q;

  assign notched_i = saturate(SumW'(in_i_i) + SumW'(narrow_i_q));
  assign notched_q = saturate(SumW'(in_q_i) + SumW'(narrow_q_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      out_i_o <= '0;
      out_q_o <= '0;
      x_i_q   <= '0;
      x_q_q   <= '0;
      y_i_q   <= '0;
      y_q_q   <= '0;
    end else begin
      valid_o <= valid_i;
      if (valid_i) begin
        x_i_q <= in_i_i;
        x_q_q <= in_q_i;
        y_i_q <= notched_i;
        y_q_q <= notched_q;
        if (cfg_i.enable && engaged_q) begin
          out_i_o <= notched_i;
          out_q_o <= notched_q;
        end else begin
          out_i_o <= in_i_i;
          out_q_o <= in_q_i;
        end
      end
    end
  end

  // Form the pole feedback, the gradient products and the squares. The datapath
  // registers run every clock, so each stage only has to read its inputs in
  // its own clock, and only the state below takes a stage strobe. The gradient
  // products read the cascade output in clock 1, the output clock of notch 1,
  // which holds it until its next sample.
  logic signed [ErrorW-1:0] error_i_q;
  logic signed [ErrorW-1:0] error_q_q;
  logic signed [ErrorW-1:0] error_i_negated_q;
  logic signed [ErrorW-1:0] error_q_negated_q;
  logic signed [GradientW-1:0] gradient_a_high_q;
  logic signed [GradientW-1:0] gradient_a_low_q;
  logic signed [GradientW-1:0] gradient_b_high_q;
  logic signed [GradientW-1:0] gradient_b_low_q;
  logic signed [NarrowSquareW-1:0] narrow_square_i_high_q;
  logic signed [NarrowSquareW-1:0] narrow_square_i_low_q;
  logic signed [NarrowSquareW-1:0] narrow_square_q_high_q;
  logic signed [NarrowSquareW-1:0] narrow_square_q_low_q;
  logic [InputSquareW-1:0] input_square_i_q;
  logic [InputSquareW-1:0] input_square_q_q;
  logic signed [SampleW-1:0] rounded_i_q;
  logic signed [SampleW-1:0] rounded_q_q;

  // Split the narrowband estimate, so each product by it is two short ones
  logic signed [NarrowW-PartW-1:0] narrow_i_high;
  logic signed [NarrowW-PartW-1:0] narrow_q_high;
  logic signed [PartW:0] narrow_i_low;
  logic signed [PartW:0] narrow_q_low;

  assign narrow_i_high = narrow_i_q[NarrowW-1:PartW];
  assign narrow_q_high = narrow_q_q[NarrowW-1:PartW];
  assign narrow_i_low  = {1'b0, narrow_i_q[PartW-1:0]};
  assign narrow_q_low  = {1'b0, narrow_q_q[PartW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rounded_i_q <= '0;
      rounded_q_q <= '0;
      gradient_a_high_q <= '0;
      gradient_a_low_q <= '0;
      gradient_b_high_q <= '0;
      gradient_b_low_q <= '0;
      narrow_square_i_high_q <= '0;
      narrow_square_i_low_q <= '0;
      narrow_square_q_high_q <= '0;
      narrow_square_q_low_q <= '0;
      input_square_i_q <= '0;
      input_square_q_q <= '0;
    end else begin
      rounded_i_q <= SampleW'(round_shift(GradientW'(y_i_q), bandwidth_q));
      rounded_q_q <= SampleW'(round_shift(GradientW'(y_q_q), bandwidth_q));
      gradient_a_high_q <= GradientW'(cascade_i_i) * GradientW'(narrow_q_high);
      gradient_a_low_q <= GradientW'(cascade_i_i) * GradientW'(narrow_q_low);
      gradient_b_high_q <= GradientW'(cascade_q_i) * GradientW'(narrow_i_high);
      gradient_b_low_q <= GradientW'(cascade_q_i) * GradientW'(narrow_i_low);
      narrow_square_i_high_q <= NarrowSquareW'(narrow_i_q) * NarrowSquareW'(narrow_i_high);
      narrow_square_i_low_q <= NarrowSquareW'(narrow_i_q) * NarrowSquareW'(narrow_i_low);
      narrow_square_q_high_q <= NarrowSquareW'(narrow_q_q) * NarrowSquareW'(narrow_q_high);
      narrow_square_q_low_q <= NarrowSquareW'(narrow_q_q) * NarrowSquareW'(narrow_q_low);
      input_square_i_q <= InputSquareW'(x_i_q) * InputSquareW'(x_i_q);
      input_square_q_q <= InputSquareW'(x_q_q) * InputSquareW'(x_q_q);
    end
  end

  // Sum the gradient and the powers, finish the pole feedback
  logic signed [GradientW-1:0] gradient_q;
  logic [NarrowSquareW-1:0] narrow_energy_q;
  logic [InputSquareW:0] input_energy_q;

  // Hold the pole feedback for the products, which follow the next bank read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_i_q <= '0;
      error_q_q <= '0;
      error_i_negated_q <= '0;
      error_q_negated_q <= '0;
    end else if (stage_q[1]) begin
      if (cfg_i.enable) begin
        error_i_q <= ErrorW'(y_i_q) - ErrorW'(rounded_i_q) - ErrorW'(x_i_q);
        error_q_q <= ErrorW'(y_q_q) - ErrorW'(rounded_q_q) - ErrorW'(x_q_q);
        error_i_negated_q <= ErrorW'(x_i_q) + ErrorW'(rounded_i_q) - ErrorW'(y_i_q);
        error_q_negated_q <= ErrorW'(x_q_q) + ErrorW'(rounded_q_q) - ErrorW'(y_q_q);
      end else begin
        error_i_q <= '0;
        error_q_q <= '0;
        error_i_negated_q <= '0;
        error_q_negated_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gradient_q <= '0;
      narrow_energy_q <= '0;
      input_energy_q <= '0;
    end else begin
      gradient_q <= (gradient_a_high_q <<< PartW) + gradient_a_low_q -
          (gradient_b_high_q <<< PartW) - gradient_b_low_q;
      narrow_energy_q <= (narrow_square_i_high_q <<< PartW) + narrow_square_i_low_q +
          (narrow_square_q_high_q <<< PartW) + narrow_square_q_low_q;
      input_energy_q <= (InputSquareW + 1)'(input_square_i_q) + (InputSquareW + 1)'(input_square_q_q);
    end
  end

  // Scale the gradient, average the powers, rotate the pole feedback
  logic signed [GradientW-1:0] step_q;
  logic [NarrowPowerW-1:0] narrow_power_q;
  logic [InputPowerW-1:0] input_power_q;
  logic signed [CisW-1:0] cis_cos;
  logic signed [CisW-1:0] cis_sin;
  logic signed [CisW-1:0] cis_cos_negated;
  logic signed [CisW-1:0] cis_sin_negated;
  logic signed [ProductW-1:0] product_ii_high_q;
  logic signed [ProductW-1:0] product_ii_low_q;
  logic signed [ProductW-1:0] product_qq_high_q;
  logic signed [ProductW-1:0] product_qq_low_q;
  logic signed [ProductW-1:0] product_iq_high_q;
  logic signed [ProductW-1:0] product_iq_low_q;
  logic signed [ProductW-1:0] product_qi_high_q;
  logic signed [ProductW-1:0] product_qi_low_q;

  // Split the pole feedback, so each product by it is two short ones. Two of
  // the products are formed from negated copies of both factors, which
  // synthesis cannot merge with the others, so every copy drives one product.
  // The products are exact, so the negations cancel.
  logic signed [ErrorW-PartW-1:0] error_i_high;
  logic signed [ErrorW-PartW-1:0] error_q_high;
  logic signed [PartW:0] error_i_low;
  logic signed [PartW:0] error_q_low;
  logic signed [ErrorW-PartW-1:0] error_i_negated_high;
  logic signed [ErrorW-PartW-1:0] error_q_negated_high;
  logic signed [PartW:0] error_i_negated_low;
  logic signed [PartW:0] error_q_negated_low;

  assign error_i_high = error_i_q[ErrorW-1:PartW];
  assign error_q_high = error_q_q[ErrorW-1:PartW];
  assign error_i_low = {1'b0, error_i_q[PartW-1:0]};
  assign error_q_low = {1'b0, error_q_q[PartW-1:0]};
  assign error_i_negated_high = error_i_negated_q[ErrorW-1:PartW];
  assign error_q_negated_high = error_q_negated_q[ErrorW-1:PartW];
  assign error_i_negated_low = {1'b0, error_i_negated_q[PartW-1:0]};
  assign error_q_negated_low = {1'b0, error_q_negated_q[PartW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      product_ii_high_q <= '0;
      product_ii_low_q <= '0;
      product_qq_high_q <= '0;
      product_qq_low_q <= '0;
      product_iq_high_q <= '0;
      product_iq_low_q <= '0;
      product_qi_high_q <= '0;
      product_qi_low_q <= '0;
    end else begin
      step_q <= (cfg_i.enable && cfg_i.adapt) ? round_shift(gradient_q, cfg_i.rate_log2) : '0;
      product_ii_high_q <= ProductW'(cis_cos) * ProductW'(error_i_high);
      product_ii_low_q <= ProductW'(cis_cos) * ProductW'(error_i_low);
      product_qq_high_q <= ProductW'(cis_sin) * ProductW'(error_q_high);
      product_qq_low_q <= ProductW'(cis_sin) * ProductW'(error_q_low);
      product_iq_high_q <= ProductW'(cis_cos_negated) * ProductW'(error_q_negated_high);
      product_iq_low_q <= ProductW'(cis_cos_negated) * ProductW'(error_q_negated_low);
      product_qi_high_q <= ProductW'(cis_sin_negated) * ProductW'(error_i_negated_high);
      product_qi_low_q <= ProductW'(cis_sin_negated) * ProductW'(error_i_negated_low);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      narrow_power_q <= '0;
      input_power_q  <= '0;
    end else if (stage_q[2]) begin
      if (cfg_i.enable) begin
        narrow_power_q <= narrow_power_q - (narrow_power_q >> PowerShift) +
            NarrowPowerW'(narrow_energy_q);
        input_power_q <= input_power_q - (input_power_q >> PowerShift) +
            InputPowerW'(input_energy_q);
      end else begin
        narrow_power_q <= '0;
        input_power_q  <= '0;
      end
    end
  end

  // Decide whether an interferer is present, sum the rotated products
  logic signed [RotatedW-1:0] rotated_i_q;
  logic signed [RotatedW-1:0] rotated_q_q;
  logic [NarrowPowerW+3:0] narrow_scaled;

  assign narrow_scaled = {narrow_power_q, 4'b0000};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotated_i_q <= '0;
      rotated_q_q <= '0;
    end else begin
      rotated_i_q <= (RotatedW'(product_ii_high_q) <<< PartW) + RotatedW'(product_ii_low_q) -
          (RotatedW'(product_qq_high_q) <<< PartW) - RotatedW'(product_qq_low_q);
      rotated_q_q <= (RotatedW'(product_iq_high_q) <<< PartW) + RotatedW'(product_iq_low_q) +
          (RotatedW'(product_qi_high_q) <<< PartW) + RotatedW'(product_qi_low_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engaged_q <= 1'b0;
    end else if (stage_q[3]) begin
      if (!cfg_i.enable) begin
        engaged_q <= 1'b0;
      end else if (engaged_q) begin
        engaged_q <= narrow_scaled >= (NarrowPowerW + 4)'(input_power_q);
      end else begin
        engaged_q <= (narrow_scaled >> 1) > (NarrowPowerW + 4)'(input_power_q);
      end
    end
  end

  // Move the frequency, round the next narrowband estimate
  logic [NcoW-1:0] freq_q;
  logic [NcoW-1:0] freq_d;
  logic slewing_q;
  logic slewing_d;
  logic seen_enable_q;
  logic [NcoW-1:0] seen_freq_q;
  logic signed [NcoW-1:0] offset;
  logic [NcoW-1:0] sweep;

  always_comb begin
    offset = signed'(cfg_i.freq - freq_q);
    sweep = NcoW'(1) << (SweepBase - 2 * int'(bandwidth));
    freq_d = freq_q;
    slewing_d = slewing_q;
    if (!cfg_i.enable || !seen_enable_q) begin
      freq_d = cfg_i.freq;
      slewing_d = 1'b0;
    end else if (slewing_q || cfg_i.freq != seen_freq_q || !cfg_i.adapt) begin
      if (offset <= NcoW'(1 << SlewLog2) && offset >= -NcoW'(1 << SlewLog2)) begin
        freq_d = cfg_i.freq;
        slewing_d = 1'b0;
      end else begin
        freq_d = (offset < 0) ? freq_q - NcoW'(1 << SlewLog2) : freq_q + NcoW'(1 << SlewLog2);
        slewing_d = 1'b1;
      end
    end else if (engaged_q) begin
      freq_d = freq_q + NcoW'(step_q);
    end else begin
      freq_d = freq_q + sweep;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= '0;
      slewing_q <= 1'b0;
      seen_enable_q <= 1'b0;
      seen_freq_q <= '0;
    end else if (stage_q[4]) begin
      freq_q <= freq_d;
      slewing_q <= slewing_d;
      seen_enable_q <= cfg_i.enable;
      seen_freq_q <= cfg_i.freq;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      narrow_i_q <= '0;
      narrow_q_q <= '0;
    end else if (stage_q[10]) begin
      narrow_i_q <= round_product(rotated_i_q);
      narrow_q_q <= round_product(rotated_q_q);
    end
  end

  // Turn the frequency into the complex exponential for the sample after next
  logic cis_valid;

  bul_dfe_cordic #(
      .CisW(CisW)
  ) u_cordic (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (stage_q[5]),
      .phase_i      (freq_q),
      .valid_o      (cis_valid),
      .cos_o        (cis_cos),
      .sin_o        (cis_sin),
      .cos_negated_o(cis_cos_negated),
      .sin_negated_o(cis_sin_negated)
  );

  assign status_o.freq  = freq_q;
  assign status_o.power = 32'(narrow_power_q >> PowerShift);

  // Check the stage spacing and the value ranges
  `BUL_ASSERT(SampleSpacing, valid_i |-> (stage_q == '0 && !valid_o), clk_i, rst_ni)
  `BUL_ASSERT(CisBeforeProducts, cis_valid |-> !(stage_q[9] || stage_q[10]), clk_i, rst_ni)
  `BUL_ASSERT(InputSymmetric, valid_i |-> (in_i_i != -SampleMax - 1 && in_q_i != -SampleMax - 1),
              clk_i, rst_ni)
  `BUL_ASSERT(
      NarrowInRange,
      stage_q[10] |-> (narrow_i_q <= NarrowW'(5800) && narrow_i_q >= -NarrowW'(5800) && narrow_q_q <= NarrowW'(5800) && narrow_q_q >= -NarrowW'(5800)),
      clk_i, rst_ni)
  `BUL_ASSERT(PowerBelowLimit, narrow_power_q < (NarrowPowerW'(1) << (NarrowPowerW - 2)), clk_i,
              rst_ni)
  `BUL_ASSERT_KNOWN(OutputKnown, {valid_o, out_i_o, out_q_o}, clk_i, rst_ni)

endmodule
