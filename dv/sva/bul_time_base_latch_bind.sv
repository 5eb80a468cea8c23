// Time base latch request checks, bound into the time base

bind bul_time_base bul_time_base_latch_check u_latch_check (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .latch_request_i      (latch_request_i),
    .dfe_valid_i          (dfe_valid_i),
    .meas_epoch_i         (sample_time_o.meas_epoch),
    .epoch_number_i       (sample_time_o.epoch_number),
    .status_epoch_number_i(status_o.epoch_number),
    .epoch_event_i        (epoch_event_o)
);
