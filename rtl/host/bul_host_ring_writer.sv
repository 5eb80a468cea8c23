// Host output ring writer

`include "bul_assert.svh"

module bul_host_ring_writer
  import bul_pkg::*;
#(
    parameter int unsigned FifoDepth = 4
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
  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam logic [1:0] RespOkay = 2'b00;

  logic                   ready_enable_q;
  logic    [        31:0] producer_q;
  logic    [        31:0] sequence_q;
  logic    [        31:0] dropped_q;
  logic                   stopped_q;
  logic    [         1:0] resp_q;
  logic                   busy_q;
  logic                   aw_pending_q;
  logic                   w_active_q;
  logic    [   BeatW-1:0] beat_q;
  logic    [AxiAddrW-1:0] addr_q;
  logic                   progress_q;
  logic                   error_q;

  logic                   ring_full;
  logic                   drain;
  logic                   fifo_full;
  logic                   take;
  logic                   push;
  logic                   drop;
  logic                   dropped_outside;
  logic                   start;
  logic                   done;
  logic                   done_ok;
  logic                   pop;
  record_t                numbered;
  record_t                head;
  logic    [  CountW-1:0] count;
  logic    [  CountW-1:0] flushed;
  logic    [        31:0] used;
  logic    [        31:0] index_mask;

  // Ring fill level
  assign used            = producer_q - consumer_i;
  assign ring_full       = (used >> size_log2_i) != '0;
  assign drain           = enable_i && !stopped_q && !ring_full;
  assign index_mask      = ~(32'hFFFF_FFFF << size_log2_i);

  // Take, hold or drop the offered record
  assign fifo_full       = count == CountW'(FifoDepth);
  assign rec_ready_o     = ready_enable_q && (!enable_i || !fifo_full || !drain);
  assign take            = rec_valid_i && rec_ready_o;
  assign push            = take && enable_i && !fifo_full;
  assign drop            = take && enable_i && fifo_full;

  // A record the source dropped itself takes the number after the one taken
  assign dropped_outside = rec_dropped_i && enable_i;

  always_comb begin
    numbered = rec_i;
    numbered[31:0] = sequence_q;
  end

  // Finish a burst on its response
  assign done    = busy_q && !aw_pending_q && !w_active_q && b_valid_i;
  assign done_ok = done && b_resp_i == RespOkay;
  assign pop     = done_ok;
  assign start   = !busy_q && count != '0 && drain && !restart_i;

  bul_host_record_fifo #(
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push),
      .push_data_i(numbered),
      .pop_i      (pop),
      .flush_i    (restart_i),
      .keep_head_i(busy_q && !pop),
      .head_o     (head),
      .count_o    (count),
      .flushed_o  (flushed)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_enable_q <= 1'b0;
      producer_q     <= '0;
      sequence_q     <= '0;
      dropped_q      <= '0;
      stopped_q      <= 1'b0;
      resp_q         <= RespOkay;
      busy_q         <= 1'b0;
      aw_pending_q   <= 1'b0;
      w_active_q     <= 1'b0;
      beat_q         <= '0;
      addr_q         <= '0;
      progress_q     <= 1'b0;
      error_q        <= 1'b0;
    end else begin
      ready_enable_q <= 1'b1;
      progress_q     <= done_ok;
      error_q        <= done && !done_ok;

      // Number every record offered to an enabled ring
      sequence_q     <= sequence_q + 32'(take && enable_i) + 32'(dropped_outside);
      dropped_q      <= dropped_q + 32'(drop) + 32'(flushed) + 32'(dropped_outside);

      // Start a burst at the producer index
      if (start) begin
        busy_q       <= 1'b1;
        aw_pending_q <= 1'b1;
        w_active_q   <= 1'b1;
        beat_q       <= '0;
        addr_q       <= base_i + ((producer_q & index_mask) << 6);
      end
      if (aw_valid_o && aw_ready_i) begin
        aw_pending_q <= 1'b0;
      end
      if (w_valid_o && w_ready_i) begin
        beat_q <= beat_q + BeatW'(1'b1);
        if (w_last_o) begin
          w_active_q <= 1'b0;
        end
      end

      // Advance or stop on the response
      if (done) begin
        busy_q <= 1'b0;
        if (done_ok) begin
          producer_q <= producer_q + 32'd1;
        end else begin
          stopped_q <= 1'b1;
          resp_q    <= b_resp_i;
        end
      end
      if (restart_i) begin
        stopped_q <= 1'b0;
        resp_q    <= RespOkay;
      end
    end
  end

  assign aw_valid_o = aw_pending_q;
  assign aw_addr_o  = addr_q;
  assign w_valid_o  = w_active_q;
  assign w_data_o   = head[{beat_q, 6'd0}+:AxiDataW];
  assign w_last_o   = beat_q == BeatW'(RecordBeats - 1);
  assign producer_o = producer_q;
  assign stopped_o  = stopped_q;
  assign resp_o     = resp_q;
  assign dropped_o  = dropped_q;
  assign sequence_o = sequence_q;
  assign progress_o = progress_q;
  assign error_o    = error_q;

  `BUL_ASSERT(AwHeld, aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(aw_addr_o), clk_i, rst_ni)
  `BUL_ASSERT(WHeld, w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_data_o), clk_i, rst_ni)
  `BUL_ASSERT(HeadPresentInFlight, busy_q |-> count != '0, clk_i, rst_ni)
  `BUL_ASSERT(HoldOnlyWhileDraining, rec_valid_i && !rec_ready_o |-> enable_i && drain, clk_i,
              rst_ni)

endmodule
