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

  // Register the settings used after the input clock
  typedef struct packed {
    logic [NcoW-1:0] if_freq;
    logic [3:0] requant_shift;
    logic [15:0] agc_target;
    logic [5:0] agc_gain_min;
    logic [5:0] agc_gain_max;
    logic [3:0] agc_step;
    logic agc_hold;
  } gain_cfg_t;

  gain_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q.if_freq <= cfg_i.if_freq;
      cfg_q.requant_shift <= cfg_i.requant_shift;
      cfg_q.agc_target <= cfg_i.agc_target;
      cfg_q.agc_gain_min <= cfg_i.agc_gain_min;
      cfg_q.agc_gain_max <= cfg_i.agc_gain_max;
      cfg_q.agc_step <= cfg_i.agc_step;
      cfg_q.agc_hold <= cfg_i.agc_hold;
    end
  end

  // Decode the front-end sample and step the NCO
  logic [NcoW-1:0] phase_q;
  logic input_valid_q;
  logic signed [InputW-1:0] input_value_q;
  logic [TableIndexW-1:0] input_index_q;
  logic [2:0] input_code_q;
  logic input_large_q;
  logic [1:0] magnitude;
  logic signed [InputW-1:0] decoded;

  always_comb begin
    magnitude = cfg_i.three_bit ? fe_sample_i[1:0] : {fe_sample_i[1], fe_sample_i[1]};
    decoded   = signed'({1'b0, cfg_i.three_bit ? magnitude : {1'b0, fe_sample_i[1]}, 1'b1});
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
      input_code_q <= '0;
      input_large_q <= 1'b0;
    end else begin
      input_valid_q <= fe_valid_i;
      // Step the phase in the clock after the strobe, with the frequency of the strobe clock
      if (input_valid_q) begin
        phase_q <= phase_q + cfg_q.if_freq;
      end
      if (fe_valid_i) begin
        input_value_q <= decoded;
        input_index_q <= phase_q[NcoW-1-:TableIndexW];
        input_code_q  <= {fe_sample_i[2], magnitude};
        input_large_q <= magnitude == 2'b11;
      end
    end
  end

  // Blank pulses
  logic blank;
  logic [31:0] blanked_count;

  bul_dfe_blanker u_blanker (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (cfg_i.blanker_enable),
      .threshold_i    (cfg_i.blanker_threshold),
      .window_i       (cfg_i.blanker_window),
      .hold_i         (cfg_i.blanker_hold),
      .valid_i        (input_valid_q),
      .large_i        (input_large_q),
      .blank_o        (blank),
      .blanked_count_o(blanked_count)
  );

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
        blank_value_q <= blank ? '0 : input_value_q;
        blank_index_q <= input_index_q;
      end
    end
  end

  // Count the input codes and steer the gain
  logic [15:0] window_count;
  logic [AgcCodes-1:0][AgcCountW-1:0] histogram;

  bul_dfe_agc u_agc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (cfg_i.agc_enable),
      .hold_i        (cfg_q.agc_hold),
      .manual_gain_i (cfg_i.manual_gain),
      .window_i      (cfg_i.agc_window),
      .target_i      (cfg_q.agc_target),
      .gain_min_i    (cfg_q.agc_gain_min),
      .gain_max_i    (cfg_q.agc_gain_max),
      .step_i        (cfg_q.agc_step),
      .valid_i       (input_valid_q),
      .code_i        (input_code_q),
      .gain_o        (fe_gain_o),
      .window_count_o(window_count),
      .histogram_o   (histogram)
  );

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

  // Apply the pending notch bank between two DFE samples
  localparam int unsigned ApplyDelay = 4;

  logic [ApplyDelay-1:0] apply_point_q;
  logic apply;
  notch_cfg_t [NumNotches-1:0] bank_q;
  notch_cfg_t bank_late_q;
  logic [GenW-1:0] bank_generation_q;

  assign apply = apply_point_q[ApplyDelay-1] && notch_pending_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_point_q <= '0;
      bank_q <= '0;
      bank_late_q <= '0;
      bank_generation_q <= '0;
      notch_apply_o <= 1'b0;
      notch_apply_generation_o <= '0;
    end else begin
      apply_point_q <= {apply_point_q[ApplyDelay-2:0], filter_valid_q};
      bank_late_q   <= bank_q[1];
      notch_apply_o <= apply;
      if (apply) begin
        bank_q <= notch_pending_i;
        bank_generation_q <= notch_pending_generation_i;
        notch_apply_generation_o <= notch_pending_generation_i;
      end
    end
  end

  // Remove up to two narrowband interferers. Both notches steer on the
  // output of notch 1, so that neither is pulled by the tone the other holds.
  logic notch0_valid;
  logic signed [FilterW-1:0] notch0_i;
  logic signed [FilterW-1:0] notch0_q;
  logic notch1_valid;
  logic signed [FilterW-1:0] notch1_i;
  logic signed [FilterW-1:0] notch1_q;
  notch_status_t [NumNotches-1:0] notch_status;

  bul_dfe_notch #(
      .SampleW(FilterW)
  ) u_notch0 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cfg_i   (bank_q[0]),
      .valid_i (filter_valid_q),
      .in_i_i  (filter_q.i),
      .in_q_i  (filter_q.q),
      .cascade_i_i(notch1_i),
      .cascade_q_i(notch1_q),
      .valid_o (notch0_valid),
      .out_i_o (notch0_i),
      .out_q_o (notch0_q),
      .status_o(notch_status[0])
  );

  bul_dfe_notch #(
      .SampleW(FilterW)
  ) u_notch1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cfg_i   (bank_late_q),
      .valid_i (notch0_valid),
      .in_i_i  (notch0_i),
      .in_q_i  (notch0_q),
      .cascade_i_i(notch1_i),
      .cascade_q_i(notch1_q),
      .valid_o (notch1_valid),
      .out_i_o (notch1_i),
      .out_q_o (notch1_q),
      .status_o(notch_status[1])
  );

  // Report the status
  always_comb begin
    status_o = '0;
    status_o.gain = fe_gain_o;
    status_o.window_count = window_count;
    status_o.histogram = histogram;
    status_o.blanked_count = blanked_count;
    status_o.notch = notch_status;
    status_o.notch_generation = bank_generation_q;
  end

  // Requantize to 4-bit I and Q
  logic [ShiftW:0] requant_shift;

  assign requant_shift = {1'b0, cfg_q.requant_shift};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_valid_o  <= 1'b0;
      dfe_sample_o <= '0;
    end else begin
      dfe_valid_o <= notch1_valid;
      if (notch1_valid) begin
        dfe_sample_o.i <= saturate(round_shift(SumW'(notch1_i), requant_shift));
        dfe_sample_o.q <= saturate(round_shift(SumW'(notch1_q), requant_shift));
      end
    end
  end

  // Check the strobe rates and outputs
  localparam int unsigned StrobeGap = 5;

  logic [2:0] fe_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_gap_q <= 3'(StrobeGap);
    end else if (fe_valid_i) begin
      fe_gap_q <= '0;
    end else if (fe_gap_q != 3'(StrobeGap)) begin
      fe_gap_q <= fe_gap_q + 3'd1;
    end
  end

  `BUL_ASSERT(FeValidSpacing, fe_valid_i |-> fe_gap_q == 3'(StrobeGap), clk_i, rst_ni)
  `BUL_ASSERT(ApplyPulse, notch_apply_o |=> !notch_apply_o, clk_i, rst_ni)
  `BUL_ASSERT(ApplyBetweenSamples, apply |-> !filter_valid_q && !notch0_valid && !notch1_valid,
              clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ApplyKnown, notch_apply_o, clk_i, rst_ni)
  `BUL_ASSERT(DfeValidSpacing, dfe_valid_o |=> !dfe_valid_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ConfigKnown, cfg_i, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(DfeValidKnown, dfe_valid_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(DfeSampleKnown, dfe_sample_o, clk_i, rst_ni)
  `BUL_ASSERT(DfeSampleSymmetric, dfe_valid_o |-> (dfe_sample_o.i != -8 && dfe_sample_o.q != -8),
              clk_i, rst_ni)

endmodule
