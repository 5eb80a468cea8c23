// Digital front end

`include "bul_assert.svh"

module bul_dfe
  import bul_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  dfe_cfg_t                     cfg_i,
    input  notch_cfg_t  [NumNotches-1:0] notch_pending_i,
    input  logic                         notch_pending_valid_i,
    input  logic        [      GenW-1:0] notch_pending_generation_i,
    output logic                         notch_apply_o,
    output logic        [      GenW-1:0] notch_apply_generation_o,
    output dfe_status_t                  status_o,
    input  logic                         fe_valid_i,
    input  logic        [           2:0] fe_sample_i,
    output logic        [           5:0] fe_gain_o,
    output logic                         dfe_valid_o,
    output dfe_sample_t                  dfe_sample_o
);

  localparam int unsigned InputW = 4;
  localparam int unsigned TableW = 8;
  localparam int unsigned TableIndexW = 6;
  localparam int unsigned MixW = 11;
  localparam int unsigned Taps = 11;
  localparam int unsigned PairW = MixW + 1;
  localparam int unsigned SumW = 21;
  localparam int unsigned FilterShift = 9;
  localparam int unsigned FilterW = 12;
  localparam int unsigned ShiftW = 4;
  localparam int signed OutMax = 7;

  typedef struct packed {
    logic signed [FilterW-1:0] i;
    logic signed [FilterW-1:0] q;
  } filter_sample_t;

  // Round half away from zero, then shift right arithmetically
  function automatic logic signed [SumW-1:0] round_shift(input logic signed [SumW-1:0] value,
                                                         input logic [ShiftW:0] shift);
    logic signed [SumW:0] half;
    logic signed [SumW:0] biased;
    if (shift == '0) begin
      return value;
    end
    half   = (SumW + 1)'(1) <<< (shift - 1'b1);
    biased = (SumW + 1)'(value) + half - ((value < 0) ? (SumW + 1)'(1) : (SumW + 1)'(0));
    return SumW'(biased >>> shift);
  endfunction

  // Saturate to the symmetric 4-bit range
  function automatic logic signed [DfeW-1:0] saturate(input logic signed [SumW-1:0] value);
    if (value > SumW'(OutMax)) begin
      return DfeW'(OutMax);
    end
    if (value < -SumW'(OutMax)) begin
      return -DfeW'(OutMax);
    end
    return DfeW'(value);
  endfunction

  // Decode the front-end sample and step the NCO
  logic [NcoW-1:0] phase_q;
  logic input_valid_q;
  logic signed [InputW-1:0] input_value_q;
  logic [TableIndexW-1:0] input_index_q;
  logic [1:0] magnitude;
  logic signed [InputW-1:0] decoded;

  always_comb begin
    magnitude = cfg_i.three_bit ? fe_sample_i[1:0] : {1'b0, fe_sample_i[1]};
    decoded   = signed'({1'b0, magnitude, 1'b1});
    if (fe_sample_i[2]) begin
      decoded = -decoded;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      input_valid_q <= 1'b0;
      input_value_q <= '0;
      input_index_q <= '0;
    end else begin
      input_valid_q <= fe_valid_i;
      if (fe_valid_i) begin
        phase_q <= phase_q + cfg_i.if_freq;
        input_value_q <= decoded;
        input_index_q <= phase_q[NcoW-1-:TableIndexW];
      end
    end
  end

  // Pulse blanker stage, pass-through until the blanker is built
  logic blank_valid_q;
  logic signed [InputW-1:0] blank_value_q;
  logic [TableIndexW-1:0] blank_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blank_valid_q <= 1'b0;
      blank_value_q <= '0;
      blank_index_q <= '0;
    end else begin
      blank_valid_q <= input_valid_q;
      if (input_valid_q) begin
        blank_value_q <= input_value_q;
        blank_index_q <= input_index_q;
      end
    end
  end

  // AGC histogram tap, gain code from the manual setting until the AGC is built
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_gain_o <= '0;
    end else begin
      fe_gain_o <= cfg_i.manual_gain;
    end
  end

  // Look up cosine and sine
  logic signed [TableW-1:0] table_cos;
  logic signed [TableW-1:0] table_sin;
  logic lookup_valid_q;
  logic signed [InputW-1:0] lookup_value_q;
  logic signed [TableW-1:0] lookup_cos_q;
  logic signed [TableW-1:0] lookup_sin_q;

  bul_dfe_nco_table u_nco_table (
      .index_i(blank_index_q),
      .cos_o  (table_cos),
      .sin_o  (table_sin)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      lookup_value_q <= '0;
      lookup_cos_q   <= '0;
      lookup_sin_q   <= '0;
    end else begin
      lookup_valid_q <= blank_valid_q;
      if (blank_valid_q) begin
        lookup_value_q <= blank_value_q;
        lookup_cos_q   <= table_cos;
        lookup_sin_q   <= table_sin;
      end
    end
  end

  // Mix down into the filter delay line
  logic signed [MixW-1:0] mix_i;
  logic signed [MixW-1:0] mix_q;
  logic signed [MixW-1:0] line_i_q[Taps];
  logic signed [MixW-1:0] line_q_q[Taps];
  logic odd_q;
  logic fire_q;

  assign mix_i = MixW'(lookup_value_q) * MixW'(lookup_cos_q);
  assign mix_q = -(MixW'(lookup_value_q) * MixW'(lookup_sin_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tap = 0; tap < Taps; tap++) begin
        line_i_q[tap] <= '0;
        line_q_q[tap] <= '0;
      end
      odd_q  <= 1'b0;
      fire_q <= 1'b0;
    end else begin
      fire_q <= lookup_valid_q & odd_q;
      if (lookup_valid_q) begin
        line_i_q[0] <= mix_i;
        line_q_q[0] <= mix_q;
        for (int unsigned tap = 1; tap < Taps; tap++) begin
          line_i_q[tap] <= line_i_q[tap-1];
          line_q_q[tap] <= line_q_q[tap-1];
        end
        odd_q <= ~odd_q;
      end
    end
  end

  // Add the symmetric tap pairs
  logic pair_valid_q;
  logic signed [PairW-1:0] pair_outer_i_q;
  logic signed [PairW-1:0] pair_outer_q_q;
  logic signed [PairW-1:0] pair_middle_i_q;
  logic signed [PairW-1:0] pair_middle_q_q;
  logic signed [PairW-1:0] pair_inner_i_q;
  logic signed [PairW-1:0] pair_inner_q_q;
  logic signed [MixW-1:0] pair_centre_i_q;
  logic signed [MixW-1:0] pair_centre_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_outer_i_q <= '0;
      pair_outer_q_q <= '0;
      pair_middle_i_q <= '0;
      pair_middle_q_q <= '0;
      pair_inner_i_q <= '0;
      pair_inner_q_q <= '0;
      pair_centre_i_q <= '0;
      pair_centre_q_q <= '0;
    end else begin
      pair_valid_q <= fire_q;
      if (fire_q) begin
        pair_outer_i_q  <= PairW'(line_i_q[0]) + PairW'(line_i_q[10]);
        pair_outer_q_q  <= PairW'(line_q_q[0]) + PairW'(line_q_q[10]);
        pair_middle_i_q <= PairW'(line_i_q[2]) + PairW'(line_i_q[8]);
        pair_middle_q_q <= PairW'(line_q_q[2]) + PairW'(line_q_q[8]);
        pair_inner_i_q  <= PairW'(line_i_q[4]) + PairW'(line_i_q[6]);
        pair_inner_q_q  <= PairW'(line_q_q[4]) + PairW'(line_q_q[6]);
        pair_centre_i_q <= line_i_q[5];
        pair_centre_q_q <= line_q_q[5];
      end
    end
  end

  // Weight the pairs by 3, -25, 150 and 256
  logic term_valid_q;
  logic signed [SumW-1:0] term_outer_i_q;
  logic signed [SumW-1:0] term_outer_q_q;
  logic signed [SumW-1:0] term_inner_i_q;
  logic signed [SumW-1:0] term_inner_q_q;

  function automatic logic signed [SumW-1:0] weight_outer(input logic signed [PairW-1:0] outer,
                                                          input logic signed [PairW-1:0] middle);
    logic signed [SumW-1:0] a;
    logic signed [SumW-1:0] b;
    a = SumW'(outer);
    b = SumW'(middle);
    return (a <<< 1) + a - (b <<< 4) - (b <<< 3) - b;
  endfunction

  function automatic logic signed [SumW-1:0] weight_inner(input logic signed [PairW-1:0] inner,
                                                          input logic signed [MixW-1:0] centre);
    logic signed [SumW-1:0] c;
    logic signed [SumW-1:0] d;
    c = SumW'(inner);
    d = SumW'(centre);
    return (c <<< 7) + (c <<< 4) + (c <<< 2) + (c <<< 1) + (d <<< 8);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q   <= 1'b0;
      term_outer_i_q <= '0;
      term_outer_q_q <= '0;
      term_inner_i_q <= '0;
      term_inner_q_q <= '0;
    end else begin
      term_valid_q <= pair_valid_q;
      if (pair_valid_q) begin
        term_outer_i_q <= weight_outer(pair_outer_i_q, pair_middle_i_q);
        term_outer_q_q <= weight_outer(pair_outer_q_q, pair_middle_q_q);
        term_inner_i_q <= weight_inner(pair_inner_i_q, pair_centre_i_q);
        term_inner_q_q <= weight_inner(pair_inner_q_q, pair_centre_q_q);
      end
    end
  end

  // Sum the filter output
  logic sum_valid_q;
  logic signed [SumW-1:0] sum_i_q;
  logic signed [SumW-1:0] sum_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_i_q <= '0;
      sum_q_q <= '0;
    end else begin
      sum_valid_q <= term_valid_q;
      if (term_valid_q) begin
        sum_i_q <= term_outer_i_q + term_inner_i_q;
        sum_q_q <= term_outer_q_q + term_inner_q_q;
      end
    end
  end

  // Round to the 12-bit filter output
  logic filter_valid_q;
  filter_sample_t filter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_valid_q <= 1'b0;
      filter_q <= '0;
    end else begin
      filter_valid_q <= sum_valid_q;
      if (sum_valid_q) begin
        filter_q.i <= FilterW'(round_shift(sum_i_q, (ShiftW + 1)'(FilterShift)));
        filter_q.q <= FilterW'(round_shift(sum_q_q, (ShiftW + 1)'(FilterShift)));
      end
    end
  end

  // Notch filter stages, pass-through until the notches are built
  logic notch0_valid_q;
  filter_sample_t notch0_q;
  logic notch1_valid_q;
  filter_sample_t notch1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notch0_valid_q <= 1'b0;
      notch0_q <= '0;
      notch1_valid_q <= 1'b0;
      notch1_q <= '0;
    end else begin
      notch0_valid_q <= filter_valid_q;
      notch1_valid_q <= notch0_valid_q;
      if (filter_valid_q) begin
        notch0_q <= filter_q;
      end
      if (notch0_valid_q) begin
        notch1_q <= notch0_q;
      end
    end
  end

  // Requantize to 4-bit I and Q
  logic [ShiftW:0] requant_shift;

  assign requant_shift = {1'b0, cfg_i.requant_shift};

  // Notch bank and status, not built yet
  assign notch_apply_o = 1'b0;
  assign notch_apply_generation_o = '0;
  always_comb begin
    status_o = '0;
    status_o.gain = fe_gain_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_valid_o  <= 1'b0;
      dfe_sample_o <= '0;
    end else begin
      dfe_valid_o <= notch1_valid_q;
      if (notch1_valid_q) begin
        dfe_sample_o.i <= saturate(round_shift(SumW'(notch1_q.i), requant_shift));
        dfe_sample_o.q <= saturate(round_shift(SumW'(notch1_q.q), requant_shift));
      end
    end
  end

  // Check the strobe rates and outputs
  `BUL_ASSERT(FeValidSpacing, fe_valid_i |=> !fe_valid_i, clk_i, rst_ni)
  `BUL_ASSERT(DfeValidSpacing, dfe_valid_o |=> !dfe_valid_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ConfigKnown, cfg_i, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(DfeValidKnown, dfe_valid_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(DfeSampleKnown, dfe_sample_o, clk_i, rst_ni)
  `BUL_ASSERT(DfeSampleSymmetric, dfe_valid_o |-> (dfe_sample_o.i != -8 && dfe_sample_o.q != -8),
              clk_i, rst_ni)

endmodule
