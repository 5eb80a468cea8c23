// Host capture-out stream

`include "bul_assert.svh"

module bul_host_capture_out
  import bul_pkg::*;
#(
    parameter int unsigned MaxOutstanding = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 capout_valid_i,
    output logic                 capout_ready_o,
    input  logic [  RegionW-1:0] capout_region_i,
    input  logic [WordAddrW-1:0] capout_word_offset_i,
    input  logic [  WordAddrW:0] capout_words_i,
    input  logic [         63:0] capout_address_i,
    input  logic                 capout_abort_i,
    output logic                 capout_done_o,
    output logic                 capout_error_o,

    output logic                 dma_req_valid_o,
    input  logic                 dma_req_ready_i,
    output logic [  RegionW-1:0] dma_req_region_o,
    output logic [WordAddrW-1:0] dma_req_word_offset_o,
    output logic [  WordAddrW:0] dma_req_words_o,
    input  logic                 dma_valid_i,
    output logic                 dma_ready_o,
    input  logic [ AxiDataW-1:0] dma_data_i,
    input  logic                 dma_last_i,

    output logic                aw_valid_o,
    input  logic                aw_ready_i,
    output logic [AxiAddrW-1:0] aw_addr_o,
    output logic [         7:0] aw_len_o,
    output logic                w_valid_o,
    input  logic                w_ready_i,
    output logic [AxiDataW-1:0] w_data_o,
    output logic                w_last_o,
    input  logic                b_valid_i,
    input  logic [         1:0] b_resp_i
);

  localparam int unsigned MaxBurst = 16;
  localparam int unsigned OutW = $clog2(MaxOutstanding + 1);
  localparam logic [1:0] RespOkay = 2'b00;

  logic                 ready_enable_q;
  logic                 active_q;
  logic                 aborting_q;
  logic                 req_pending_q;
  logic [  RegionW-1:0] region_q;
  logic [WordAddrW-1:0] offset_q;
  logic [  WordAddrW:0] words_q;
  logic [  WordAddrW:0] words_left_q;
  logic [ AxiAddrW-1:0] addr_q;
  logic [ AxiAddrW-1:0] burst_addr_q;
  logic                 aw_pending_q;
  logic                 w_active_q;
  logic [          3:0] beat_q;
  logic [          3:0] last_beat_q;
  logic [     OutW-1:0] outstanding_q;
  logic                 error_q;
  logic                 done_q;
  logic                 done_error_q;

  logic [  WordAddrW:0] to_boundary;
  logic [  WordAddrW:0] beats;
  logic                 take;
  logic                 stop;
  logic                 start;
  logic                 response;
  logic                 finish;
  logic                 w_beat;

  // Cut bursts at 16 beats and at 4 KB boundaries
  always_comb begin
    to_boundary = (WordAddrW + 1)'(10'd512 - {1'b0, addr_q[11:3]});
    beats = words_left_q;
    if (beats > (WordAddrW + 1)'(MaxBurst)) begin
      beats = (WordAddrW + 1)'(MaxBurst);
    end
    if (beats > to_boundary) begin
      beats = to_boundary;
    end
  end

  // An abort stops new bursts, the bursts in flight run to their responses
  assign take = capout_valid_i && capout_ready_o;
  assign stop = aborting_q || capout_abort_i;
  assign start = active_q && !stop && !req_pending_q && words_left_q != '0 && !aw_pending_q &&
      !w_active_q && outstanding_q < OutW'(MaxOutstanding);
  assign response = b_valid_i && outstanding_q != '0;
  assign w_beat = w_valid_o && w_ready_i;
  assign finish = active_q && (words_left_q == '0 || stop) && !req_pending_q && !aw_pending_q &&
      !w_active_q && outstanding_q == OutW'(response);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_enable_q <= 1'b0;
      active_q       <= 1'b0;
      aborting_q     <= 1'b0;
      req_pending_q  <= 1'b0;
      region_q       <= '0;
      offset_q       <= '0;
      words_q        <= '0;
      words_left_q   <= '0;
      addr_q         <= '0;
      burst_addr_q   <= '0;
      aw_pending_q   <= 1'b0;
      w_active_q     <= 1'b0;
      beat_q         <= '0;
      last_beat_q    <= '0;
      outstanding_q  <= '0;
      error_q        <= 1'b0;
      done_q         <= 1'b0;
      done_error_q   <= 1'b0;
    end else begin
      ready_enable_q <= 1'b1;
      done_q         <= finish;
      done_error_q   <= finish && (error_q || (response && b_resp_i != RespOkay));

      // Take a request, an abort in the same clock applies to it
      if (take) begin
        active_q     <= 1'b1;
        aborting_q   <= capout_abort_i;
        region_q     <= capout_region_i;
        offset_q     <= capout_word_offset_i;
        words_left_q <= capout_words_i;
        addr_q       <= {capout_address_i[AxiAddrW-1:3], 3'b000};
        error_q      <= 1'b0;
      end else if (active_q && capout_abort_i) begin
        aborting_q <= 1'b1;
      end
      if (dma_req_valid_o && dma_req_ready_i) begin
        req_pending_q <= 1'b0;
      end

      // Issue the next burst with its own buffer read
      if (start) begin
        req_pending_q <= 1'b1;
        words_q       <= beats;
        aw_pending_q  <= 1'b1;
        w_active_q    <= 1'b1;
        beat_q        <= '0;
        last_beat_q   <= 4'(beats - (WordAddrW + 1)'(1'b1));
        burst_addr_q  <= addr_q;
        addr_q        <= addr_q + (AxiAddrW'(beats) << 3);
        words_left_q  <= words_left_q - beats;
      end
      if (dma_req_valid_o && dma_req_ready_i) begin
        offset_q <= offset_q + WordAddrW'(words_q);
      end
      if (aw_valid_o && aw_ready_i) begin
        aw_pending_q <= 1'b0;
      end
      if (w_beat) begin
        beat_q <= beat_q + 4'd1;
        if (w_last_o) begin
          w_active_q <= 1'b0;
        end
      end

      // Count responses
      outstanding_q <= outstanding_q + OutW'(start) - OutW'(response);
      if (response && b_resp_i != RespOkay) begin
        error_q <= 1'b1;
      end
      if (finish) begin
        active_q   <= 1'b0;
        aborting_q <= 1'b0;
      end
    end
  end

  // Buffer two DMA words so that neither handshake passes straight through
  localparam int unsigned SkidDepth = 2;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic last;
  } skid_entry_t;

  skid_entry_t [SkidDepth-1:0] skid_q;
  logic                        skid_head_q;
  logic        [          1:0] skid_count_q;
  logic                        skid_push;
  logic                        skid_pop;
  logic                        skid_tail;

  assign skid_push = dma_valid_i && dma_ready_o;
  assign skid_pop  = w_beat;
  assign skid_tail = skid_head_q + 1'(skid_count_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_head_q  <= 1'b0;
      skid_count_q <= '0;
    end else begin
      skid_head_q  <= skid_head_q ^ skid_pop;
      skid_count_q <= skid_count_q + 2'(skid_push) - 2'(skid_pop);
    end
  end

  // Store words, contents need no reset
  always_ff @(posedge clk_i) begin
    if (skid_push) begin
      skid_q[skid_tail] <= '{data: dma_data_i, last: dma_last_i};
    end
  end

  assign capout_ready_o        = ready_enable_q && !active_q;
  assign capout_done_o         = done_q;
  assign capout_error_o        = done_error_q;
  assign dma_req_valid_o       = req_pending_q;
  assign dma_req_region_o      = region_q;
  assign dma_req_word_offset_o = offset_q;
  assign dma_req_words_o       = words_q;
  assign dma_ready_o           = ready_enable_q && skid_count_q != 2'(SkidDepth);
  assign aw_valid_o            = aw_pending_q;
  assign aw_addr_o             = burst_addr_q;
  assign aw_len_o              = 8'(last_beat_q);
  assign w_valid_o             = w_active_q && skid_count_q != '0;
  assign w_data_o              = skid_q[skid_head_q].data;
  assign w_last_o              = beat_q == last_beat_q;

  // The command reader refuses a capture-out above 4 GB
  `BUL_ASSERT_KNOWN(AddressKnown, capout_valid_i ? capout_address_i : '0, clk_i, rst_ni)
  `BUL_ASSERT(AddressBelow4G, capout_valid_i |-> capout_address_i[63:AxiAddrW] == '0, clk_i, rst_ni)
  `BUL_ASSERT(AwHeld, aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(aw_addr_o), clk_i, rst_ni)
  `BUL_ASSERT(DmaReqHeld, dma_req_valid_o && !dma_req_ready_i |=> dma_req_valid_o, clk_i, rst_ni)
  `BUL_ASSERT(DmaLastOnLastBeat, w_beat && w_last_o |-> skid_q[skid_head_q].last, clk_i, rst_ni)
  `BUL_ASSERT(NoDmaLastEarly, w_beat && skid_q[skid_head_q].last |-> w_last_o, clk_i, rst_ni)
  `BUL_ASSERT(SkidInRange, skid_count_q <= 2'(SkidDepth), clk_i, rst_ni)
  `BUL_ASSERT(NoDmaWordOutsideBurst, skid_push |-> w_active_q, clk_i, rst_ni)
  `BUL_ASSERT(NoBurstAfterAbort, aborting_q |-> !start, clk_i, rst_ni)
  `BUL_ASSERT(OutstandingInRange, outstanding_q <= OutW'(MaxOutstanding), clk_i, rst_ni)
  `BUL_ASSERT(BurstInsidePage, start |-> {1'b0, addr_q[11:3]} + 10'(beats) <= 10'd512, clk_i,
              rst_ni)

endmodule
