// Capture buffer fetch miter for the remaining count reset value

module mutant_miter
  import bul_pkg::*;
#(
    localparam int unsigned WordLaneW = $clog2(SamplesPerWord),
    localparam int unsigned SegmentAddrW = $clog2(SegmentWords)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  req_valid_i,
    input logic [  SegmentW-1:0] req_first_segment_i,
    input logic [    SegmentW:0] req_num_segments_i,
    input logic [BufferLenW-1:0] req_start_i,
    input logic [BufferLenW-1:0] req_length_i,
    input logic                  space_i,
    input logic                  issue_grant_i
);

  typedef struct packed {
    logic                    req_ready;
    logic                    issue_valid;
    logic [SegmentW-1:0]     issue_segment;
    logic [SegmentAddrW-1:0] issue_address;
    logic [WordLaneW-1:0]    issue_first_lane;
    logic [WordLaneW-1:0]    issue_last_lane;
    logic                    issue_last;
  } fetch_out_t;

  fetch_out_t gold;
  fetch_out_t gate;

  fetch_gold u_gold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (req_valid_i),
      .req_ready_o        (gold.req_ready),
      .req_first_segment_i(req_first_segment_i),
      .req_num_segments_i (req_num_segments_i),
      .req_start_i        (req_start_i),
      .req_length_i       (req_length_i),
      .space_i            (space_i),
      .issue_valid_o      (gold.issue_valid),
      .issue_grant_i      (issue_grant_i),
      .issue_segment_o    (gold.issue_segment),
      .issue_address_o    (gold.issue_address),
      .issue_first_lane_o (gold.issue_first_lane),
      .issue_last_lane_o  (gold.issue_last_lane),
      .issue_last_o       (gold.issue_last)
  );

  fetch_gate u_gate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (req_valid_i),
      .req_ready_o        (gate.req_ready),
      .req_first_segment_i(req_first_segment_i),
      .req_num_segments_i (req_num_segments_i),
      .req_start_i        (req_start_i),
      .req_length_i       (req_length_i),
      .space_i            (space_i),
      .issue_valid_o      (gate.issue_valid),
      .issue_grant_i      (issue_grant_i),
      .issue_segment_o    (gate.issue_segment),
      .issue_address_o    (gate.issue_address),
      .issue_first_lane_o (gate.issue_first_lane),
      .issue_last_lane_o  (gate.issue_last_lane),
      .issue_last_o       (gate.issue_last)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Note whether a request has loaded the count since reset
  logic loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (req_valid_i && gold.req_ready) begin
      loaded_q <= 1'b1;
    end
  end

  // Keep to the request rules of the fetch port
  always_comb begin
    if (rst_ni && req_valid_i && gold.req_ready) begin
      assume (req_length_i != '0);
      assume (req_num_segments_i != '0 && req_num_segments_i <= (SegmentW + 1)'(NumSegments));
      assume (req_start_i < (BufferLenW'(req_num_segments_i) << (SegmentAddrW + WordLaneW)));
    end
  end

  // Compare the ports, and the issue fields while an issue is offered
  always_comb begin
    if (rst_ni && started_q) begin
      assert (gold.req_ready == gate.req_ready);
      assert (gold.issue_valid == gate.issue_valid);
      if (gold.issue_valid) begin
        assert (gold == gate);
      end
      assert (u_gold.setup_q == u_gate.setup_q);
      assert (u_gold.active_q == u_gate.active_q);
      assert (u_gold.position_q == u_gate.position_q);
      assert (u_gold.start_q == u_gate.start_q);
      assert (u_gold.region_length_q == u_gate.region_length_q);
      assert (u_gold.first_segment_q == u_gate.first_segment_q);
      if (loaded_q) begin
        assert (u_gold.remaining_q == u_gate.remaining_q);
      end else begin
        assert (!u_gold.setup_q && !u_gold.active_q);
      end
    end
  end

endmodule
