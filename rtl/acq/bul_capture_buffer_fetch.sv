// Capture buffer read address generator

`include "bul_assert.svh"

module bul_capture_buffer_fetch
  import bul_pkg::*;
#(
    localparam int unsigned WordLaneW = $clog2(SamplesPerWord),
    localparam int unsigned SegmentAddrW = $clog2(SegmentWords)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  logic [    SegmentW-1:0] req_first_segment_i,
    input  logic [      SegmentW:0] req_num_segments_i,
    input  logic [  BufferLenW-1:0] req_start_i,
    input  logic [  BufferLenW-1:0] req_length_i,
    input  logic                    space_i,
    output logic                    issue_valid_o,
    input  logic                    issue_grant_i,
    output logic [    SegmentW-1:0] issue_segment_o,
    output logic [SegmentAddrW-1:0] issue_address_o,
    output logic [   WordLaneW-1:0] issue_first_lane_o,
    output logic [   WordLaneW-1:0] issue_last_lane_o,
    output logic                    issue_last_o
);

  localparam int unsigned SegmentSamplesLog2 = SegmentAddrW + WordLaneW;

  // Open the request port one clock after reset
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Latch the request
  logic setup_q;
  logic active_q;
  logic [SegmentW-1:0] first_segment_q;
  logic [BufferLenW-1:0] region_length_q;
  logic [BufferLenW-1:0] start_q;
  logic [BufferLenW-1:0] position_q;
  logic [BufferLenW-1:0] remaining_q;
  logic accept;
  logic issue;

  assign req_ready_o = enable_q & ~setup_q & ~active_q;
  assign accept = req_valid_i & req_ready_o;
  assign issue = issue_valid_o & issue_grant_i;

  // Walk the region a word at a time
  logic [BufferLenW-1:0] word_index;
  logic [WordLaneW:0] span;
  logic last_word;
  logic [BufferLenW-1:0] position_next;

  assign word_index = position_q >> WordLaneW;
  assign span = (WordLaneW + 1)'(SamplesPerWord) - (WordLaneW + 1)'(position_q[WordLaneW-1:0]);
  assign last_word = remaining_q <= BufferLenW'(span);
  assign position_next = position_q + BufferLenW'(span);

  assign issue_valid_o = active_q & space_i;
  assign issue_segment_o = first_segment_q + SegmentW'(word_index >> SegmentAddrW);
  assign issue_address_o = word_index[SegmentAddrW-1:0];
  assign issue_first_lane_o = position_q[WordLaneW-1:0];
  assign issue_last_lane_o = last_word ? position_q[WordLaneW-1:0] + WordLaneW'(remaining_q - 1'b1)
                                       : WordLaneW'(SamplesPerWord - 1);
  assign issue_last_o = last_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= 1'b0;
      active_q <= 1'b0;
      first_segment_q <= '0;
      region_length_q <= '0;
      start_q <= '0;
      position_q <= '0;
      remaining_q <= '0;
    end else begin
      if (accept) begin
        setup_q <= 1'b1;
        first_segment_q <= req_first_segment_i;
        region_length_q <= BufferLenW'(req_num_segments_i) << SegmentSamplesLog2;
        start_q <= req_start_i;
        remaining_q <= req_length_i;
      end

      // Reduce the start position into the region
      if (setup_q) begin
        setup_q <= 1'b0;
        active_q <= 1'b1;
        position_q <= (start_q >= region_length_q) ? start_q - region_length_q : start_q;
      end

      if (issue) begin
        position_q  <= (position_next == region_length_q) ? '0 : position_next;
        remaining_q <= remaining_q - BufferLenW'(span);
        if (last_word) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  `BUL_ASSERT(RequestStable, req_valid_i && !req_ready_o |=> req_valid_i, clk_i, rst_ni)
  `BUL_ASSERT(RequestLength, accept |-> req_length_i != '0, clk_i, rst_ni)
  // Widen the bound, which is the buffer's whole sample count doubled for a 16-segment region
  `BUL_ASSERT(RequestStart, setup_q |-> {1'b0, start_q} < ({1'b0, region_length_q} << 1), clk_i,
              rst_ni)
  `BUL_ASSERT(PositionInRegion, active_q |-> position_q < region_length_q, clk_i, rst_ni)
  `BUL_ASSERT(IssueOnlyActive, issue |-> active_q, clk_i, rst_ni)

endmodule
