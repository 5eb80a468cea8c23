// Acquisition resampler

`include "bul_assert.svh"

module bul_acq_resampler
  import bul_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   dfe_valid_i,
    input  dfe_sample_t            dfe_sample_i,
    input  sample_time_t           sample_time_i,
    output logic                   acq_valid_o,
    output acq_sample_t            acq_sample_o,
    output logic                   acq_block_start_o,
    output logic         [MsW-1:0] acq_ms_o
);

  localparam int unsigned CounterW = 10;
  localparam int unsigned CounterStep = 256;
  localparam int unsigned CounterModulus = CaChips;
  localparam int unsigned SumW = 6;
  localparam int unsigned ThresholdW = 5;
  localparam int unsigned ThresholdReset = 4;
  localparam int unsigned ThresholdMax = 27;
  localparam int unsigned CountW = 13;
  localparam int unsigned CountHigh = 1536;
  localparam int unsigned CountLow = 1024;

  // Find the interval end with the modulo counter
  logic started_q;
  logic [CounterW-1:0] counter_q;
  logic [CounterW-1:0] counter_base;
  logic [CounterW:0] counter_next;
  logic signed [SumW-1:0] sum_i_q;
  logic signed [SumW-1:0] sum_q_q;
  logic signed [SumW-1:0] total_i;
  logic signed [SumW-1:0] total_q;
  logic first_q;
  logic [MsW-1:0] ms_q;
  logic take;
  logic dump;

  assign take = dfe_valid_i & (started_q | sample_time_i.ms_start);
  assign counter_base = sample_time_i.ms_start ? '0 : counter_q;
  assign counter_next = {1'b0, counter_base} + (CounterW + 1)'(CounterStep);
  assign dump = counter_next >= (CounterW + 1)'(CounterModulus);

  always_comb begin
    if (sample_time_i.ms_start) begin
      total_i = SumW'(dfe_sample_i.i);
      total_q = SumW'(dfe_sample_i.q);
    end else begin
      total_i = sum_i_q + SumW'(dfe_sample_i.i);
      total_q = sum_q_q + SumW'(dfe_sample_i.q);
    end
  end

  // Integrate and dump
  logic dump_valid_q;
  logic dump_first_q;
  logic [MsW-1:0] dump_ms_q;
  logic signed [SumW-1:0] dump_i_q;
  logic signed [SumW-1:0] dump_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      counter_q <= '0;
      sum_i_q <= '0;
      sum_q_q <= '0;
      first_q <= 1'b0;
      ms_q <= '0;
      dump_valid_q <= 1'b0;
      dump_first_q <= 1'b0;
      dump_ms_q <= '0;
      dump_i_q <= '0;
      dump_q_q <= '0;
    end else begin
      dump_valid_q <= take & dump;
      if (take) begin
        started_q <= 1'b1;
        if (sample_time_i.ms_start) begin
          ms_q <= sample_time_i.ms_count;
        end
        if (dump) begin
          counter_q <= CounterW'(counter_next - (CounterW + 1)'(CounterModulus));
          sum_i_q <= '0;
          sum_q_q <= '0;
          first_q <= 1'b0;
          dump_first_q <= sample_time_i.ms_start | first_q;
          dump_ms_q <= sample_time_i.ms_start ? sample_time_i.ms_count : ms_q;
          dump_i_q <= total_i;
          dump_q_q <= total_q;
        end else begin
          counter_q <= CounterW'(counter_next);
          sum_i_q   <= total_i;
          sum_q_q   <= total_q;
          first_q   <= sample_time_i.ms_start | first_q;
        end
      end
    end
  end

  // Quantize against the threshold
  logic [ThresholdW-1:0] threshold_q;
  logic [CountW-1:0] count_q;
  logic [SumW-1:0] magnitude_i;
  logic [SumW-1:0] magnitude_q;
  acq_sample_t quantized;

  assign magnitude_i = unsigned'(dump_i_q[SumW-1] ? -dump_i_q : dump_i_q);
  assign magnitude_q = unsigned'(dump_q_q[SumW-1] ? -dump_q_q : dump_q_q);

  always_comb begin
    quantized.i.sign = dump_i_q[SumW-1];
    quantized.i.mag  = magnitude_i > SumW'(threshold_q);
    quantized.q.sign = dump_q_q[SumW-1];
    quantized.q.mag  = magnitude_q > SumW'(threshold_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_valid_o <= 1'b0;
      acq_sample_o <= '0;
      acq_block_start_o <= 1'b0;
      acq_ms_o <= '0;
    end else begin
      acq_valid_o <= dump_valid_q;
      if (dump_valid_q) begin
        acq_sample_o <= quantized;
        acq_block_start_o <= dump_first_q;
        acq_ms_o <= dump_ms_q;
      end
    end
  end

  // Adapt the threshold once per millisecond
  logic update;
  logic [1:0] above;
  logic [CountW:0] count_sum;

  assign update = dfe_valid_i & sample_time_i.ms_start & started_q;
  assign above = {1'b0, quantized.i.mag} + {1'b0, quantized.q.mag};
  assign count_sum = {1'b0, count_q} + (CountW + 1)'(above);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= ThresholdW'(ThresholdReset);
      count_q <= '0;
    end else if (update) begin
      count_q <= '0;
      if (count_q >= CountW'(CountHigh) && threshold_q < ThresholdW'(ThresholdMax)) begin
        threshold_q <= threshold_q + 1'b1;
      end else if (count_q < CountW'(CountLow) && threshold_q != '0) begin
        threshold_q <= threshold_q - 1'b1;
      end
    end else if (dump_valid_q) begin
      count_q <= count_sum[CountW] ? '1 : count_sum[CountW-1:0];
    end
  end

  // Check rates, counter range and update spacing
  `BUL_ASSERT(TimeKnown, dfe_valid_i |-> !$isunknown(sample_time_i), clk_i, rst_ni)
  `BUL_ASSERT(DfeValidSpacing, dfe_valid_i |=> !dfe_valid_i, clk_i, rst_ni)
  `BUL_ASSERT(CounterRange, counter_q < CounterW'(CounterModulus), clk_i, rst_ni)
  `BUL_ASSERT(UpdateApartFromCount, !(update && dump_valid_q), clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(AcqValidKnown, acq_valid_o, clk_i, rst_ni)
  `BUL_ASSERT(AcqSampleKnown, acq_valid_o |-> !$isunknown
                              ({acq_sample_o, acq_block_start_o, acq_ms_o}), clk_i, rst_ni)

endmodule
