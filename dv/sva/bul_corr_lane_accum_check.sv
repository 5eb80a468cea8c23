// Correlator lane accumulator checks

module bul_corr_lane_accum_check
  import bul_pkg::*;
#(
    parameter int unsigned NumTaps  = 5,
    parameter int unsigned ProductW = 16
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic  [      SlotW-1:0]               slot_i,
    // Pass at the decision stage
    input logic                                  pass_valid_i,
    input logic  [      SlotW-1:0]               pass_slot_i,
    input logic                                  pass_fresh_i,
    input logic                                  pass_close_i,
    input logic  [            4:0]               pass_length_i,
    input logic  [EpochCountW-1:0]               pass_epoch_count_i,
    // Products of the accumulate stage
    input logic  [    NumTaps-1:0][ProductW-1:0] product_i_i,
    input logic  [    NumTaps-1:0][ProductW-1:0] product_q_i,
    // Accumulators and dump register of the checked slot
    input logic  [    NumTaps-1:0][   CorrW+7:0] acc_i_i,
    input logic  [    NumTaps-1:0][   CorrW+7:0] acc_q_i,
    input corr_t [    NumTaps-1:0]               dump_sums_i,
    input logic  [            4:0]               dump_length_i,
    input logic  [EpochCountW-1:0]               dump_epoch_count_i,
    // Dump push
    input logic                                  push_valid_i,
    input logic  [      SlotW-1:0]               push_slot_i
);

  localparam int unsigned FracBits = 8;
  localparam int unsigned AccW = CorrW + FracBits;
  localparam int unsigned AccumDelay = 3;
  localparam logic signed [AccW-1:0] AccMax = $signed({1'b0, {(AccW - 1) {1'b1}}});
  localparam logic signed [AccW-1:0] AccMin = $signed({1'b1, {(AccW - 1) {1'b0}}});

  typedef struct packed {
    logic valid;
    logic fresh;
    logic close;
    logic [4:0] length;
    logic [EpochCountW-1:0] epoch_count;
  } pass_t;

  // Carry the checked slot's passes to the accumulate stage and the push
  pass_t delay_q[AccumDelay+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage <= AccumDelay; stage++) begin
        delay_q[stage] <= '0;
      end
    end else begin
      delay_q[0] <= '{
          valid: pass_valid_i && pass_slot_i == slot_i,
          fresh: pass_fresh_i,
          close: pass_close_i,
          length: pass_length_i,
          epoch_count: pass_epoch_count_i
      };
      for (int unsigned stage = 1; stage <= AccumDelay; stage++) begin
        delay_q[stage] <= delay_q[stage-1];
      end
    end
  end

  // Add with saturation
  function automatic logic signed [AccW-1:0] saturate_add(
      input logic signed [AccW-1:0] acc, input logic signed [ProductW-1:0] product);
    logic signed [AccW:0] sum;
    sum = (AccW + 1)'(acc) + (AccW + 1)'(product);
    if (sum[AccW] != sum[AccW-1]) begin
      return sum[AccW] ? AccMin : AccMax;
    end
    return $signed(sum[AccW-1:0]);
  endfunction

  // Sum the products of the open interval and keep the last closed dump
  pass_t accum_pass;
  logic signed [AccW-1:0] sum_i[NumTaps];
  logic signed [AccW-1:0] sum_q[NumTaps];
  logic signed [AccW-1:0] open_i_q[NumTaps];
  logic signed [AccW-1:0] open_q_q[NumTaps];
  corr_t [NumTaps-1:0] closed_q;
  logic [4:0] closed_length_q;
  logic [EpochCountW-1:0] closed_epoch_count_q;

  assign accum_pass = delay_q[AccumDelay-1];

  always_comb begin
    for (int unsigned tap = 0; tap < NumTaps; tap++) begin
      sum_i[tap] = saturate_add(accum_pass.fresh ? '0 : open_i_q[tap], $signed(product_i_i[tap]));
      sum_q[tap] = saturate_add(accum_pass.fresh ? '0 : open_q_q[tap], $signed(product_q_i[tap]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tap = 0; tap < NumTaps; tap++) begin
        open_i_q[tap] <= '0;
        open_q_q[tap] <= '0;
      end
      closed_q <= '0;
      closed_length_q <= '0;
      closed_epoch_count_q <= '0;
    end else if (accum_pass.valid) begin
      for (int unsigned tap = 0; tap < NumTaps; tap++) begin
        open_i_q[tap] <= accum_pass.close ? '0 : sum_i[tap];
        open_q_q[tap] <= accum_pass.close ? '0 : sum_q[tap];
        if (accum_pass.close) begin
          closed_q[tap].i <= sum_i[tap][AccW-1:FracBits];
          closed_q[tap].q <= sum_q[tap][AccW-1:FracBits];
        end
      end
      if (accum_pass.close) begin
        closed_length_q <= accum_pass.length;
        closed_epoch_count_q <= accum_pass.epoch_count;
      end
    end
  end

  // Compare the slot's accumulators and dump register with the sums
  logic acc_match;
  logic dump_match;
  logic push_expected;

  always_comb begin
    acc_match = 1'b1;
    for (int unsigned tap = 0; tap < NumTaps; tap++) begin
      acc_match &= $signed(acc_i_i[tap]) == open_i_q[tap];
      acc_match &= $signed(acc_q_i[tap]) == open_q_q[tap];
    end
  end
  assign dump_match = dump_sums_i == closed_q && dump_length_i == closed_length_q &&
      dump_epoch_count_i == closed_epoch_count_q;
  assign push_expected = delay_q[AccumDelay].valid && delay_q[AccumDelay].close;

`ifdef FORMAL
  // Check each property as an immediate assertion for the proof
  always_comb begin
    if (rst_ni) begin
      assert (acc_match);
      assert (dump_match);
      assert ((push_valid_i && push_slot_i == slot_i) == push_expected);
    end
  end
`else
  // Check each property as a concurrent assertion in simulation
  AccumHoldsOpenSamples :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_match)
  else $error("slot %0d accumulators differ from the products of its open interval", slot_i);

  DumpHoldsClosedSamples :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dump_match)
  else $error("slot %0d dump register differs from the products of its last interval", slot_i);

  PushFollowsClose :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_i && pass_slot_i == slot_i && pass_close_i |-> ##4 push_valid_i && push_slot_i == slot_i)
  else $error("slot %0d closed a dump without a push", slot_i);

  PushOnlyAfterClose :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i && push_slot_i == slot_i |-> push_expected)
  else $error("slot %0d pushed without closing a dump", slot_i);
`endif

endmodule
