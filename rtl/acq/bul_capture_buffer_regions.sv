// Capture buffer region table

`include "bul_assert.svh"

module bul_capture_buffer_regions
  import bul_pkg::*;
#(
    localparam int unsigned SegmentAddrW = $clog2(SegmentWords)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  region_cfg_t    [NumRegions-1:0]                   region_cfg_i,
    input  logic                                              cmd_valid_i,
    input  logic           [   RegionW-1:0]                   cmd_region_i,
    input  region_cmd_e                                       cmd_i,
    output region_status_t [NumRegions-1:0]                   status_o,
    output logic           [NumRegions-1:0]                   capture_done_o,
    output logic           [NumRegions-1:0]                   capture_refused_o,
    input  logic                                              acquire_valid_i,
    input  logic           [   RegionW-1:0]                   acquire_region_i,
    output logic                                              acquire_ok_o,
    input  logic                                              release_valid_i,
    input  logic           [   RegionW-1:0]                   release_region_i,
    input  logic                                              block_start_i,
    input  logic           [       MsW-1:0]                   block_ms_i,
    input  logic                                              word_done_i,
    input  logic                                              block_end_i,
    output logic           [NumRegions-1:0][    SegmentW-1:0] first_segment_o,
    output logic           [NumRegions-1:0][      SegmentW:0] num_segments_o,
    output logic           [NumRegions-1:0][ BufferAddrW-1:0] wrap_offset_o,
    output logic           [NumRegions-1:0]                   write_valid_o,
    output logic           [NumRegions-1:0][    SegmentW-1:0] write_segment_o,
    output logic           [NumRegions-1:0][SegmentAddrW-1:0] write_address_o
);

  localparam int unsigned WordLaneW = $clog2(SamplesPerWord);
  localparam int unsigned BlocksPerSegmentLog2 = 3;
  localparam int unsigned MaxOwners = 7;
  localparam int unsigned OwnersW = 3;

  // Segment set of a run of segments
  function automatic logic [NumSegments-1:0] segment_mask(input logic [SegmentW-1:0] first,
                                                          input logic [SegmentW:0] count);
    logic [2*NumSegments-1:0] one;
    logic [2*NumSegments-1:0] run;
    one = {{(2 * NumSegments - 1) {1'b0}}, 1'b1};
    run = ((one << count) - one) << first;
    return run[NumSegments-1:0] | run[2*NumSegments-1:NumSegments];
  endfunction

  region_state_e [NumRegions-1:0] state_q;
  logic [NumRegions-1:0][OwnersW-1:0] owners_q;
  logic [NumRegions-1:0][NumSegments-1:0] mask_q;
  logic [NumRegions-1:0][SegmentW-1:0] first_q;
  logic [NumRegions-1:0][SegmentW:0] num_q;

  // Decode the region states
  logic [NumRegions-1:0] owned;
  logic [NumRegions-1:0] capturing;
  logic [NumRegions-1:0] readable;

  always_comb begin
    for (int unsigned r = 0; r < NumRegions; r++) begin
      owned[r] = state_q[r] == RegionOwned;
      capturing[r] = state_q[r] == RegionCapturing;
      readable[r] = state_q[r] == RegionValid || state_q[r] == RegionOwned;
    end
  end

  // Grant an acquire against the state at the start of the clock
  logic [NumRegions-1:0] acquire_allowed;

  // Decide every region from the flops so the request only selects one bit,
  // because the acquire inputs arrive late and acquire_ok_o leaves in the same clock.
  always_comb begin
    for (int unsigned a = 0; a < NumRegions; a++) begin
      acquire_allowed[a] = readable[a] && owners_q[a] < OwnersW'(MaxOwners);
      for (int unsigned r = 0; r < NumRegions; r++) begin
        if (capturing[r] && (mask_q[r] & mask_q[a]) != '0) begin
          acquire_allowed[a] = 1'b0;
        end
      end
    end
  end

  assign acquire_ok_o = acquire_valid_i & acquire_allowed[acquire_region_i];

  // Check a capture command after any acquire of the same clock
  logic cmd_capture;
  logic cmd_freeze;
  logic [NumSegments-1:0] cmd_mask;
  logic cmd_count_ok;
  logic [NumRegions-1:0] cmd_overlap;
  logic cmd_owned_conflict;
  logic cmd_refuse;
  logic cmd_accept;
  logic [NumRegions-1:0] cmd_clear;

  assign cmd_capture = cmd_valid_i & (cmd_i == RegionCmdSnapshot || cmd_i == RegionCmdRing);
  assign cmd_freeze = cmd_valid_i & (cmd_i == RegionCmdFreeze);
  assign cmd_mask = segment_mask(
      region_cfg_i[cmd_region_i].first_segment, region_cfg_i[cmd_region_i].num_segments
  );
  assign cmd_count_ok = region_cfg_i[cmd_region_i].num_segments != '0 &&
      region_cfg_i[cmd_region_i].num_segments <= (SegmentW + 1)'(NumSegments);

  // Compare the command segments with every region once
  always_comb begin
    for (int unsigned r = 0; r < NumRegions; r++) begin
      cmd_overlap[r] = (mask_q[r] & cmd_mask) != '0;
    end
  end

  always_comb begin
    cmd_owned_conflict = owned[cmd_region_i];
    if (acquire_ok_o && (acquire_region_i == cmd_region_i || cmd_overlap[acquire_region_i])) begin
      cmd_owned_conflict = 1'b1;
    end
    for (int unsigned r = 0; r < NumRegions; r++) begin
      if (owned[r] && cmd_overlap[r]) begin
        cmd_owned_conflict = 1'b1;
      end
    end
  end

  assign cmd_refuse = cmd_capture & (cmd_owned_conflict | ~cmd_count_ok);
  assign cmd_accept = cmd_capture & ~cmd_refuse;

  // Drop overlapping regions that are about to be overwritten
  always_comb begin
    for (int unsigned r = 0; r < NumRegions; r++) begin
      cmd_clear[r] = cmd_accept && RegionW'(r) != cmd_region_i &&
          (capturing[r] || state_q[r] == RegionValid) && cmd_overlap[r];
    end
  end

  // Run one state machine per region
  for (genvar r = 0; r < NumRegions; r++) begin : gen_region
    localparam logic [RegionW-1:0] Index = RegionW'(r);

    region_state_e region_state_q;
    logic [OwnersW-1:0] region_owners_q;
    logic [NumSegments-1:0] region_mask_q;
    logic [SegmentW-1:0] region_first_q;
    logic [SegmentW:0] region_num_q;
    logic write_q;
    logic [SegmentW-1:0] write_segment_q;
    logic [SegmentAddrW-1:0] write_address_q;
    logic ring_q;
    logic started_q;
    logic freeze_q;
    logic wrapped_q;
    logic finish_q;
    logic refused_q;
    logic done_q;
    logic refused_pulse_q;
    logic [MsW-1:0] start_ms_q;
    logic [MsW-1:0] first_ms_q;
    logic [MsW-1:0] block_ms_q;
    logic [MsW-1:0] time_tag_q;
    logic [BufferAddrW-1:0] wrap_q;
    logic [WordAddrW-1:0] pointer_q;
    logic [WordAddrW-1:0] last_word;
    logic restart;
    logic hit;
    logic freeze_now;
    logic [MsW-1:0] start_late;
    logic start_now;
    logic write_now;
    logic final_word;
    logic acquire_here;
    logic release_here;

    assign restart = cmd_accept && cmd_region_i == Index;
    assign hit = restart | cmd_clear[r];
    assign freeze_now = cmd_freeze && cmd_region_i == Index && capturing[r] && ring_q;
    assign start_late = block_ms_i - start_ms_q;
    assign start_now = block_start_i && capturing[r] && !started_q &&
        (ring_q || !start_late[MsW-1]);
    assign write_now = word_done_i & started_q;
    assign last_word = WordAddrW'((WordAddrW + 1)'(num_q[r]) << SegmentAddrW) - 1'b1;
    assign final_word = write_now &&
        (ring_q ? block_end_i && (freeze_q || freeze_now) : pointer_q == last_word);
    assign acquire_here = acquire_ok_o && acquire_region_i == Index;
    assign release_here = release_valid_i && release_region_i == Index && owners_q[r] != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        region_state_q <= RegionIdle;
        region_owners_q <= '0;
        region_mask_q <= '0;
        region_first_q <= '0;
        region_num_q <= (SegmentW + 1)'(1);
        ring_q <= 1'b0;
        started_q <= 1'b0;
        freeze_q <= 1'b0;
        wrapped_q <= 1'b0;
        finish_q <= 1'b0;
        refused_q <= 1'b0;
        done_q <= 1'b0;
        refused_pulse_q <= 1'b0;
        start_ms_q <= '0;
        first_ms_q <= '0;
        block_ms_q <= '0;
        time_tag_q <= '0;
        wrap_q <= '0;
        pointer_q <= '0;
        write_q <= 1'b0;
        write_segment_q <= '0;
        write_address_q <= '0;
      end else begin
        done_q <= 1'b0;
        refused_pulse_q <= cmd_refuse && cmd_region_i == Index;
        if (cmd_refuse && cmd_region_i == Index) begin
          refused_q <= 1'b1;
        end

        // Write the completed word at the current position
        write_q <= write_now & ~hit;
        write_segment_q <= first_q[r] + SegmentW'(pointer_q >> SegmentAddrW);
        write_address_q <= pointer_q[SegmentAddrW-1:0];
        finish_q <= final_word & ~hit;

        if (restart) begin
          // Restart the capture from the next block
          region_state_q <= RegionCapturing;
          region_mask_q <= cmd_mask;
          region_first_q <= region_cfg_i[r].first_segment;
          region_num_q <= region_cfg_i[r].num_segments;
          start_ms_q <= region_cfg_i[r].start_ms;
          ring_q <= cmd_i == RegionCmdRing;
          started_q <= 1'b0;
          freeze_q <= 1'b0;
          wrapped_q <= 1'b0;
          refused_q <= 1'b0;
          pointer_q <= '0;
        end else if (cmd_clear[r]) begin
          region_state_q <= RegionIdle;
          started_q <= 1'b0;
          freeze_q <= 1'b0;
        end else if (finish_q) begin
          // Close the capture after its final write
          region_state_q <= RegionValid;
          done_q <= 1'b1;
          if (ring_q && wrapped_q) begin
            time_tag_q <= block_ms_q - ((MsW'(num_q[r]) << BlocksPerSegmentLog2) - 1'b1);
            wrap_q <= BufferAddrW'(pointer_q) << WordLaneW;
          end else begin
            time_tag_q <= first_ms_q;
            wrap_q <= '0;
          end
        end else if (capturing[r]) begin
          if (freeze_now) begin
            freeze_q  <= 1'b1;
            refused_q <= 1'b0;
          end
          if (start_now) begin
            started_q  <= 1'b1;
            first_ms_q <= block_ms_i;
          end
          if (block_start_i) begin
            block_ms_q <= block_ms_i;
          end
          if (write_now) begin
            pointer_q <= (pointer_q == last_word) ? '0 : pointer_q + 1'b1;
            if (pointer_q == last_word) begin
              wrapped_q <= 1'b1;
            end
            if (final_word) begin
              started_q <= 1'b0;
            end
          end
        end else begin
          // Count owners
          region_owners_q <= owners_q[r] + OwnersW'(acquire_here) - OwnersW'(release_here);
          if (acquire_here) begin
            region_state_q <= RegionOwned;
          end else if (release_here && owners_q[r] == OwnersW'(1'b1)) begin
            region_state_q <= RegionValid;
          end
        end
      end
    end

    assign state_q[r] = region_state_q;
    assign owners_q[r] = region_owners_q;
    assign mask_q[r] = region_mask_q;
    assign first_q[r] = region_first_q;
    assign num_q[r] = region_num_q;
    assign write_valid_o[r] = write_q;
    assign write_segment_o[r] = write_segment_q;
    assign write_address_o[r] = write_address_q;
    assign status_o[r].state = state_q[r];
    assign status_o[r].owners = owners_q[r];
    assign status_o[r].time_tag_ms = time_tag_q;
    assign status_o[r].wrap_offset = wrap_q;
    assign status_o[r].refused = refused_q;
    assign status_o[r].num_segments = num_q[r];
    assign capture_done_o[r] = done_q;
    assign capture_refused_o[r] = refused_pulse_q;
    assign first_segment_o[r] = first_q[r];
    assign num_segments_o[r] = num_q[r];
    assign wrap_offset_o[r] = wrap_q;

    `BUL_ASSERT(ReleaseOwned, release_valid_i && release_region_i == Index |-> owners_q[r] != '0,
                clk_i, rst_ni)
    `BUL_ASSERT(OwnedHasOwners, (state_q[r] == RegionOwned) == (owners_q[r] != '0), clk_i, rst_ni)
    `BUL_ASSERT(WriteOnlyCapturing, write_valid_o[r] |-> capturing[r], clk_i, rst_ni)
    `BUL_ASSERT(StartedOnlyCapturing, started_q |-> capturing[r], clk_i, rst_ni)
  end

  // The writer never enters a segment of an owned region
  logic writer_in_owned;

  always_comb begin
    writer_in_owned = 1'b0;
    for (int unsigned w = 0; w < NumRegions; w++) begin
      for (int unsigned o = 0; o < NumRegions; o++) begin
        if (write_valid_o[w] && owned[o] && mask_q[o][write_segment_o[w]]) begin
          writer_in_owned = 1'b1;
        end
      end
    end
  end

  `BUL_ASSERT(WriterAvoidsOwned, !writer_in_owned, clk_i, rst_ni)

  // Capturing regions never share a segment with each other or with a readable region
  logic overlap_fault;

  always_comb begin
    overlap_fault = 1'b0;
    for (int unsigned a = 0; a < NumRegions; a++) begin
      for (int unsigned b = 0; b < NumRegions; b++) begin
        if (a != b && capturing[a] && (capturing[b] || readable[b]) &&
            (mask_q[a] & mask_q[b]) != '0) begin
          overlap_fault = 1'b1;
        end
      end
    end
  end

  `BUL_ASSERT(CaptureOverlapFree, !overlap_fault, clk_i, rst_ni)
  `BUL_ASSERT(CommandKnown, cmd_valid_i |-> !$isunknown({cmd_region_i, cmd_i}), clk_i, rst_ni)
  `BUL_ASSERT(AcquireKnown, acquire_valid_i |-> !$isunknown(acquire_region_i), clk_i, rst_ni)

endmodule
