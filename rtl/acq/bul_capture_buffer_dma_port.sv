// Capture buffer DMA read port

`include "bul_assert.svh"

module bul_capture_buffer_dma_port
  import bul_pkg::*;
#(
    localparam int unsigned SegmentAddrW = $clog2(SegmentWords)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     req_valid_i,
    output logic                                     req_ready_o,
    input  logic [     RegionW-1:0]                  req_region_i,
    input  logic [   WordAddrW-1:0]                  req_word_offset_i,
    input  logic [     WordAddrW:0]                  req_words_i,
    input  logic [  NumRegions-1:0][   SegmentW-1:0] region_first_segment_i,
    input  logic [  NumRegions-1:0][     SegmentW:0] region_num_segments_i,
    input  logic [  NumRegions-1:0][BufferAddrW-1:0] region_wrap_offset_i,
    output logic                                     issue_valid_o,
    input  logic                                     issue_grant_i,
    output logic [    SegmentW-1:0]                  issue_segment_o,
    output logic [SegmentAddrW-1:0]                  issue_address_o,
    input  logic [ NumSegments-1:0][   AxiDataW-1:0] macro_data_i,
    output logic                                     valid_o,
    input  logic                                     ready_i,
    output logic [    AxiDataW-1:0]                  data_o,
    output logic                                     last_o
);

  localparam int unsigned WordLaneW = $clog2(SamplesPerWord);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic [AxiDataW-1:0] word;
    logic last;
  } entry_t;

  typedef struct packed {
    logic valid;
    logic [SegmentW-1:0] segment;
    logic last;
  } tag_t;

  // Generate word addresses in whole words
  logic [WordLaneW-1:0] issue_first_lane;
  logic [WordLaneW-1:0] issue_last_lane;
  logic issue_last;
  logic space;
  logic [BufferLenW-1:0] start;
  logic [BufferLenW-1:0] length;

  assign start = BufferLenW'(region_wrap_offset_i[req_region_i]) +
      (BufferLenW'(req_word_offset_i) << WordLaneW);
  assign length = BufferLenW'(req_words_i) << WordLaneW;

  bul_capture_buffer_fetch u_fetch (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (req_valid_i),
      .req_ready_o        (req_ready_o),
      .req_first_segment_i(region_first_segment_i[req_region_i]),
      .req_num_segments_i (region_num_segments_i[req_region_i]),
      .req_start_i        (start),
      .req_length_i       (length),
      .space_i            (space),
      .issue_valid_o      (issue_valid_o),
      .issue_grant_i      (issue_grant_i),
      .issue_segment_o    (issue_segment_o),
      .issue_address_o    (issue_address_o),
      .issue_first_lane_o (issue_first_lane),
      .issue_last_lane_o  (issue_last_lane),
      .issue_last_o       (issue_last)
  );

  // Follow each read through the RAM and its output register
  tag_t read_tag_q;
  tag_t data_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q <= '0;
      data_tag_q <= '0;
    end else begin
      read_tag_q.valid <= issue_valid_o & issue_grant_i;
      read_tag_q.segment <= issue_segment_o;
      read_tag_q.last <= issue_last;
      data_tag_q <= read_tag_q;
    end
  end

  // Queue the words, counting reads in flight against the space
  entry_t push_entry;
  entry_t head;
  logic empty;
  logic [CountW-1:0] count;
  logic [CountW:0] outstanding;

  assign push_entry.word = macro_data_i[data_tag_q.segment];
  assign push_entry.last = data_tag_q.last;
  assign outstanding = (CountW + 1)'(count) + (CountW + 1)'(read_tag_q.valid) +
      (CountW + 1)'(data_tag_q.valid);
  assign space = outstanding < (CountW + 1)'(QueueDepth);

  bul_capture_buffer_queue #(
      .Width($bits(entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (data_tag_q.valid),
      .data_i (push_entry),
      .pop_i  (valid_o & ready_i),
      .empty_o(empty),
      .head_o (head),
      .count_o(count)
  );

  assign valid_o = ~empty;
  assign data_o  = head.word;
  assign last_o  = head.last;

  // Check the request and that every read is a whole word
  `BUL_ASSERT(WordsNonZero, req_valid_i && req_ready_o |-> req_words_i != '0, clk_i, rst_ni)
  `BUL_ASSERT(
      WordOffsetInRegion,
      req_valid_i && req_ready_o |-> BufferLenW'(req_word_offset_i) < (BufferLenW'(region_num_segments_i[req_region_i]) << SegmentAddrW),
      clk_i, rst_ni)
  `BUL_ASSERT(WholeWords, issue_valid_o |-> issue_first_lane == '0 && issue_last_lane == '1, clk_i,
              rst_ni)
  `BUL_ASSERT(StreamStable, valid_o && !ready_i |=> valid_o && $stable(data_o) && $stable(last_o),
              clk_i, rst_ni)

endmodule
