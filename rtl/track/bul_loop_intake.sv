// Loop processor dump intake

module bul_loop_intake
  import bul_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic      [   NumLanes-1:0]            dump_push_valid_i,
    input  logic      [   NumLanes-1:0][SlotW-1:0] dump_push_slot_i,
    output logic      [   NumLanes-1:0][SlotW-1:0] dump_read_slot_o,
    input  dump_t     [   NumLanes-1:0]            dump_read_i,
    // One channel's active bank, read as the channel is popped and given two clocks later
    output logic                                   active_read_o,
    output logic      [      ChanW-1:0]            active_channel_o,
    input  logic                                   active_ready_i,
    input  chan_cfg_t                              active_cfg_i,
    input  logic                                   pop_i,
    output logic                                   waiting_o,
    input  logic                                   fetch_i,
    input  logic                                   stored_weak_i,
    input  logic      [    AssignW-1:0]            stored_assignment_i,
    output logic      [      ChanW-1:0]            channel_o,
    output dump_t                                  dump_o,
    output chan_cfg_t                              bank_o
);

  `include "bul_assert.svh"

  localparam logic [ChanW-1:0] LaneChannels = ChanW'(SlotsPerLane);

  logic queue_empty;
  logic [ChanW-1:0] queue_head;
  logic queue_pop;
  logic [NumLanes-1:0][ChanW-1:0] push_channel;
  logic [ChanW-1:0] channel_q;
  logic lane_q;
  logic [NumLanes-1:0][SlotW-1:0] read_slot_q;
  dump_t dump_q;
  chan_cfg_t bank_q;
  dump_t fetched;
  chan_cfg_t active;

  // Queue the channels of closed dumps
  assign push_channel[0] = {1'b0, dump_push_slot_i[0]};
  assign push_channel[1] = {1'b0, dump_push_slot_i[1]} + LaneChannels;

  bul_loop_dump_queue u_dump_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_valid_i  (dump_push_valid_i),
      .push_channel_i(push_channel),
      .pop_i         (queue_pop),
      .empty_o       (queue_empty),
      .head_o        (queue_head)
  );

  // Pop only when the bank port takes the read
  assign queue_pop = pop_i && !queue_empty && active_ready_i;
  assign waiting_o = !queue_empty && active_ready_i;

  assign fetched = dump_read_i[lane_q];
  assign active = active_cfg_i;
  assign active_read_o = queue_pop;
  assign active_channel_o = queue_head;

  // Pop a channel, show its slot to the lane and register its dump and bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_q <= '0;
      lane_q <= 1'b0;
      read_slot_q <= '0;
      dump_q <= '0;
      bank_q <= '0;
    end else begin
      if (queue_pop) begin
        channel_q <= queue_head;
        if (queue_head >= LaneChannels) begin
          lane_q <= 1'b1;
          read_slot_q[1] <= SlotW'(queue_head - LaneChannels);
        end else begin
          lane_q <= 1'b0;
          read_slot_q[0] <= SlotW'(queue_head);
        end
      end

      if (fetch_i) begin
        dump_q <= fetched;
        bank_q <= active;

        // A new assignment starts in FLL pull-in and never uses the weak set.
        // Weak-signal tracking takes no FLL assistance, because a fold of the
        // FLL discriminator on a 20 ms dump would leave a lasting step of
        // fll_k1 / 2 in the frequency integrator.
        if (stored_weak_i && stored_assignment_i == fetched.assignment) begin
          bank_q.fll_k1 <= '0;
          bank_q.fll_k2 <= '0;
          bank_q.pll_k1 <= active.weak_pll_k1;
          bank_q.pll_k2 <= active.weak_pll_k2;
          bank_q.dll_k1 <= active.weak_dll_k1;
          bank_q.dll_k2 <= active.weak_dll_k2;
        end
      end
    end
  end

  assign dump_read_slot_o = read_slot_q;
  assign channel_o = channel_q;
  assign dump_o = dump_q;
  assign bank_o = bank_q;

  `BUL_ASSERT(PopApartFromFetch, !(queue_pop && fetch_i), clk_i, rst_ni)
  `BUL_ASSERT(
      SlotInRange,
      (!dump_push_valid_i[0] || dump_push_slot_i[0] < SlotW'(SlotsPerLane)) && (!dump_push_valid_i[1] || dump_push_slot_i[1] < SlotW'(SlotsPerLane)),
      clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ChannelKnown, channel_q, clk_i, rst_ni)

endmodule
