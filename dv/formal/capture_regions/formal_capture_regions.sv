// Capture buffer region table properties

module formal_capture_regions
  import bul_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input region_cfg_t [NumRegions-1:0] region_cfg_i,
    input logic                         cmd_valid_i,
    input logic        [   RegionW-1:0] cmd_region_i,
    input region_cmd_e                  cmd_i,
    input logic                         acquire_valid_i,
    input logic        [   RegionW-1:0] acquire_region_i,
    input logic                         release_valid_i,
    input logic        [   RegionW-1:0] release_region_i,
    input logic                         block_start_i,
    input logic        [       MsW-1:0] block_ms_i,
    input logic                         word_done_i,
    input logic                         block_end_i
);

  localparam int unsigned SegmentAddrW = $clog2(SegmentWords);
  localparam int unsigned HeldW = 4;

  region_status_t [NumRegions-1:0] status;
  logic [NumRegions-1:0] capture_done;
  logic [NumRegions-1:0] capture_refused;
  logic acquire_ok;
  logic [NumRegions-1:0][SegmentW-1:0] first_segment;
  logic [NumRegions-1:0][SegmentW:0] num_segments;
  logic [NumRegions-1:0][BufferAddrW-1:0] wrap_offset;
  logic [NumRegions-1:0] write_valid;
  logic [NumRegions-1:0][SegmentW-1:0] write_segment;
  logic [NumRegions-1:0][SegmentAddrW-1:0] write_address;

  bul_capture_buffer_regions u_regions (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .region_cfg_i     (region_cfg_i),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_region_i     (cmd_region_i),
      .cmd_i            (cmd_i),
      .status_o         (status),
      .capture_done_o   (capture_done),
      .capture_refused_o(capture_refused),
      .acquire_valid_i  (acquire_valid_i),
      .acquire_region_i (acquire_region_i),
      .acquire_ok_o     (acquire_ok),
      .release_valid_i  (release_valid_i),
      .release_region_i (release_region_i),
      .block_start_i    (block_start_i),
      .block_ms_i       (block_ms_i),
      .word_done_i      (word_done_i),
      .block_end_i      (block_end_i),
      .first_segment_o  (first_segment),
      .num_segments_o   (num_segments),
      .wrap_offset_o    (wrap_offset),
      .write_valid_o    (write_valid),
      .write_segment_o  (write_segment),
      .write_address_o  (write_address)
  );

  // Test whether a segment lies in a region
  function automatic logic covers(input logic [SegmentW-1:0] first, input logic [SegmentW:0] count,
                                  input logic [SegmentW-1:0] segment);
    logic [SegmentW-1:0] distance;
    distance = segment - first;
    return (SegmentW + 1)'(distance) < count;
  endfunction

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

  // Count the owners each region should have
  logic [NumRegions-1:0][HeldW-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumRegions; r++) begin
        held_q[r] <= held_q[r] + HeldW'(acquire_ok && acquire_region_i == RegionW'(r))
            - HeldW'(release_valid_i && release_region_i == RegionW'(r));
      end
    end
  end

  // Release only what is held
  always_comb begin
    if (rst_ni && release_valid_i) begin
      assume (held_q[release_region_i] != '0);
    end
  end

  // Gather the region table state
  logic [NumRegions-1:0][NumSegments-1:0] mask;
  logic [NumRegions-1:0][WordAddrW-1:0] pointer;
  logic [NumRegions-1:0] write_q;
  logic [NumRegions-1:0] started;

  for (genvar r = 0; r < NumRegions; r++) begin : gen_state
    assign mask[r] = u_regions.mask_q[r];
    assign pointer[r] = u_regions.gen_region[r].pointer_q;
    assign started[r] = u_regions.gen_region[r].started_q;
  end

  // Build the segment set of a region from its first segment and length
  function automatic logic [NumSegments-1:0] segment_set(input logic [SegmentW-1:0] first,
                                                         input logic [SegmentW:0] count);
    logic [NumSegments-1:0] set;
    for (int unsigned s = 0; s < NumSegments; s++) begin
      set[s] = covers(first, count, SegmentW'(s));
    end
    return set;
  endfunction

  // Check the region table on every clock outside reset
  always_comb begin
    if (rst_ni && started_q) begin
      for (int unsigned r = 0; r < NumRegions; r++) begin
        assert (status[r].owners == 3'(held_q[r]));
        assert (held_q[r] <= HeldW'(7));
        assert ((status[r].state == RegionOwned) == (status[r].owners != '0));
        if (status[r].state != RegionIdle) begin
          assert (num_segments[r] != '0 && num_segments[r] <= (SegmentW + 1)'(NumSegments));
          assert (mask[r] == segment_set(first_segment[r], num_segments[r]));
        end
        if (status[r].state == RegionCapturing) begin
          assert ((WordAddrW + 1)'(pointer[r]) < ((WordAddrW + 1)'(num_segments[r]) << SegmentAddrW));
        end else begin
          assert (!write_valid[r]);
          assert (!started[r]);
        end
        if (write_valid[r]) begin
          assert (covers(first_segment[r], num_segments[r], write_segment[r]));
        end
        for (int unsigned b = 0; b < NumRegions; b++) begin
          if (b != r && status[r].state == RegionCapturing && status[b].state != RegionIdle) begin
            assert ((mask[r] & mask[b]) == '0);
          end
        end
      end
      for (int unsigned w = 0; w < NumRegions; w++) begin
        for (int unsigned o = 0; o < NumRegions; o++) begin
          assert (!(write_valid[w] && status[o].state == RegionOwned &&
                    covers(first_segment[o], num_segments[o], write_segment[w])));
        end
      end
    end
  end

endmodule
