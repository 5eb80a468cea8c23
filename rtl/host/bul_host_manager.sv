// Host AXI4 manager and rings

`include "bul_assert.svh"

module bul_host_manager
  import bul_pkg::*;
#(
    parameter int unsigned NumRings = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [         7:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    // Ring control and status
    input  logic [NumRings-1:0][AxiAddrW-1:0] ring_base_i,
    input  logic [NumRings-1:0][         4:0] ring_size_log2_i,
    input  logic [NumRings-1:0]               ring_enable_i,
    input  logic [NumRings-1:0]               ring_restart_i,
    input  logic [NumRings-1:0][        31:0] ring_host_index_i,
    output logic [NumRings-1:0][        31:0] ring_block_index_o,
    output logic [NumRings-1:0]               ring_stopped_o,
    output logic [NumRings-1:0][         1:0] ring_resp_o,
    output logic [NumRings-1:0][        31:0] ring_dropped_o,
    output logic [NumRings-1:0][        31:0] ring_sequence_o,
    output logic [NumRings-1:0]               ring_progress_o,
    output logic [NumRings-1:0]               ring_error_o,
    output logic [        31:0]               epochs_dropped_o,

    // Commands and records
    output logic                             cmd_valid_o,
    input  logic                             cmd_ready_i,
    output command_t                         cmd_o,
    input  logic                             cmd_done_i,
    input  logic           [       GenW-1:0] search_generation_i,
    output logic                             command_refused_o,
    input  logic                             result_valid_i,
    output logic                             result_ready_o,
    input  result_record_t                   result_i,
    input  logic           [   NumLanes-1:0] meas_valid_i,
    input  meas_entry_t    [   NumLanes-1:0] meas_entry_i,
    input  chan_status_t   [NumChannels-1:0] chan_status_i,
    input  logic                             dump_record_valid_i,
    output logic                             dump_record_ready_o,
    input  dump_record_t                     dump_record_i,
    input  logic                             dump_record_dropped_i,

    // Capture-out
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
    input  logic                 dma_last_i
);

  localparam int unsigned NumWriters = 4;
  localparam int unsigned CmdRing = 0;
  localparam int unsigned ResultRing = 1;
  localparam int unsigned MeasRing = 2;
  localparam int unsigned DumpRing = 3;
  localparam int unsigned CaptureWriter = 3;

  // Records into the output rings
  logic           [NumRings-1:ResultRing]               rec_valid;
  logic           [NumRings-1:ResultRing]               rec_dropped;
  logic           [NumRings-1:ResultRing]               rec_ready;
  record_t        [NumRings-1:ResultRing]               rec;
  logic                                                 refuse_valid;
  logic                                                 refuse_ready;
  result_record_t                                       refuse;
  logic                                                 meas_rec_valid;
  logic                                                 meas_rec_ready;
  meas_record_t                                         meas_rec;

  // Manager channels
  logic           [       NumWriters-1:0]               wr_aw_valid;
  logic           [       NumWriters-1:0]               wr_aw_ready;
  logic           [       NumWriters-1:0][AxiAddrW-1:0] wr_aw_addr;
  logic           [       NumWriters-1:0][         7:0] wr_aw_len;
  logic           [       NumWriters-1:0]               wr_w_valid;
  logic           [       NumWriters-1:0]               wr_w_ready;
  logic           [       NumWriters-1:0][AxiDataW-1:0] wr_w_data;
  logic           [       NumWriters-1:0]               wr_w_last;
  logic           [       NumWriters-1:0]               wr_b_valid;
  logic           [                  1:0]               b_resp;
  logic                                                 rd_ar_valid;
  logic                                                 rd_ar_ready;
  logic           [         AxiAddrW-1:0]               rd_ar_addr;
  logic                                                 rd_r_valid;
  logic           [         AxiDataW-1:0]               r_data;
  logic           [                  1:0]               r_resp;
  logic                                                 r_last;

  // Command ring
  bul_host_cmd_reader u_cmd_reader (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .base_i        (ring_base_i[CmdRing]),
      .size_log2_i   (ring_size_log2_i[CmdRing]),
      .enable_i      (ring_enable_i[CmdRing]),
      .restart_i     (ring_restart_i[CmdRing]),
      .producer_i    (ring_host_index_i[CmdRing]),
      .consumer_o    (ring_block_index_o[CmdRing]),
      .stopped_o     (ring_stopped_o[CmdRing]),
      .resp_o        (ring_resp_o[CmdRing]),
      .consumed_o    (ring_progress_o[CmdRing]),
      .error_o       (ring_error_o[CmdRing]),
      .ar_valid_o    (rd_ar_valid),
      .ar_ready_i    (rd_ar_ready),
      .ar_addr_o     (rd_ar_addr),
      .r_valid_i     (rd_r_valid),
      .r_data_i      (r_data),
      .r_resp_i      (r_resp),
      .r_last_i      (r_last),
      .cmd_valid_o   (cmd_valid_o),
      .cmd_ready_i   (cmd_ready_i),
      .cmd_o         (cmd_o),
      .cmd_done_i    (cmd_done_i),
      .generation_i  (search_generation_i),
      .refuse_valid_o(refuse_valid),
      .refuse_ready_i(refuse_ready),
      .refuse_o      (refuse),
      .refused_o     (command_refused_o)
  );

  assign ring_dropped_o[CmdRing]  = '0;
  assign ring_sequence_o[CmdRing] = '0;

  // Output ring sources
  bul_host_meas_packer u_meas_packer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .meas_valid_i    (meas_valid_i),
      .meas_entry_i    (meas_entry_i),
      .chan_status_i   (chan_status_i),
      .rec_valid_o     (meas_rec_valid),
      .rec_ready_i     (meas_rec_ready),
      .rec_o           (meas_rec),
      .epochs_dropped_o(epochs_dropped_o)
  );

  assign rec_dropped[ResultRing] = 1'b0;
  assign rec_dropped[MeasRing]   = 1'b0;
  assign rec_dropped[DumpRing]   = dump_record_dropped_i;
  // A refusal waits until the scheduler has no command, so it never meets a
  // scheduler result
  assign rec_valid[ResultRing]   = result_valid_i || refuse_valid;
  assign rec[ResultRing]         = refuse_valid ? record_t'(refuse) : record_t'(result_i);
  assign result_ready_o          = rec_ready[ResultRing] && !refuse_valid;
  assign refuse_ready            = rec_ready[ResultRing];
  assign rec_valid[MeasRing]     = meas_rec_valid;
  assign rec[MeasRing]           = record_t'(meas_rec);
  assign meas_rec_ready          = rec_ready[MeasRing];
  assign rec_valid[DumpRing]     = dump_record_valid_i;
  assign rec[DumpRing]           = record_t'(dump_record_i);
  assign dump_record_ready_o     = rec_ready[DumpRing];

  // Output rings
  for (genvar n = ResultRing; n < NumRings; n++) begin : gen_ring
    bul_host_ring_writer u_writer (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .rec_valid_i  (rec_valid[n]),
        .rec_ready_o  (rec_ready[n]),
        .rec_i        (rec[n]),
        .rec_dropped_i(rec_dropped[n]),
        .base_i       (ring_base_i[n]),
        .size_log2_i  (ring_size_log2_i[n]),
        .enable_i     (ring_enable_i[n]),
        .restart_i    (ring_restart_i[n]),
        .consumer_i   (ring_host_index_i[n]),
        .producer_o   (ring_block_index_o[n]),
        .stopped_o    (ring_stopped_o[n]),
        .resp_o       (ring_resp_o[n]),
        .dropped_o    (ring_dropped_o[n]),
        .sequence_o   (ring_sequence_o[n]),
        .progress_o   (ring_progress_o[n]),
        .error_o      (ring_error_o[n]),
        .aw_valid_o   (wr_aw_valid[n-1]),
        .aw_ready_i   (wr_aw_ready[n-1]),
        .aw_addr_o    (wr_aw_addr[n-1]),
        .w_valid_o    (wr_w_valid[n-1]),
        .w_ready_i    (wr_w_ready[n-1]),
        .w_data_o     (wr_w_data[n-1]),
        .w_last_o     (wr_w_last[n-1]),
        .b_valid_i    (wr_b_valid[n-1]),
        .b_resp_i     (b_resp)
    );
    assign wr_aw_len[n-1] = 8'(RecordBeats - 1);
  end

  // Capture-out
  bul_host_capture_out u_capture_out (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .capout_valid_i       (capout_valid_i),
      .capout_ready_o       (capout_ready_o),
      .capout_region_i      (capout_region_i),
      .capout_word_offset_i (capout_word_offset_i),
      .capout_words_i       (capout_words_i),
      .capout_address_i     (capout_address_i),
      .capout_abort_i       (capout_abort_i),
      .capout_done_o        (capout_done_o),
      .capout_error_o       (capout_error_o),
      .dma_req_valid_o      (dma_req_valid_o),
      .dma_req_ready_i      (dma_req_ready_i),
      .dma_req_region_o     (dma_req_region_o),
      .dma_req_word_offset_o(dma_req_word_offset_o),
      .dma_req_words_o      (dma_req_words_o),
      .dma_valid_i          (dma_valid_i),
      .dma_ready_o          (dma_ready_o),
      .dma_data_i           (dma_data_i),
      .dma_last_i           (dma_last_i),
      .aw_valid_o           (wr_aw_valid[CaptureWriter]),
      .aw_ready_i           (wr_aw_ready[CaptureWriter]),
      .aw_addr_o            (wr_aw_addr[CaptureWriter]),
      .aw_len_o             (wr_aw_len[CaptureWriter]),
      .w_valid_o            (wr_w_valid[CaptureWriter]),
      .w_ready_i            (wr_w_ready[CaptureWriter]),
      .w_data_o             (wr_w_data[CaptureWriter]),
      .w_last_o             (wr_w_last[CaptureWriter]),
      .b_valid_i            (wr_b_valid[CaptureWriter]),
      .b_resp_i             (b_resp)
  );

  // Manager
  bul_host_axi_arbiter #(
      .NumWriters(NumWriters)
  ) u_axi_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_aw_valid_i  (wr_aw_valid),
      .wr_aw_ready_o  (wr_aw_ready),
      .wr_aw_addr_i   (wr_aw_addr),
      .wr_aw_len_i    (wr_aw_len),
      .wr_w_valid_i   (wr_w_valid),
      .wr_w_ready_o   (wr_w_ready),
      .wr_w_data_i    (wr_w_data),
      .wr_w_last_i    (wr_w_last),
      .wr_b_valid_o   (wr_b_valid),
      .b_resp_o       (b_resp),
      .rd_ar_valid_i  (rd_ar_valid),
      .rd_ar_ready_o  (rd_ar_ready),
      .rd_ar_addr_i   (rd_ar_addr),
      .rd_r_valid_o   (rd_r_valid),
      .r_data_o       (r_data),
      .r_resp_o       (r_resp),
      .r_last_o       (r_last),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  `BUL_ASSERT(RefusalAlone, !(refuse_valid && result_valid_i), clk_i, rst_ni)

endmodule
