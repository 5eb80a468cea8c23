// Host output ring writer

`include "bul_assert.svh"

module bul_host_ring_writer
  import bul_pkg::*;
#(
    parameter int unsigned FifoDepth = 4,
    parameter int unsigned MaxOutstanding = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    rec_valid_i,
    output logic    rec_ready_o,
    input  record_t rec_i,
    input  logic    rec_dropped_i,

    input  logic [AxiAddrW-1:0] base_i,
    input  logic [         4:0] size_log2_i,
    input  logic                enable_i,
    input  logic                restart_i,
    input  logic [        31:0] consumer_i,
    output logic [        31:0] producer_o,
    output logic                stopped_o,
    output logic [         1:0] resp_o,
    output logic [        31:0] dropped_o,
    output logic [        31:0] sequence_o,
    output logic                progress_o,
    output logic                error_o,

    output logic                aw_valid_o,
    input  logic                aw_ready_i,
    output logic [AxiAddrW-1:0] aw_addr_o,
    output logic                w_valid_o,
    input  logic                w_ready_i,
    output logic [AxiDataW-1:0] w_data_o,
    output logic                w_last_o,
    input  logic                b_valid_i,
    input  logic [         1:0] b_resp_i
);

  localparam int unsigned CountW = $clog2(FifoDepth + 1);
  localparam int unsigned PtrW = $clog2(FifoDepth);
  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam int unsigned DropW = CountW + 2;

  logic                   ready_enable_q;
  logic    [        31:0] producer_q;
  logic    [        31:0] sequence_q;
  logic    [         1:0] sequence_step_q;
  logic    [        31:0] sequence_number;
  logic    [        31:0] dropped_q;
  logic                   stopped_q;
  logic    [         1:0] resp_q;
  logic    [  CountW-1:0] issued_q;
  logic    [  CountW-1:0] discard_q;
  logic    [  CountW-1:0] held_q;
  logic                   aw_pending_q;
  logic                   w_active_q;
  logic    [   BeatW-1:0] beat_q;
  logic    [    PtrW-1:0] slot_q;
  logic    [AxiAddrW-1:0] addr_q;
  logic                   progress_q;
  logic                   error_q;
  logic    [        31:0] next_index_q;
  logic                   ring_full_q;
  logic                   window_full_q;
  logic    [   DropW-1:0] drop_count_q;

  logic                   ring_full;
  logic                   window_full;
  logic                   drain;
  logic                   fifo_full;
  logic                   take;
  logic                   push;
  logic                   drop;
  logic                   dropped_outside;
  logic                   start;
  logic                   response;
  logic                   response_kept;
  logic                   response_ok;
  logic                   response_error;
  logic                   response_held;
  record_t                numbered;
  logic    [    PtrW-1:0] head_slot;
  logic    [  CountW-1:0] count;
  logic    [  CountW-1:0] flushed;
  logic    [  CountW-1:0] keep;
  logic    [  CountW-1:0] held_next;
  logic    [        31:0] used;
  logic    [        31:0] used_issued;
  logic    [        31:0] index_mask;
  logic    [   DropW-1:0] drop_count;

  // Ring fill level, with and without the records in flight, both from
  // registers. The level without them only decides whether a record offered to
  // a full FIFO waits or drops. The level with them only holds back a start,
  // and a start is never followed by another in the next clock, so the level
  // is up to date at every start. A CONSUMER write takes effect one clock
  // later.
  assign used            = producer_q - consumer_i;
  assign used_issued     = next_index_q - consumer_i;
  assign ring_full       = ring_full_q;
  assign window_full     = window_full_q;
  assign drain           = enable_i && !stopped_q && !ring_full;
  assign index_mask      = ~(32'hFFFF_FFFF << size_log2_i);

  // Take, hold or drop the offered record, held records still take room
  assign fifo_full       = count + held_q == CountW'(FifoDepth);
  assign rec_ready_o     = ready_enable_q && (!enable_i || !fifo_full || !drain);
  assign take            = rec_valid_i && rec_ready_o;
  assign push            = take && enable_i && !fifo_full;
  assign drop            = take && enable_i && fifo_full;

  // A record the source dropped itself takes the number after the one taken
  assign dropped_outside = rec_dropped_i && enable_i;

  assign sequence_number = sequence_q + 32'(sequence_step_q);

  always_comb begin
    numbered = rec_i;
    numbered[31:0] = sequence_number;
  end

  // Responses arrive in burst order on the ring's own ID. After an error the
  // bursts behind the failed one are discarded, because their records sit past
  // a hole in the ring.
  assign response = b_valid_i && issued_q != '0;
  assign response_kept = response && discard_q != '0;
  assign response_ok = response && discard_q == '0 && b_resp_i == RespOkay && !stopped_q;
  assign response_error = response && discard_q == '0 && !response_ok;
  assign response_held = (response_kept && stopped_q) || response_error;

  // Start the next burst while another waits for its response
  assign start = count > issued_q && issued_q < CountW'(MaxOutstanding) && !aw_pending_q &&
      !w_active_q && enable_i && !stopped_q && !window_full && !restart_i;

  // Keep the records in flight on a restart
  assign keep = issued_q - CountW'(response);
  assign held_next = held_q + CountW'(response_held);

  // Next burst position
  logic                                  w_active_d;
  logic [    BeatW-1:0]                  beat_d;
  logic [     PtrW-1:0]                  slot_d;
  logic [FifoDepth-1:0][RecordBeats-1:0] read_select_d;
  logic [FifoDepth-1:0][RecordBeats-1:0] read_select_q;

  always_comb begin
    w_active_d = w_active_q;
    beat_d     = beat_q;
    slot_d     = slot_q;
    if (start) begin
      w_active_d = 1'b1;
      beat_d     = '0;
      slot_d     = head_slot + PtrW'(issued_q);
    end
    if (w_valid_o && w_ready_i) begin
      beat_d = beat_q + BeatW'(1'b1);
      if (w_last_o) begin
        w_active_d = 1'b0;
      end
    end
  end

  // Decode the beat select a clock ahead into one flop per record and beat.
  // Each flop then drives the 64 gates of its own beat, where a binary select
  // bit would drive the multiplexers of all four records.
  always_comb begin
    for (int unsigned e = 0; e < FifoDepth; e++) begin
      for (int unsigned b = 0; b < RecordBeats; b++) begin
        read_select_d[e][b] = w_active_d && slot_d == PtrW'(e) && beat_d == BeatW'(b);
      end
    end
  end

  bul_host_record_fifo #(
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (push),
      .push_data_i  (numbered),
      .pop_i        (response),
      .flush_i      (restart_i),
      .keep_i       (keep),
      .head_slot_o  (head_slot),
      .read_select_i(read_select_q),
      .read_data_o  (w_data_o),
      .count_o      (count),
      .flushed_o    (flushed)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_enable_q  <= 1'b0;
      producer_q      <= '0;
      sequence_q      <= '0;
      sequence_step_q <= '0;
      dropped_q       <= '0;
      drop_count_q    <= '0;
      stopped_q       <= 1'b0;
      resp_q          <= RespOkay;
      issued_q        <= '0;
      discard_q       <= '0;
      held_q          <= '0;
      aw_pending_q    <= 1'b0;
      w_active_q      <= 1'b0;
      beat_q          <= '0;
      slot_q          <= '0;
      read_select_q   <= '0;
      addr_q          <= '0;
      progress_q      <= 1'b0;
      error_q         <= 1'b0;
    end else begin
      ready_enable_q  <= 1'b1;
      progress_q      <= response_ok;
      error_q         <= response_error;

      // Number every record offered to an enabled ring. The step is added one
      // clock later, so the offered valid only reaches a flop, and the current
      // number adds it back.
      sequence_q      <= sequence_number;
      sequence_step_q <= 2'(take && enable_i) + 2'(dropped_outside);

      // Start a burst at the next free index
      if (start) begin
        aw_pending_q <= 1'b1;
        addr_q       <= base_i + ((next_index_q & index_mask) << 6);
      end
      if (aw_valid_o && aw_ready_i) begin
        aw_pending_q <= 1'b0;
      end

      // Step through the beats of the burst
      w_active_q    <= w_active_d;
      beat_q        <= beat_d;
      slot_q        <= slot_d;
      read_select_q <= read_select_d;

      issued_q      <= issued_q + CountW'(start) - CountW'(response);

      // Advance, or stop and discard the bursts behind the failed one
      if (response_ok) begin
        producer_q <= producer_q + 32'd1;
      end
      if (response_kept) begin
        discard_q <= discard_q - CountW'(1'b1);
      end
      if (response_error) begin
        stopped_q <= 1'b1;
        resp_q    <= b_resp_i;
        discard_q <= issued_q - CountW'(1'b1) + CountW'(start);
      end

      // Held records leave on a restart
      if (restart_i) begin
        stopped_q <= 1'b0;
        resp_q    <= RespOkay;
        held_q    <= '0;
      end else begin
        held_q <= held_next;
      end

      // Count drops one clock late, so that the sum ends in a narrow register
      drop_count_q <= drop_count;
      dropped_q    <= dropped_q + 32'(drop_count_q);
    end
  end

  // Drops of this clock
  always_comb begin
    drop_count = DropW'(drop) + DropW'(dropped_outside) + DropW'(response_kept && !stopped_q);
    if (restart_i) begin
      drop_count = drop_count + DropW'(flushed) + DropW'(held_next);
    end
  end

  // Index of the next burst, PRODUCER plus the bursts in flight that are not
  // discarded. A failed burst and every burst behind it give their index back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q  <= '0;
      ring_full_q   <= 1'b0;
      window_full_q <= 1'b0;
    end else begin
      if (response_error) begin
        next_index_q <= producer_q;
      end else if (start) begin
        next_index_q <= next_index_q + 32'd1;
      end
      ring_full_q   <= (used & ~index_mask) != '0;
      window_full_q <= (used_issued & ~index_mask) != '0;
    end
  end

  assign aw_valid_o = aw_pending_q;
  assign aw_addr_o  = addr_q;
  assign w_valid_o  = w_active_q;
  assign w_last_o   = beat_q == BeatW'(RecordBeats - 1);
  assign producer_o = producer_q;
  assign stopped_o  = stopped_q;
  assign resp_o     = resp_q;
  assign dropped_o  = dropped_q;
  assign sequence_o = sequence_number;
  assign progress_o = progress_q;
  assign error_o    = error_q;

  `BUL_ASSERT(AwHeld, aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(aw_addr_o), clk_i, rst_ni)
  `BUL_ASSERT(WHeld, w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_data_o), clk_i, rst_ni)
  `BUL_ASSERT(InFlightPresent, issued_q <= count, clk_i, rst_ni)
  `BUL_ASSERT(OutstandingInRange, issued_q <= CountW'(MaxOutstanding), clk_i, rst_ni)
  `BUL_ASSERT(DiscardInFlight, discard_q <= issued_q, clk_i, rst_ni)
  `BUL_ASSERT(StartsApart, start |=> !start, clk_i, rst_ni)
  `BUL_ASSERT(NextIndexTracked, next_index_q == producer_q + 32'(issued_q - discard_q), clk_i,
              rst_ni)
  `BUL_ASSERT(RoomInRange, count + held_q <= CountW'(FifoDepth), clk_i, rst_ni)
  `BUL_ASSERT(ReadSelectOneHot, $onehot0(read_select_q), clk_i, rst_ni)
  `BUL_ASSERT(ReadSelectTracked, read_select_q[slot_q][beat_q] == w_active_q, clk_i, rst_ni)
  `BUL_ASSERT(HoldOnlyWhileDraining, rec_valid_i && !rec_ready_o |-> enable_i && drain, clk_i,
              rst_ni)

endmodule
