// Correlator lane accumulator checks, bound into every lane

module bul_corr_lane_accum_checks
  import bul_pkg::*;
#(
    parameter int unsigned NumTaps  = 5,
    parameter int unsigned ProductW = 16,
    parameter int unsigned MetaW    = PrnW + GenW + AssignW + 7 + EpochCountW + 5 + SampleCountW
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          pass_valid_i,
    input logic        [      SlotW-1:0] pass_slot_i,
    input logic                          pass_fresh_i,
    input logic                          pass_close_i,
    input logic        [            4:0] pass_length_i,
    input logic        [EpochCountW-1:0] pass_epoch_count_i,
    input logic signed [   ProductW-1:0] product_i_i       [     NumTaps],
    input logic signed [   ProductW-1:0] product_q_i       [     NumTaps],
    input logic signed [      CorrW+7:0] acc_i_i           [SlotsPerLane][NumTaps],
    input logic signed [      CorrW+7:0] acc_q_i           [SlotsPerLane][NumTaps],
    input corr_t       [    NumTaps-1:0] dump_sums_i       [SlotsPerLane],
    input logic        [      MetaW-1:0] dump_meta_i       [SlotsPerLane],
    input logic                          push_valid_i,
    input logic        [      SlotW-1:0] push_slot_i
);

  // Dump fields of the lane's dump register, in its order
  typedef struct packed {
    logic [PrnW-1:0] prn;
    logic [GenW-1:0] generation;
    logic [AssignW-1:0] assignment;
    logic [4:0] length_ms;
    logic partial;
    logic superseded;
    logic [EpochCountW-1:0] epoch_count;
    logic [4:0] epoch_phase;
    logic [SampleCountW-1:0] close_sample;
  } dump_meta_t;

  // Pack the products of the accumulate stage
  logic [NumTaps-1:0][ProductW-1:0] product_i;
  logic [NumTaps-1:0][ProductW-1:0] product_q;

  always_comb begin
    for (int unsigned tap = 0; tap < NumTaps; tap++) begin
      product_i[tap] = product_i_i[tap];
      product_q[tap] = product_q_i[tap];
    end
  end

  // Check every slot with its own sums
  for (genvar slot = 0; slot < SlotsPerLane; slot++) begin : gen_slot
    logic [NumTaps-1:0][CorrW+7:0] acc_i;
    logic [NumTaps-1:0][CorrW+7:0] acc_q;
    dump_meta_t meta;

    always_comb begin
      for (int unsigned tap = 0; tap < NumTaps; tap++) begin
        acc_i[tap] = acc_i_i[slot][tap];
        acc_q[tap] = acc_q_i[slot][tap];
      end
    end
    assign meta = dump_meta_t'(dump_meta_i[slot]);

    bul_corr_lane_accum_check #(
        .NumTaps (NumTaps),
        .ProductW(ProductW)
    ) u_check (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .slot_i            (SlotW'(slot)),
        .pass_valid_i      (pass_valid_i),
        .pass_slot_i       (pass_slot_i),
        .pass_fresh_i      (pass_fresh_i),
        .pass_close_i      (pass_close_i),
        .pass_length_i     (pass_length_i),
        .pass_epoch_count_i(pass_epoch_count_i),
        .product_i_i       (product_i),
        .product_q_i       (product_q),
        .acc_i_i           (acc_i),
        .acc_q_i           (acc_q),
        .dump_sums_i       (dump_sums_i[slot]),
        .dump_length_i     (meta.length_ms),
        .dump_epoch_count_i(meta.epoch_count),
        .push_valid_i      (push_valid_i),
        .push_slot_i       (push_slot_i)
    );
  end

endmodule

bind bul_corr_lane_accum bul_corr_lane_accum_checks u_accum_checks (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .pass_valid_i      (valid_i),
    .pass_slot_i       (slot_i),
    .pass_fresh_i      (fresh_i),
    .pass_close_i      (close_i),
    .pass_length_i     (length_ms_i),
    .pass_epoch_count_i(epoch_count_i),
    .product_i_i       (accum_product_i_q),
    .product_q_i       (accum_product_q_q),
    .acc_i_i           (acc_i_q),
    .acc_q_i           (acc_q_q),
    .dump_sums_i       (dump_sums_q),
    .dump_meta_i       (dump_meta_q),
    .push_valid_i      (dump_push_valid_o),
    .push_slot_i       (dump_push_slot_o)
);
