// Correlator lane accumulator proof

module formal_corr_lane_accum
  import bul_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                valid_i,
    input logic        [       SlotW-1:0]      slot_i,
    input logic                                fresh_i,
    input logic                                close_i,
    input logic        [        PrnW-1:0]      prn_i,
    input logic        [        GenW-1:0]      generation_i,
    input logic        [     AssignW-1:0]      assignment_i,
    input logic        [             4:0]      length_ms_i,
    input logic                                partial_i,
    input logic                                superseded_i,
    input logic        [ EpochCountW-1:0]      epoch_count_i,
    input logic        [             4:0]      epoch_phase_i,
    input logic        [SampleCountW-1:0]      close_sample_i,
    input logic signed [             6:0]      wipe_i_i,
    input logic signed [             6:0]      wipe_q_i,
    input logic        [             4:0][5:0] tap_phase_i,
    input logic        [             6:0]      weight_frac_i,
    input logic        [             3:0]      window_i,
    input logic        [       SlotW-1:0]      dump_read_slot_i
);

  localparam int unsigned NumTaps = 5;
  localparam int unsigned ProductW = 16;

  logic dump_push_valid;
  logic [SlotW-1:0] dump_push_slot;
  dump_t dump_read;

  bul_corr_lane_accum #(
      .LaneIndex(0)
  ) u_accum (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (valid_i),
      .slot_i           (slot_i),
      .fresh_i          (fresh_i),
      .close_i          (close_i),
      .prn_i            (prn_i),
      .generation_i     (generation_i),
      .assignment_i     (assignment_i),
      .length_ms_i      (length_ms_i),
      .partial_i        (partial_i),
      .superseded_i     (superseded_i),
      .epoch_count_i    (epoch_count_i),
      .epoch_phase_i    (epoch_phase_i),
      .close_sample_i   (close_sample_i),
      .wipe_i_i         (wipe_i_i),
      .wipe_q_i         (wipe_q_i),
      .tap_phase_i      (tap_phase_i),
      .weight_frac_i    (weight_frac_i),
      .window_i         (window_i),
      .dump_push_valid_o(dump_push_valid),
      .dump_push_slot_o (dump_push_slot),
      .dump_read_slot_i (dump_read_slot_i),
      .dump_read_o      (dump_read)
  );

  // Start in reset and stay out of it
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Give passes of slots 0 to 11, a restart never closing, as the lane does
  always_comb begin
    if (valid_i) begin
      assume (slot_i < SlotW'(SlotsPerLane));
      assume (!(fresh_i && close_i));
    end
  end

  // Check one slot, any of the twelve
  logic [SlotW-1:0] watch_slot_q;

  always_ff @(posedge clk_i) begin
    watch_slot_q <= watch_slot_q;
  end

  always_comb begin
    assume (watch_slot_q < SlotW'(SlotsPerLane));
  end

  // Gather the checked slot's state
  logic [NumTaps-1:0][CorrW+7:0] acc_i;
  logic [NumTaps-1:0][CorrW+7:0] acc_q;
  logic [NumTaps-1:0][ProductW-1:0] product_i;
  logic [NumTaps-1:0][ProductW-1:0] product_q;
  corr_t [NumTaps-1:0] dump_sums;

  always_comb begin
    for (int unsigned tap = 0; tap < NumTaps; tap++) begin
      acc_i[tap] = u_accum.acc_i_q[watch_slot_q][tap];
      acc_q[tap] = u_accum.acc_q_q[watch_slot_q][tap];
      product_i[tap] = u_accum.accum_product_i_q[tap];
      product_q[tap] = u_accum.accum_product_q_q[tap];
    end
    dump_sums = u_accum.dump_sums_q[watch_slot_q];
  end

  // Relate the checker's pass delay to the unit's pipeline, as lemmas for the
  // induction
  logic [2:0] watched_pipe;
  logic [2:0] fresh_pipe;
  logic [2:0] close_pipe;
  logic [2:0][4:0] length_pipe;
  logic [2:0][EpochCountW-1:0] epoch_count_pipe;

  assign watched_pipe = {
    u_accum.accum_pass_q.valid && u_accum.accum_pass_q.slot == watch_slot_q,
    u_accum.product_pass_q.valid && u_accum.product_pass_q.slot == watch_slot_q,
    u_accum.replica_pass_q.valid && u_accum.replica_pass_q.slot == watch_slot_q
  };
  assign fresh_pipe = {
    u_accum.accum_pass_q.fresh, u_accum.product_pass_q.fresh, u_accum.replica_pass_q.fresh
  };
  assign close_pipe = {
    u_accum.accum_pass_q.close, u_accum.product_pass_q.close, u_accum.replica_pass_q.close
  };

  assign length_pipe = {
    u_accum.accum_pass_q.meta.length_ms,
    u_accum.product_pass_q.meta.length_ms,
    u_accum.replica_pass_q.meta.length_ms
  };
  assign epoch_count_pipe = {
    u_accum.accum_pass_q.meta.epoch_count,
    u_accum.product_pass_q.meta.epoch_count,
    u_accum.replica_pass_q.meta.epoch_count
  };

  always_comb begin
    if (rst_ni) begin
      for (int unsigned stage = 0; stage < 3; stage++) begin
        assert (u_check.delay_q[stage].valid == watched_pipe[stage]);
        if (watched_pipe[stage]) begin
          assert (u_check.delay_q[stage].fresh == fresh_pipe[stage]);
          assert (u_check.delay_q[stage].close == close_pipe[stage]);
          assert (u_check.delay_q[stage].length == length_pipe[stage]);
          assert (u_check.delay_q[stage].epoch_count == epoch_count_pipe[stage]);
        end
      end
      if (u_accum.replica_pass_q.valid) assert (u_accum.replica_pass_q.slot < SlotW'(SlotsPerLane));
      if (u_accum.product_pass_q.valid) assert (u_accum.product_pass_q.slot < SlotW'(SlotsPerLane));
      if (u_accum.accum_pass_q.valid) begin
        assert (u_accum.accum_pass_q.slot < SlotW'(SlotsPerLane));
        for (int unsigned tap = 0; tap < NumTaps; tap++) begin
          assert (u_accum.select_i_q[tap] == SlotsPerLane'(1) << u_accum.accum_pass_q.slot);
          assert (u_accum.select_q_q[tap] == SlotsPerLane'(1) << u_accum.accum_pass_q.slot);
        end
      end
    end
  end

  bul_corr_lane_accum_check #(
      .NumTaps (NumTaps),
      .ProductW(ProductW)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slot_i            (watch_slot_q),
      .pass_valid_i      (valid_i),
      .pass_slot_i       (slot_i),
      .pass_fresh_i      (fresh_i),
      .pass_close_i      (close_i),
      .pass_length_i     (length_ms_i),
      .pass_epoch_count_i(epoch_count_i),
      .product_i_i       (product_i),
      .product_q_i       (product_q),
      .acc_i_i           (acc_i),
      .acc_q_i           (acc_q),
      .dump_sums_i       (dump_sums),
      .dump_length_i     (u_accum.dump_meta_q[watch_slot_q].length_ms),
      .dump_epoch_count_i(u_accum.dump_meta_q[watch_slot_q].epoch_count),
      .push_valid_i      (dump_push_valid),
      .push_slot_i       (dump_push_slot)
  );

endmodule
