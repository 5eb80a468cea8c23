// Loop processor lock state and tracking mode

module bul_loop_mode
  import bul_pkg::*;
#(
    parameter int unsigned AngleW   = 16,
    parameter int unsigned ErrorW   = 16,
    parameter int unsigned WordW    = 32,
    parameter int unsigned WordSelW = 5
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       check_i,
    input  logic                       fresh_i,
    input  logic                       restore_i,
    input  track_mode_e                stored_mode_i,
    input  logic                       stored_pll_lock_i,
    input  logic                       stored_fll_lock_i,
    input  logic                       load_valid_i,
    input  logic        [WordSelW-1:0] load_word_i,
    input  logic        [   WordW-1:0] load_data_i,
    input  logic                       metric_i,
    input  logic                       lock_i,
    input  logic                       change_i,
    // The coefficients, start fields and lane fields of the bank are not used here
    // verilator lint_off UNUSEDSIGNAL
    input  chan_cfg_t                  bank_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [  AngleW-1:0] theta_i,
    input  logic signed [  ErrorW-1:0] phase_error_i,
    input  logic signed [  ErrorW-1:0] freq_error_i,
    input  logic                       had_prev_i,
    input  logic                       bit_sync_i,
    input  logic                       published_i,
    input  logic        [        15:0] cn0_i,
    output track_mode_e                mode_o,
    output logic                       locked_mode_o,
    output logic                       pll_lock_o,
    output logic                       fll_lock_o,
    output logic                       lost_o,
    output logic                       stop_o,
    output logic        [  AngleW-1:0] prev_angle_o,
    output logic        [   WordW-1:0] angle_word_o,
    output logic        [   WordW-1:0] metric_word_o
);

  `include "bul_assert.svh"

  localparam int unsigned MetricW = 16;
  localparam int unsigned CountW = 8;
  localparam logic [MetricW-1:0] MetricInit = MetricW'(16384);
  localparam logic [WordSelW-1:0] AngleWord = WordSelW'(3);
  localparam logic [WordSelW-1:0] MetricWord = WordSelW'(4);

  logic [AngleW-1:0] prev_angle_q;
  logic [MetricW-1:0] pll_metric_q;
  logic [MetricW-1:0] fll_metric_q;
  logic [CountW-1:0] pll_count_q;
  logic [CountW-1:0] fll_count_q;
  logic pll_lock_q;
  logic fll_lock_q;
  track_mode_e mode_q;
  logic lost_q;
  logic stop_q;
  logic locked_mode;
  logic [MetricW-1:0] pll_metric_next;
  logic [MetricW-1:0] fll_metric_next;
  logic pll_lock_next;
  logic fll_lock_next;
  logic [CountW-1:0] pll_count_next;
  logic [CountW-1:0] fll_count_next;
  logic lock_lost;

  // Lock detectors
  assign locked_mode = (mode_q == TrackPll) || (mode_q == TrackWeak);

  bul_loop_lock #(
      .ErrorW (ErrorW),
      .MetricW(MetricW),
      .CountW (CountW)
  ) u_lock (
      .pll_metric_i   (pll_metric_q),
      .fll_metric_i   (fll_metric_q),
      .phase_error_i  (phase_error_i),
      .freq_error_i   (freq_error_i),
      .average_i      (bank_i.lock_average),
      .pll_metric_o   (pll_metric_next),
      .fll_metric_o   (fll_metric_next),
      .pll_threshold_i(bank_i.pll_lock_threshold),
      .fll_threshold_i(bank_i.fll_lock_threshold),
      .lock_count_i   (bank_i.lock_count),
      .had_prev_i     (had_prev_i),
      .locked_mode_i  (locked_mode),
      .pll_lock_i     (pll_lock_q),
      .fll_lock_i     (fll_lock_q),
      .pll_count_i    (pll_count_q),
      .fll_count_i    (fll_count_q),
      .pll_lock_o     (pll_lock_next),
      .fll_lock_o     (fll_lock_next),
      .pll_count_o    (pll_count_next),
      .fll_count_o    (fll_count_next),
      .lost_o         (lock_lost)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_angle_q <= '0;
      pll_metric_q <= '0;
      fll_metric_q <= '0;
      pll_count_q <= '0;
      fll_count_q <= '0;
      pll_lock_q <= 1'b0;
      fll_lock_q <= 1'b0;
      mode_q <= TrackFll;
      lost_q <= 1'b0;
      stop_q <= 1'b0;
    end else begin
      // Start a dump from the initial state or the channel flops
      if (check_i) begin
        lost_q <= 1'b0;
        stop_q <= 1'b0;
      end
      if (fresh_i) begin
        mode_q <= TrackFll;
        pll_lock_q <= 1'b0;
        fll_lock_q <= 1'b0;
        prev_angle_q <= '0;
        pll_metric_q <= MetricInit;
        fll_metric_q <= MetricInit;
        pll_count_q <= '0;
        fll_count_q <= '0;
      end
      if (restore_i) begin
        mode_q <= stored_mode_i;
        pll_lock_q <= stored_pll_lock_i;
        fll_lock_q <= stored_fll_lock_i;
      end

      // Take the metrics and counts from the state RAM
      if (load_valid_i && load_word_i == AngleWord) begin
        {prev_angle_q, pll_metric_q} <= load_data_i;
      end
      if (load_valid_i && load_word_i == MetricWord) begin
        {fll_metric_q, pll_count_q, fll_count_q} <= load_data_i;
      end

      // Filter the error magnitudes
      if (metric_i) begin
        pll_metric_q <= pll_metric_next;
        if (had_prev_i) begin
          fll_metric_q <= fll_metric_next;
        end
        prev_angle_q <= theta_i;
      end

      // Debounce the lock flags
      if (lock_i) begin
        pll_lock_q <= pll_lock_next;
        fll_lock_q <= fll_lock_next;
        pll_count_q <= pll_count_next;
        fll_count_q <= fll_count_next;
        lost_q <= lock_lost;
      end

      // Change mode
      if (change_i) begin
        if (mode_q == TrackFll && fll_lock_q) begin
          mode_q <= TrackPll;
        end else if (lost_q && bank_i.fallback_stop) begin
          mode_q <= TrackStopped;
          stop_q <= 1'b1;
        end else if (lost_q) begin
          mode_q <= TrackFll;
          pll_lock_q <= 1'b0;
          fll_lock_q <= 1'b0;
          pll_count_q <= '0;
          fll_count_q <= '0;
          pll_metric_q <= MetricInit;
          fll_metric_q <= MetricInit;
        end else if (mode_q == TrackPll && bank_i.weak_enable && bit_sync_i && published_i &&
                     cn0_i < bank_i.weak_enter_cn0) begin
          mode_q <= TrackWeak;
        end else if (mode_q == TrackWeak &&
                     (!bank_i.weak_enable || (published_i && cn0_i > bank_i.weak_exit_cn0))) begin
          mode_q <= TrackPll;
        end
      end
    end
  end

  assign mode_o = mode_q;
  assign locked_mode_o = locked_mode;
  assign pll_lock_o = pll_lock_q;
  assign fll_lock_o = fll_lock_q;
  assign lost_o = lost_q;
  assign stop_o = stop_q;
  assign prev_angle_o = prev_angle_q;
  assign angle_word_o = {prev_angle_q, pll_metric_q};
  assign metric_word_o = {fll_metric_q, pll_count_q, fll_count_q};

  `BUL_ASSERT(OneStartKind, !(fresh_i && restore_i), clk_i, rst_ni)
  `BUL_ASSERT(StartOnCheck, fresh_i || restore_i |-> check_i, clk_i, rst_ni)
  `BUL_ASSERT(OneStepAtATime, $onehot0({check_i, load_valid_i, metric_i, lock_i, change_i}), clk_i,
              rst_ni)
  `BUL_ASSERT(StopOnlyInStopped, stop_q |-> mode_q == TrackStopped, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ModeKnown, mode_q, clk_i, rst_ni)

endmodule
