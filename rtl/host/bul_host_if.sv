// Host interface

`include "bul_assert.svh"

module bul_host_if
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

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

    output logic irq_o,

    // DFE and time base
    output dfe_cfg_t                      dfe_cfg_o,
    input  dfe_status_t                   dfe_status_i,
    output notch_cfg_t   [NumNotches-1:0] notch_pending_o,
    output logic                          notch_pending_valid_o,
    output logic         [      GenW-1:0] notch_pending_generation_o,
    input  logic                          notch_apply_i,
    input  logic         [      GenW-1:0] notch_apply_generation_i,
    output time_cfg_t                     time_cfg_o,
    output logic                          meas_request_o,
    input  time_status_t                  time_status_i,
    input  logic                          epoch_event_i,
    input  logic                          time_mark_event_i,
    input  logic                          pps_event_i,

    // Regions
    output region_cfg_t    [NumRegions-1:0] region_cfg_o,
    output logic                            region_cmd_valid_o,
    output logic           [   RegionW-1:0] region_cmd_region_o,
    output region_cmd_e                     region_cmd_o,
    input  region_status_t [NumRegions-1:0] region_status_i,
    input  logic           [NumRegions-1:0] capture_done_i,
    input  logic           [NumRegions-1:0] capture_refused_i,

    // Channel banks and tracking
    output chan_take_t   [NumChannels-1:0]           chan_take_o,
    output logic         [NumChannels-1:0][GenW-1:0] chan_pending_generation_o,
    output logic         [NumChannels-1:0]           chan_pending_valid_o,
    input  logic                                     active_read_i,
    input  logic         [      ChanW-1:0]           active_channel_i,
    output logic                                     active_ready_o,
    output chan_cfg_t                                active_cfg_o,
    input  bank_apply_t  [   NumLanes-1:0]           bank_apply_i,
    output slot_return_t [   NumLanes-1:0]           slot_return_o,
    input  chan_status_t [NumChannels-1:0]           chan_status_i,
    input  logic         [NumChannels-1:0]           lock_lost_i,
    input  logic         [   NumLanes-1:0]           meas_valid_i,
    input  meas_entry_t  [   NumLanes-1:0]           meas_entry_i,
    input  logic                                     dump_record_valid_i,
    output logic                                     dump_record_ready_o,
    input  dump_record_t                             dump_record_i,
    input  logic                                     dump_record_dropped_i,

    // Search
    output search_cfg_t                      search_cfg_o,
    output logic           [    NumPrns-1:0] assist_enable_o,
    output logic           [       GenW-1:0] search_generation_o,
    input  logic                             search_take_i,
    output logic                             search_ready_o,
    input  logic                             assist_read_i,
    input  logic           [       PrnW-1:0] assist_prn_i,
    output assist_entry_t                    assist_entry_o,
    input  logic                             databit_read_i,
    input  logic           [       PrnW-1:0] databit_prn_i,
    output databit_entry_t                   databit_entry_o,
    output logic                             cmd_valid_o,
    input  logic                             cmd_ready_i,
    output command_t                         cmd_o,
    output logic                             abort_o,
    input  logic                             abort_done_i,
    input  logic                             cmd_done_i,
    input  logic                             search_active_i,
    input  logic                             fft_busy_i,
    input  logic                             result_valid_i,
    output logic                             result_ready_o,
    input  result_record_t                   result_i,
    input  logic                             handoff_valid_i,
    output logic                             handoff_ready_o,
    input  handoff_t                         handoff_i,
    input  logic           [NumChannels-1:0] pool_busy_i,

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

  localparam int unsigned NumRings = 4;
  localparam int unsigned NumIrqs = 14;
  localparam int unsigned CmdRing = 0;
  localparam int unsigned ResultRing = 1;
  localparam int unsigned MeasRing = 2;
  localparam int unsigned DumpRing = 3;

  // Register bus
  logic                               reg_wr;
  logic                               reg_wr_waiting;
  logic                               chan_write_waiting;
  logic                               banks_handoff_ready;
  logic [AxilAddrW-1:0]               reg_wr_held_addr;
  logic                               reg_wr_hold;
  logic                               banks_rd_wait;
  logic                               banks_rd_done;
  logic [AxilAddrW-1:0]               reg_wr_addr;
  logic [AxilDataW-1:0]               reg_wr_data;
  logic [          3:0]               reg_wr_strb;
  logic                               reg_rd;
  logic [AxilAddrW-1:0]               reg_rd_addr;
  logic [AxilDataW-1:0]               regs_rd_data;
  logic [AxilDataW-1:0]               banks_rd_data;
  logic [AxilDataW-1:0]               notch_rd_data;
  logic                               reg_rd_done;
  logic [AxilDataW-1:0]               reg_rd_data;
  logic                               reg_rd_error;
  logic                               notch_wr_hit;
  logic                               notch_rd_hit;
  logic                               regs_wr_hit;
  logic                               banks_wr_hit;
  logic                               regs_rd_hit;
  logic                               banks_rd_hit;
  logic                               commit_refused;
  logic [  NumIrqs-1:0]               irq_set;

  // Ring control and status
  logic [ NumRings-1:0][AxiAddrW-1:0] ring_base;
  logic [ NumRings-1:0][         4:0] ring_size_log2;
  logic [ NumRings-1:0]               ring_enable;
  logic [ NumRings-1:0]               ring_restart;
  logic [ NumRings-1:0][        31:0] ring_host_index;
  logic [ NumRings-1:0][        31:0] ring_block_index;
  logic [ NumRings-1:0]               ring_stopped;
  logic [ NumRings-1:0][         1:0] ring_resp;
  logic [ NumRings-1:0][        31:0] ring_dropped;
  logic [ NumRings-1:0][        31:0] ring_sequence;
  logic [ NumRings-1:0]               ring_progress;
  logic [ NumRings-1:0]               ring_error;
  logic [         31:0]               epochs_dropped;
  logic                               command_refused;

  bul_host_axil_slave u_axil_slave (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axil_awaddr_i   (s_axil_awaddr_i),
      .s_axil_awvalid_i  (s_axil_awvalid_i),
      .s_axil_awready_o  (s_axil_awready_o),
      .s_axil_wdata_i    (s_axil_wdata_i),
      .s_axil_wstrb_i    (s_axil_wstrb_i),
      .s_axil_wvalid_i   (s_axil_wvalid_i),
      .s_axil_wready_o   (s_axil_wready_o),
      .s_axil_bresp_o    (s_axil_bresp_o),
      .s_axil_bvalid_o   (s_axil_bvalid_o),
      .s_axil_bready_i   (s_axil_bready_i),
      .s_axil_araddr_i   (s_axil_araddr_i),
      .s_axil_arvalid_i  (s_axil_arvalid_i),
      .s_axil_arready_o  (s_axil_arready_o),
      .s_axil_rdata_o    (s_axil_rdata_o),
      .s_axil_rresp_o    (s_axil_rresp_o),
      .s_axil_rvalid_o   (s_axil_rvalid_o),
      .s_axil_rready_i   (s_axil_rready_i),
      .reg_wr_o          (reg_wr),
      .reg_wr_waiting_o  (reg_wr_waiting),
      .reg_wr_held_addr_o(reg_wr_held_addr),
      .reg_wr_hold_i     (reg_wr_hold),
      .reg_wr_addr_o     (reg_wr_addr),
      .reg_wr_data_o     (reg_wr_data),
      .reg_wr_strb_o     (reg_wr_strb),
      .reg_wr_error_i    (!(regs_wr_hit || banks_wr_hit || notch_wr_hit)),
      .reg_rd_o          (reg_rd),
      .reg_rd_addr_o     (reg_rd_addr),
      .reg_rd_done_i     (reg_rd_done),
      .reg_rd_data_i     (reg_rd_data),
      .reg_rd_error_i    (reg_rd_error)
  );

  // Read pipeline. The clock after the address is held registers the decode
  // and a copy of the address for the part that owns the register. The banks
  // move their decoded read one register on in the next clock, and the other
  // parts register a second copy of the address. In the third clock every
  // part reads its register and registers the value, and the slave registers
  // the merged value one clock later. A word of a channel bank comes from the
  // macros, and the read then waits for the banks.
  localparam int unsigned NumSources = 3;
  localparam int unsigned SourceRegs = 0;
  localparam int unsigned SourceNotch = 2;

  logic [NumSources-1:0]                rd_hit;
  logic                                 rd_b_valid_q;
  logic [NumSources-1:0]                rd_b_hit_q;
  logic [NumSources-1:0][AxilAddrW-1:0] rd_b_addr_q;
  logic                                 rd_c_valid_q;
  logic [NumSources-1:0]                rd_c_hit_q;
  logic [NumSources-1:0][AxilAddrW-1:0] rd_c_addr_q;
  logic [NumSources-1:0][AxilAddrW-1:0] rd_c_addr;
  logic                                 rd_d_valid_q;
  logic                                 rd_wait_q;
  logic                                 rd_d_error_q;
  logic [ AxilDataW-1:0]                rd_d_regs_q;
  logic [ AxilDataW-1:0]                rd_d_notch_q;

  assign rd_hit = {notch_rd_hit, banks_rd_hit, regs_rd_hit};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_b_valid_q <= 1'b0;
      rd_b_hit_q   <= '0;
      rd_b_addr_q  <= '0;
      rd_c_valid_q <= 1'b0;
      rd_c_hit_q   <= '0;
      rd_c_addr_q  <= '0;
      rd_d_valid_q <= 1'b0;
      rd_wait_q    <= 1'b0;
      rd_d_error_q <= 1'b0;
      rd_d_regs_q  <= '0;
      rd_d_notch_q <= '0;
    end else begin
      // Decode
      rd_b_valid_q <= reg_rd;
      for (int unsigned k = 0; k < NumSources; k++) begin
        rd_b_hit_q[k] <= reg_rd && rd_hit[k];
        if (reg_rd && rd_hit[k]) begin
          rd_b_addr_q[k] <= reg_rd_addr;
        end
      end

      // Copy the address again for the parts without one-hot selects
      rd_c_valid_q <= rd_b_valid_q;
      rd_c_hit_q   <= rd_b_hit_q;
      for (int unsigned k = 0; k < NumSources; k++) begin
        if (rd_b_hit_q[k]) begin
          rd_c_addr_q[k] <= rd_b_addr_q[k];
        end
      end

      // Read the owning part, or wait for a bank word from the macros
      rd_d_valid_q <= rd_c_valid_q && !banks_rd_wait;
      if (rd_c_valid_q && banks_rd_wait) begin
        rd_wait_q <= 1'b1;
      end else if (banks_rd_done) begin
        rd_wait_q <= 1'b0;
      end
      rd_d_error_q <= rd_c_valid_q && rd_c_hit_q == '0;
      rd_d_regs_q  <= rd_c_hit_q[SourceRegs] ? regs_rd_data : '0;
      rd_d_notch_q <= rd_c_hit_q[SourceNotch] ? notch_rd_data : '0;
    end
  end

  // Gate each address copy with its hit so that an idle part sees zero
  always_comb begin
    for (int unsigned k = 0; k < NumSources; k++) begin
      rd_c_addr[k] = rd_c_hit_q[k] ? rd_c_addr_q[k] : '0;
    end
  end

  // Merge the parts, the banks read zero when they are not addressed
  assign reg_rd_data  = rd_d_regs_q | rd_d_notch_q | banks_rd_data;
  assign reg_rd_done  = rd_d_valid_q || banks_rd_done && rd_wait_q;
  assign reg_rd_error = rd_d_error_q;

  // Interrupt events
  always_comb begin
    irq_set     = '0;
    irq_set[0]  = ring_progress[ResultRing];
    irq_set[1]  = ring_progress[MeasRing];
    irq_set[2]  = ring_progress[DumpRing];
    irq_set[3]  = ring_progress[CmdRing];
    irq_set[4]  = cmd_done_i || command_refused;
    irq_set[5]  = |ring_error;
    irq_set[6]  = |lock_lost_i;
    irq_set[7]  = time_mark_event_i;
    irq_set[8]  = pps_event_i;
    irq_set[9]  = epoch_event_i;
    irq_set[10] = |capture_done_i;
    irq_set[11] = |capture_refused_i;
    irq_set[12] = commit_refused;
    irq_set[13] = abort_done_i;
  end

  bul_host_regs #(
      .NumRings(NumRings),
      .NumIrqs (NumIrqs)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .reg_wr_i           (reg_wr),
      .reg_wr_addr_i      (reg_wr_addr),
      .reg_wr_data_i      (reg_wr_data),
      .reg_wr_strb_i      (reg_wr_strb),
      .wr_hit_o           (regs_wr_hit),
      .reg_rd_i           (rd_c_hit_q[SourceRegs]),
      .hit_addr_i         (reg_rd_addr),
      .reg_rd_addr_i      (rd_c_addr[SourceRegs]),
      .rd_data_o          (regs_rd_data),
      .rd_hit_o           (regs_rd_hit),
      .dfe_cfg_o          (dfe_cfg_o),
      .dfe_status_i       (dfe_status_i),
      .time_cfg_o         (time_cfg_o),
      .meas_request_o     (meas_request_o),
      .time_status_i      (time_status_i),
      .region_cfg_o       (region_cfg_o),
      .region_cmd_valid_o (region_cmd_valid_o),
      .region_cmd_region_o(region_cmd_region_o),
      .region_cmd_o       (region_cmd_o),
      .region_status_i    (region_status_i),
      .chan_status_i      (chan_status_i),
      .lock_lost_i        (lock_lost_i),
      .irq_set_i          (irq_set),
      .fft_busy_i         (fft_busy_i),
      .search_active_i    (search_active_i),
      .abort_o            (abort_o),
      .irq_o              (irq_o),
      .ring_base_o        (ring_base),
      .ring_size_log2_o   (ring_size_log2),
      .ring_enable_o      (ring_enable),
      .ring_restart_o     (ring_restart),
      .ring_host_index_o  (ring_host_index),
      .ring_block_index_i (ring_block_index),
      .ring_stopped_i     (ring_stopped),
      .ring_resp_i        (ring_resp),
      .ring_dropped_i     (ring_dropped),
      .ring_sequence_i    (ring_sequence),
      .epochs_dropped_i   (epochs_dropped)
  );

  // Take no handoff while a channel shadow write or COMMIT waits in the slave,
  // so that such writes and back-to-back handoffs alternate
  assign chan_write_waiting = reg_wr_waiting &&
      (reg_wr_held_addr == bul_host_bank_pkg::AddrCommit || reg_wr_held_addr[15:13] == 3'b001);
  assign handoff_ready_o = banks_handoff_ready && !chan_write_waiting;

  bul_host_banks u_banks (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .reg_wr_i                 (reg_wr),
      .reg_wr_addr_i            (reg_wr_addr),
      .reg_wr_data_i            (reg_wr_data),
      .reg_wr_strb_i            (reg_wr_strb),
      .aw_load_i                (s_axil_awvalid_i && s_axil_awready_o),
      .aw_addr_i                (s_axil_awaddr_i),
      .w_load_i                 (s_axil_wvalid_i && s_axil_wready_o),
      .w_data_i                 (s_axil_wdata_i),
      .w_strb_i                 (s_axil_wstrb_i),
      .wr_hit_o                 (banks_wr_hit),
      .rd_start_i               (reg_rd),
      .hit_addr_i               (reg_rd_addr),
      .rd_data_o                (banks_rd_data),
      .rd_hit_o                 (banks_rd_hit),
      .rd_wait_o                (banks_rd_wait),
      .rd_done_o                (banks_rd_done),
      .wr_hold_o                (reg_wr_hold),
      .wr_held_addr_i           (reg_wr_held_addr),
      .chan_take_o              (chan_take_o),
      .chan_pending_generation_o(chan_pending_generation_o),
      .chan_pending_valid_o     (chan_pending_valid_o),
      .bank_apply_i             (bank_apply_i),
      .slot_return_o            (slot_return_o),
      .active_read_i            (active_read_i),
      .active_channel_i         (active_channel_i),
      .active_ready_o           (active_ready_o),
      .active_cfg_o             (active_cfg_o),
      .search_cfg_o             (search_cfg_o),
      .assist_enable_o          (assist_enable_o),
      .search_generation_o      (search_generation_o),
      .search_take_i            (search_take_i),
      .search_ready_o           (search_ready_o),
      .search_active_i          (search_active_i),
      .assist_read_i            (assist_read_i),
      .assist_prn_i             (assist_prn_i),
      .assist_entry_o           (assist_entry_o),
      .databit_read_i           (databit_read_i),
      .databit_prn_i            (databit_prn_i),
      .databit_entry_o          (databit_entry_o),
      .handoff_valid_i          (handoff_valid_i && !chan_write_waiting),
      .handoff_ready_o          (banks_handoff_ready),
      .handoff_i                (handoff_i),
      .pool_busy_i              (pool_busy_i),
      .commit_refused_o         (commit_refused)
  );

  bul_host_notch_bank u_notch_bank (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .reg_wr_i                  (reg_wr),
      .reg_wr_addr_i             (reg_wr_addr),
      .reg_wr_data_i             (reg_wr_data),
      .reg_wr_strb_i             (reg_wr_strb),
      .wr_hit_o                  (notch_wr_hit),
      .hit_addr_i                (reg_rd_addr),
      .reg_rd_addr_i             (rd_c_addr[SourceNotch]),
      .rd_data_o                 (notch_rd_data),
      .rd_hit_o                  (notch_rd_hit),
      .notch_status_i            (dfe_status_i.notch),
      .notch_generation_i        (dfe_status_i.notch_generation),
      .notch_pending_o           (notch_pending_o),
      .notch_pending_valid_o     (notch_pending_valid_o),
      .notch_pending_generation_o(notch_pending_generation_o),
      .notch_apply_i             (notch_apply_i),
      .notch_apply_generation_i  (notch_apply_generation_i)
  );

  // AXI4 manager and rings
  bul_host_manager #(
      .NumRings(NumRings)
  ) u_manager (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .m_axi_awid_o         (m_axi_awid_o),
      .m_axi_awaddr_o       (m_axi_awaddr_o),
      .m_axi_awlen_o        (m_axi_awlen_o),
      .m_axi_awsize_o       (m_axi_awsize_o),
      .m_axi_awburst_o      (m_axi_awburst_o),
      .m_axi_awcache_o      (m_axi_awcache_o),
      .m_axi_awprot_o       (m_axi_awprot_o),
      .m_axi_awvalid_o      (m_axi_awvalid_o),
      .m_axi_awready_i      (m_axi_awready_i),
      .m_axi_wdata_o        (m_axi_wdata_o),
      .m_axi_wstrb_o        (m_axi_wstrb_o),
      .m_axi_wlast_o        (m_axi_wlast_o),
      .m_axi_wvalid_o       (m_axi_wvalid_o),
      .m_axi_wready_i       (m_axi_wready_i),
      .m_axi_bid_i          (m_axi_bid_i),
      .m_axi_bresp_i        (m_axi_bresp_i),
      .m_axi_bvalid_i       (m_axi_bvalid_i),
      .m_axi_bready_o       (m_axi_bready_o),
      .m_axi_arid_o         (m_axi_arid_o),
      .m_axi_araddr_o       (m_axi_araddr_o),
      .m_axi_arlen_o        (m_axi_arlen_o),
      .m_axi_arsize_o       (m_axi_arsize_o),
      .m_axi_arburst_o      (m_axi_arburst_o),
      .m_axi_arcache_o      (m_axi_arcache_o),
      .m_axi_arprot_o       (m_axi_arprot_o),
      .m_axi_arvalid_o      (m_axi_arvalid_o),
      .m_axi_arready_i      (m_axi_arready_i),
      .m_axi_rid_i          (m_axi_rid_i),
      .m_axi_rdata_i        (m_axi_rdata_i),
      .m_axi_rresp_i        (m_axi_rresp_i),
      .m_axi_rlast_i        (m_axi_rlast_i),
      .m_axi_rvalid_i       (m_axi_rvalid_i),
      .m_axi_rready_o       (m_axi_rready_o),
      .ring_base_i          (ring_base),
      .ring_size_log2_i     (ring_size_log2),
      .ring_enable_i        (ring_enable),
      .ring_restart_i       (ring_restart),
      .ring_host_index_i    (ring_host_index),
      .ring_block_index_o   (ring_block_index),
      .ring_stopped_o       (ring_stopped),
      .ring_resp_o          (ring_resp),
      .ring_dropped_o       (ring_dropped),
      .ring_sequence_o      (ring_sequence),
      .ring_progress_o      (ring_progress),
      .ring_error_o         (ring_error),
      .epochs_dropped_o     (epochs_dropped),
      .cmd_valid_o          (cmd_valid_o),
      .cmd_ready_i          (cmd_ready_i),
      .cmd_o                (cmd_o),
      .cmd_done_i           (cmd_done_i),
      .search_generation_i  (search_generation_o),
      .command_refused_o    (command_refused),
      .result_valid_i       (result_valid_i),
      .result_ready_o       (result_ready_o),
      .result_i             (result_i),
      .meas_valid_i         (meas_valid_i),
      .meas_entry_i         (meas_entry_i),
      .chan_status_i        (chan_status_i),
      .dump_record_valid_i  (dump_record_valid_i),
      .dump_record_ready_o  (dump_record_ready_o),
      .dump_record_i        (dump_record_i),
      .dump_record_dropped_i(dump_record_dropped_i),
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
      .dma_last_i           (dma_last_i)
  );

  // Invariants, the protection bits are otherwise ignored
  `BUL_ASSERT_KNOWN(AwProtKnown, s_axil_awvalid_i ? s_axil_awprot_i : '0, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(ArProtKnown, s_axil_arvalid_i ? s_axil_arprot_i : '0, clk_i, rst_ni)
  `BUL_ASSERT(OneRegisterOwner, $onehot0(rd_hit), clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(IrqKnown, irq_o, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(CmdValidKnown, cmd_valid_o, clk_i, rst_ni)

endmodule
