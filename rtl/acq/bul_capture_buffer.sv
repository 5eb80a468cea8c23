// Capture buffer

`include "bul_assert.svh"

module bul_capture_buffer
  import bul_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             acq_valid_i,
    input  acq_sample_t                                      acq_sample_i,
    input  logic                                             acq_block_start_i,
    input  logic           [       MsW-1:0]                  acq_ms_i,
    input  region_cfg_t    [NumRegions-1:0]                  region_cfg_i,
    input  logic                                             region_cmd_valid_i,
    input  logic           [   RegionW-1:0]                  region_cmd_region_i,
    input  region_cmd_e                                      region_cmd_i,
    output region_status_t [NumRegions-1:0]                  region_status_o,
    output logic           [NumRegions-1:0]                  capture_done_o,
    output logic           [NumRegions-1:0]                  capture_refused_o,
    input  logic                                             acquire_valid_i,
    input  logic           [   RegionW-1:0]                  acquire_region_i,
    output logic                                             acquire_ok_o,
    input  logic                                             release_valid_i,
    input  logic           [   RegionW-1:0]                  release_region_i,
    input  logic           [           1:0]                  read_req_valid_i,
    output logic           [           1:0]                  read_req_ready_o,
    input  logic           [           1:0][    RegionW-1:0] read_req_region_i,
    input  logic           [           1:0][BufferAddrW-1:0] read_req_offset_i,
    input  logic           [           1:0][ BufferLenW-1:0] read_req_length_i,
    output logic           [           1:0]                  read_valid_o,
    input  logic           [           1:0]                  read_ready_i,
    output acq_sample_t    [           1:0]                  read_sample_o,
    output logic           [           1:0]                  read_last_o,
    input  logic                                             dma_req_valid_i,
    output logic                                             dma_req_ready_o,
    input  logic           [   RegionW-1:0]                  dma_req_region_i,
    input  logic           [ WordAddrW-1:0]                  dma_req_word_offset_i,
    input  logic           [   WordAddrW:0]                  dma_req_words_i,
    output logic                                             dma_valid_o,
    input  logic                                             dma_ready_i,
    output logic           [  AxiDataW-1:0]                  dma_data_o,
    output logic                                             dma_last_o
);

  localparam int unsigned SegmentAddrW = $clog2(SegmentWords);
  localparam int unsigned WordLaneW = $clog2(SamplesPerWord);
  localparam int unsigned BlockSamples = AcqSamplesPerMs;
  localparam int unsigned BlockPositionW = $clog2(BlockSamples) + 1;
  localparam int unsigned SampleW = $bits(acq_sample_t);
  localparam int unsigned NumReadPorts = 2;

  // Pack incoming samples into words
  logic in_block_q;
  logic [BlockPositionW-1:0] position_q;
  logic [BlockPositionW-1:0] position;
  logic [AxiDataW-1:0] word_q;
  logic sample_take;
  logic block_start;
  logic word_done;
  logic block_end;

  assign position = acq_block_start_i ? '0 : position_q;
  assign sample_take = acq_valid_i && (acq_block_start_i || in_block_q) &&
      position < BlockPositionW'(BlockSamples);
  assign block_start = acq_valid_i & acq_block_start_i;
  assign word_done = sample_take && position[WordLaneW-1:0] == '1;
  assign block_end = sample_take && position == BlockPositionW'(BlockSamples - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_block_q <= 1'b0;
      position_q <= '0;
    end else if (sample_take) begin
      in_block_q <= 1'b1;
      position_q <= position + 1'b1;
    end
  end

  // Word data needs no reset
  always_ff @(posedge clk_i) begin
    if (sample_take) begin
      word_q[position[WordLaneW-1:0]*SampleW+:SampleW] <= acq_sample_i;
    end
  end

  // Keep the region table
  logic [NumRegions-1:0][SegmentW-1:0] region_first_segment;
  logic [NumRegions-1:0][SegmentW:0] region_num_segments;
  logic [NumRegions-1:0][BufferAddrW-1:0] region_wrap_offset;
  logic [NumRegions-1:0] write_valid;
  logic [NumRegions-1:0][SegmentW-1:0] write_segment;
  logic [NumRegions-1:0][SegmentAddrW-1:0] write_address;

  bul_capture_buffer_regions u_regions (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .region_cfg_i     (region_cfg_i),
      .cmd_valid_i      (region_cmd_valid_i),
      .cmd_region_i     (region_cmd_region_i),
      .cmd_i            (region_cmd_i),
      .status_o         (region_status_o),
      .capture_done_o   (capture_done_o),
      .capture_refused_o(capture_refused_o),
      .acquire_valid_i  (acquire_valid_i),
      .acquire_region_i (acquire_region_i),
      .acquire_ok_o     (acquire_ok_o),
      .release_valid_i  (release_valid_i),
      .release_region_i (release_region_i),
      .block_start_i    (block_start),
      .block_ms_i       (acq_ms_i),
      .word_done_i      (word_done),
      .block_end_i      (block_end),
      .first_segment_o  (region_first_segment),
      .num_segments_o   (region_num_segments),
      .wrap_offset_o    (region_wrap_offset),
      .write_valid_o    (write_valid),
      .write_segment_o  (write_segment),
      .write_address_o  (write_address)
  );

  // Serve the search read ports and the DMA port
  logic [NumSegments-1:0][AxiDataW-1:0] macro_data_q;
  logic [NumReadPorts-1:0][RegionW-1:0] read_region;
  logic [NumReadPorts-1:0] read_issue_valid;
  logic [NumReadPorts-1:0] read_issue_grant;
  logic [NumReadPorts-1:0][SegmentW-1:0] read_issue_segment;
  logic [NumReadPorts-1:0][SegmentAddrW-1:0] read_issue_address;
  logic dma_issue_valid;
  logic dma_issue_grant;
  logic [SegmentW-1:0] dma_issue_segment;
  logic [SegmentAddrW-1:0] dma_issue_address;

  for (genvar p = 0; p < NumReadPorts; p++) begin : gen_read_port
    bul_capture_buffer_read_port u_read_port (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .req_valid_i           (read_req_valid_i[p]),
        .req_ready_o           (read_req_ready_o[p]),
        .req_region_i          (read_req_region_i[p]),
        .req_offset_i          (read_req_offset_i[p]),
        .req_length_i          (read_req_length_i[p]),
        .region_first_segment_i(region_first_segment),
        .region_num_segments_i (region_num_segments),
        .region_wrap_offset_i  (region_wrap_offset),
        .region_o              (read_region[p]),
        .issue_valid_o         (read_issue_valid[p]),
        .issue_grant_i         (read_issue_grant[p]),
        .issue_segment_o       (read_issue_segment[p]),
        .issue_address_o       (read_issue_address[p]),
        .macro_data_i          (macro_data_q),
        .valid_o               (read_valid_o[p]),
        .ready_i               (read_ready_i[p]),
        .sample_o              (read_sample_o[p]),
        .last_o                (read_last_o[p])
    );
  end

  bul_capture_buffer_dma_port u_dma_port (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .req_valid_i           (dma_req_valid_i),
      .req_ready_o           (dma_req_ready_o),
      .req_region_i          (dma_req_region_i),
      .req_word_offset_i     (dma_req_word_offset_i),
      .req_words_i           (dma_req_words_i),
      .region_first_segment_i(region_first_segment),
      .region_num_segments_i (region_num_segments),
      .region_wrap_offset_i  (region_wrap_offset),
      .issue_valid_o         (dma_issue_valid),
      .issue_grant_i         (dma_issue_grant),
      .issue_segment_o       (dma_issue_segment),
      .issue_address_o       (dma_issue_address),
      .macro_data_i          (macro_data_q),
      .valid_o               (dma_valid_o),
      .ready_i               (dma_ready_i),
      .data_o                (dma_data_o),
      .last_o                (dma_last_o)
  );

  // Arbitrate each macro: writer, read port 0, read port 1, DMA
  logic [NumSegments-1:0] writer_hit;
  logic [NumSegments-1:0][SegmentAddrW-1:0] writer_address;

  always_comb begin
    writer_hit = '0;
    writer_address = '0;
    for (int unsigned r = 0; r < NumRegions; r++) begin
      if (write_valid[r]) begin
        writer_hit[write_segment[r]] = 1'b1;
        writer_address[write_segment[r]] = write_address[r];
      end
    end
  end

  always_comb begin
    read_issue_grant[0] = read_issue_valid[0] && !writer_hit[read_issue_segment[0]];
    read_issue_grant[1] = read_issue_valid[1] && !writer_hit[read_issue_segment[1]] &&
        !(read_issue_valid[0] && read_issue_segment[0] == read_issue_segment[1]);
    dma_issue_grant = dma_issue_valid && !writer_hit[dma_issue_segment] &&
        !(read_issue_valid[0] && read_issue_segment[0] == dma_issue_segment) &&
        !(read_issue_valid[1] && read_issue_segment[1] == dma_issue_segment);
  end

  // Drive the macros
  logic [NumSegments-1:0] macro_req;
  logic [NumSegments-1:0][SegmentAddrW-1:0] macro_address;
  logic [NumSegments-1:0][AxiDataW-1:0] macro_rdata;
  logic [NumSegments-1:0] macro_read_q;

  always_comb begin
    for (int unsigned s = 0; s < NumSegments; s++) begin
      macro_req[s] = writer_hit[s];
      macro_address[s] = writer_address[s];
      if (!writer_hit[s]) begin
        if (dma_issue_grant && dma_issue_segment == SegmentW'(s)) begin
          macro_req[s] = 1'b1;
          macro_address[s] = dma_issue_address;
        end
        if (read_issue_grant[1] && read_issue_segment[1] == SegmentW'(s)) begin
          macro_req[s] = 1'b1;
          macro_address[s] = read_issue_address[1];
        end
        if (read_issue_grant[0] && read_issue_segment[0] == SegmentW'(s)) begin
          macro_req[s] = 1'b1;
          macro_address[s] = read_issue_address[0];
        end
      end
    end
  end

  for (genvar s = 0; s < NumSegments; s++) begin : gen_segment
    bul_sram_1p #(
        .Depth(SegmentWords),
        .Width(AxiDataW)
    ) u_sram (
        .clk_i  (clk_i),
        .req_i  (macro_req[s]),
        .we_i   (writer_hit[s]),
        .addr_i (macro_address[s]),
        .wdata_i(word_q),
        .rdata_o(macro_rdata[s])
    );
  end

  // Register every macro output before any logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      macro_read_q <= '0;
    end else begin
      macro_read_q <= macro_req & ~writer_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSegments; s++) begin
      if (macro_read_q[s]) begin
        macro_data_q[s] <= macro_rdata[s];
      end
    end
  end

  // Check the sample spacing, the writer and the read ports
  logic [NumRegions-1:0] write_segment_clash;

  always_comb begin
    for (int unsigned a = 0; a < NumRegions; a++) begin
      write_segment_clash[a] = 1'b0;
      for (int unsigned b = 0; b < NumRegions; b++) begin
        if (a != b && write_valid[a] && write_valid[b] && write_segment[a] == write_segment[b]) begin
          write_segment_clash[a] = 1'b1;
        end
      end
    end
  end

  `BUL_ASSERT(AcqSampleSpacing, acq_valid_i |=> !acq_valid_i, clk_i, rst_ni)
  `BUL_ASSERT(WriteSegmentsDistinct, write_segment_clash == '0, clk_i, rst_ni)
  `BUL_ASSERT(ReadPort0Owned,
              read_issue_grant[0] |-> region_status_o[read_region[0]].state == RegionOwned, clk_i,
              rst_ni)
  `BUL_ASSERT(ReadPort1Owned,
              read_issue_grant[1] |-> region_status_o[read_region[1]].state == RegionOwned, clk_i,
              rst_ni)
  `BUL_ASSERT_KNOWN(ReadValidKnown, {read_valid_o, read_req_ready_o, dma_valid_o, dma_req_ready_o},
                    clk_i, rst_ni)

endmodule
