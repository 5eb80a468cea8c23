// Bulrush-GPS baseband top

// Keep every unit as its own module in synthesis, flattened only inside as in
// its own synthesis. Registers that a unit duplicates for fanout, such as the
// lanes' one-hot slot copies, must not merge across the flat design into one
// register with the load of every copy. The elaboration check flattens
// everything, so that it still sees paths between units.
`ifdef BUL_SYNTH
`define BUL_UNIT (* keep_hierarchy *)
`else
`define BUL_UNIT
`endif

module bul_baseband
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // RF front end
    input  logic       fe_valid_i,
    input  logic [2:0] fe_sample_i,
    output logic [5:0] fe_gain_o,

    // Timing pins
    input  logic time_mark_i,
    output logic pps_o,

    // AXI4-Lite register slave
    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic [          2:0] s_axil_awprot_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    input  logic [          2:0] s_axil_arprot_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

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

    output logic irq_o
);

  // Reset
  logic rst_n;

  // DFE and time base
  dfe_cfg_t dfe_cfg;
  logic dfe_valid;
  dfe_sample_t dfe_sample;
  time_cfg_t time_cfg;
  time_status_t time_status;
  sample_time_t sample_time;
  logic meas_request;
  logic latch_request;
  logic [NcaW-1:0] leak_power;
  logic epoch_event;
  logic time_mark_event;
  logic pps_event;

  // Acquisition samples
  logic acq_valid;
  acq_sample_t acq_sample;
  logic acq_block_start;
  logic [MsW-1:0] acq_ms;

  // Regions
  region_cfg_t [NumRegions-1:0] region_cfg;
  logic region_cmd_valid;
  logic [RegionW-1:0] region_cmd_region;
  region_cmd_e region_cmd;
  region_status_t [NumRegions-1:0] region_status;
  logic [NumRegions-1:0] capture_done;
  logic [NumRegions-1:0] capture_refused;
  logic acquire_valid;
  logic [RegionW-1:0] acquire_region;
  logic acquire_ok;
  logic release_valid;
  logic [RegionW-1:0] release_region;

  // Buffer search read ports
  logic [1:0] read_req_valid;
  logic [1:0] read_req_ready;
  logic [1:0][RegionW-1:0] read_req_region;
  logic [1:0][BufferAddrW-1:0] read_req_offset;
  logic [1:0][BufferLenW-1:0] read_req_length;
  logic [1:0] read_valid;
  logic [1:0] read_ready;
  acq_sample_t [1:0] read_sample;
  logic [1:0] read_last;

  // Buffer DMA read port
  logic dma_req_valid;
  logic dma_req_ready;
  logic [RegionW-1:0] dma_req_region;
  logic [WordAddrW-1:0] dma_req_word_offset;
  logic [WordAddrW:0] dma_req_words;
  logic dma_valid;
  logic dma_ready;
  logic [AxiDataW-1:0] dma_data;
  logic dma_last;

  // FFT
  logic fft_in_valid;
  logic fft_in_first;
  fft_cplx_t fft_in_data;
  fft_tag_t fft_in_tag;
  logic fft_out_valid;
  logic fft_out_first;
  logic fft_out_last;
  logic [FftIndexW-1:0] fft_out_index;
  fft_cplx_t fft_out_data;
  fft_tag_t fft_out_tag;
  logic fft_busy;

  // Search datapath and accumulator
  logic dp_op_valid;
  logic dp_op_ready;
  dp_op_t dp_op;
  logic dp_done_valid;
  dp_done_t dp_done;
  logic dp_idle;
  logic search_abort;
  logic nca_in_valid;
  nca_sample_t nca_in_sample;
  logic nca_pass_valid;
  nca_pass_t nca_pass;
  logic nca_result_valid;
  logic nca_result_ready;
  nca_bin_result_t nca_result;
  logic nca_pass_done;
  logic nca_idle;

  // DFE status and notch bank
  dfe_status_t dfe_status;
  notch_cfg_t [NumNotches-1:0] notch_pending;
  logic notch_pending_valid;
  logic [GenW-1:0] notch_pending_generation;
  logic notch_apply;
  logic [GenW-1:0] notch_apply_generation;

  // Scheduler and host
  logic cmd_valid;
  logic cmd_ready;
  command_t command;
  logic abort_request;
  logic abort_done;
  logic cmd_done;
  logic search_active;
  search_cfg_t search_cfg;
  logic [NumPrns-1:0] assist_enable;
  logic [GenW-1:0] search_generation;
  logic search_take;
  logic search_ready;
  logic assist_read;
  logic [PrnW-1:0] assist_prn;
  assist_entry_t assist_entry;
  logic databit_read;
  logic [PrnW-1:0] databit_prn;
  databit_entry_t databit_entry;
  logic result_valid;
  logic result_ready;
  result_record_t result;
  logic capout_valid;
  logic capout_ready;
  logic [RegionW-1:0] capout_region;
  logic [WordAddrW-1:0] capout_word_offset;
  logic [WordAddrW:0] capout_words;
  logic [63:0] capout_address;
  logic capout_done;
  logic capout_error;
  logic capout_abort;
  logic handoff_valid;
  logic handoff_ready;
  handoff_t handoff;
  logic [NumChannels-1:0] pool_busy;

  // Channel banks and tracking
  chan_take_t [NumChannels-1:0] chan_take;
  logic [NumChannels-1:0][GenW-1:0] chan_pending_generation;
  logic [NumChannels-1:0] chan_pending_valid;
  logic active_read;
  logic [ChanW-1:0] active_channel;
  logic active_ready;
  chan_cfg_t active_cfg;
  bank_apply_t [NumLanes-1:0] bank_apply;
  slot_return_t [NumLanes-1:0] slot_return;
  logic nco_update_valid;
  nco_update_t nco_update;
  logic [NumLanes-1:0] dump_push_valid;
  logic [NumLanes-1:0][SlotW-1:0] dump_push_slot;
  logic [NumLanes-1:0][SlotW-1:0] dump_read_slot;
  dump_t [NumLanes-1:0] dump_read;
  logic [NumLanes-1:0] meas_valid;
  meas_entry_t [NumLanes-1:0] meas_entry;
  logic dump_record_valid;
  logic dump_record_ready;
  dump_record_t dump_record;
  chan_status_t [NumChannels-1:0] chan_status;
  logic dump_record_dropped;
  logic [NumChannels-1:0] lock_lost;


  // Reset synchronizer
  bul_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Front end
  `BUL_UNIT
  bul_dfe u_dfe (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .cfg_i                     (dfe_cfg),
      .notch_pending_i           (notch_pending),
      .notch_pending_valid_i     (notch_pending_valid),
      .notch_pending_generation_i(notch_pending_generation),
      .notch_apply_o             (notch_apply),
      .notch_apply_generation_o  (notch_apply_generation),
      .status_o                  (dfe_status),
      .fe_valid_i                (fe_valid_i),
      .fe_sample_i               (fe_sample_i),
      .fe_gain_o                 (fe_gain_o),
      .dfe_valid_o               (dfe_valid),
      .dfe_sample_o              (dfe_sample)
  );

  `BUL_UNIT
  bul_time_base u_time_base (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (time_cfg),
      .meas_request_i   (meas_request),
      .latch_request_i  (latch_request),
      .time_mark_i      (time_mark_i),
      .dfe_valid_i      (dfe_valid),
      .sample_time_o    (sample_time),
      .status_o         (time_status),
      .epoch_event_o    (epoch_event),
      .time_mark_event_o(time_mark_event),
      .pps_o            (pps_o),
      .pps_event_o      (pps_event)
  );

  // Acquisition path
  `BUL_UNIT
  bul_acq_resampler u_acq_resampler (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .dfe_valid_i      (dfe_valid),
      .dfe_sample_i     (dfe_sample),
      .sample_time_i    (sample_time),
      .acq_valid_o      (acq_valid),
      .acq_sample_o     (acq_sample),
      .acq_block_start_o(acq_block_start),
      .acq_ms_o         (acq_ms)
  );

  `BUL_UNIT
  bul_capture_buffer u_capture_buffer (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .acq_valid_i          (acq_valid),
      .acq_sample_i         (acq_sample),
      .acq_block_start_i    (acq_block_start),
      .acq_ms_i             (acq_ms),
      .region_cfg_i         (region_cfg),
      .region_cmd_valid_i   (region_cmd_valid),
      .region_cmd_region_i  (region_cmd_region),
      .region_cmd_i         (region_cmd),
      .region_status_o      (region_status),
      .capture_done_o       (capture_done),
      .capture_refused_o    (capture_refused),
      .acquire_valid_i      (acquire_valid),
      .acquire_region_i     (acquire_region),
      .acquire_ok_o         (acquire_ok),
      .release_valid_i      (release_valid),
      .release_region_i     (release_region),
      .read_req_valid_i     (read_req_valid),
      .read_req_ready_o     (read_req_ready),
      .read_req_region_i    (read_req_region),
      .read_req_offset_i    (read_req_offset),
      .read_req_length_i    (read_req_length),
      .read_valid_o         (read_valid),
      .read_ready_i         (read_ready),
      .read_sample_o        (read_sample),
      .read_last_o          (read_last),
      .dma_req_valid_i      (dma_req_valid),
      .dma_req_ready_o      (dma_req_ready),
      .dma_req_region_i     (dma_req_region),
      .dma_req_word_offset_i(dma_req_word_offset),
      .dma_req_words_i      (dma_req_words),
      .dma_valid_o          (dma_valid),
      .dma_ready_i          (dma_ready),
      .dma_data_o           (dma_data),
      .dma_last_o           (dma_last)
  );

  `BUL_UNIT
  bul_fft u_fft (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (fft_in_valid),
      .in_first_i (fft_in_first),
      .in_data_i  (fft_in_data),
      .in_tag_i   (fft_in_tag),
      .out_valid_o(fft_out_valid),
      .out_first_o(fft_out_first),
      .out_last_o (fft_out_last),
      .out_index_o(fft_out_index),
      .out_data_o (fft_out_data),
      .out_tag_o  (fft_out_tag),
      .busy_o     (fft_busy)
  );

  `BUL_UNIT
  bul_search_datapath u_search_datapath (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .abort_i          (search_abort),
      .op_valid_i       (dp_op_valid),
      .op_ready_o       (dp_op_ready),
      .op_i             (dp_op),
      .done_valid_o     (dp_done_valid),
      .done_o           (dp_done),
      .idle_o           (dp_idle),
      .read_req_valid_o (read_req_valid),
      .read_req_ready_i (read_req_ready),
      .read_req_region_o(read_req_region),
      .read_req_offset_o(read_req_offset),
      .read_req_length_o(read_req_length),
      .read_valid_i     (read_valid),
      .read_ready_o     (read_ready),
      .read_sample_i    (read_sample),
      .read_last_i      (read_last),
      .fft_in_valid_o   (fft_in_valid),
      .fft_in_first_o   (fft_in_first),
      .fft_in_data_o    (fft_in_data),
      .fft_in_tag_o     (fft_in_tag),
      .fft_out_valid_i  (fft_out_valid),
      .fft_out_first_i  (fft_out_first),
      .fft_out_last_i   (fft_out_last),
      .fft_out_index_i  (fft_out_index),
      .fft_out_data_i   (fft_out_data),
      .fft_out_tag_i    (fft_out_tag),
      .nca_valid_o      (nca_in_valid),
      .nca_sample_o     (nca_in_sample),
      .leak_power_o     (leak_power)
  );

  `BUL_UNIT
  bul_nca u_nca (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .abort_i       (search_abort),
      .pass_valid_i  (nca_pass_valid),
      // The scheduler counts its open passes, and the unit asserts the ready
      /* verilator lint_off PINCONNECTEMPTY */
      .pass_ready_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pass_i        (nca_pass),
      .in_valid_i    (nca_in_valid),
      .in_sample_i   (nca_in_sample),
      .result_valid_o(nca_result_valid),
      .result_ready_i(nca_result_ready),
      .result_o      (nca_result),
      .pass_done_o   (nca_pass_done),
      .idle_o        (nca_idle)
  );

  `BUL_UNIT
  bul_search_scheduler u_search_scheduler (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cmd_valid_i         (cmd_valid),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (command),
      .abort_i             (abort_request),
      .abort_done_o        (abort_done),
      .cmd_done_o          (cmd_done),
      .active_o            (search_active),
      .search_cfg_i        (search_cfg),
      .assist_enable_i     (assist_enable),
      .search_generation_i (search_generation),
      .search_take_o       (search_take),
      .search_ready_i      (search_ready),
      .assist_read_o       (assist_read),
      .assist_prn_o        (assist_prn),
      .assist_entry_i      (assist_entry),
      .databit_read_o      (databit_read),
      .databit_prn_o       (databit_prn),
      .databit_entry_i     (databit_entry),
      .time_status_i       (time_status),
      .region_status_i     (region_status),
      .capture_done_i      (capture_done),
      .latch_request_o     (latch_request),
      .meas_valid_i        (meas_valid),
      .meas_entry_i        (meas_entry),
      .chan_status_i       (chan_status),
      .acquire_valid_o     (acquire_valid),
      .acquire_region_o    (acquire_region),
      .acquire_ok_i        (acquire_ok),
      .release_valid_o     (release_valid),
      .release_region_o    (release_region),
      .dp_abort_o          (search_abort),
      .dp_op_valid_o       (dp_op_valid),
      .dp_op_ready_i       (dp_op_ready),
      .dp_op_o             (dp_op),
      .dp_done_valid_i     (dp_done_valid),
      .dp_done_i           (dp_done),
      .dp_idle_i           (dp_idle),
      .dp_leak_power_i     (leak_power),
      .nca_pass_valid_o    (nca_pass_valid),
      .nca_pass_o          (nca_pass),
      .nca_result_valid_i  (nca_result_valid),
      .nca_result_ready_o  (nca_result_ready),
      .nca_result_i        (nca_result),
      .nca_pass_done_i     (nca_pass_done),
      .nca_idle_i          (nca_idle),
      .result_valid_o      (result_valid),
      .result_ready_i      (result_ready),
      .result_o            (result),
      .capout_valid_o      (capout_valid),
      .capout_ready_i      (capout_ready),
      .capout_region_o     (capout_region),
      .capout_word_offset_o(capout_word_offset),
      .capout_words_o      (capout_words),
      .capout_address_o    (capout_address),
      .capout_done_i       (capout_done),
      .capout_error_i      (capout_error),
      .capout_abort_o      (capout_abort),
      .handoff_valid_o     (handoff_valid),
      .handoff_ready_i     (handoff_ready),
      .handoff_o           (handoff),
      .pool_busy_o         (pool_busy)
  );

  // Tracking path
  `BUL_UNIT
  bul_corr_lane #(
      .LaneIndex(0)
  ) u_corr_lane0 (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .dfe_valid_i         (dfe_valid),
      .dfe_sample_i        (dfe_sample),
      .sample_time_i       (sample_time),
      .pending_take_i      (chan_take[SlotsPerLane-1:0]),
      .pending_generation_i(chan_pending_generation[SlotsPerLane-1:0]),
      .pending_valid_i     (chan_pending_valid[SlotsPerLane-1:0]),
      .apply_o             (bank_apply[0]),
      .slot_return_i       (slot_return[0]),
      .nco_update_valid_i  (nco_update_valid),
      .nco_update_i        (nco_update),
      .dump_push_valid_o   (dump_push_valid[0]),
      .dump_push_slot_o    (dump_push_slot[0]),
      .dump_read_slot_i    (dump_read_slot[0]),
      .dump_read_o         (dump_read[0]),
      .meas_valid_o        (meas_valid[0]),
      .meas_entry_o        (meas_entry[0])
  );

  `BUL_UNIT
  bul_corr_lane #(
      .LaneIndex(1)
  ) u_corr_lane1 (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .dfe_valid_i         (dfe_valid),
      .dfe_sample_i        (dfe_sample),
      .sample_time_i       (sample_time),
      .pending_take_i      (chan_take[NumChannels-1:SlotsPerLane]),
      .pending_generation_i(chan_pending_generation[NumChannels-1:SlotsPerLane]),
      .pending_valid_i     (chan_pending_valid[NumChannels-1:SlotsPerLane]),
      .apply_o             (bank_apply[1]),
      .slot_return_i       (slot_return[1]),
      .nco_update_valid_i  (nco_update_valid),
      .nco_update_i        (nco_update),
      .dump_push_valid_o   (dump_push_valid[1]),
      .dump_push_slot_o    (dump_push_slot[1]),
      .dump_read_slot_i    (dump_read_slot[1]),
      .dump_read_o         (dump_read[1]),
      .meas_valid_o        (meas_valid[1]),
      .meas_entry_o        (meas_entry[1])
  );

  `BUL_UNIT
  bul_loop_processor u_loop_processor (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .dump_push_valid_i    (dump_push_valid),
      .dump_push_slot_i     (dump_push_slot),
      .dump_read_slot_o     (dump_read_slot),
      .dump_read_i          (dump_read),
      .active_read_o        (active_read),
      .active_channel_o     (active_channel),
      .active_ready_i       (active_ready),
      .active_cfg_i         (active_cfg),
      .dfe_valid_i          (dfe_valid),
      .sample_time_i        (sample_time),
      .nco_update_valid_o   (nco_update_valid),
      .nco_update_o         (nco_update),
      .dump_record_valid_o  (dump_record_valid),
      .dump_record_ready_i  (dump_record_ready),
      .dump_record_o        (dump_record),
      .chan_status_o        (chan_status),
      .lock_lost_o          (lock_lost),
      .dump_record_dropped_o(dump_record_dropped)
  );

  // Host interface
  `BUL_UNIT
  bul_host_if u_host_if (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .s_axil_awaddr_i           (s_axil_awaddr_i),
      .s_axil_awprot_i           (s_axil_awprot_i),
      .s_axil_awvalid_i          (s_axil_awvalid_i),
      .s_axil_awready_o          (s_axil_awready_o),
      .s_axil_wdata_i            (s_axil_wdata_i),
      .s_axil_wstrb_i            (s_axil_wstrb_i),
      .s_axil_wvalid_i           (s_axil_wvalid_i),
      .s_axil_wready_o           (s_axil_wready_o),
      .s_axil_bresp_o            (s_axil_bresp_o),
      .s_axil_bvalid_o           (s_axil_bvalid_o),
      .s_axil_bready_i           (s_axil_bready_i),
      .s_axil_araddr_i           (s_axil_araddr_i),
      .s_axil_arprot_i           (s_axil_arprot_i),
      .s_axil_arvalid_i          (s_axil_arvalid_i),
      .s_axil_arready_o          (s_axil_arready_o),
      .s_axil_rdata_o            (s_axil_rdata_o),
      .s_axil_rresp_o            (s_axil_rresp_o),
      .s_axil_rvalid_o           (s_axil_rvalid_o),
      .s_axil_rready_i           (s_axil_rready_i),
      .m_axi_awid_o              (m_axi_awid_o),
      .m_axi_awaddr_o            (m_axi_awaddr_o),
      .m_axi_awlen_o             (m_axi_awlen_o),
      .m_axi_awsize_o            (m_axi_awsize_o),
      .m_axi_awburst_o           (m_axi_awburst_o),
      .m_axi_awcache_o           (m_axi_awcache_o),
      .m_axi_awprot_o            (m_axi_awprot_o),
      .m_axi_awvalid_o           (m_axi_awvalid_o),
      .m_axi_awready_i           (m_axi_awready_i),
      .m_axi_wdata_o             (m_axi_wdata_o),
      .m_axi_wstrb_o             (m_axi_wstrb_o),
      .m_axi_wlast_o             (m_axi_wlast_o),
      .m_axi_wvalid_o            (m_axi_wvalid_o),
      .m_axi_wready_i            (m_axi_wready_i),
      .m_axi_bid_i               (m_axi_bid_i),
      .m_axi_bresp_i             (m_axi_bresp_i),
      .m_axi_bvalid_i            (m_axi_bvalid_i),
      .m_axi_bready_o            (m_axi_bready_o),
      .m_axi_arid_o              (m_axi_arid_o),
      .m_axi_araddr_o            (m_axi_araddr_o),
      .m_axi_arlen_o             (m_axi_arlen_o),
      .m_axi_arsize_o            (m_axi_arsize_o),
      .m_axi_arburst_o           (m_axi_arburst_o),
      .m_axi_arcache_o           (m_axi_arcache_o),
      .m_axi_arprot_o            (m_axi_arprot_o),
      .m_axi_arvalid_o           (m_axi_arvalid_o),
      .m_axi_arready_i           (m_axi_arready_i),
      .m_axi_rid_i               (m_axi_rid_i),
      .m_axi_rdata_i             (m_axi_rdata_i),
      .m_axi_rresp_i             (m_axi_rresp_i),
      .m_axi_rlast_i             (m_axi_rlast_i),
      .m_axi_rvalid_i            (m_axi_rvalid_i),
      .m_axi_rready_o            (m_axi_rready_o),
      .irq_o                     (irq_o),
      .dfe_cfg_o                 (dfe_cfg),
      .dfe_status_i              (dfe_status),
      .notch_pending_o           (notch_pending),
      .notch_pending_valid_o     (notch_pending_valid),
      .notch_pending_generation_o(notch_pending_generation),
      .notch_apply_i             (notch_apply),
      .notch_apply_generation_i  (notch_apply_generation),
      .time_cfg_o                (time_cfg),
      .meas_request_o            (meas_request),
      .time_status_i             (time_status),
      .epoch_event_i             (epoch_event),
      .time_mark_event_i         (time_mark_event),
      .pps_event_i               (pps_event),
      .region_cfg_o              (region_cfg),
      .region_cmd_valid_o        (region_cmd_valid),
      .region_cmd_region_o       (region_cmd_region),
      .region_cmd_o              (region_cmd),
      .region_status_i           (region_status),
      .capture_done_i            (capture_done),
      .capture_refused_i         (capture_refused),
      .chan_take_o               (chan_take),
      .chan_pending_generation_o (chan_pending_generation),
      .chan_pending_valid_o      (chan_pending_valid),
      .active_read_i             (active_read),
      .active_channel_i          (active_channel),
      .active_ready_o            (active_ready),
      .active_cfg_o              (active_cfg),
      .bank_apply_i              (bank_apply),
      .slot_return_o             (slot_return),
      .chan_status_i             (chan_status),
      .lock_lost_i               (lock_lost),
      .meas_valid_i              (meas_valid),
      .meas_entry_i              (meas_entry),
      .dump_record_valid_i       (dump_record_valid),
      .dump_record_ready_o       (dump_record_ready),
      .dump_record_i             (dump_record),
      .dump_record_dropped_i     (dump_record_dropped),
      .search_cfg_o              (search_cfg),
      .assist_enable_o           (assist_enable),
      .search_generation_o       (search_generation),
      .search_take_i             (search_take),
      .search_ready_o            (search_ready),
      .assist_read_i             (assist_read),
      .assist_prn_i              (assist_prn),
      .assist_entry_o            (assist_entry),
      .databit_read_i            (databit_read),
      .databit_prn_i             (databit_prn),
      .databit_entry_o           (databit_entry),
      .cmd_valid_o               (cmd_valid),
      .cmd_ready_i               (cmd_ready),
      .cmd_o                     (command),
      .abort_o                   (abort_request),
      .abort_done_i              (abort_done),
      .cmd_done_i                (cmd_done),
      .search_active_i           (search_active),
      .fft_busy_i                (fft_busy),
      .result_valid_i            (result_valid),
      .result_ready_o            (result_ready),
      .result_i                  (result),
      .handoff_valid_i           (handoff_valid),
      .handoff_ready_o           (handoff_ready),
      .handoff_i                 (handoff),
      .pool_busy_i               (pool_busy),
      .capout_valid_i            (capout_valid),
      .capout_ready_o            (capout_ready),
      .capout_region_i           (capout_region),
      .capout_word_offset_i      (capout_word_offset),
      .capout_words_i            (capout_words),
      .capout_address_i          (capout_address),
      .capout_abort_i            (capout_abort),
      .capout_done_o             (capout_done),
      .capout_error_o            (capout_error),
      .dma_req_valid_o           (dma_req_valid),
      .dma_req_ready_i           (dma_req_ready),
      .dma_req_region_o          (dma_req_region),
      .dma_req_word_offset_o     (dma_req_word_offset),
      .dma_req_words_o           (dma_req_words),
      .dma_valid_i               (dma_valid),
      .dma_ready_o               (dma_ready),
      .dma_data_i                (dma_data),
      .dma_last_i                (dma_last)
  );

endmodule
