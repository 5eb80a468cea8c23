// Capture buffer search read port

`include "bul_assert.svh"

module bul_capture_buffer_read_port
  import bul_pkg::*;
#(
    localparam int unsigned WordLaneW = $clog2(SamplesPerWord),
    localparam int unsigned SegmentAddrW = $clog2(SegmentWords)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            req_valid_i,
    output logic                                            req_ready_o,
    input  logic        [     RegionW-1:0]                  req_region_i,
    input  logic        [ BufferAddrW-1:0]                  req_offset_i,
    input  logic        [  BufferLenW-1:0]                  req_length_i,
    input  logic        [  NumRegions-1:0][   SegmentW-1:0] region_first_segment_i,
    input  logic        [  NumRegions-1:0][     SegmentW:0] region_num_segments_i,
    input  logic        [  NumRegions-1:0][BufferAddrW-1:0] region_wrap_offset_i,
    output logic        [     RegionW-1:0]                  region_o,
    output logic                                            issue_valid_o,
    input  logic                                            issue_grant_i,
    output logic        [    SegmentW-1:0]                  issue_segment_o,
    output logic        [SegmentAddrW-1:0]                  issue_address_o,
    input  logic        [ NumSegments-1:0][   AxiDataW-1:0] macro_data_i,
    output logic                                            valid_o,
    input  logic                                            ready_i,
    output acq_sample_t                                     sample_o,
    output logic                                            last_o
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic [AxiDataW-1:0] word;
    logic [WordLaneW-1:0] first_lane;
    logic [WordLaneW-1:0] last_lane;
    logic last;
  } entry_t;

  typedef struct packed {
    logic valid;
    logic [SegmentW-1:0] segment;
    logic [WordLaneW-1:0] first_lane;
    logic [WordLaneW-1:0] last_lane;
    logic last;
  } tag_t;

  // Generate word addresses
  logic [WordLaneW-1:0] issue_first_lane;
  logic [WordLaneW-1:0] issue_last_lane;
  logic issue_last;
  logic space;
  logic [BufferLenW-1:0] start;

  assign start = BufferLenW'(region_wrap_offset_i[req_region_i]) + BufferLenW'(req_offset_i);

  bul_capture_buffer_fetch u_fetch (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (req_valid_i),
      .req_ready_o        (req_ready_o),
      .req_first_segment_i(region_first_segment_i[req_region_i]),
      .req_num_segments_i (region_num_segments_i[req_region_i]),
      .req_start_i        (start),
      .req_length_i       (req_length_i),
      .space_i            (space),
      .issue_valid_o      (issue_valid_o),
      .issue_grant_i      (issue_grant_i),
      .issue_segment_o    (issue_segment_o),
      .issue_address_o    (issue_address_o),
      .issue_first_lane_o (issue_first_lane),
      .issue_last_lane_o  (issue_last_lane),
      .issue_last_o       (issue_last)
  );

  // Keep the region for the ownership check
  logic [RegionW-1:0] region_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q <= '0;
    end else if (req_valid_i && req_ready_o) begin
      region_q <= req_region_i;
    end
  end

  assign region_o = region_q;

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
      read_tag_q.first_lane <= issue_first_lane;
      read_tag_q.last_lane <= issue_last_lane;
      read_tag_q.last <= issue_last;
      data_tag_q <= read_tag_q;
    end
  end

  // Queue the words, counting reads in flight against the space
  entry_t push_entry;
  entry_t head;
  logic empty;
  logic pop;
  logic [CountW-1:0] count;
  logic [CountW:0] outstanding;

  assign push_entry.word = macro_data_i[data_tag_q.segment];
  assign push_entry.first_lane = data_tag_q.first_lane;
  assign push_entry.last_lane = data_tag_q.last_lane;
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
      .pop_i  (pop),
      .empty_o(empty),
      .head_o (head),
      .count_o(count)
  );

  // Step through the samples of the head word
  logic fresh_q;
  logic [WordLaneW-1:0] lane_q;
  logic [WordLaneW-1:0] lane;
  logic take;
  logic head_done;

  assign lane = fresh_q ? head.first_lane : lane_q;
  assign head_done = lane == head.last_lane;
  assign take = valid_o & ready_i;
  assign pop = take & head_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      lane_q  <= '0;
    end else if (take) begin
      fresh_q <= head_done;
      lane_q  <= lane + 1'b1;
    end
  end

  assign valid_o  = ~empty;
  assign sample_o = acq_sample_t'(head.word[lane*4+:4]);
  assign last_o   = head.last & head_done;

  `BUL_ASSERT(
      OffsetInRegion,
      req_valid_i && req_ready_o |-> BufferLenW'(req_offset_i) < (BufferLenW'(region_num_segments_i[req_region_i]) << (SegmentAddrW + WordLaneW)),
      clk_i, rst_ni)
  `BUL_ASSERT(StreamStable, valid_o && !ready_i |=> valid_o && $stable(sample_o) && $stable(last_o),
              clk_i, rst_ni)
  `BUL_ASSERT(LanesOrdered, !empty |-> head.first_lane <= head.last_lane, clk_i, rst_ni)

endmodule
