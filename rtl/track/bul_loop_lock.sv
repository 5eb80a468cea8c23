// Lock detectors

module bul_loop_lock #(
    parameter int unsigned ErrorW = 16,
    parameter int unsigned MetricW = 16,
    parameter int unsigned CountW = 8
) (
    // Metric filters
    input  logic        [MetricW-1:0] pll_metric_i,
    input  logic        [MetricW-1:0] fll_metric_i,
    input  logic signed [ ErrorW-1:0] phase_error_i,
    input  logic signed [ ErrorW-1:0] freq_error_i,
    input  logic        [        2:0] average_i,
    output logic        [MetricW-1:0] pll_metric_o,
    output logic        [MetricW-1:0] fll_metric_o,
    // Debounce
    input  logic        [MetricW-1:0] pll_threshold_i,
    input  logic        [MetricW-1:0] fll_threshold_i,
    input  logic        [ CountW-1:0] lock_count_i,
    input  logic                      had_prev_i,
    input  logic                      locked_mode_i,
    input  logic                      pll_lock_i,
    input  logic                      fll_lock_i,
    input  logic        [ CountW-1:0] pll_count_i,
    input  logic        [ CountW-1:0] fll_count_i,
    output logic                      pll_lock_o,
    output logic                      fll_lock_o,
    output logic        [ CountW-1:0] pll_count_o,
    output logic        [ CountW-1:0] fll_count_o,
    output logic                      lost_o
);

  localparam logic [2:0] MetricShiftBase = 3'd3;
  localparam logic [2:0] MetricAverageMax = 3'd5;
  localparam logic [CountW-1:0] CountStep = 1;

  logic [3:0] shift;
  logic [CountW-1:0] lock_needed;
  logic pll_in;
  logic fll_in;

  function automatic logic [MetricW-1:0] metric_step(logic [MetricW-1:0] metric,
                                                     logic signed [ErrorW-1:0] error,
                                                     logic [3:0] step_shift);
    logic [MetricW-1:0] magnitude;
    logic signed [MetricW:0] delta;
    magnitude = error[ErrorW-1] ? MetricW'($unsigned(-error)) : MetricW'($unsigned(error));
    delta = $signed({1'b0, magnitude}) - $signed({1'b0, metric});
    return $unsigned(MetricW'($signed({1'b0, metric}) + (delta >>> step_shift)));
  endfunction

  // Filter the error magnitudes
  assign shift = {1'b0, MetricShiftBase} +
      ((average_i > MetricAverageMax) ? {1'b0, MetricAverageMax} : {1'b0, average_i});
  assign pll_metric_o = metric_step(pll_metric_i, phase_error_i, shift);
  assign fll_metric_o = metric_step(fll_metric_i, freq_error_i, shift);

  // Debounce the lock flags
  assign lock_needed = (lock_count_i == '0) ? CountStep : lock_count_i;
  assign pll_in = (pll_metric_i < pll_threshold_i);
  assign fll_in = (fll_metric_i < fll_threshold_i);

  always_comb begin
    pll_lock_o  = pll_lock_i;
    pll_count_o = '0;
    if (pll_in != pll_lock_i) begin
      pll_count_o = pll_count_i + CountStep;
      if (pll_count_o >= lock_needed) begin
        pll_lock_o  = pll_in;
        pll_count_o = '0;
      end
    end

    fll_lock_o  = fll_lock_i;
    fll_count_o = fll_count_i;
    if (had_prev_i) begin
      fll_count_o = '0;
      if (fll_in != fll_lock_i) begin
        fll_count_o = fll_count_i + CountStep;
        if (fll_count_o >= lock_needed) begin
          fll_lock_o  = fll_in;
          fll_count_o = '0;
        end
      end
    end
  end

  assign lost_o = locked_mode_i && ((pll_lock_i && !pll_lock_o) || (fll_lock_i && !fll_lock_o));

endmodule
