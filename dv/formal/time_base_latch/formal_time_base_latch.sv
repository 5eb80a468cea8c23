// Time base latch request proof

module formal_time_base_latch
  import bul_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input time_cfg_t cfg_i,
    input logic      meas_request_i,
    input logic      latch_request_i,
    input logic      time_mark_i,
    input logic      dfe_valid_i
);

  localparam int unsigned StrobeBound = 12;

  sample_time_t sample_time;
  time_status_t status;
  logic epoch_event;
  logic time_mark_event;
  logic pps;
  logic pps_event;

  bul_time_base u_time_base (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .meas_request_i   (meas_request_i),
      .latch_request_i  (latch_request_i),
      .time_mark_i      (time_mark_i),
      .dfe_valid_i      (dfe_valid_i),
      .sample_time_o    (sample_time),
      .status_o         (status),
      .epoch_event_o    (epoch_event),
      .time_mark_event_o(time_mark_event),
      .pps_o            (pps),
      .pps_event_o      (pps_event)
  );

  // Start in reset and stay out of it
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Strobe the DFE at least once in every 12 clocks
  logic [3:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else begin
      gap_q <= dfe_valid_i ? 4'd1 : gap_q + 4'd1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (dfe_valid_i || gap_q < 4'(StrobeBound));
    end
  end

  bul_time_base_latch_check #(
      .StrobeBound(StrobeBound)
  ) u_check (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .latch_request_i      (latch_request_i),
      .dfe_valid_i          (dfe_valid_i),
      .meas_epoch_i         (sample_time.meas_epoch),
      .epoch_number_i       (sample_time.epoch_number),
      .status_epoch_number_i(status.epoch_number),
      .epoch_event_i        (epoch_event)
  );

  // Relate the checker to the strobe gap and the held request, as lemmas
  // for the induction
  always_comb begin
    if (rst_ni) begin
      assert (gap_q <= 4'(StrobeBound));
      if (u_check.pending_q) begin
        assert (u_time_base.latch_held_q);
        assert (4'(u_check.age_q) <= gap_q);
      end
    end
  end

endmodule
