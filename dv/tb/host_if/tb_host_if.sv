// Host interface unit testbench

`timescale 1ns / 1ps

module tb_host_if;
  import bul_pkg::*;

  localparam int unsigned ChanWords = 21;
  localparam int unsigned SearchWords = 10;
  localparam longint WatchdogCycles = 300_000;

  // Stated record rate of one output ring: one record per RecordClocks while
  // the W channel limits it, four records per round trip of L + RoundTrip
  // clocks while the memory latency L limits it
  localparam int RecordClocks = 10;
  localparam int RoundTrip = 16;
  localparam int RateLatency[4] = '{1, 12, 40, 200};

  function automatic real stated_rate(int latency);
    real w_bound = 1.0 / RecordClocks;
    real l_bound = 4.0 / (latency + RoundTrip);
    return (w_bound < l_bound) ? w_bound : l_bound;
  endfunction

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;
  logic                                       mem_drop_partial = 1'b0;

  // AXI4-Lite
  logic           [  AxilAddrW-1:0]           awaddr = '0;
  logic                                       awvalid = 1'b0;
  logic                                       awready;
  logic           [  AxilDataW-1:0]           wdata = '0;
  logic           [            3:0]           wstrb = '0;
  logic                                       wvalid = 1'b0;
  logic                                       wready;
  logic           [            1:0]           bresp;
  logic                                       bvalid;
  logic                                       bready = 1'b0;
  logic           [  AxilAddrW-1:0]           araddr = '0;
  logic                                       arvalid = 1'b0;
  logic                                       arready;
  logic           [  AxilDataW-1:0]           rdata;
  logic           [            1:0]           rresp;
  logic                                       rvalid;
  logic                                       rready = 1'b0;

  // AXI4
  logic           [     AxiIdW-1:0]           m_awid;
  logic           [   AxiAddrW-1:0]           m_awaddr;
  logic           [            7:0]           m_awlen;
  logic           [            2:0]           m_awsize;
  logic           [            1:0]           m_awburst;
  logic           [            3:0]           m_awcache;
  logic           [            2:0]           m_awprot;
  logic                                       m_awvalid;
  logic                                       m_awready;
  logic           [   AxiDataW-1:0]           m_wdata;
  logic           [            7:0]           m_wstrb;
  logic                                       m_wlast;
  logic                                       m_wvalid;
  logic                                       m_wready;
  logic           [     AxiIdW-1:0]           m_bid;
  logic           [            1:0]           m_bresp;
  logic                                       m_bvalid;
  logic                                       m_bready;
  logic           [     AxiIdW-1:0]           m_arid;
  logic           [   AxiAddrW-1:0]           m_araddr;
  logic           [            7:0]           m_arlen;
  logic           [            2:0]           m_arsize;
  logic           [            1:0]           m_arburst;
  logic           [            3:0]           m_arcache;
  logic           [            2:0]           m_arprot;
  logic                                       m_arvalid;
  logic                                       m_arready;
  logic           [     AxiIdW-1:0]           m_rid;
  logic           [   AxiDataW-1:0]           m_rdata;
  logic           [            1:0]           m_rresp;
  logic                                       m_rlast;
  logic                                       m_rvalid;
  logic                                       m_rready;
  logic                                       irq;

  // Block-side ports
  dfe_cfg_t                                   dfe_cfg;
  dfe_status_t                                dfe_status = '0;
  notch_cfg_t     [ NumNotches-1:0]           notch_pending;
  logic                                       notch_pending_valid;
  logic           [       GenW-1:0]           notch_pending_generation;
  logic                                       notch_apply = 1'b0;
  logic           [       GenW-1:0]           notch_apply_generation = '0;
  logic                                       dump_record_dropped = 1'b0;
  time_cfg_t                                  time_cfg;
  logic                                       meas_request;
  time_status_t                               time_status = '0;
  logic                                       epoch_event = 1'b0;
  logic                                       time_mark_event = 1'b0;
  logic                                       pps_event = 1'b0;
  region_cfg_t    [ NumRegions-1:0]           region_cfg;
  logic                                       region_cmd_valid;
  logic           [    RegionW-1:0]           region_cmd_region;
  region_cmd_e                                region_cmd;
  region_status_t [ NumRegions-1:0]           region_status = '0;
  logic           [ NumRegions-1:0]           capture_done = '0;
  logic           [ NumRegions-1:0]           capture_refused = '0;
  chan_take_t     [NumChannels-1:0]           chan_take;
  logic           [NumChannels-1:0][GenW-1:0] chan_pending_generation;
  logic           [NumChannels-1:0]           chan_pending_valid;
  logic                                       active_read = 1'b0;
  logic           [      ChanW-1:0]           active_channel = '0;
  chan_cfg_t                                  active_cfg;
  logic                                       active_ready;
  slot_return_t   [   NumLanes-1:0]           slot_return;
  bank_apply_t    [   NumLanes-1:0]           bank_apply = '0;
  chan_status_t   [NumChannels-1:0]           chan_status = '0;
  logic           [NumChannels-1:0]           lock_lost = '0;
  logic           [   NumLanes-1:0]           meas_valid = '0;
  meas_entry_t    [   NumLanes-1:0]           meas_entry = '0;
  logic                                       dump_record_valid = 1'b0;
  logic                                       dump_record_ready;
  dump_record_t                               dump_record = '0;
  search_cfg_t                                search_cfg;
  logic           [    NumPrns-1:0]           assist_enable;
  logic                                       search_ready;
  logic                                       assist_read = 1'b0;
  logic           [       PrnW-1:0]           assist_prn = '0;
  assist_entry_t                              assist_entry;
  logic           [       GenW-1:0]           search_generation;
  logic                                       search_take = 1'b0;
  logic                                       databit_read = 1'b0;
  logic           [       PrnW-1:0]           databit_prn = '0;
  databit_entry_t                             databit_entry;
  logic                                       cmd_valid;
  logic                                       cmd_ready = 1'b0;
  command_t                                   command;
  logic                                       abort_request;
  logic                                       abort_done = 1'b0;
  logic                                       cmd_done = 1'b0;
  logic                                       search_active = 1'b0;
  logic                                       fft_busy = 1'b0;
  logic                                       result_valid = 1'b0;
  logic                                       result_ready;
  result_record_t                             result = '0;
  logic                                       handoff_valid = 1'b0;
  logic                                       handoff_ready;
  handoff_t                                   handoff = '0;
  logic           [NumChannels-1:0]           pool_busy = '0;
  logic                                       capout_valid = 1'b0;
  logic                                       capout_ready;
  logic           [    RegionW-1:0]           capout_region = '0;
  logic           [  WordAddrW-1:0]           capout_word_offset = '0;
  logic           [    WordAddrW:0]           capout_words = '0;
  logic           [           63:0]           capout_address = '0;
  logic                                       capout_abort = 1'b0;
  logic                                       capout_done;
  logic                                       capout_error;
  logic                                       dma_req_valid;
  logic                                       dma_req_ready = 1'b0;
  logic           [    RegionW-1:0]           dma_req_region;
  logic           [  WordAddrW-1:0]           dma_req_word_offset;
  logic           [    WordAddrW:0]           dma_req_words;
  logic                                       dma_valid = 1'b0;
  logic                                       dma_ready;
  logic           [   AxiDataW-1:0]           dma_data = '0;
  logic                                       dma_last = 1'b0;

  int                                         errors = 0;
  int                                         checks = 0;
  longint                                     cycle = 0;

  always #5 clk = ~clk;

  bul_host_if u_dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .s_axil_awaddr_i           (awaddr),
      .s_axil_awprot_i           (3'b000),
      .s_axil_awvalid_i          (awvalid),
      .s_axil_awready_o          (awready),
      .s_axil_wdata_i            (wdata),
      .s_axil_wstrb_i            (wstrb),
      .s_axil_wvalid_i           (wvalid),
      .s_axil_wready_o           (wready),
      .s_axil_bresp_o            (bresp),
      .s_axil_bvalid_o           (bvalid),
      .s_axil_bready_i           (bready),
      .s_axil_araddr_i           (araddr),
      .s_axil_arprot_i           (3'b000),
      .s_axil_arvalid_i          (arvalid),
      .s_axil_arready_o          (arready),
      .s_axil_rdata_o            (rdata),
      .s_axil_rresp_o            (rresp),
      .s_axil_rvalid_o           (rvalid),
      .s_axil_rready_i           (rready),
      .m_axi_awid_o              (m_awid),
      .m_axi_awaddr_o            (m_awaddr),
      .m_axi_awlen_o             (m_awlen),
      .m_axi_awsize_o            (m_awsize),
      .m_axi_awburst_o           (m_awburst),
      .m_axi_awcache_o           (m_awcache),
      .m_axi_awprot_o            (m_awprot),
      .m_axi_awvalid_o           (m_awvalid),
      .m_axi_awready_i           (m_awready),
      .m_axi_wdata_o             (m_wdata),
      .m_axi_wstrb_o             (m_wstrb),
      .m_axi_wlast_o             (m_wlast),
      .m_axi_wvalid_o            (m_wvalid),
      .m_axi_wready_i            (m_wready),
      .m_axi_bid_i               (m_bid),
      .m_axi_bresp_i             (m_bresp),
      .m_axi_bvalid_i            (m_bvalid),
      .m_axi_bready_o            (m_bready),
      .m_axi_arid_o              (m_arid),
      .m_axi_araddr_o            (m_araddr),
      .m_axi_arlen_o             (m_arlen),
      .m_axi_arsize_o            (m_arsize),
      .m_axi_arburst_o           (m_arburst),
      .m_axi_arcache_o           (m_arcache),
      .m_axi_arprot_o            (m_arprot),
      .m_axi_arvalid_o           (m_arvalid),
      .m_axi_arready_i           (m_arready),
      .m_axi_rid_i               (m_rid),
      .m_axi_rdata_i             (m_rdata),
      .m_axi_rresp_i             (m_rresp),
      .m_axi_rlast_i             (m_rlast),
      .m_axi_rvalid_i            (m_rvalid),
      .m_axi_rready_o            (m_rready),
      .irq_o                     (irq),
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
      .slot_return_o             (slot_return),
      .bank_apply_i              (bank_apply),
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

  tb_host_if_axi_mem u_mem (
      .clk_i         (clk),
      .drop_partial_i(mem_drop_partial),
      .awid_i        (m_awid),
      .awaddr_i      (m_awaddr),
      .awlen_i       (m_awlen),
      .awsize_i      (m_awsize),
      .awburst_i     (m_awburst),
      .awvalid_i     (m_awvalid),
      .awready_o     (m_awready),
      .wdata_i       (m_wdata),
      .wstrb_i       (m_wstrb),
      .wlast_i       (m_wlast),
      .wvalid_i      (m_wvalid),
      .wready_o      (m_wready),
      .bid_o         (m_bid),
      .bresp_o       (m_bresp),
      .bvalid_o      (m_bvalid),
      .bready_i      (m_bready),
      .arid_i        (m_arid),
      .araddr_i      (m_araddr),
      .arlen_i       (m_arlen),
      .arvalid_i     (m_arvalid),
      .arready_o     (m_arready),
      .rid_o         (m_rid),
      .rdata_o       (m_rdata),
      .rresp_o       (m_rresp),
      .rlast_o       (m_rlast),
      .rvalid_o      (m_rvalid),
      .rready_i      (m_rready)
  );

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic void fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  function automatic void expect_eq(string what, longint unsigned got, longint unsigned want);
    checks++;
    if (got != want) begin
      fail($sformatf("%s: got %h, expected %h", what, got, want));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register model, written from the register map
  // ---------------------------------------------------------------------------
  typedef logic [31:0] chan_words_t[ChanWords];

  const
  logic [31:0]
  ChanMask[ChanWords] = '{
      32'h0337_1F03,
      32'h0000_1F1F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_03FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_37FF,
      32'h0,
      32'h0,
      32'h0,
      32'h00FF_FFFF,
      32'h0000_0001,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };
  const
  logic [31:0]
  SearchMask[SearchWords] = '{
      32'hFFFF,
      32'hF_FFFF,
      32'hFFFF,
      32'hFF_FFFF,
      32'hFFFF,
      32'h0,
      32'h0,
      32'h0,
      32'h07FF_FFFF,
      32'h000F_FFFF
  };
  const logic [31:0] NotchMask[2] = '{32'h000F_0F03, 32'hFFFF_FFFF};
  const logic [31:0] AssistMask[3] = '{32'hFFFF_FFFF, 32'h07FF_07FF, 32'h1};
  const logic [31:0] DatabitMask[3] = '{32'hFFFF_FFFF, 32'h003F_07FF, 32'hFFFF_FFFF};

  logic [31:0] m_shadow[NumChannels][ChanWords];
  logic [31:0] m_pending[NumChannels][ChanWords];
  logic [31:0] m_active[NumChannels][ChanWords];
  logic [15:0] m_pgen[NumChannels];
  logic [15:0] m_agen[NumChannels];
  logic m_pvalid[NumChannels];
  logic m_dirty[NumChannels];
  logic [23:0] m_refused;
  logic [15:0] m_last_gen;
  logic [31:0] m_sshadow[SearchWords];
  logic [31:0] m_spending[SearchWords];
  logic [31:0] m_sactive[SearchWords];
  logic [31:0] m_nshadow[NumNotches][2];
  logic [31:0] m_npending[NumNotches][2];
  logic [31:0] m_nactive[NumNotches][2];
  logic m_ndirty;
  logic m_npvalid;
  logic [15:0] m_npgen;
  int commit_notch_apply_coincidences = 0;
  int notch_apply_other_generation = 0;
  logic [31:0] m_ashadow[NumPrns][3];
  logic [31:0] m_apending[NumPrns][3];
  logic [31:0] m_aactive[NumPrns][3];
  logic [31:0] m_dshadow[NumPrns][3];
  logic [31:0] m_dpending[NumPrns][3];
  logic [31:0] m_dactive[NumPrns][3];
  logic m_sdirty;
  logic m_spvalid;
  logic [15:0] m_spgen;
  logic [15:0] m_sagen;
  bit m_refusal_event = 1'b0;
  logic [31:0] m_rw[logic [15:0]];
  logic [31:0] m_rw_mask[logic [15:0]];
  logic [13:0] m_irq_status;
  logic [23:0] m_lock_lost;
  logic [31:0] m_perf_fft;
  logic [31:0] m_perf_search;
  logic [15:0] m_sample_hi;
  logic m_expect_abort;
  logic m_expect_meas_request;
  logic m_expect_region_cmd;
  logic [1:0] m_expect_region;
  logic [1:0] m_expect_region_value;
  int commit_apply_coincidences = 0;
  int commit_take_coincidences = 0;
  int databit_writes = 0;
  int databit_port_reads = 0;

  // Loop processor reads of the active banks, in flight
  longint active_due[$];
  int active_want_channel[$];
  chan_words_t active_want[$];
  int active_reads = 0;
  int active_read_percent = 10;
  int search_takes = 0;
  int assist_port_reads = 0;
  int commit_refusals = 0;

  // Setup window, copy and hold bounds of the banks in SRAM
  localparam longint SetupWindow = 512;
  localparam longint HandoffDueDelay = 16;
  localparam longint CopyBound = 200;
  localparam longint SearchWriteBound = 40;
  localparam longint SlotReturnDelay = 3;
  localparam longint HandoffRowBound = 17;
  localparam longint BankBusyBound = 20;
  localparam longint HandoffBusyBound = 40;
  localparam longint InitClocks = 64;
  localparam longint SearchInitClocks = 100;
  localparam longint ReadLatency = 5;
  localparam longint BankReadExtra = 250;
  localparam int SamplePeriod = 12;
  localparam int TakeOffset = 2;

  longint m_due[NumChannels];
  longint apply_clock[NumChannels];
  logic [15:0] applied_generations[NumChannels][$];
  int applies = 0;
  int replacements = 0;
  int handoffs = 0;
  int handoff_take_coincidences = 0;
  longint last_copy_commit = -1000;
  longint last_bank_write = -1000;
  longint last_handoff = -1000;
  longint last_search_write = -1000;
  longint reset_release = 0;
  longint bank_read_from = -1;
  longint bank_read_to = -1;
  longint last_perform_clock = 0;
  logic [15:0] last_perform_addr = '0;
  longint held_write_worst = 0;
  int held_writes = 0;
  longint handoff_wait_worst = 0;
  longint handoff_wait = 0;
  longint bank_read_worst = 0;
  int bank_reads_late = 0;
  int bank_reads_ambiguous = 0;

  // Inputs of one clock, applied to the model at the next edge once the slave
  // has shown whether it performed a write in that clock
  typedef struct {
    bank_apply_t [NumLanes-1:0] bank_apply;
    logic                       notch_apply;
    logic [GenW-1:0]            notch_apply_generation;
    logic                       search_take;
    logic                       search_ready;
    logic                       assist_read;
    logic [PrnW-1:0]            assist_prn;
    logic                       handoff_valid;
    logic                       handoff_ready;
    handoff_t                   handoff;
    logic [NumChannels-1:0]     pool_busy;
    logic                       cmd_done;
    logic                       abort_done;
    logic                       time_mark_event;
    logic                       pps_event;
    logic                       epoch_event;
    logic [NumRegions-1:0]      capture_done;
    logic [NumRegions-1:0]      capture_refused;
    logic [NumChannels-1:0]     lock_lost;
    logic                       fft_busy;
    logic                       search_active;
    logic                       databit_read;
    logic [PrnW-1:0]            databit_prn;
  } clock_in_t;

  clock_in_t prev_in;
  bit prev_in_valid = 1'b0;

  longint model_clock = 0;

  function automatic void model_reset();
    for (int c = 0; c < NumChannels; c++) begin
      for (int w = 0; w < ChanWords; w++) begin
        m_shadow[c][w]  = (w == 4) ? 32'h2000_0000 : 32'h0;
        m_pending[c][w] = m_shadow[c][w];
        m_active[c][w]  = m_shadow[c][w];
      end
      m_pgen[c]   = '0;
      m_agen[c]   = '0;
      m_pvalid[c] = 1'b0;
      m_dirty[c]  = 1'b0;
      m_due[c]    = 0;
      apply_clock[c] = 0;
      applied_generations[c].delete();
    end
    m_refused  = '0;
    m_last_gen = '0;
    for (int n = 0; n < NumNotches; n++) begin
      for (int w = 0; w < 2; w++) begin
        m_nshadow[n][w]  = '0;
        m_npending[n][w] = '0;
        m_nactive[n][w]  = '0;
      end
    end
    m_ndirty  = 1'b0;
    m_npvalid = 1'b0;
    m_npgen   = '0;
    for (int w = 0; w < SearchWords; w++) begin
      m_sshadow[w]  = '0;
      m_spending[w] = '0;
      m_sactive[w]  = '0;
    end
    for (int p = 0; p < NumPrns; p++) begin
      for (int w = 0; w < 3; w++) begin
        m_ashadow[p][w]  = '0;
        m_apending[p][w] = '0;
        m_aactive[p][w]  = '0;
        m_dshadow[p][w]  = '0;
        m_dpending[p][w] = '0;
        m_dactive[p][w]  = '0;
      end
    end
    m_sdirty = 1'b0;
    m_spvalid = 1'b0;
    m_spgen = '0;
    m_sagen = '0;
    m_irq_status = '0;
    m_lock_lost = '0;
    m_perf_fft = '0;
    m_perf_search = '0;
    m_sample_hi = '0;
    m_expect_abort = 1'b0;
    m_expect_meas_request = 1'b0;
    m_expect_region_cmd = 1'b0;
    m_rw.delete();
    m_rw_mask.delete();

    // Plain read-write registers with their reset values
    m_rw[16'h01C] = 32'h0;
    m_rw_mask[16'h01C] = 32'h3FFF;
    m_rw[16'h100] = 32'h0;
    m_rw_mask[16'h100] = 32'h003F_0F07;
    m_rw[16'h104] = 32'h4000_0000;
    m_rw_mask[16'h104] = 32'hFFFF_FFFF;
    m_rw[16'h108] = 32'h0;
    m_rw_mask[16'h108] = 32'hFFFF;
    m_rw[16'h10C] = 32'h0;
    m_rw_mask[16'h10C] = 32'hFFFF;
    m_rw[16'h110] = 32'h0;
    m_rw_mask[16'h110] = 32'hFFFF;
    m_rw[16'h118] = 32'h0;
    m_rw_mask[16'h118] = 32'hFF_FFFF;
    m_rw[16'h11C] = 32'h0;
    m_rw_mask[16'h11C] = 32'hFFFF;
    m_rw[16'h120] = 32'h3F00;
    m_rw_mask[16'h120] = 32'h010F_3F3F;
    m_rw[16'h200] = 32'h0;
    m_rw_mask[16'h200] = 32'h7;
    m_rw[16'h204] = 32'h3E8;
    m_rw_mask[16'h204] = 32'hFFFF;
    m_rw[16'h208] = 32'h00F9_C180;
    m_rw_mask[16'h208] = 32'hFFFF_FFFF;
    m_rw[16'h20C] = 32'h0;
    m_rw_mask[16'h20C] = 32'hFFFF_FFFF;
    m_rw[16'h210] = 32'h3FF0;
    m_rw_mask[16'h210] = 32'hFFFF_FFFF;
    for (int r = 0; r < 4; r++) begin
      m_rw[16'h300+16'(32*r)] = 32'h40 + 32'(4 * r);
      m_rw_mask[16'h300+16'(32*r)] = 32'h1FF;
      m_rw[16'h304+16'(32*r)] = 32'h0;
      m_rw_mask[16'h304+16'(32*r)] = 32'hFFFF_FFFF;
    end
    for (int n = 0; n < 4; n++) begin
      m_rw[16'h400+16'(64*n)] = 32'h0;
      m_rw_mask[16'h400+16'(64*n)] = 32'hFFFF_FFC0;
      m_rw[16'h404+16'(64*n)] = 32'h0;
      m_rw_mask[16'h404+16'(64*n)] = 32'hFFFF_FFFF;
      m_rw[16'h408+16'(64*n)] = 32'h4;
      m_rw_mask[16'h408+16'(64*n)] = 32'h1F;
      m_rw[16'h40C+16'(64*n)] = 32'h0;
      m_rw_mask[16'h40C+16'(64*n)] = 32'h1;
      m_rw[(n==0)?16'h410 : 16'h414+16'(64*n)] = 32'h0;
      m_rw_mask[(n==0)?16'h410 : 16'h414+16'(64*n)] = 32'hFFFF_FFFF;
    end
  endfunction

  function automatic logic [31:0] strobe_merge(logic [31:0] old_data, logic [31:0] new_data,
                                               logic [3:0] strb, logic [31:0] mask);
    logic [31:0] byte_mask;
    for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = strb[b] ? 8'hFF : 8'h00;
    return (old_data & ~(byte_mask & mask)) | (new_data & byte_mask & mask);
  endfunction

  // Decode an address: kind and index, or unmapped
  typedef enum {
    KindNone,
    KindGlobal,
    KindRw,
    KindDfeStatus,
    KindNotchShadow,
    KindNotchActive,
    KindNotchStatus,
    KindTime,
    KindRegion,
    KindRing,
    KindSearchShadow,
    KindSearchActive,
    KindAssistShadow,
    KindAssistActive,
    KindDatabitShadow,
    KindDatabitActive,
    KindChanShadow,
    KindChanPending,
    KindChanActive,
    KindChanStatus
  } kind_e;

  function automatic kind_e decode(logic [15:0] addr);
    int unsigned a = addr;
    if (a[1:0] != 0) return KindNone;
    if (a <= 'h038) return KindGlobal;
    if (a >= 'h100 && a <= 'h120 && a != 'h114) return KindRw;
    if (a == 'h114 || a == 'h124 || (a >= 'h140 && a <= 'h15C)) return KindDfeStatus;
    if (a >= 'h160 && a <= 'h16C) return KindNotchShadow;
    if (a >= 'h180 && a <= 'h18C) return KindNotchActive;
    if (a == 'h190 || a == 'h194 || (a >= 'h1A0 && a <= 'h1AC)) return KindNotchStatus;
    if (a >= 'h200 && a <= 'h210) return KindRw;
    if (a >= 'h214 && a <= 'h228) return KindTime;
    if (a >= 'h300 && a < 'h380 && (a % 32) <= 'h14) return KindRegion;
    if (a >= 'h400 && a < 'h500 && ((a % 64) <= 'h20 || (a == 'h4A4))) return KindRing;
    if ((a >= 'h800 && a <= 'h810) || a == 'h820 || a == 'h824) return KindSearchShadow;
    if ((a >= 'h900 && a <= 'h914) || a == 'h920 || a == 'h924) return KindSearchActive;
    if (a >= 'h1000 && a < 'h1200 && (a % 16) <= 8) return KindAssistShadow;
    if (a >= 'h1400 && a < 'h1600 && (a % 16) <= 8) return KindAssistActive;
    if (a >= 'h1800 && a < 'h1A00 && (a % 16) <= 8) return KindDatabitShadow;
    if (a >= 'h1C00 && a < 'h1E00 && (a % 16) <= 8) return KindDatabitActive;
    if (a >= 'h2000 && a < 'h2C00 && ((a % 128) <= 'h30 || ((a % 128) >= 'h40 && (a % 128) <= 'h50)))
      return KindChanShadow;
    if (a >= 'h4000 && a < 'h4C00 && ((a % 128) <= 'h38 || ((a % 128) >= 'h40 && (a % 128) <= 'h50)))
      return KindChanPending;
    if (a >= 'h6000 && a < 'h6C00 && ((a % 128) <= 'h34 || ((a % 128) >= 'h40 && (a % 128) <= 'h50)))
      return KindChanActive;
    if (a >= 'h8000 && a < 'h8180 && (a % 16) == 0) return KindChanStatus;
    return KindNone;
  endfunction

  // Read value and the bits the model knows exactly
  function automatic void model_read(logic [15:0] addr, output logic [31:0] data,
                                     output logic [31:0] mask, output logic slverr);
    kind_e kind = decode(addr);
    int unsigned a = addr;
    int c;
    int w;
    data   = '0;
    mask   = 32'hFFFF_FFFF;
    slverr = kind == KindNone;
    unique case (kind)
      KindNone: ;
      KindGlobal: begin
        unique case (a)
          'h000:   data = 32'h4255_4C47;
          'h004:   data = 32'h0001_0000;
          'h008:   data = 32'(m_last_gen);
          'h00C:   for (int k = 0; k < NumChannels; k++) data[k] = m_pvalid[k];
          'h010:   data = 32'(m_refused);
          'h014: begin
            // The copy flag is known only outside the copy bound
            data = {m_sagen, 13'b0, m_sdirty, search_active, m_spvalid};
            if (model_clock <= last_copy_commit + CopyBound + 1) mask = 32'hFFFF_FFEF;
          end
          'h018: begin
            data = 32'(m_irq_status);
            mask = 32'h3FD0;
          end
          'h01C:   data = m_rw[16'h01C];
          'h020:   data = 32'(m_lock_lost);
          'h030:   data = m_perf_fft;
          'h034:   data = m_perf_search;
          'h038:   for (int k = 0; k < NumChannels; k++) data[k] = m_dirty[k];
          default: data = '0;
        endcase
      end
      KindRw: data = m_rw[addr];
      KindDfeStatus: begin
        if (a == 'h114) data = dfe_status.blanked_count;
        else if (a == 'h124) data = {dfe_status.window_count, 10'b0, dfe_status.gain};
        else data = 32'(dfe_status.histogram[(a-'h140)/4]);
      end
      KindNotchShadow: data = m_nshadow[(a-'h160)/8][(a%8)/4];
      KindNotchActive: data = m_nactive[(a-'h180)/8][(a%8)/4];
      KindNotchStatus: begin
        if (a == 'h190) data = 32'(dfe_status.notch_generation);
        else if (a == 'h194) data = 32'(m_npvalid);
        else if (a % 8 == 0) data = dfe_status.notch[(a-'h1A0)/8].freq;
        else data = dfe_status.notch[(a-'h1A0)/8].power;
      end
      KindTime: begin
        unique case (a)
          'h214:   data = time_status.sample_count[31:0];
          'h218:   data = 32'(m_sample_hi);
          'h21C:   data = time_status.ms_count;
          'h220:   data = time_status.time_mark_count[31:0];
          'h224:   data = {time_status.time_mark_valid, 15'b0, time_status.time_mark_count[47:32]};
          default: data = time_status.epoch_number;
        endcase
      end
      KindRegion: begin
        int r = (a - 'h300) / 32;
        unique case (a % 32)
          0, 4: data = m_rw[addr];
          8: data = '0;
          'hC:
          data = {
            23'b0,
            region_status[r].refused,
            1'b0,
            region_status[r].owners,
            2'b0,
            region_status[r].state
          };
          'h10: data = region_status[r].time_tag_ms;
          default: data = 32'(region_status[r].wrap_offset);
        endcase
      end
      KindRing: begin
        int n = (a - 'h400) / 64;
        int o = a % 64;
        if (o <= 'hC || (n == 0 && o == 'h10) || (n != 0 && o == 'h14)) begin
          data = m_rw[16'h400+16'(64*n)+16'(o)];
        end else if (n == 0 && (o == 'h1C || o == 'h20)) begin
          data = '0;
        end else begin
          mask = '0;
        end
      end
      KindSearchShadow: data = m_sshadow[(a-'h800)/4];
      KindSearchActive: data = (a == 'h914) ? 32'(m_sagen) : m_sactive[(a-'h900)/4];
      KindAssistShadow: data = m_ashadow[(a-'h1000)/16][(a%16)/4];
      KindAssistActive: data = m_aactive[(a-'h1400)/16][(a%16)/4];
      KindDatabitShadow: data = m_dshadow[(a-'h1800)/16][(a%16)/4];
      KindDatabitActive: data = m_dactive[(a-'h1C00)/16][(a%16)/4];
      KindChanShadow: data = m_shadow[(a-'h2000)/128][(a%128)/4];
      KindChanPending: begin
        c = (a - 'h4000) / 128;
        w = (a % 128) / 4;
        data = (w == 13) ? 32'(m_pgen[c]) :
            (w == 14) ? {30'b0, m_pvalid[c] && model_clock >= m_due[c], m_pvalid[c]} :
            m_pending[c][w];
      end
      KindChanActive: begin
        c = (a - 'h6000) / 128;
        w = (a % 128) / 4;
        data = (w == 13) ? 32'(m_agen[c]) : m_active[c][w];
      end
      KindChanStatus: begin
        c = (a - 'h8000) / 16;
        data = {
          chan_status[c].cn0,
          3'b0,
          chan_status[c].bit_edge_ms,
          1'b0,
          chan_status[c].bit_sync,
          chan_status[c].fll_lock,
          chan_status[c].pll_lock,
          2'b0,
          chan_status[c].mode
        };
      end
      default: ;
    endcase
  endfunction

  // Words of a channel bank as the register map lays them out
  function automatic logic [31:0] chan_port_word(chan_cfg_t cfg, int w);
    logic [31:0] d = '0;
    case (w)
      0: begin
        d[0] = cfg.enable;
        d[1] = cfg.reload;
        d[2] = cfg.handoff;
        d[12:8] = cfg.prn;
        d[18:16] = cfg.dump_len;
        d[21:20] = cfg.spacing;
        d[24] = cfg.pll_third_order;
        d[25] = cfg.fallback_stop;
      end
      1: d = {19'b0, cfg.very_late_offset, 3'b0, cfg.very_early_offset};
      2: d = cfg.start_sample;
      3: d = cfg.carrier_freq;
      4: d = cfg.code_rate;
      5: d = 32'(cfg.code_chip);
      6: d = cfg.code_frac;
      7: d = {cfg.fll_k2, cfg.fll_k1};
      8: d = {cfg.pll_k2, cfg.pll_k1};
      9: d = 32'(cfg.pll_k3);
      10: d = {cfg.dll_k2, cfg.dll_k1};
      11: d = {cfg.fll_lock_threshold, cfg.pll_lock_threshold};
      12: d = {18'b0, cfg.cn0_average, 1'b0, cfg.lock_average, cfg.lock_count};
      16: d = {8'b0, cfg.bit_sync_threshold, cfg.bit_sync_min_count};
      17: d = 32'(cfg.weak_enable);
      18: d = {cfg.weak_exit_cn0, cfg.weak_enter_cn0};
      19: d = {cfg.weak_pll_k2, cfg.weak_pll_k1};
      20: d = {cfg.weak_dll_k2, cfg.weak_dll_k1};
      default: d = '0;
    endcase
    return d;
  endfunction

  function automatic logic [31:0] search_port_word(search_cfg_t cfg, int w);
    case (w)
      0: return 32'(cfg.threshold_factor);
      1: return {12'b0, cfg.fine_steps, cfg.fine_step_hz};
      2: return 32'(cfg.cold_range_hz);
      3: return 32'(cfg.handoff_pool);
      4: return {16'b0, cfg.verify_margin, cfg.check_margin};
      8: return {5'b0, cfg.max_candidates, cfg.leak_margin, cfg.doppler_tolerance_hz};
      9: return {12'b0, cfg.verify_steps, cfg.verify_step_hz};
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] assist_port_word(assist_entry_t e, int w);
    case (w)
      0: return {e.doppler_half_width_hz, e.doppler_center_hz};
      1: return {5'b0, e.code_half_width, 5'b0, e.code_center};
      default: return 32'(e.enable);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked monitor: AXI4-Lite timing of the slave and the bank rules
  // ---------------------------------------------------------------------------
  logic m_aw_held = 1'b0;
  logic m_w_held = 1'b0;
  logic [15:0] m_aw_addr;
  logic [31:0] m_w_data;
  logic [3:0] m_w_strb;
  logic wr_exp_err[$];
  logic [31:0] last_read_data;
  logic [1:0] last_read_resp;
  logic [1:0] last_write_resp;
  bit monitor_on = 1'b0;
  bit check_irq_pin = 1'b0;
  logic m_irq_expected = 1'b0;
  event aw_accepted;

  // Data-bit read port: each read is due two clocks after it and the entry
  // holds until the next one
  longint databit_due[$];
  longint assist_due[$];
  logic [31:0] assist_want[$][3];
  databit_entry_t databit_want[$];
  databit_entry_t m_dport = '0;

  function automatic databit_entry_t databit_from_words(logic [31:0] words[3]);
    databit_entry_t e;
    e.edge_ms     = words[0];
    e.edge_sample = words[1][10:0];
    e.bit_count   = words[1][21:16];
    e.signs       = words[2];
    return e;
  endfunction

  // Take fields of a channel bank: control bits, PRN and coherent length
  const logic [31:0] TakeMask = 32'h0007_1F07;

  function automatic logic [31:0] take_word(chan_take_t take);
    logic [31:0] d = '0;
    d[0] = take.enable;
    d[1] = take.reload;
    d[2] = take.handoff;
    d[12:8] = take.prn;
    d[18:16] = take.dump_len;
    return d;
  endfunction

  // Slot fields as the words of a bank: spacing in word 0, offsets in word 1
  // and the start fields in words 2 to 6
  const
  logic [31:0]
  SlotMask[7] = '{
      32'h0030_0000,
      32'h0000_1F1F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_03FF,
      32'hFFFF_FFFF
  };

  function automatic logic [31:0] slot_word(slot_fields_t f, int w);
    chan_cfg_t cfg = '0;
    cfg.spacing = f.spacing;
    cfg.very_early_offset = f.very_early_offset;
    cfg.very_late_offset = f.very_late_offset;
    cfg.start_sample = f.start_sample;
    cfg.carrier_freq = f.carrier_freq;
    cfg.code_rate = f.code_rate;
    cfg.code_chip = f.code_chip;
    cfg.code_frac = f.code_frac;
    return chan_port_word(cfg, w) & SlotMask[w];
  endfunction

  // Slot returns due after each take: clock, lane, channel and bank words
  longint search_cfg_due[$];
  logic [31:0] search_cfg_want[$][SearchWords];
  int search_cfg_checks = 0;
  longint search_take_clock = -1000;
  longint return_due[$];
  int return_lane[$];
  int return_channel[$];
  chan_words_t return_want[$];
  int slot_returns = 0;
  longint last_apply_clock = -1000;
  int loop_reads_held = 0;

  function automatic void check_outputs();
    for (int c = 0; c < NumChannels; c++) begin
      logic due = m_pvalid[c] && cycle > m_due[c];
      if (chan_pending_valid[c] != due) begin
        fail($sformatf(
             "pending valid ch %0d: %b, model %b (pending %b, due clock %0d)",
             c,
             chan_pending_valid[c],
             due,
             m_pvalid[c],
             m_due[c]
             ));
      end
      if (due && chan_pending_generation[c] != m_pgen[c]) begin
        fail($sformatf(
             "pending generation ch %0d: %h, model %h", c, chan_pending_generation[c], m_pgen[c]));
      end
      if (due && take_word(chan_take[c]) != (m_pending[c][0] & TakeMask)) begin
        fail($sformatf(
             "take fields ch %0d: %h, pending bank %h",
             c,
             take_word(
                 chan_take[c]
             ),
             m_pending[c][0] & TakeMask
             ));
      end
      if (!m_pvalid[c] && take_word(chan_take[c]) != (m_active[c][0] & TakeMask)) begin
        fail($sformatf(
             "take fields ch %0d: %h, active bank %h",
             c,
             take_word(
                 chan_take[c]
             ),
             m_active[c][0] & TakeMask
             ));
      end
    end
    for (int l = 0; l < NumLanes; l++) begin
      bit want = 1'b0;
      foreach (return_due[k]) begin
        if (return_due[k] == cycle && return_lane[k] == l) begin
          want = 1'b1;
          if (slot_return[l].slot != 4'(return_channel[k] % SlotsPerLane)) begin
            fail($sformatf(
                 "slot return lane %0d: slot %0d, model %0d",
                 l,
                 slot_return[l].slot,
                 return_channel[k] % SlotsPerLane
                 ));
          end
          for (int w = 0; w < 7; w++) begin
            if (slot_return[l].valid && slot_word(
                    slot_return[l].fields, w
                ) != (return_want[k][w] & SlotMask[w])) begin
              fail($sformatf(
                   "slot return ch %0d word %0d: %h, model %h",
                   return_channel[k],
                   w,
                   slot_word(
                       slot_return[l].fields, w
                   ),
                   return_want[k][w] & SlotMask[w]
                   ));
            end
          end
          slot_returns++;
        end
      end
      if (slot_return[l].valid != want) begin
        fail($sformatf("slot return valid lane %0d: %b, model %b", l, slot_return[l].valid, want));
      end
    end
    while (return_due.size() > 0 && return_due[0] <= cycle) begin
      void'(return_due.pop_front());
      void'(return_lane.pop_front());
      void'(return_channel.pop_front());
      return_want.delete(0);
    end

    // The loop processor port is held in the clock after a take and while a
    // handoff's pending row waits to be written
    if (!active_ready && cycle > reset_release + InitClocks + 2 && cycle != last_apply_clock + 1 &&
        !(cycle > last_handoff && cycle <= last_handoff + HandoffRowBound)) begin
      fail($sformatf("active_ready_o low in clock %0d", cycle));
    end
    if (!active_ready) loop_reads_held++;
    for (int n = 0; n < NumNotches; n++) begin
      if ({12'b0, notch_pending[n].rate_log2, 4'b0, notch_pending[n].bandwidth_log2, 6'b0,
           notch_pending[n].adapt, notch_pending[n].enable} != m_npending[n][0] ||
          notch_pending[n].freq != m_npending[n][1]) begin
        fail($sformatf("pending notch %0d differs from the model", n));
      end
    end
    if (notch_pending_valid != m_npvalid || notch_pending_generation != m_npgen) begin
      fail("pending notch valid or generation differs from the model");
    end
    if (search_cfg_due.size() > 0 && search_cfg_due[0] == cycle) begin
      void'(search_cfg_due.pop_front());
      for (int w = 0; w < SearchWords; w++) begin
        if (search_port_word(search_cfg, w) != search_cfg_want[0][w]) begin
          fail($sformatf(
               "active search word %0d after a take: %h, model %h",
               w,
               search_port_word(
                   search_cfg, w
               ),
               search_cfg_want[0][w]
               ));
        end
      end
      search_cfg_want.delete(0);
      search_cfg_checks++;
    end
    if (!search_ready && cycle > reset_release + SearchInitClocks + 2 &&
        cycle > last_copy_commit + CopyBound) begin
      fail($sformatf("search_ready_o low in clock %0d, outside a copy", cycle));
    end
    for (int p = 0; p < NumPrns; p++) begin
      if (assist_enable[p] != m_aactive[p][2][0]) begin
        fail($sformatf(
             "active assist enable %0d: %b, model %b", p, assist_enable[p], m_aactive[p][2][0]));
      end
    end
    if (search_generation != m_sagen) fail("search generation differs from the model");
    if (abort_request != m_expect_abort) fail("abort pulse differs from the model");
    if (meas_request != m_expect_meas_request) fail("measurement request differs from the model");
    if (region_cmd_valid != m_expect_region_cmd) fail("region command pulse differs");
    if (m_expect_region_cmd && (region_cmd_region != m_expect_region ||
                                region_cmd != region_cmd_e'(m_expect_region_value))) begin
      fail("region command fields differ");
    end
    if (dfe_cfg.if_freq != m_rw[16'h104] || dfe_cfg.requant_shift != m_rw[16'h100][11:8] ||
        dfe_cfg.manual_gain != m_rw[16'h100][21:16] || dfe_cfg.three_bit != m_rw[16'h100][0] ||
        dfe_cfg.agc_enable != m_rw[16'h100][1] || dfe_cfg.blanker_enable != m_rw[16'h100][2] ||
        dfe_cfg.blanker_threshold != m_rw[16'h108][15:0] ||
        dfe_cfg.blanker_window != m_rw[16'h10C][15:0] ||
        dfe_cfg.blanker_hold != m_rw[16'h110][15:0] ||
        dfe_cfg.agc_window != m_rw[16'h118][23:0] || dfe_cfg.agc_target != m_rw[16'h11C][15:0] ||
        dfe_cfg.agc_gain_min != m_rw[16'h120][5:0] || dfe_cfg.agc_gain_max != m_rw[16'h120][13:8] ||
        dfe_cfg.agc_step != m_rw[16'h120][19:16] || dfe_cfg.agc_hold != m_rw[16'h120][24]) begin
      fail("DFE configuration differs from the model");
    end
    if (time_cfg.epoch_period_ms != m_rw[16'h204][15:0] ||
        time_cfg.pps_period != m_rw[16'h208] || time_cfg.pps_enable != m_rw[16'h200][2]) begin
      fail("time base configuration differs from the model");
    end
    for (int r = 0; r < 4; r++) begin
      if ({region_cfg[r].num_segments, region_cfg[r].first_segment} !=
          m_rw[16'h300+16'(32*r)][8:0] || region_cfg[r].start_ms != m_rw[16'h304+16'(32*r)]) begin
        fail($sformatf("region %0d configuration differs", r));
      end
    end
    if (check_irq_pin && irq != m_irq_expected) begin
      fail("irq_o differs from the model");
    end
    checks++;
  endfunction

  // Apply one clock of events to the model, in the order the rules give
  function automatic void model_step(clock_in_t in, logic write_now, longint now);
    logic [31:0] old_pending[NumChannels][ChanWords] = m_pending;
    logic [31:0] old_active[NumChannels][ChanWords] = m_active;
    logic [31:0] old_shadow[NumChannels][ChanWords] = m_shadow;
    logic old_pvalid[NumChannels] = m_pvalid;
    logic old_dirty[NumChannels] = m_dirty;
    logic [15:0] old_last_gen = m_last_gen;
    logic [15:0] wa = m_aw_addr;
    kind_e kind = decode(wa);
    int unsigned a = wa;
    logic commit_now = write_now && a == 'h008;
    logic [15:0] g = m_w_data[15:0];
    logic handoff_now = in.handoff_valid && in.handoff_ready;
    int hc = in.handoff.channel;
    logic [13:0] irq_set = '0;
    logic [13:0] irq_clear = '0;
    logic [23:0] lock_clear = '0;
    logic [23:0] refuse = '0;
    logic perf_clear = 1'b0;
    logic copied = 1'b0;

    m_expect_abort = 1'b0;
    m_expect_meas_request = 1'b0;
    m_expect_region_cmd = 1'b0;

    // Apply at code epochs
    for (int l = 0; l < NumLanes; l++) begin
      if (in.bank_apply[l].valid) begin
        int c = in.bank_apply[l].channel;
        if (!m_pvalid[c] || m_due[c] > now - 1 || in.bank_apply[l].generation != m_pgen[c]) begin
          fail($sformatf(
               "lane %0d took channel %0d generation %h in clock %0d, model %0s due %0d",
               l,
               c,
               in.bank_apply[l].generation,
               now,
               m_pvalid[c] ? "pending" : "not pending",
               m_due[c]
               ));
        end
        m_active[c] = old_pending[c];
        m_agen[c]   = m_pgen[c];
        m_pvalid[c] = 1'b0;
        applied_generations[c].push_back(m_pgen[c]);
        apply_clock[c]   = now;
        last_apply_clock = now;
        return_due.push_back(now + SlotReturnDelay);
        return_lane.push_back(l);
        return_channel.push_back(c);
        return_want.push_back(old_pending[c]);
        applies++;
        if (commit_now && old_dirty[c]) commit_apply_coincidences++;
      end
    end

    // Notch apply by the DFE, only for the generation still pending
    if (in.notch_apply && m_npvalid && in.notch_apply_generation == m_npgen) begin
      m_nactive = m_npending;
      m_npvalid = 1'b0;
      if (commit_now && m_ndirty) commit_notch_apply_coincidences++;
    end else if (in.notch_apply && m_npvalid) begin
      notch_apply_other_generation++;
    end

    // Search take
    if (in.search_take && in.search_ready) begin
      search_take_clock = now;
      search_takes++;
    end
    if (in.search_take && in.search_ready && m_spvalid) begin
      m_sactive = m_spending;
      m_aactive = m_apending;
      m_dactive = m_dpending;
      m_sagen   = m_spgen;
      m_spvalid = 1'b0;
      if (commit_now && m_sdirty) commit_take_coincidences++;
    end
    if (in.search_take && in.search_ready) begin
      search_cfg_due.push_back(now + 2);
      search_cfg_want.push_back(m_sactive);
    end

    // Register write
    if (write_now && kind != KindNone) begin
      unique case (kind)
        KindRw:  m_rw[wa] = strobe_merge(m_rw[wa], m_w_data, m_w_strb, m_rw_mask[wa]);
        KindRegion: begin
          if (a % 32 == 8) begin
            m_expect_region_cmd = 1'b1;
            m_expect_region = 2'((a - 'h300) / 32);
            m_expect_region_value = m_w_data[1:0];
          end else if (a % 32 <= 4) begin
            m_rw[wa] = strobe_merge(m_rw[wa], m_w_data, m_w_strb, m_rw_mask[wa]);
          end
        end
        KindRing: begin
          int n = (a - 'h400) / 64;
          int o = a % 64;
          if (o <= 'hC || (n == 0 && o == 'h10) || (n != 0 && o == 'h14)) begin
            m_rw[wa] = strobe_merge(m_rw[wa], m_w_data, m_w_strb, m_rw_mask[wa]);
          end
        end
        KindGlobal: begin
          unique case (a)
            'h01C:   m_rw[wa] = strobe_merge(m_rw[wa], m_w_data, m_w_strb, m_rw_mask[wa]);
            'h010:   m_refused &= ~m_w_data[23:0];
            'h018:   irq_clear = m_w_data[13:0];
            'h020:   lock_clear = m_w_data[23:0];
            'h024:   m_expect_abort = m_w_data[0];
            'h028:   m_expect_meas_request = m_w_data[0];
            'h02C:   perf_clear = m_w_data[0];
            default: ;
          endcase
        end
        KindNotchShadow: begin
          int n = (a - 'h160) / 8;
          int w = (a % 8) / 4;
          m_nshadow[n][w] = strobe_merge(m_nshadow[n][w], m_w_data, m_w_strb, NotchMask[w]);
          m_ndirty = 1'b1;
        end
        KindSearchShadow: begin
          m_sshadow[(a-'h800)/4] =
              strobe_merge(m_sshadow[(a-'h800)/4], m_w_data, m_w_strb, SearchMask[(a-'h800)/4]);
          m_sdirty = 1'b1;
        end
        KindAssistShadow: begin
          int p = (a - 'h1000) / 16;
          int w = (a % 16) / 4;
          m_ashadow[p][w] = strobe_merge(m_ashadow[p][w], m_w_data, m_w_strb, AssistMask[w]);
          m_sdirty = 1'b1;
        end
        KindDatabitShadow: begin
          int p = (a - 'h1800) / 16;
          int w = (a % 16) / 4;
          m_dshadow[p][w] = strobe_merge(m_dshadow[p][w], m_w_data, m_w_strb, DatabitMask[w]);
          // A bit count above 32 is written as 32
          if (w == 1 && m_dshadow[p][1][21:16] > 6'd32) m_dshadow[p][1][21:16] = 6'd32;
          m_sdirty = 1'b1;
          databit_writes++;
        end
        KindChanShadow: begin
          int c = (a - 'h2000) / 128;
          int w = (a % 128) / 4;
          m_shadow[c][w] = strobe_merge(m_shadow[c][w], m_w_data, m_w_strb, ChanMask[w]);
          m_dirty[c] = 1'b1;
        end
        default: ;
      endcase
    end

    // Commit
    if (commit_now) begin
      if (handoff_now) fail("COMMIT performed in the clock of a handoff");
      for (int c = 0; c < NumChannels; c++) begin
        if (old_dirty[c]) begin
          if (in.pool_busy[c] || (handoff_now && hc == c)) begin
            refuse[c] = 1'b1;
            commit_refusals++;
          end else begin
            if (m_pvalid[c]) replacements++;
            m_pending[c] = old_shadow[c];
            m_pending[c][0][2] = 1'b0;
            m_pgen[c] = g;
            m_pvalid[c] = 1'b1;
            m_due[c] = now + SetupWindow;
            m_dirty[c] = 1'b0;
            copied = 1'b1;
          end
        end
      end
      if (m_sdirty) copied = 1'b1;
      if (copied) last_copy_commit = now;
      if (m_ndirty) begin
        m_npending = m_nshadow;
        m_npgen = g;
        m_npvalid = 1'b1;
        m_ndirty = 1'b0;
      end
      if (m_sdirty) begin
        m_spending = m_sshadow;
        m_apending = m_ashadow;
        m_dpending = m_dshadow;
        m_spgen = g;
        m_spvalid = 1'b1;
        m_sdirty = 1'b0;
      end
      m_last_gen = g;
    end
    m_refused |= refuse;

    // Handoff
    if (handoff_now) begin
      logic [31:0] base[ChanWords];
      handoff_t h = in.handoff;
      base = old_pvalid[hc] ? old_pending[hc] : old_active[hc];
      base[0] = (base[0] & ~32'h0000_1F05) | {19'b0, h.prn, 8'h05};
      base[2] = h.start_sample;
      base[3] = h.carrier_freq;
      base[4] = h.code_rate;
      base[5] = 32'(h.code_chip);
      base[6] = h.code_frac;
      if (old_pvalid[hc]) replacements++;
      for (int l = 0; l < NumLanes; l++) begin
        if (in.bank_apply[l].valid && in.bank_apply[l].channel == hc) handoff_take_coincidences++;
      end
      m_pending[hc] = base;
      m_pgen[hc] = old_last_gen;
      m_pvalid[hc] = 1'b1;
      m_due[hc] = now + HandoffDueDelay;
      m_shadow[hc][0] = (m_shadow[hc][0] & ~32'h0000_1F01) | {19'b0, h.prn, 8'h01};
      m_shadow[hc][2] = h.start_sample;
      m_shadow[hc][3] = h.carrier_freq;
      m_shadow[hc][4] = h.code_rate;
      m_shadow[hc][5] = 32'(h.code_chip);
      m_shadow[hc][6] = h.code_frac;
      last_handoff = now;
      handoffs++;
    end

    // Interrupt events the model sees at the ports
    irq_set[4] = in.cmd_done || m_refusal_event;
    m_refusal_event = 1'b0;
    irq_set[6] = |in.lock_lost;
    irq_set[7] = in.time_mark_event;
    irq_set[8] = in.pps_event;
    irq_set[9] = in.epoch_event;
    irq_set[10] = |in.capture_done;
    irq_set[11] = |in.capture_refused;
    irq_set[12] = |refuse;
    irq_set[13] = in.abort_done;
    m_irq_status = (m_irq_status & ~irq_clear & 14'h3FD0) | irq_set;
    m_lock_lost = (m_lock_lost & ~lock_clear) | in.lock_lost;

    // Performance counters
    if (perf_clear) begin
      m_perf_fft = '0;
      m_perf_search = '0;
    end else begin
      m_perf_fft += 32'(in.fft_busy);
      m_perf_search += 32'(in.search_active);
    end
  endfunction

  // Read in flight: address, clock of its handshake and the values the model
  // allows, one per clock in which a bank read may be performed
  bit rd_active = 1'b0;
  bit rd_rvalid_seen = 1'b0;
  logic [15:0] rd_addr;
  longint rd_ar_clock;
  longint rd_rvalid_clock;
  logic [31:0] rd_snaps[$];
  logic [31:0] rd_mask;
  logic rd_err;
  logic bvalid_q = 1'b0;
  longint wr_ready_clock;
  longint wr_aw_clock;
  longint wr_w_clock;
  bit wr_hold_reported = 1'b0;

  function automatic bit bank_address(logic [15:0] addr);
    return addr >= 16'h0800 && addr < 16'h8000;
  endfunction

  // The slave may hold a write to COMMIT or anywhere in the bank blocks. The
  // specification names the shadow banks, and the unmapped words and the
  // read-only copies between them are decoded with them.
  function automatic bit held_write_address(logic [15:0] addr);
    return addr == 16'h008 || bank_address(addr);
  endfunction

  function automatic bit search_write_address(logic [15:0] addr);
    return (addr >= 16'h0800 && addr < 16'h0900) || (addr >= 16'h1000 && addr < 16'h1400) ||
        (addr >= 16'h1800 && addr < 16'h1C00);
  endfunction

  // A write to a channel shadow bank or to COMMIT keeps the handoff port low
  // while it waits in the slave
  function automatic bit chan_write_address(logic [15:0] addr);
    return addr == 16'h008 || (addr >= 16'h2000 && addr < 16'h4000);
  endfunction

  // The banks may be busy in clock x: the copy of a commit, an earlier bank
  // write, bank read or handoff, or the reset walk of the rows
  function automatic bit banks_may_be_busy(longint x);
    return x <= last_copy_commit + CopyBound || x <= last_bank_write + BankBusyBound ||
        x <= last_handoff + HandoffBusyBound || x <= reset_release + SearchInitClocks + 2 ||
        (bank_read_from >= 0 && x >= bank_read_from && (bank_read_to < 0 || x <= bank_read_to));
  endfunction

  // Check the waits of clock x before the model takes its events
  function automatic void check_waits(clock_in_t in, bit performed, longint x);
    bit write_waits = m_aw_held && m_w_held && !performed && x >= wr_ready_clock;
    if (write_waits) begin
      if (!held_write_address(m_aw_addr)) begin
        if (!wr_hold_reported) fail($sformatf("write %h held in clock %0d", m_aw_addr, x));
        wr_hold_reported = 1'b1;
      end else if (!banks_may_be_busy(
              x
          ) && !(in.handoff_valid && search_write_address(
              m_aw_addr
          )) && x > last_search_write + SearchWriteBound && !(search_write_address(
              m_aw_addr
          ) && x < wr_ready_clock + SearchWriteBound)) begin
        if (!wr_hold_reported) begin
          fail($sformatf(
               "write %h held in clock %0d, past every bound (ready in clock %0d)",
               m_aw_addr,
               x,
               wr_ready_clock
               ));
        end
        wr_hold_reported = 1'b1;
      end
    end
    if (performed && search_write_address(m_aw_addr) && in.handoff_valid) begin
      fail($sformatf(
           "search bank write %h performed in clock %0d while a handoff is offered", m_aw_addr, x));
    end
    if (performed && chan_write_address(m_aw_addr) && in.handoff_valid && in.handoff_ready) begin
      fail($sformatf("bank write %h performed in the clock of a handoff, clock %0d", m_aw_addr, x));
    end
    if (in.handoff_valid && !in.handoff_ready) begin
      handoff_wait++;
      if (handoff_wait > handoff_wait_worst) handoff_wait_worst = handoff_wait;
      if (!banks_may_be_busy(
              x
          ) && !(m_aw_held && m_w_held && x >= wr_ready_clock && chan_write_address(
              m_aw_addr
          ))) begin
        fail($sformatf("handoff not taken in clock %0d", x));
      end
    end else begin
      handoff_wait = 0;
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
      m_aw_held = 1'b0;
      m_w_held  = 1'b0;
      rd_active = 1'b0;
      rd_snaps.delete();
      wr_exp_err.delete();
      databit_due.delete();
      databit_want.delete();
      assist_due.delete();
      assist_want.delete();
      search_cfg_due.delete();
      search_cfg_want.delete();
      active_due.delete();
      active_want_channel.delete();
      active_want.delete();
      return_due.delete();
      return_lane.delete();
      return_channel.delete();
      return_want.delete();
      m_dport = '0;
      prev_in_valid = 1'b0;
      bvalid_q = 1'b0;
      reset_release = cycle;
      bank_read_from = -1;
      bank_read_to = -1;
    end else if (monitor_on) begin
      logic [31:0] d;
      logic [31:0] m;
      logic e;
      bit performed;

      // Events of the previous clock, with the write the slave performed in it
      performed = bvalid && !bvalid_q;
      if (performed && !(m_aw_held && m_w_held)) fail("BVALID rose with no write held");
      performed = performed && m_aw_held && m_w_held;
      if (prev_in_valid) begin
        check_waits(prev_in, performed, cycle - 1);
        if (performed && held_write_address(m_aw_addr) && cycle - 1 > wr_ready_clock) begin
          held_writes++;
          if (cycle - 1 - wr_ready_clock > held_write_worst) begin
            held_write_worst = cycle - 1 - wr_ready_clock;
          end
        end
        m_irq_expected = |(m_irq_status & m_rw[16'h01C][13:0]);
        model_step(prev_in, performed, cycle - 1);
        if (prev_in.databit_read) begin
          databit_due.push_back(cycle + 1);
          databit_want.push_back(databit_from_words(m_dactive[prev_in.databit_prn]));
        end
        if (prev_in.assist_read) begin
          assist_due.push_back(cycle + 1);
          assist_want.push_back(m_aactive[prev_in.assist_prn]);
        end
        if ((prev_in.databit_read || prev_in.assist_read) && prev_in.search_take &&
            prev_in.search_ready) begin
          fail("the testbench read a scheduler port in the clock of a take");
        end
      end
      if (performed) begin
        wr_exp_err.push_back(decode(m_aw_addr) == KindNone);
        if (held_write_address(m_aw_addr)) last_bank_write = cycle - 1;
        if (search_write_address(m_aw_addr)) last_search_write = cycle - 1;
        last_perform_clock = cycle - 1;
        last_perform_addr = m_aw_addr;
        m_aw_held = 1'b0;
        m_w_held = 1'b0;
        wr_hold_reported = 1'b0;
      end
      model_clock = cycle;
      check_outputs();

      // Compare the read port with the entry due in this clock or held
      if (databit_due.size() > 0 && databit_due[0] == cycle) begin
        void'(databit_due.pop_front());
        m_dport = databit_want.pop_front();
        databit_port_reads++;
        if (databit_entry != m_dport) begin
          fail($sformatf("data-bit read port %h, model %h", databit_entry, m_dport));
        end
      end
      if (assist_due.size() > 0 && assist_due[0] == cycle) begin
        void'(assist_due.pop_front());
        for (int w = 0; w < 3; w++) begin
          if (assist_port_word(assist_entry, w) != assist_want[0][w]) begin
            fail($sformatf(
                 "assistance read port word %0d: %h, model %h",
                 w,
                 assist_port_word(
                     assist_entry, w
                 ),
                 assist_want[0][w]
                 ));
          end
        end
        assist_want.delete(0);
        assist_port_reads++;
      end

      // Compare the loop processor's read with the active bank of its clock
      if (active_due.size() > 0 && active_due[0] == cycle) begin
        int c;
        c = active_want_channel.pop_front();
        void'(active_due.pop_front());
        for (int w = 0; w < ChanWords; w++) begin
          if (chan_port_word(active_cfg, w) != active_want[0][w]) begin
            fail($sformatf(
                 "active read ch %0d word %0d: %h, model %h",
                 c,
                 w,
                 chan_port_word(
                     active_cfg, w
                 ),
                 active_want[0][w]
                 ));
          end
        end
        active_want.delete(0);
        active_reads++;
      end
      if (active_read && !active_ready) fail("loop processor read with active_ready_o low");
      if (active_read) begin
        active_due.push_back(cycle + 2);
        active_want_channel.push_back(int'(active_channel));
        active_want.push_back(m_active[active_channel]);
      end

      // Model the read in the third clock after the address handshake, where it is performed
      // A bank read can also be performed in any later clock before its RVALID.
      if (rd_active && !rd_rvalid_seen && !rvalid &&
          (cycle == rd_ar_clock + 3 || (cycle > rd_ar_clock + 3 && bank_address(
              rd_addr
          )))) begin
        model_read(rd_addr, d, m, e);
        rd_snaps.push_back(d);
        if (cycle == rd_ar_clock + 3) begin
          rd_mask = m;
          rd_err  = e;
          if (rd_addr == 16'h214) m_sample_hi = time_status.sample_count[47:32];
        end
      end
      if (rd_active && rvalid && !rd_rvalid_seen) begin
        rd_rvalid_seen  = 1'b1;
        rd_rvalid_clock = cycle;
        if (bank_address(rd_addr) && decode(rd_addr) != KindNone) begin
          if (cycle > rd_ar_clock + ReadLatency) bank_reads_late++;
          if (cycle - rd_ar_clock - ReadLatency > bank_read_worst) begin
            bank_read_worst = cycle - rd_ar_clock - ReadLatency;
          end
          if (cycle > rd_ar_clock + ReadLatency + BankReadExtra) begin
            fail($sformatf(
                 "read %h: RVALID %0d clocks after its address, bound %0d",
                 rd_addr,
                 cycle - rd_ar_clock,
                 ReadLatency + BankReadExtra
                 ));
          end
        end else if (cycle != rd_ar_clock + ReadLatency) begin
          fail($sformatf(
               "read %h: RVALID %0d clocks after its address, expected %0d",
               rd_addr,
               cycle - rd_ar_clock,
               ReadLatency
               ));
        end
      end

      // Track the slave handshakes
      if (awvalid && awready) begin
        m_aw_held   = 1'b1;
        m_aw_addr   = awaddr;
        wr_aw_clock = cycle;
        ->aw_accepted;
      end
      if (wvalid && wready) begin
        m_w_held   = 1'b1;
        m_w_data   = wdata;
        m_w_strb   = wstrb;
        wr_w_clock = cycle;
      end
      if ((awvalid && awready) || (wvalid && wready)) begin
        wr_ready_clock = (m_aw_held && m_w_held) ?
            ((wr_aw_clock > wr_w_clock) ? wr_aw_clock : wr_w_clock) + 1 : cycle + 1;
      end
      if (arvalid && arready) begin
        if (rd_active) fail("read address taken with a read in flight");
        rd_active = 1'b1;
        rd_rvalid_seen = 1'b0;
        rd_addr = araddr;
        rd_ar_clock = cycle;
        rd_snaps.delete();
        if (bank_address(araddr)) begin
          bank_read_from = cycle;
          bank_read_to   = -1;
        end
      end

      // Compare responses
      if (rvalid && rready) begin
        if (!rd_active || rd_snaps.size() == 0) begin
          fail("read response with no read performed");
        end else begin
          bit matched;
          matched = 1'b0;
          checks++;
          foreach (rd_snaps[k]) begin
            if ((rdata & rd_mask) == (rd_snaps[k] & rd_mask)) matched = 1'b1;
          end
          if (matched && (rdata & rd_mask) != (rd_snaps[0] & rd_mask)) bank_reads_ambiguous++;
          if (!matched || (rresp != (rd_err ? 2'b10 : 2'b00))) begin
            fail($sformatf(
                 "read %h: data %h resp %0d, model %h (mask %h, %0d clocks) resp %0d",
                 rd_addr,
                 rdata,
                 rresp,
                 rd_snaps[0],
                 rd_mask,
                 rd_snaps.size(),
                 rd_err ? 2 : 0
                 ));
          end
        end
        if (bank_address(rd_addr)) bank_read_to = cycle;
        rd_active = 1'b0;
      end
      if (bvalid && bready) begin
        if (wr_exp_err.size() == 0) begin
          fail("write response with no write performed");
        end else begin
          e = wr_exp_err.pop_front();
          checks++;
          if (bresp != (e ? 2'b10 : 2'b00)) fail($sformatf("write response %0d", bresp));
        end
      end
      bvalid_q = bvalid;

      // Inputs of this clock for the model at the next edge
      prev_in = '{
          bank_apply: bank_apply,
          notch_apply: notch_apply,
          notch_apply_generation: notch_apply_generation,
          search_take: search_take,
          search_ready: search_ready,
          assist_read: assist_read,
          assist_prn: assist_prn,
          handoff_valid: handoff_valid,
          handoff_ready: handoff_ready,
          handoff: handoff,
          pool_busy: pool_busy,
          cmd_done: cmd_done,
          abort_done: abort_done,
          time_mark_event: time_mark_event,
          pps_event: pps_event,
          epoch_event: epoch_event,
          capture_done: capture_done,
          capture_refused: capture_refused,
          lock_lost: lock_lost,
          fft_busy: fft_busy,
          search_active: search_active,
          databit_read: databit_read,
          databit_prn: databit_prn
      };
      prev_in_valid = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes sampled at the clock edge for the driver tasks
  // ---------------------------------------------------------------------------
  event sampled;
  logic s_aw, s_w, s_b, s_ar, s_r, s_cmd, s_result, s_dump, s_capout, s_capout_done;
  logic s_capout_error, s_any_ready, s_awready, s_wready, s_handoff, s_take;
  logic [31:0] s_rdata;
  logic [1:0] s_rresp, s_bresp;
  command_t s_command;

  always @(posedge clk) begin
    s_aw = awvalid && awready;
    s_w = wvalid && wready;
    s_b = bvalid && bready;
    s_bresp = bresp;
    s_ar = arvalid && arready;
    s_r = rvalid && rready;
    s_rdata = rdata;
    s_rresp = rresp;
    s_cmd = cmd_valid && cmd_ready;
    s_command = command;
    s_result = result_valid && result_ready;
    s_dump = dump_record_valid && dump_record_ready;
    s_capout = capout_valid && capout_ready;
    s_take = search_take && search_ready;
    s_handoff = handoff_valid && handoff_ready;
    s_capout_done = capout_done;
    s_capout_error = capout_error;
    s_awready = awready;
    s_wready = wready;
    s_any_ready = awready || wready || arready || m_awvalid || m_wvalid || m_arvalid ||
        cmd_valid || capout_ready || dma_req_valid || result_ready || handoff_ready ||
        dump_record_ready;
    ->sampled;
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int          order;
  } axil_request_t;

  axil_request_t axil_queue[$];
  int axil_issued = 0;
  int axil_served = 0;
  logic [31:0] axil_read_data[int];

  // Queue an access for the driver process and wait for it
  task automatic axil_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                            int order = 0);
    int ticket;
    ticket = axil_issued++;
    axil_queue.push_back('{write: 1'b1, addr: addr, data: data, strb: strb, order: order});
    wait (axil_served > ticket);
  endtask

  task automatic axil_read(logic [15:0] addr, output logic [31:0] data);
    int ticket;
    ticket = axil_issued++;
    axil_queue.push_back('{write: 1'b0, addr: addr, data: '0, strb: '0, order: 0});
    wait (axil_served > ticket);
    data = axil_read_data[ticket];
    axil_read_data.delete(ticket);
  endtask

  // Drive one access at a time; order 0 gives address and data together, 1 the
  // address first and 2 the data first
  initial begin
    axil_request_t request;
    bit aw_done;
    bit w_done;
    bit aw_fire;
    bit w_fire;
    forever begin
      wait (axil_queue.size() > 0);
      request = axil_queue.pop_front();
      @(negedge clk);
      if (request.write) begin
        aw_done = 0;
        w_done  = 0;
        if (request.order != 2) begin
          awaddr  <= request.addr;
          awvalid <= 1'b1;
        end
        if (request.order != 1) begin
          wdata  <= request.data;
          wstrb  <= request.strb;
          wvalid <= 1'b1;
        end
        while (!(aw_done && w_done)) begin
          @(sampled);
          aw_fire = s_aw;
          w_fire  = s_w;
          @(negedge clk);
          if (aw_fire) begin
            awvalid <= 1'b0;
            aw_done = 1;
            if (request.order == 1) begin
              repeat ($urandom_range(0, 3)) @(negedge clk);
              wdata  <= request.data;
              wstrb  <= request.strb;
              wvalid <= 1'b1;
            end
          end
          if (w_fire) begin
            wvalid <= 1'b0;
            w_done = 1;
            if (request.order == 2) begin
              repeat ($urandom_range(0, 3)) @(negedge clk);
              awaddr  <= request.addr;
              awvalid <= 1'b1;
            end
          end
        end
        bready <= 1'b1;
        do @(sampled); while (!s_b);
        last_write_resp = s_bresp;
        @(negedge clk);
        bready <= 1'b0;
      end else begin
        araddr  <= request.addr;
        arvalid <= 1'b1;
        do @(sampled); while (!s_ar);
        @(negedge clk);
        arvalid <= 1'b0;
        rready  <= 1'b1;
        do @(sampled); while (!s_r);
        axil_read_data[axil_served] = s_rdata;
        last_read_data = s_rdata;
        last_read_resp = s_rresp;
        @(negedge clk);
        rready <= 1'b0;
      end
      axil_served++;
    end
  end

  // SEARCH_STATUS without the copy flag, which the model checks on its own
  task automatic read_status_expect(logic [31:0] want, string what);
    logic [31:0] data;
    axil_read(16'h014, data);
    expect_eq(what, data & 32'hFFFF_FFEF, want);
  endtask

  task automatic read_expect(logic [15:0] addr, logic [31:0] want, string what);
    logic [31:0] data;
    axil_read(addr, data);
    expect_eq(what, data, want);
  endtask

  // Read random channels' active banks as the loop processor does, from 64
  // clocks after reset, when the banks hold their reset values
  int clocks_out_of_reset = 0;

  always @(negedge clk) begin
    clocks_out_of_reset = rst_n ? clocks_out_of_reset + 1 : 0;
    active_read <= clocks_out_of_reset > 64 && active_ready && $urandom_range(
        0, 99
    ) < active_read_percent;
    active_channel <= ChanW'($urandom_range(0, NumChannels - 1));
  end

  // ---------------------------------------------------------------------------
  // Lane model: a DFE sample every 12 clocks, take point of slot s two clocks
  // after the strobe plus s, and the lane reads the pending state in the clock
  // after the take point and takes the bank if it is due
  // ---------------------------------------------------------------------------
  bit take_random = 1'b0;
  int take_percent = 15;
  bit take_every[NumChannels] = '{default: 1'b0};
  bit take_next[NumChannels] = '{default: 1'b0};

  function automatic longint take_point_at_or_after(int c, longint x);
    longint phase = longint'(TakeOffset + c % SlotsPerLane) % SamplePeriod;
    longint p = x - ((x % SamplePeriod) - phase + SamplePeriod) % SamplePeriod;
    return (p < x) ? p + SamplePeriod : p;
  endfunction

  always @(negedge clk) begin
    bank_apply_t [NumLanes-1:0] next;
    int slot;
    int c;
    bit take;
    // This negedge is in clock cycle + 1, and the take point was the clock before
    slot = int'(((cycle - TakeOffset) % SamplePeriod + SamplePeriod) % SamplePeriod);
    next = '0;
    if (rst_n && slot < SlotsPerLane) begin
      for (int l = 0; l < NumLanes; l++) begin
        c = l * SlotsPerLane + slot;
        take = take_every[c] || take_next[c] ||
            (take_random && $urandom_range(0, 99) < take_percent);
        take_next[c] = 1'b0;
        if (take && chan_pending_valid[c]) begin
          next[l] = '{valid: 1'b1, channel: ChanW'(c), generation: chan_pending_generation[c]};
        end
      end
    end
    bank_apply <= next;
  end

  // ---------------------------------------------------------------------------
  // DFE model: take the pending notch bank on request
  // ---------------------------------------------------------------------------
  bit force_notch_apply = 1'b0;
  bit force_notch_read = 1'b0;
  bit notch_read_held = 1'b0;
  logic [GenW-1:0] notch_read_generation;

  // A read request takes the pending generation now and applies it in the next
  // clock, as the DFE does
  always @(negedge clk) begin
    if (rst_n && notch_read_held) begin
      notch_apply <= 1'b1;
      notch_apply_generation <= notch_read_generation;
      notch_read_held <= 1'b0;
    end else if (rst_n && force_notch_read && notch_pending_valid) begin
      notch_apply <= 1'b0;
      notch_read_generation <= notch_pending_generation;
      notch_read_held <= 1'b1;
    end else if (rst_n && force_notch_apply && notch_pending_valid) begin
      notch_apply <= 1'b1;
      notch_apply_generation <= notch_pending_generation;
    end else begin
      notch_apply <= 1'b0;
      notch_apply_generation <= 16'($urandom());
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer DMA port model
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] dma_word(logic [1:0] region, int index);
    return {8'hD5, 6'b0, region, 16'h0, 32'(index) * 32'h9E37_79B9};
  endfunction

  bit dma_busy = 1'b0;
  int dma_index;
  int dma_end;
  logic [1:0] dma_region_q;
  int dma_requests = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_busy = 1'b0;
    end else begin
      if (dma_req_valid && dma_req_ready) begin
        dma_busy = 1'b1;
        dma_index = dma_req_word_offset;
        dma_end = dma_req_word_offset + dma_req_words;
        dma_region_q = dma_req_region;
        dma_requests++;
      end
      if (dma_valid && dma_ready) begin
        dma_index++;
        if (dma_index == dma_end) dma_busy = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    dma_req_ready <= rst_n && !dma_busy && $urandom_range(0, 3) != 0;
    if (rst_n && dma_busy && (dma_valid && !dma_ready || $urandom_range(0, 4) != 0)) begin
      dma_valid <= 1'b1;
      dma_data  <= dma_word(dma_region_q, dma_index);
      dma_last  <= dma_index == dma_end - 1;
    end else begin
      dma_valid <= 1'b0;
      dma_last  <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Record sources and ring checks
  // ---------------------------------------------------------------------------
  function automatic record_t random_record(logic [7:0] record_type, int tag);
    record_t r;
    for (int k = 0; k < 16; k++) r[32*k+:32] = $urandom();
    r[31:0]  = 32'hDEAD_0000 + 32'(tag);
    r[55:48] = record_type;
    return r;
  endfunction

  task automatic offer_result(record_t r);
    @(negedge clk);
    result <= result_record_t'(r);
    result_valid <= 1'b1;
    do @(sampled); while (!s_result);
    @(negedge clk);
    result_valid <= 1'b0;
  endtask

  task automatic offer_dump(record_t r);
    @(negedge clk);
    dump_record <= dump_record_t'(r);
    dump_record_valid <= 1'b1;
    do @(sampled); while (!s_dump);
    @(negedge clk);
    dump_record_valid <= 1'b0;
  endtask

  function automatic record_t mem_record(logic [31:0] addr);
    record_t r;
    for (int k = 0; k < 8; k++) r[64*k+:64] = u_mem.read_word(addr + 32'(8 * k));
    return r;
  endfunction

  function automatic record_t with_seq(record_t r, int seq);
    r[31:0] = 32'(seq);
    return r;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until a register reads a value, or fail
  task automatic wait_reg(logic [15:0] addr, logic [31:0] want, string what, int limit = 4000);
    logic [31:0] data;
    for (int k = 0; k < limit; k++) begin
      axil_read(addr, data);
      if (data == want) begin
        checks++;
        return;
      end
      wait_cycles(4);
    end
    fail($sformatf("%s: register %h stays %h, expected %h", what, addr, data, want));
  endtask

  task automatic ring_setup(int n, logic [31:0] base, int size_log2);
    logic [15:0] r = 16'h400 + 16'(64 * n);
    axil_write(r + 16'h0C, 32'h0);
    axil_write(r + 16'h00, base);
    axil_write(r + 16'h08, 32'(size_log2));
    axil_write(r + 16'h0C, 32'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic test_reset_values();
    logic [31:0] d;
    logic [15:0] addrs[$];
    $display("[%0d] test: reset values and the map", cycle);
    for (int a = 0; a <= 'h240; a += 4) addrs.push_back(16'(a));
    for (int a = 'h300; a < 'h500; a += 4) addrs.push_back(16'(a));
    for (int a = 'h800; a < 'h930; a += 4) addrs.push_back(16'(a));
    for (int a = 'h1000; a < 'h1020; a += 4) addrs.push_back(16'(a));
    for (int a = 'h11F0; a < 'h1200; a += 4) addrs.push_back(16'(a));
    for (int a = 'h1400; a < 'h1420; a += 4) addrs.push_back(16'(a));
    for (int a = 'h1800; a < 'h1820; a += 4) addrs.push_back(16'(a));
    for (int a = 'h19F0; a < 'h1A04; a += 4) addrs.push_back(16'(a));
    for (int a = 'h1C00; a < 'h1C20; a += 4) addrs.push_back(16'(a));
    for (int a = 'h1DF0; a < 'h1E04; a += 4) addrs.push_back(16'(a));
    foreach (addrs[i]) axil_read(addrs[i], d);
    for (int c = 0; c < NumChannels; c += 23) begin
      for (int o = 0; o < 'h80; o += 4) begin
        axil_read(16'h2000 + 16'(128 * c + o), d);
        axil_read(16'h4000 + 16'(128 * c + o), d);
        axil_read(16'h6000 + 16'(128 * c + o), d);
      end
    end
    axil_read(16'h2C00, d);
    expect_eq("channel 24 SLVERR", last_read_resp, 2'b10);
    axil_read(16'h8170, d);
    axil_read(16'h8180, d);
    expect_eq("status 24 SLVERR", last_read_resp, 2'b10);
    axil_read(16'h0002, d);
    expect_eq("misaligned SLVERR", last_read_resp, 2'b10);
    axil_read(16'hFFFC, d);
    expect_eq("top SLVERR", last_read_resp, 2'b10);
    axil_write(16'h003C, 32'hFFFF_FFFF);
    expect_eq("unmapped write SLVERR", last_write_resp, 2'b10);
    axil_write(16'h2034, 32'hFFFF_FFFF);
    expect_eq("unmapped bank word SLVERR", last_write_resp, 2'b10);
    axil_write(16'h0424, 32'hFFFF_FFFF);
    expect_eq("ring 0 +0x24 SLVERR", last_write_resp, 2'b10);
    axil_read(16'h0000, d);
    expect_eq("ID", d, 32'h4255_4C47);
  endtask

  task automatic test_registers();
    logic [31:0] d;
    logic [15:0] rw[$] = '{
        16'h100,
        16'h104,
        16'h108,
        16'h10C,
        16'h110,
        16'h118,
        16'h11C,
        16'h120,
        16'h200,
        16'h204,
        16'h208,
        16'h20C,
        16'h210,
        16'h300,
        16'h324,
        16'h360,
        16'h01C
    };
    $display("[%0d] test: read-write registers, strobes and write orders", cycle);
    for (int k = 0; k < 60; k++) begin
      logic [15:0] a = rw[$urandom_range(0, rw.size()-1)];
      axil_write(a, $urandom(), 4'($urandom_range(0, 15)), $urandom_range(0, 2));
      axil_read(a, d);
    end
    axil_write(16'h01C, 32'h0);
    // Command registers
    axil_write(16'h024, 32'h1);
    axil_write(16'h028, 32'h1);
    axil_write(16'h348, 32'h2);
    axil_write(16'h308, 32'h3, 4'h0);
    axil_write(16'h214, 32'h0);
    time_status.sample_count = 48'hABCD_1234_5678;
    time_status.ms_count = 32'd777;
    time_status.time_mark_count = 48'h0011_2233_4455;
    time_status.time_mark_valid = 1'b1;
    time_status.epoch_number = 32'd42;
    axil_read(16'h214, d);
    axil_read(16'h218, d);
    expect_eq("SAMPLE_COUNT_HI", d, 32'hABCD);
    time_status.sample_count = 48'h0001_0000_0000;
    axil_read(16'h218, d);
    expect_eq("SAMPLE_COUNT_HI holds", d, 32'hABCD);
    for (int a = 'h21C; a <= 'h228; a += 4) axil_read(16'(a), d);
    region_status[2] = '{
        state: RegionOwned,
        owners: 3'b101,
        time_tag_ms: 32'd99,
        wrap_offset: 18'h2_1234,
        num_segments: 5'd4,
        refused: 1'b1
    };
    for (int a = 'h34C; a <= 'h354; a += 4) axil_read(16'(a), d);
    chan_status[17] = '{
        mode: TrackWeak,
        pll_lock: 1'b1,
        fll_lock: 1'b0,
        cn0: 16'd4512,
        bit_sync: 1'b1,
        bit_edge_ms: 5'd13
    };
    axil_read(16'h8110, d);
    expect_eq("channel 17 status", d, 32'h11A0_0D52);
    // DFE status words
    for (int k = 0; k < 3; k++) begin
      dfe_status.gain = 6'($urandom());
      dfe_status.window_count = 16'($urandom());
      dfe_status.blanked_count = $urandom();
      for (int h = 0; h < AgcCodes; h++) dfe_status.histogram[h] = AgcCountW'($urandom());
      for (int n = 0; n < NumNotches; n++) begin
        dfe_status.notch[n].freq  = $urandom();
        dfe_status.notch[n].power = $urandom();
      end
      dfe_status.notch_generation = 16'($urandom());
      for (int a = 'h114; a <= 'h124; a += 4) axil_read(16'(a), d);
      for (int a = 'h140; a <= 'h1AC; a += 4) axil_read(16'(a), d);
    end
    axil_read(16'h1A4, d);
    expect_eq("NOTCH0_POWER", d, dfe_status.notch[0].power);
    axil_read(16'h15C, d);
    expect_eq("AGC_HIST7", d, 32'(dfe_status.histogram[7]));
  endtask

  task automatic write_random_shadow(int c);
    for (int w = 0; w < ChanWords; w++) begin
      if ($urandom_range(0, 2) == 0) begin
        axil_write(16'h2000 + 16'(128 * c + 4 * w), $urandom(), 4'($urandom_range(1, 15)),
                   $urandom_range(0, 2));
      end
    end
  endtask

  task automatic test_commits();
    logic [31:0] d;
    logic [15:0] gen = 16'h100;
    int applies_before = applies;
    int replacements_before = replacements;
    $display("[%0d] test: channel commits under random takes", cycle);
    take_random  = 1'b1;
    take_percent = 30;
    for (int k = 0; k < 40; k++) begin
      int n = $urandom_range(1, 4);
      for (int j = 0; j < n; j++) write_random_shadow($urandom_range(0, NumChannels - 1));
      gen += 16'($urandom_range(1, 3));
      axil_write(16'h008, 32'(gen));
      axil_read(16'h00C, d);
      axil_read(16'h038, d);
      if (k % 8 == 0) begin
        int c = $urandom_range(0, NumChannels - 1);
        for (int o = 0; o <= 'h38; o += 4) axil_read(16'h4000 + 16'(128 * c + o), d);
        for (int o = 0; o <= 'h34; o += 4) axil_read(16'h6000 + 16'(128 * c + o), d);
      end
      if ($urandom_range(0, 3) == 0) wait_cycles($urandom_range(100, 700));
    end
    wait_cycles(SetupWindow + 2 * SamplePeriod);
    take_random  = 1'b0;
    take_percent = 15;
    $display("[%0d] commits: %0d takes, %0d replaced pending banks", cycle,
             applies - applies_before, replacements - replacements_before);
    expect_eq("takes under random commits", applies > applies_before, 1);
    expect_eq("replacements under random commits", replacements > replacements_before, 1);

    // Sweep a take of channel 9 across the clock of a commit that replaces its due bank
    $display("[%0d] test: commit in the same clock as a take", cycle);
    for (int delay = 0; delay < 2 * SamplePeriod; delay++) begin
      write_random_shadow(9);
      axil_write(16'h2000 + 16'(128 * 9 + 4 * 3), $urandom());
      gen++;
      axil_write(16'h008, 32'(gen));
      wait_cycles(SetupWindow + 20);
      write_random_shadow(9);
      axil_write(16'h2000 + 16'(128 * 9 + 4 * 3), $urandom());
      gen++;
      wait_cycles(BankBusyBound + 4);
      while (cycle % SamplePeriod != delay % SamplePeriod) wait_cycles(1);
      take_next[9] = 1'b1;
      axil_write(16'h008, 32'(gen));
      take_every[9] = 1'b1;
      wait_cycles(SetupWindow + 2 * SamplePeriod);
      take_every[9] = 1'b0;
      expect_eq("every commit of channel 9 taken", m_pvalid[9], 0);
    end
    expect_eq("commit and take met in one clock", commit_apply_coincidences > 0, 1);
  endtask

  // Commit to channel c once the banks are idle and return the clock of the write
  task automatic commit_idle(int c, logic [15:0] gen, output longint t);
    axil_write(16'h2000 + 16'(128 * c + 4 * 7), $urandom());
    wait_cycles(BankBusyBound + 4);
    axil_write(16'h008, 32'(gen));
    expect_eq("COMMIT is the last write", last_perform_addr, 16'h008);
    t = last_perform_clock;
  endtask

  // Take channel c at every take point until its pending bank is taken
  task automatic take_until_applied(int c, longint after, longint limit, output longint a);
    take_every[c] = 1'b1;
    for (longint k = 0; k < limit && apply_clock[c] <= after; k++) wait_cycles(1);
    take_every[c] = 1'b0;
    a = apply_clock[c];
    if (a <= after) fail($sformatf("channel %0d not taken within %0d clocks", c, limit));
  endtask

  // A COMMIT in clock t applies at the first take point at or after t + S
  task automatic test_window_sweep();
    int on_point = 0;
    int past_point = 0;
    logic [15:0] gen = 16'h0A00;
    $display("[%0d] test: setup window, COMMIT swept over the clocks around S before a take",
             cycle);
    foreach (take_every[c]) take_every[c] = 1'b0;
    for (int c = 3; c < NumChannels; c += 13) begin
      for (int offset = 0; offset < SamplePeriod + 2; offset++) begin
        longint t;
        longint a;
        longint want;
        wait_cycles(offset);
        gen++;
        commit_idle(c, gen, t);
        want = take_point_at_or_after(c, t + SetupWindow) + 1;
        if (want == t + SetupWindow + 1) on_point++;
        if (want == t + SetupWindow + SamplePeriod) past_point++;
        take_until_applied(c, t, SetupWindow + 3 * SamplePeriod, a);
        expect_eq($sformatf("channel %0d COMMIT in clock %0d taken in clock", c, t), a, want);
        expect_eq("taken generation", applied_generations[c][$], gen);
      end
    end
    $display("[%0d] window sweep: %0d commits due on a take point, %0d one clock after one", cycle,
             on_point, past_point);
    expect_eq("a COMMIT at P - S seen", on_point > 0, 1);
    expect_eq("a COMMIT at P - S + 1 seen", past_point > 0, 1);
  endtask

  // A replacing commit restarts the window and the older generation is never taken
  task automatic test_replace();
    $display("[%0d] test: replacing commits inside and after the window", cycle);
    for (int c = 7; c < NumChannels; c += 12) begin
      longint t1;
      longint t2;
      longint a;
      int taken_before;
      logic [15:0] gen = 16'h0B00 + 16'(16 * c);

      // Inside the window, with the take points running
      taken_before  = applied_generations[c].size();
      take_every[c] = 1'b1;
      commit_idle(c, gen, t1);
      wait_cycles($urandom_range(50, 400));
      commit_idle(c, gen + 1, t2);
      take_until_applied(c, t2, SetupWindow + 3 * SamplePeriod, a);
      expect_eq("replacing commit taken at its own due take point", a, take_point_at_or_after(
                c, t2 + SetupWindow) + 1);
      expect_eq("one take for two commits", applied_generations[c].size(), taken_before + 1);
      expect_eq("newer generation taken", applied_generations[c][$], gen + 1);

      // After the older one is due, with no take point used in between
      taken_before = applied_generations[c].size();
      commit_idle(c, gen + 2, t1);
      wait_cycles(SetupWindow + 30);
      expect_eq("older bank due", chan_pending_valid[c], 1);
      read_expect(16'h4038 + 16'(128 * c), 32'h3, "CH_PENDING_VALID due");
      commit_idle(c, gen + 3, t2);
      read_expect(16'h4038 + 16'(128 * c), 32'h1, "CH_PENDING_VALID after the replacement");
      take_until_applied(c, t2, SetupWindow + 3 * SamplePeriod, a);
      expect_eq("replacing commit after the due clock taken at its own due take point", a,
                take_point_at_or_after(c, t2 + SetupWindow) + 1);
      expect_eq("one take for the two commits", applied_generations[c].size(), taken_before + 1);
      expect_eq("due generation never taken", applied_generations[c][$], gen + 3);
    end
  endtask

  task automatic test_notch_bank();
    logic [31:0] d;
    logic [15:0] gen = 16'h700;
    $display("[%0d] test: notch bank commit and apply", cycle);
    for (int a = 'h160; a <= 'h16C; a += 4) begin
      axil_write(16'(a), $urandom(), 4'($urandom_range(1, 15)), $urandom_range(0, 2));
    end
    for (int a = 'h160; a <= 'h194; a += 4) axil_read(16'(a), d);
    read_expect(16'h194, 32'h0, "no notch bank pending before the commit");
    axil_write(16'h008, 32'(gen));
    read_expect(16'h194, 32'h1, "notch bank pending after the commit");
    expect_eq("pending notch generation", notch_pending_generation, gen);
    // A shadow write after the commit belongs to the next one
    axil_write(16'h164, 32'h1234_5678);
    force_notch_apply = 1'b1;
    wait_cycles(3);
    force_notch_apply = 1'b0;
    read_expect(16'h194, 32'h0, "notch bank applied");
    for (int a = 'h180; a <= 'h18C; a += 4) axil_read(16'(a), d);
    read_expect(16'h184, m_npending[0][1], "active NOTCH0_FREQ from the applied bank");
    // A commit that finds the notch bank clean leaves nothing pending
    axil_write(16'h008, 32'(gen + 1));
    read_expect(16'h194, 32'h1, "notch commit of the later write");
    force_notch_apply = 1'b1;
    wait_cycles(3);
    force_notch_apply = 1'b0;
    axil_write(16'h008, 32'(gen + 2));
    read_expect(16'h194, 32'h0, "commit of a clean notch bank");

    // Sweep a DFE apply across the clock of a commit
    gen += 16'h10;
    for (int delay = 0; delay < 8; delay++) begin
      axil_write(16'h168, $urandom());
      gen++;
      axil_write(16'h008, 32'(gen));
      axil_write(16'h16C, $urandom());
      gen++;
      wait_cycles(BankBusyBound + 4);
      fork
        axil_write(16'h008, 32'(gen));
        begin
          repeat (delay) @(sampled);
          force_notch_apply = 1'b1;
          @(sampled);
          force_notch_apply = 1'b0;
        end
      join
      wait_cycles(2);
      force_notch_apply = 1'b1;
      wait_cycles(3);
      force_notch_apply = 1'b0;
      read_expect(16'h18C, m_nshadow[1][1], "active NOTCH1_FREQ after the sweep step");
    end
    expect_eq("commit and notch apply met in one clock", commit_notch_apply_coincidences > 0, 1);

    // Sweep a commit across the clock in which the DFE reads the pending bank,
    // one clock before its apply. A commit in that clock leaves the apply with
    // the older generation, which must not clear the newer pending bank.
    for (int delay = 0; delay < 8; delay++) begin
      axil_write(16'h160, $urandom());
      gen++;
      axil_write(16'h008, 32'(gen));
      axil_write(16'h16C, $urandom());
      gen++;
      wait_cycles(BankBusyBound + 4);
      fork
        axil_write(16'h008, 32'(gen));
        begin
          repeat (delay) @(sampled);
          force_notch_read = 1'b1;
          @(sampled);
          force_notch_read = 1'b0;
        end
      join
      wait_cycles(3);
      read_expect(16'h194, 32'(m_npvalid), "notch PENDING after a read beside a commit");
      force_notch_apply = 1'b1;
      wait_cycles(3);
      force_notch_apply = 1'b0;
      read_expect(16'h194, 32'h0, "notch bank applied after the sweep step");
      read_expect(16'h18C, m_nshadow[1][1], "active NOTCH1_FREQ after the sweep step");
    end
    expect_eq("notch apply with a generation other than the pending one",
              notch_apply_other_generation > 0, 1);
  endtask

  task automatic drain_pending();
    foreach (take_every[c]) take_every[c] = 1'b1;
    wait_reg(16'h00C, 32'h0, "every pending bank taken");
    foreach (take_every[c]) take_every[c] = 1'b0;
  endtask

  // Offer a handoff and hold it until the unit takes it
  task automatic offer_handoff(handoff_t h, output longint taken);
    @(negedge clk);
    handoff <= h;
    handoff_valid <= 1'b1;
    do @(sampled); while (!s_handoff);
    taken = cycle;
    @(negedge clk);
    handoff_valid <= 1'b0;
  endtask

  task automatic test_refusal();
    $display("[%0d] test: commit refused on a pool channel", cycle);
    drain_pending();
    axil_write(16'h2000 + 16'(128 * 3), 32'h0000_0501);
    axil_write(16'h2000 + 16'(128 * 4), 32'h0000_0601);
    @(negedge clk);
    pool_busy[3] = 1'b1;
    axil_write(16'h008, 32'h0200);
    read_expect(16'h010, 32'h0000_0008, "COMMIT_REFUSED after refusal");
    read_expect(16'h038, 32'h0000_0008, "channel 3 still dirty");
    begin
      logic [31:0] d;
      axil_read(16'h00C, d);
      expect_eq("channel 3 not pending, channel 4 pending", d[4:3], 2'b10);
    end
    expect_eq("IRQ 12 set", m_irq_status[12], 1);
    @(negedge clk);
    pool_busy[3] = 1'b0;
    axil_write(16'h008, 32'h0201);
    read_expect(16'h4000 + 16'(128 * 3 + 'h34), 32'h0201, "later commit carries channel 3");
    axil_write(16'h010, 32'h0000_0008);
    read_expect(16'h010, 32'h0, "COMMIT_REFUSED cleared");
    axil_write(16'h018, 32'h0000_1000);
    expect_eq("refusals seen", commit_refusals, 1);
  endtask

  task automatic test_handoff();
    logic [31:0] d;
    longint h;
    longint t;
    longint a;
    $display("[%0d] test: handoff and the shadow copy", cycle);
    // Channel 20 with a committed bank still pending
    axil_write(16'h2000 + 16'(128 * 20 + 'h1C), 32'h1234_5678);
    axil_write(16'h008, 32'h0300);
    axil_write(16'h2000 + 16'(128 * 20 + 'h2C), 32'h0BAD_F00D);
    offer_handoff(
        '{
            channel: 5'd20,
            prn: 5'd25,
            start_sample: 32'h00AB_CDEF,
            carrier_freq: -32'sd123456,
            code_rate: 32'h2000_1234,
            code_chip: 10'd604,
            code_frac: 32'h8000_0000
        },
        h);
    read_expect(16'h4000 + 16'(128 * 20 + 'h1C), 32'h1234_5678, "handoff keeps pending fields");
    axil_read(16'h4000 + 16'(128 * 20 + 'h00), d);
    expect_eq("handoff control word", d & 32'h0000_1F07, 32'h0000_1905);
    read_expect(16'h4000 + 16'(128 * 20 + 'h34), 32'h0300, "handoff generation");
    axil_read(16'h2000 + 16'(128 * 20 + 'h00), d);
    expect_eq("shadow takes the PRN", d & 32'h0000_1F07, 32'h0000_1901);
    read_expect(16'h2000 + 16'(128 * 20 + 'h14), 32'd604, "shadow takes the chip");
    read_expect(16'h038, 32'h0010_0000, "shadow dirty unchanged by the handoff");
    take_until_applied(20, h, HandoffDueDelay + 3 * SamplePeriod, a);
    expect_eq("handoff generation taken", applied_generations[20][$], 16'h0300);

    // A handoff is taken at the first take point at or after its due clock
    for (int k = 0; k < SamplePeriod + 2; k++) begin
      wait_cycles(BankBusyBound + k);
      take_every[20] = 1'b1;
      offer_handoff(
          '{
              channel: 5'd20,
              prn: 5'(k),
              start_sample: 32'(k),
              carrier_freq: 32'sd0,
              code_rate: 32'h2000_0000,
              code_chip: 10'(k),
              code_frac: 32'h0
          },
          h);
      take_until_applied(20, h, HandoffDueDelay + 3 * SamplePeriod, a);
      expect_eq($sformatf("handoff in clock %0d taken in clock", h), a, take_point_at_or_after(
                20, h + HandoffDueDelay) + 1);
    end

    // A COMMIT waiting in the slave holds off an offered handoff, which is then
    // built on the committed bank
    axil_write(16'h2000 + 16'(128 * 21 + 'h08), 32'h5555_0000);
    wait_cycles(BankBusyBound + 4);
    fork
      axil_write(16'h008, 32'h0301);
      begin
        @(aw_accepted);
        offer_handoff(
            '{
                channel: 5'd21,
                prn: 5'd2,
                start_sample: 32'h0000_1000,
                carrier_freq: 32'sd1000,
                code_rate: 32'h2000_0000,
                code_chip: 10'd1,
                code_frac: 32'h0
            },
            h);
      end
    join
    t = last_perform_clock;
    expect_eq("handoff taken after the waiting COMMIT", h > t, 1);
    axil_read(16'h010, d);
    expect_eq("commit beside an offered handoff not refused", d[21], 0);
    axil_read(16'h4000 + 16'(128 * 21 + 'h00), d);
    expect_eq("handoff built on the committed bank", d & 32'h0000_1F05, 32'h0000_0205);
    read_expect(16'h4000 + 16'(128 * 21 + 'h08), 32'h0000_1000, "handed-off start");
    read_expect(16'h4000 + 16'(128 * 21 + 'h34), 32'h0301, "handoff stamped with the commit");
    // The take points are used from here, after the reads
    t = (cycle > h + HandoffDueDelay) ? cycle : h + HandoffDueDelay;
    take_until_applied(21, h, 3 * SamplePeriod, a);
    expect_eq("handoff after the commit taken at its first take point once due", a,
              take_point_at_or_after(21, t) + 1);
    axil_write(16'h010, 32'hFF_FFFF);
    axil_write(16'h018, 32'h0000_1000);
  endtask

  // A handoff in the clock in which the lane takes the channel's due bank is
  // built on that bank
  task automatic test_handoff_at_take();
    longint t;
    longint h;
    longint a;
    int meetings_before = handoff_take_coincidences;
    $display("[%0d] test: handoff in the clock of a take", cycle);
    for (int offset = 0; offset < SamplePeriod; offset++) begin
      commit_idle(2, 16'h0C00 + 16'(offset), t);
      wait_cycles(SetupWindow + 2 * SamplePeriod);
      while (cycle % SamplePeriod != offset) wait_cycles(1);
      take_next[2] = 1'b1;
      offer_handoff(
          '{
              channel: 5'd2,
              prn: 5'(offset + 3),
              start_sample: 32'(offset),
              carrier_freq: 32'sd500,
              code_rate: 32'h2000_0000,
              code_chip: 10'(offset),
              code_frac: 32'h0
          },
          h);
      take_until_applied(2, h, HandoffDueDelay + 3 * SamplePeriod, a);
      take_until_applied(2, h, 3 * SamplePeriod, a);
      expect_eq("channel 2 settled", m_pvalid[2], 0);
    end
    $display("[%0d] handoff at a take: %0d handoffs met a take of their channel", cycle,
             handoff_take_coincidences - meetings_before);
    expect_eq("handoff and take met in one clock", handoff_take_coincidences > meetings_before, 1);
  endtask

  // Handoffs back to back after a commit of every channel, with a bank read
  // and a held write waiting behind them
  task automatic test_handoff_burst();
    logic [31:0] d;
    longint h;
    $display("[%0d] test: handoffs back to back behind a copy, with bank reads and held writes",
             cycle);
    drain_pending();
    active_read_percent = 50;
    for (int round = 0; round < 4; round++) begin
      pool_busy = 24'h00_0700;
      for (int c = 0; c < NumChannels; c++) begin
        axil_write(16'h2000 + 16'(128 * c + 'h20), 32'h0900_0000 + 32'(256 * round + c));
      end
      wait_cycles(BankBusyBound + 4);
      axil_write(16'h008, 32'h0900 + 32'(2 * round));
      fork
        begin
          axil_read(16'h018, d);
          axil_read(16'h4000 + 16'(128 * 13 + 'h20), d);
          expect_eq("pending bank read behind handoffs", d, 32'h0900_0000 + 32'(256 * round + 13));
          axil_write(16'h2000 + 16'(128 * 14 + 'h24), $urandom());
          axil_write(16'h008, 32'h0901 + 32'(2 * round));
          axil_read(16'h6000 + 16'(128 * 9 + 'h24), d);
        end
        begin
          for (int k = 0; k < 3; k++) begin
            offer_handoff(
                '{
                    channel: 5'(8 + k),
                    prn: 5'(round + k),
                    start_sample: 32'(k),
                    carrier_freq: 32'sd100,
                    code_rate: 32'h2000_0000,
                    code_chip: 10'(k),
                    code_frac: 32'h0
                },
                h);
          end
        end
      join
      pool_busy = '0;
      axil_write(16'h008, 32'h09F0);
      drain_pending();
    end
    active_read_percent = 10;
    axil_write(16'h010, 32'hFF_FFFF);
    axil_write(16'h018, 32'h0000_1000);
    $display("[%0d] handoff burst: worst hold %0d clocks, worst handoff wait %0d clocks,", cycle,
             held_write_worst, handoff_wait_worst);
    $display("[%0d] handoff burst: worst bank read %0d clocks past the usual latency", cycle,
             bank_read_worst);
  endtask

  // A bank write presented in the first clock after reset, then read back
  // and committed
  task automatic test_bank_access_after_reset();
    logic [31:0] d;
    $display("[%0d] test: bank accesses from the first clock after reset", cycle);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n   <= 1'b1;
    awaddr  <= 16'h2000 + 16'(128 * 11);
    awvalid <= 1'b1;
    wdata   <= 32'h0000_0701;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    do @(sampled); while (!(s_aw && s_w));
    @(negedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(sampled); while (!s_b);
    @(negedge clk);
    bready <= 1'b0;
    read_expect(16'h2000 + 16'(128 * 11), 32'h0000_0701, "shadow write from the first clock");
    read_expect(16'h6000 + 16'(128 * 11), 32'h0, "active bank after reset");
    read_expect(16'h6000 + 16'(128 * 11) + 16'h10, 32'h2000_0000, "active code rate after reset");
    read_expect(16'h0904, 32'h0, "active search word after reset");
    read_expect(16'h1C00, 32'h0, "active data-bit word after reset");
    axil_write(16'h008, 32'h0D00);
    read_expect(16'h4000 + 16'(128 * 11), 32'h0000_0701, "pending bank after the first commit");
    drain_pending();
    read_expect(16'h6000 + 16'(128 * 11), 32'h0000_0701, "active bank after the first commit");
  endtask

  // A COMMIT of every bank copies in the background while writes, reads,
  // handoffs and loop processor reads wait for it or pass it
  task automatic test_copy();
    logic [31:0] d;
    longint t;
    longint h;
    int held_before = held_writes;
    $display("[%0d] test: background copy, held writes, bank reads and a handoff", cycle);
    drain_pending();
    active_read_percent = 50;
    for (int round = 0; round < 6; round++) begin
      pool_busy = 24'h40_0000;
      for (int c = 0; c < NumChannels; c++) begin
        axil_write(16'h2000 + 16'(128 * c + 'h20), 32'h0700_0000 + 32'(256 * round + c));
      end
      axil_write(16'h800, $urandom());
      axil_write(16'h1000 + 16'(16 * round), $urandom());
      axil_write(16'h1800 + 16'(16 * round), $urandom());
      wait_cycles(BankBusyBound + 4 + round);
      fork
        axil_write(16'h008, 32'h0700 + 32'(2 * round));
        begin
          @(aw_accepted);
          repeat (round) @(negedge clk);
          offer_handoff(
              '{
                  channel: 5'd22,
                  prn: 5'(round),
                  start_sample: 32'(round),
                  carrier_freq: 32'sd2000,
                  code_rate: 32'h2000_0000,
                  code_chip: 10'(round),
                  code_frac: 32'h0
              },
              h);
        end
      join
      t = last_perform_clock;
      // Reads and writes right behind the COMMIT, in the order a driver gives them
      case (round % 3)
        0: begin
          axil_read(16'h4000 + 16'(128 * 23 + 'h20), d);
          expect_eq("pending bank read after the copy", d, 32'h0700_0000 + 32'(256 * round + 23));
          axil_write(16'h2000 + 16'(128 * 5 + 'h24), $urandom());
          axil_write(16'h008, 32'h0701 + 32'(2 * round));
        end
        1: begin
          axil_write(16'h2000 + 16'(128 * 0 + 'h24), $urandom());
          axil_write(16'h008, 32'h0701 + 32'(2 * round));
          axil_read(16'h4000 + 16'(128 * 0 + 'h24), d);
        end
        default: begin
          axil_write(16'h1004, $urandom());
          axil_read(16'h0014, d);
          axil_read(16'h0904, d);
          axil_write(16'h008, 32'h0701 + 32'(2 * round));
        end
      endcase
      pool_busy = '0;
      read_expect(16'h4000 + 16'(128 * 12 + 'h20), 32'h0700_0000 + 32'(256 * round + 12),
                  "pending bank of channel 12");
      wait_cycles(CopyBound + BankBusyBound);
      axil_read(16'h0014, d);
      expect_eq("no copy after the bound", d[4], 0);
      drain_pending();
    end
    active_read_percent = 10;

    // Commit the refused banks and start a command, so that nothing stays pending
    axil_write(16'h008, 32'h07F0);
    drain_pending();
    start_command(t);
    axil_write(16'h010, 32'hFF_FFFF);
    axil_write(16'h018, 32'h0000_1000);
    $display("[%0d] copy: %0d held writes, worst hold %0d clocks, worst handoff wait %0d clocks,",
             cycle, held_writes - held_before, held_write_worst, handoff_wait_worst);
    $display("[%0d] copy: %0d bank reads past the usual latency, worst by %0d clocks", cycle,
             bank_reads_late, bank_read_worst);
    expect_eq("writes held behind a copy", held_writes > held_before, 1);
  endtask

  task automatic test_pool_commit_all();
    logic [31:0] d;
    longint handoff_clock;
    $display("[%0d] test: commit to every channel while a handoff command runs", cycle);
    drain_pending();
    axil_write(16'h008, 32'h0500);
    pool_busy = 24'hF0_0000;
    for (int c = 0; c < NumChannels; c++) begin
      axil_write(16'h2000 + 16'(128 * c + 'h20), 32'h0100_0000 + 32'(c));
    end
    // Hand channel 21 a satellite, then commit generation 0x501 to all
    offer_handoff(
        '{
            channel: 5'd21,
            prn: 5'd11,
            start_sample: 32'h0001_0000,
            carrier_freq: -32'sd4000,
            code_rate: 32'h2000_0042,
            code_chip: 10'd77,
            code_frac: 32'h1234_0000
        },
        handoff_clock);
    axil_write(16'h008, 32'h0501);
    read_expect(16'h010, 32'hF0_0000, "pool channels refused");
    read_expect(16'h00C, 32'h2F_FFFF, "every channel pending except the refused ones");
    read_expect(16'h4000 + 16'(128 * 21 + 'h34), 32'h0500, "handoff keeps the newest generation");
    axil_read(16'h4000 + 16'(128 * 21 + 'h00), d);
    expect_eq("handoff PRN, enable and handoff bits", d & 32'h1F05, 32'h0B05);
    read_expect(16'h4000 + 16'(128 * 5 + 'h34), 32'h0501, "other channel takes the commit");
    read_expect(16'h4000 + 16'(128 * 5 + 'h20), 32'h0100_0005, "other channel fields");
    read_expect(16'h038, 32'hF0_0000, "refused channels stay dirty");
    // Release the pool, the next commit carries the refused banks
    pool_busy = '0;
    drain_pending();
    axil_write(16'h008, 32'h0502);
    read_expect(16'h00C, 32'hF0_0000, "refused channels committed after release");
    axil_read(16'h4000 + 16'(128 * 21 + 'h00), d);
    expect_eq("channel 21 keeps its handed-off PRN", d[12:8], 5'd11);
    read_expect(16'h4000 + 16'(128 * 21 + 'h20), 32'h0100_0015, "channel 21 host fields");
    axil_write(16'h010, 32'hFF_FFFF);
    axil_write(16'h018, 32'h0000_1000);
  endtask

  // Start a command: hold the request until the unit takes the search bank
  task automatic start_command(output longint taken);
    @(negedge clk);
    search_take <= 1'b1;
    do @(sampled); while (!s_take);
    taken = cycle;
    @(negedge clk);
    search_take <= 1'b0;
  endtask

  task automatic test_search();
    longint x;
    longint t;
    longint worst = 0;
    $display("[%0d] test: search bank commit and take", cycle);
    for (int w = 0; w < 5; w++) axil_write(16'h800 + 16'(4 * w), $urandom());
    axil_write(16'h820, $urandom());
    axil_write(16'h824, $urandom());
    for (int p = 0; p < NumPrns; p += 7) begin
      for (int w = 0; w < 3; w++) axil_write(16'h1000 + 16'(16 * p + 4 * w), $urandom());
    end
    read_status_expect({16'(m_sagen), 16'h0004}, "search dirty");
    axil_write(16'h008, 32'h0400);
    read_status_expect({16'(m_sagen), 16'h0001}, "search pending");
    search_active <= 1'b1;
    start_command(x);
    read_expect(16'h914, 32'h0400, "active search generation");
    read_expect(16'h920, m_sshadow[8], "active SEARCH_CHECK");
    read_expect(16'h924, m_sshadow[9], "active SEARCH_VERIFY");
    read_status_expect(32'h0400_0002, "search status after take");

    // A take in the clock of a commit leaves that commit pending
    axil_write(16'h804, 32'h0007_0064);
    axil_write(16'h008, 32'h0401);
    axil_write(16'h808, 32'h0000_1234);
    wait_cycles(CopyBound + BankBusyBound);
    fork
      axil_write(16'h008, 32'h0402);
      begin
        @(aw_accepted);
        start_command(x);
      end
    join
    read_status_expect(32'h0401_0003, "commit beside a take stays pending");
    axil_read(16'h908, last_read_data);
    start_command(x);
    search_active <= 1'b0;
    read_expect(16'h904, 32'h0007_0064, "second take");
    read_expect(16'h908, 32'h0000_1234, "second take carries the later commit");
    read_expect(16'h914, 32'h0402, "second take generation");
    expect_eq("commit and take met in one clock", commit_take_coincidences, 1);

    // A command that starts after the COMMIT write runs with it, waiting for its copy
    for (int k = 0; k < 6; k++) begin
      for (int p = 0; p < NumPrns; p += 1 + k) begin
        axil_write(16'h1000 + 16'(16 * p + 4 * (k % 3)), $urandom());
        if (k % 2 == 0) axil_write(16'h1800 + 16'(16 * p + 4 * (k % 3)), $urandom());
      end
      axil_write(16'h800 + 16'(4 * (k % 5)), $urandom());
      wait_cycles(BankBusyBound + 4);
      axil_write(16'h008, 32'h0410 + 32'(k));
      t = last_perform_clock;
      start_command(x);
      wait_cycles(2);
      expect_eq("command start after the COMMIT write takes its bank", m_sagen, 16'h0410 + 16'(k));
      expect_eq("take after the COMMIT write", x > t, 1);
      if (x - t > worst) worst = x - t;
      for (int p = 0; p < NumPrns; p += 5) begin
        scheduler_read(1'b1, p);
        scheduler_read(1'b0, p);
      end
    end
    $display(
        "[%0d] search: %0d takes, %0d search field checks, latest take %0d clocks after its COMMIT",
        cycle, search_takes, search_cfg_checks, worst);
  endtask


  // Random scheduler reads as the scheduler makes them: runs of at most 32
  // reads in consecutive clocks, gaps of at least four clocks, and never a
  // read in the clock of a take
  localparam int ReadRun = 32;
  localparam int ReadGap = 4;
  bit databit_reads_on = 1'b0;
  bit reads_at_most = 1'b0;

  initial begin
    int run = 0;
    int gap = 0;
    int port;
    bit pick;
    forever begin
      @(negedge clk);
      if (databit_reads_on) begin
        if (run == 0 && gap == 0) begin
          run = reads_at_most ? ReadRun : $urandom_range(1, ReadRun);
          gap = reads_at_most ? ReadGap : $urandom_range(ReadGap, 5 * ReadGap);
        end
        pick = run > 0 && !(search_take && search_ready);
        if (run > 0) run--;
        else gap--;
        port = $urandom_range(0, 3);
        databit_read <= pick && port != 0;
        assist_read  <= pick && port == 0;
        databit_prn  <= PrnW'($urandom());
        assist_prn   <= PrnW'($urandom());
      end
    end
  end

  // Read one entry on a scheduler port in the next clock
  task automatic scheduler_read(bit databit_port, int p);
    @(negedge clk);
    databit_read <= databit_port;
    assist_read  <= !databit_port;
    databit_prn  <= PrnW'(p);
    assist_prn   <= PrnW'(p);
    @(negedge clk);
    databit_read <= 1'b0;
    assist_read  <= 1'b0;
  endtask

  task automatic databit_port_read(int p);
    scheduler_read(1'b1, p);
  endtask

  task automatic write_databit_entry(int p);
    for (int w = 0; w < 3; w++) begin
      axil_write(16'h1800 + 16'(16 * p + 4 * w), $urandom(), 4'($urandom_range(1, 15)),
                 $urandom_range(0, 2));
    end
  endtask

  // The scheduler reads at the highest rate it may while the host writes the
  // search tables, commits, writes again and aborts
  task automatic test_reads_at_most();
    longint x;
    int held_before = held_writes;
    $display("[%0d] test: scheduler reads at their highest rate beside commits and an abort",
             cycle);
    search_active <= 1'b1;
    reads_at_most = 1'b1;
    databit_reads_on = 1'b1;
    for (int k = 0; k < 8; k++) begin
      axil_write(16'h1004 + 16'(16 * (3 * k % NumPrns)), $urandom());
      axil_write(16'h1808 + 16'(16 * (5 * k % NumPrns)), $urandom());
      axil_write(16'h008, 32'h0E00 + 32'(k));
      axil_write(16'h1000 + 16'(16 * k), $urandom());
      axil_write(16'h024, 32'h1);
      axil_write(16'h2000 + 16'(128 * k + 'h20), $urandom());
    end
    databit_reads_on = 1'b0;
    reads_at_most = 1'b0;
    @(negedge clk);
    databit_read <= 1'b0;
    assist_read  <= 1'b0;
    start_command(x);
    search_active <= 1'b0;
    wait_cycles(4);
    expect_eq("command after the last commit runs with it", m_sagen, 16'h0E07);
    $display("[%0d] reads at the highest rate: %0d held writes, worst hold %0d clocks", cycle,
             held_writes - held_before, held_write_worst);
  endtask

  task automatic test_databits();
    logic [31:0] d;
    logic [31:0] held[3];
    longint x;
    int takes_before;
    $display("[%0d] test: data-bit table writes, read-back, commit, take and read ports", cycle);

    // Fill the shadow table while the ports read at random
    databit_reads_on = 1'b1;
    for (int p = 0; p < NumPrns; p++) write_databit_entry(p);
    axil_write(16'h1854, 32'h003F_07FF);
    read_expect(16'h1854, 32'h0020_07FF, "bit count above 32 written as 32");
    axil_write(16'h1864, 32'h0021_0000, 4'h4);
    read_expect(16'h1864, {10'b0, 6'd32, m_dshadow[6][1][15:0]}, "strobed bit count written as 32");
    axil_read(16'h014, d);
    expect_eq("search bank dirty after data-bit writes", d[2], 1);
    for (int p = 0; p < NumPrns; p++) begin
      for (int w = 0; w < 3; w++) begin
        axil_read(16'h1800 + 16'(16 * p + 4 * w), d);
        axil_read(16'h1C00 + 16'(16 * p + 4 * w), d);
      end
    end
    axil_read(16'h180C, d);
    expect_eq("data-bit +0xC SLVERR", last_read_resp, 2'b10);
    axil_write(16'h1C04, 32'hFFFF_FFFF);
    expect_eq("active data-bit write ignored with OKAY", last_write_resp, 2'b00);
    databit_reads_on = 1'b0;
    @(negedge clk);
    databit_read <= 1'b0;
    assist_read  <= 1'b0;

    // Commit, start a command and read PRN 8 in the clock after the take
    axil_write(16'h008, 32'h0600);
    read_status_expect({16'(m_sagen), 16'h0001}, "data bits pending");
    held = m_dactive[7];
    databit_port_read(7);
    search_active <= 1'b1;
    start_command(x);
    databit_port_read(7);
    wait_cycles(3);
    expect_eq("read after the take sees the new entry", m_dport == databit_from_words(m_dshadow[7]),
              1);
    expect_eq("entry changed at the take", databit_from_words(held) != m_dport, 1);
    for (int p = 0; p < NumPrns; p++) begin
      for (int w = 0; w < 3; w++) axil_read(16'h1C00 + 16'(16 * p + 4 * w), d);
    end

    // Back-to-back reads of every entry on both ports, entry two clocks after each read
    for (int p = 0; p < 2 * NumPrns; p++) begin
      @(negedge clk);
      databit_read <= p % 2 == 0;
      assist_read  <= p % 2 == 1;
      databit_prn  <= PrnW'(NumPrns - 1 - p / 2);
      assist_prn   <= PrnW'(p / 2);
    end
    @(negedge clk);
    databit_read <= 1'b0;
    assist_read  <= 1'b0;
    wait_cycles(3);

    // A write and commit during the command stay out of the active table
    held = m_dactive[3];
    databit_reads_on = 1'b1;
    write_databit_entry(3);
    axil_write(16'h008, 32'h0601);
    databit_reads_on = 1'b0;
    @(negedge clk);
    databit_read <= 1'b0;
    assist_read  <= 1'b0;
    databit_port_read(3);
    wait_cycles(3);
    expect_eq("entry unchanged during the command", m_dport == databit_from_words(held), 1);
    read_expect(16'h1C04 + 16'(16 * 3), held[1],
                "active data-bit word unchanged during the command");

    // A commit in the clock of the next take stays pending
    write_databit_entry(9);
    takes_before = commit_take_coincidences;
    wait_cycles(CopyBound + BankBusyBound);
    fork
      axil_write(16'h008, 32'h0602);
      begin
        @(aw_accepted);
        start_command(x);
      end
    join
    expect_eq("commit and take met in one clock", commit_take_coincidences, takes_before + 1);
    databit_port_read(3);
    wait_cycles(3);
    expect_eq("entry after the next take", databit_from_words(m_dshadow[3]) == m_dport, 1);
    read_status_expect({16'h0601, 16'h0003}, "later commit pending beside the take");
    held = m_dactive[9];
    databit_port_read(9);
    start_command(x);
    search_active <= 1'b0;
    databit_port_read(9);
    wait_cycles(3);
    expect_eq("entry 9 after the last take", m_dport == databit_from_words(m_dshadow[9]), 1);
    read_status_expect({16'h0602, 16'h0000}, "search generation after the last take");
    $display(
        "[%0d] scheduler ports: %0d data-bit table writes, %0d data-bit and %0d assistance reads checked",
        cycle, databit_writes, databit_port_reads, assist_port_reads);
    $display("[%0d] active bank reads checked so far: %0d", cycle, active_reads);
  endtask

  task automatic test_result_ring();
    record_t recs[$];
    $display("[%0d] test: result ring, sequence numbers and full-ring drops", cycle);
    ring_setup(1, 32'h1000_0000, 2);
    for (int k = 0; k < 10; k++) begin
      recs.push_back(random_record(8'h01, k));
      offer_result(recs[k]);
    end
    // Four records fill the ring, four wait in the FIFO and two are dropped
    wait_reg(16'h450, 32'd4, "result PRODUCER at ring full");
    wait_cycles(50);
    read_expect(16'h450, 32'd4, "result PRODUCER holds while full");
    read_expect(16'h45C, 32'd2, "result DROPPED");
    read_expect(16'h460, 32'd10, "result SEQUENCE");
    for (int k = 0; k < 4; k++) begin
      expect_eq($sformatf("result record %0d", k), mem_record(32'h1000_0000 + 32'(64 * k)
                ) == with_seq(recs[k], k), 1);
    end
    axil_write(16'h454, 32'd4);
    wait_reg(16'h450, 32'd8, "result PRODUCER after consume");
    for (int k = 4; k < 8; k++) begin
      expect_eq($sformatf("result record %0d", k), mem_record(32'h1000_0000 + 32'(64 * (k % 4))
                ) == with_seq(recs[k], k), 1);
    end
    axil_write(16'h454, 32'd8);
    recs.push_back(random_record(8'h01, 10));
    offer_result(recs[10]);
    wait_reg(16'h450, 32'd9, "result PRODUCER after the gap");
    expect_eq("record after the gap has sequence 10", mem_record(32'h1000_0000) == with_seq(
              recs[10], 10), 1);
    begin
      logic [31:0] d;
      axil_read(16'h018, d);
      expect_eq("result progress interrupt", d[0], 1);
    end
  endtask

  task automatic test_dump_ring_error();
    record_t recs  [$];
    record_t after;
    $display("[%0d] test: dump ring error stop and restart", cycle);
    ring_setup(3, 32'h3000_0000, 3);
    ring_setup(1, 32'h1000_0000, 2);
    axil_write(16'h454, 32'd9);
    u_mem.b_errors[3] = 1;
    for (int k = 0; k < 6; k++) begin
      recs.push_back(random_record(8'h03, 100 + k));
      offer_dump(recs[k]);
    end
    wait_reg(16'h4D8, 32'h0000_0005, "dump STATUS stopped with SLVERR");
    read_expect(16'h4D0, 32'd0, "dump PRODUCER stays");
    // The result ring keeps working while the dump ring is stopped
    after = random_record(8'h01, 11);
    offer_result(after);
    wait_reg(16'h450, 32'd10, "result ring runs beside a stopped ring");
    expect_eq("result record beside the stop", mem_record(32'h1000_0000 + 64) == with_seq(after, 11
              ), 1);
    read_expect(16'h4DC, 32'd2, "dump DROPPED while stopped");
    begin
      logic [31:0] d;
      axil_read(16'h018, d);
      expect_eq("ring error interrupt", d[5], 1);
    end
    axil_write(16'h4CC, 32'h3);
    read_expect(16'h4D8, 32'h0, "dump STATUS after restart");
    read_expect(16'h4DC, 32'd6, "dump DROPPED counts the flushed records");
    read_expect(16'h4E0, 32'd6, "dump SEQUENCE");
    after = random_record(8'h03, 200);
    offer_dump(after);
    wait_reg(16'h4D0, 32'd1, "dump PRODUCER after restart");
    expect_eq("dump record after restart", mem_record(32'h3000_0000) == with_seq(after, 6), 1);
  endtask

  task automatic test_dump_drops();
    record_t recs[$];
    record_t softbit;
    logic [31:0] d;
    int seq;
    logic [31:0] producer;
    logic [31:0] slot;
    $display("[%0d] test: dump records dropped by the loop processor, soft-bit records", cycle);
    ring_setup(3, 32'h3100_0000, 4);
    axil_read(16'h4D0, producer);
    axil_write(16'h4D4, producer);
    slot = 32'h3100_0000 + 32'(64 * (producer % 16));
    axil_read(16'h4E0, d);
    seq = d;
    axil_read(16'h4DC, d);
    // A pulse on its own takes one number and counts one drop
    recs.push_back(random_record(8'h03, 400));
    offer_dump(recs[0]);
    @(negedge clk);
    dump_record_dropped <= 1'b1;
    @(negedge clk);
    dump_record_dropped <= 1'b0;
    // A pulse in the clock of a taken record numbers after it
    softbit = random_record(8'h04, 401);
    @(negedge clk);
    wait (dump_record_ready);
    dump_record <= dump_record_t'(softbit);
    dump_record_valid <= 1'b1;
    dump_record_dropped <= 1'b1;
    @(sampled);
    expect_eq("soft-bit record taken in its first clock", s_dump, 1);
    @(negedge clk);
    dump_record_valid   <= 1'b0;
    dump_record_dropped <= 1'b0;
    recs.push_back(random_record(8'h03, 402));
    offer_dump(recs[1]);
    wait_reg(16'h4D0, producer + 32'd3, "dump PRODUCER after three records");
    expect_eq("dump record before the drop", mem_record(slot) == with_seq(recs[0], seq), 1);
    expect_eq("soft-bit record unchanged apart from its sequence", mem_record(slot + 32'h40
              ) == with_seq(softbit, seq + 2), 1);
    expect_eq("dump record after two drops", mem_record(slot + 32'h80) == with_seq(recs[1], seq + 4
              ), 1);
    read_expect(16'h4E0, 32'(seq + 5), "dump SEQUENCE counts the dropped records");
    read_expect(16'h4DC, d + 32'd2, "dump DROPPED counts the loop processor drops");
    // A disabled ring neither numbers nor counts a drop
    axil_write(16'h4CC, 32'h0);
    @(negedge clk);
    dump_record_dropped <= 1'b1;
    @(negedge clk);
    dump_record_dropped <= 1'b0;
    read_expect(16'h4E0, 32'(seq + 5), "disabled dump ring keeps its SEQUENCE");
    read_expect(16'h4DC, d + 32'd2, "disabled dump ring keeps its DROPPED");
  endtask

  // An error on a later burst while earlier ones are in flight
  task automatic test_ring_error_in_flight();
    record_t recs[$];
    logic [31:0] producer;
    logic [31:0] dropped;
    logic [31:0] seq;
    $display("[%0d] test: result ring error behind bursts in flight", cycle);
    ring_setup(1, 32'h1200_0000, 6);
    axil_read(16'h450, producer);
    axil_write(16'h454, producer);
    axil_read(16'h45C, dropped);
    axil_read(16'h460, seq);
    u_mem.min_latency = 30;
    u_mem.max_latency = 30;
    u_mem.b_error_skip[1] = 2;
    u_mem.b_errors[1] = 1;
    for (int k = 0; k < 4; k++) begin
      recs.push_back(random_record(8'h01, 600 + k));
      offer_result(recs[k]);
    end
    wait_reg(16'h458, 32'h0000_0005, "result ring stopped on the third record");
    wait_cycles(100);
    read_expect(16'h450, producer + 32'd2, "PRODUCER after the two records before the error");
    for (int k = 0; k < 2; k++) begin
      expect_eq($sformatf("result record %0d before the error", k), mem_record(
                32'h1200_0000 + 32'(64 * ((producer + k) % 64))) == with_seq(recs[k], seq + k), 1);
    end
    axil_write(16'h44C, 32'h3);
    read_expect(16'h45C, dropped + 32'd2, "the failed and the discarded record are dropped");
    u_mem.min_latency = 1;
    u_mem.max_latency = 12;
    recs.push_back(random_record(8'h01, 604));
    offer_result(recs[4]);
    wait_reg(16'h450, producer + 32'd3, "PRODUCER after restart");
    expect_eq("record after restart fills the failed index", mem_record(
              32'h1200_0000 + 32'(64 * ((producer + 2) % 64))) == with_seq(recs[4], seq + 4), 1);
  endtask

  // Sustained result-ring record rate at a fixed memory response latency
  real ring_rate[int];

  task automatic measure_ring_rate(int latency, int ready, output real rate);
    int done_base;
    longint t_first;
    longint t_last;
    logic [31:0] producer;
    u_mem.min_latency   = latency;
    u_mem.max_latency   = latency;
    u_mem.ready_percent = ready;
    ring_setup(1, 32'h1300_0000, 8);
    axil_read(16'h450, producer);
    axil_write(16'h454, producer);
    done_base = u_mem.writes_done[1];
    fork
      for (int k = 0; k < 48; k++) offer_result(random_record(8'h01, 700 + k));
      begin
        wait (u_mem.writes_done[1] == done_base + 8);
        t_first = cycle;
        wait (u_mem.writes_done[1] == done_base + 40);
        t_last = cycle;
      end
    join
    rate = 32.0 / real'(t_last - t_first);
    wait_reg(16'h450, producer + 32'd48, "PRODUCER after the rate run");
    $display(
        "[%0d] result ring at memory latency %0d clocks and %0d%% ready: %0.4f records per clock",
        cycle, latency, ready, rate);
    u_mem.min_latency   = 1;
    u_mem.max_latency   = 12;
    u_mem.ready_percent = 70;
  endtask

  task automatic test_ring_rate();
    real rate;
    $display("[%0d] test: sustained output ring record rate", cycle);
    foreach (RateLatency[i]) begin
      measure_ring_rate(RateLatency[i], 100, rate);
      expect_eq($sformatf("record rate at latency %0d meets the stated figure", RateLatency[i]),
                rate >= stated_rate(RateLatency[i]), 1);
    end
    measure_ring_rate(200, 70, rate);
    expect_eq("record rate at latency 200 and 70% ready meets the stated figure",
              rate >= 0.7 * stated_rate(200), 1);
  endtask

  function automatic meas_entry_t random_entry(int c, logic active, int epoch,
                                               logic [47:0] sample_count);
    meas_entry_t e;
    e.active = active;
    e.channel = ChanW'(c);
    e.prn = PrnW'($urandom());
    e.generation = GenW'($urandom());
    e.assignment = AssignW'($urandom());
    e.epoch_number = 32'(epoch);
    e.sample_count = sample_count;
    e.code_chip = ChipW'($urandom_range(0, 1022));
    e.code_frac_1024 = 10'($urandom());
    e.code_epochs = $urandom();
    e.carrier_phase_1024 = {10'($urandom()), 32'($urandom())};
    e.carrier_freq = $urandom();
    e.code_rate = $urandom();
    return e;
  endfunction

  function automatic record_t meas_expected(meas_entry_t e, chan_status_t s, int seq);
    meas_record_t r = '0;
    r.header.seq_number = 32'(seq);
    r.header.generation = e.generation;
    r.header.record_type = RecordMeasurement;
    r.epoch_number = e.epoch_number;
    r.channel = {3'b0, e.channel};
    r.prn = {3'b0, e.prn};
    r.assignment = e.assignment;
    r.mode = s.mode;
    r.pll_lock = s.pll_lock;
    r.fll_lock = s.fll_lock;
    r.sample_count = e.sample_count;
    r.code_phase_1024 = 20'(e.code_chip) * 20'd1024 + 20'(e.code_frac_1024);
    r.code_epochs = e.code_epochs;
    r.carrier_phase_1024 = {{22{e.carrier_phase_1024[41]}}, e.carrier_phase_1024};
    r.carrier_freq = e.carrier_freq;
    r.code_rate = e.code_rate;
    r.cn0 = s.cn0;
    return record_t'(r);
  endfunction

  record_t meas_queue[$];
  int meas_seq = 0;

  task automatic drive_epoch(int epoch, int gap, bit record);
    meas_entry_t entries[NumChannels];
    // Every channel latches on the same sample
    logic [47:0] epoch_sample = {16'($urandom()), 32'($urandom())};
    for (int c = 0; c < NumChannels; c++) begin
      entries[c] = random_entry(c, $urandom_range(0, 2) != 0, epoch, epoch_sample);
      chan_status[c] = '{
          mode: track_mode_e'($urandom()),
          pll_lock: 1'($urandom()),
          fll_lock: 1'($urandom()),
          cn0: 16'($urandom()),
          bit_sync: 1'($urandom()),
          bit_edge_ms: 5'($urandom_range(0, 19))
      };
    end
    for (int k = 0; k < SlotsPerLane; k++) begin
      @(negedge clk);
      for (int l = 0; l < NumLanes; l++) begin
        meas_valid[l] <= 1'b1;
        meas_entry[l] <= entries[l*SlotsPerLane+k];
      end
    end
    @(negedge clk);
    meas_valid <= '0;
    if (record) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (entries[c].active) begin
          meas_queue.push_back(meas_expected(entries[c], chan_status[c], meas_seq));
          meas_seq++;
        end
      end
    end
    repeat (gap) @(negedge clk);
  endtask

  task automatic test_meas_ring();
    int expected;
    $display("[%0d] test: measurement records and a dropped epoch", cycle);
    ring_setup(2, 32'h2000_0000, 6);
    drive_epoch(1000, 2000, 1'b1);
    drive_epoch(1001, 0, 1'b1);
    drive_epoch(1002, 3000, 1'b0);
    drive_epoch(1003, 0, 1'b1);
    expected = meas_queue.size();
    wait_reg(16'h490, 32'(expected), "measurement PRODUCER");
    read_expect(16'h4A4, 32'd1, "EPOCHS_DROPPED");
    read_expect(16'h49C, 32'd0, "measurement DROPPED");
    read_expect(16'h4A0, 32'(expected), "measurement SEQUENCE");
    foreach (meas_queue[k]) begin
      record_t got = mem_record(32'h2000_0000 + 32'(64 * k));
      if (got != meas_queue[k]) begin
        fail($sformatf("measurement record %0d:\n got  %h\n want %h", k, got, meas_queue[k]));
      end
      checks++;
    end
  endtask

  task automatic put_command(int slot, record_t cmd);
    for (int b = 0; b < 8; b++)
      u_mem.write_word(32'h4000_0000 + 32'(64 * slot + 8 * b), cmd[64*b+:64]);
  endtask

  task automatic take_command(record_t want, string what);
    repeat ($urandom_range(0, 20)) @(negedge clk);
    cmd_ready = 1'b1;
    do @(sampled); while (!s_cmd);
    if (s_command != command_t'(want)) begin
      fail($sformatf("%s:\n got  %h\n want %h", what, s_command, want));
    end
    checks++;
    @(negedge clk);
    cmd_ready = 1'b0;
  endtask

  task automatic test_command_ring();
    record_t cmds[$];
    logic [31:0] d;
    $display("[%0d] test: command ring reads", cycle);
    for (int k = 0; k < 10; k++) cmds.push_back(random_record(8'h00, 300 + k));
    for (int k = 0; k < 6; k++) put_command(k, cmds[k]);
    ring_setup(0, 32'h4000_0000, 3);
    expect_eq("no command while PRODUCER equals CONSUMER", cmd_valid, 0);
    axil_write(16'h410, 32'd6);
    for (int k = 0; k < 6; k++) take_command(cmds[k], $sformatf("command %0d", k));
    read_expect(16'h414, 32'd6, "command CONSUMER");
    // Wrap round the end of the ring
    for (int k = 6; k < 10; k++) put_command(k % 8, cmds[k]);
    axil_write(16'h410, 32'd10);
    for (int k = 6; k < 10; k++) take_command(cmds[k], $sformatf("command %0d", k));
    read_expect(16'h414, 32'd10, "command CONSUMER after the wrap");
    axil_read(16'h018, d);
    expect_eq("command consumed interrupt", d[3], 1);
    // A read error stops the ring and a restart resumes it
    cmds.push_back(random_record(8'h00, 310));
    put_command(2, cmds[10]);
    u_mem.r_errors[0] = 1;
    axil_write(16'h410, 32'd11);
    wait_reg(16'h418, 32'h0000_0005, "command STATUS stopped");
    read_expect(16'h414, 32'd10, "command CONSUMER holds after the error");
    expect_eq("no command given on an error", cmd_valid, 0);
    axil_write(16'h40C, 32'h3);
    take_command(cmds[10], "command after restart");
    read_expect(16'h414, 32'd11, "command CONSUMER after restart");
  endtask

  // Finish commands as the scheduler does, one CMD_DONE pulse each
  task automatic finish_commands(int count);
    for (int k = 0; k < count; k++) begin
      @(negedge clk);
      cmd_done <= 1'b1;
      @(negedge clk);
      cmd_done <= 1'b0;
    end
  endtask

  // The result the host interface writes for a capture-out above 4 GB
  function automatic record_t refusal_record(record_t command, int seq);
    result_record_t r;
    command_t c;
    c = command_t'(command);
    r = '0;
    r.header.seq_number = 32'(seq);
    r.header.generation = m_sagen;
    r.header.record_type = RecordResult;
    r.header.flags = ResultMalformed;
    r.command_id = c.command_id;
    r.last_of_command = 1'b1;
    return record_t'(r);
  endfunction

  // Check that nothing is given or written while earlier commands run
  task automatic expect_refusal_waits(logic [31:0] producer, logic [31:0] consumer, string what);
    wait_cycles(300);
    expect_eq({what, ": no command given"}, cmd_valid, 0);
    read_expect(16'h450, producer, {what, ": result PRODUCER"});
    read_expect(16'h414, consumer, {what, ": command CONSUMER"});
  endtask

  task automatic expect_refusal(record_t command, logic [31:0] producer, int seq,
                                logic [31:0] consumer, string what);
    wait_reg(16'h450, producer + 1, {what, ": result PRODUCER after the refusal"});
    m_refusal_event = 1'b1;
    expect_eq({what, ": refusal record"}, mem_record(32'h1800_0000 + 32'(64 * (producer % 8))
              ) == refusal_record(command, seq), 1);
    read_expect(16'h414, consumer, {what, ": command CONSUMER after the refusal"});
  endtask

  // A capture-out with any of address bits [63:32] set gets a result of status
  // 1 from the host interface once every earlier command has finished, and is
  // never given to the scheduler. Other opcodes ignore word 4.
  task automatic test_command_refusal();
    record_t cmds[5];
    logic [31:0] high[5] = '{32'h0000_0001, 32'h0, 32'h8000_0000, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
    logic [7:0] opcode[5] = '{8'h03, 8'h03, 8'h03, 8'h01, 8'h03};
    logic [31:0] producer;
    logic [31:0] seq;
    logic [31:0] d;
    $display("[%0d] test: capture-out above 4 GB refused in command order", cycle);
    ring_setup(1, 32'h1800_0000, 3);
    axil_read(16'h450, producer);
    axil_write(16'h454, producer);
    axil_read(16'h460, seq);
    for (int k = 0; k < 5; k++) begin
      cmds[k] = random_record(opcode[k], 320 + k);
      cmds[k][4*64+32+:32] = high[k];
      put_command(3 + k, cmds[k]);
    end
    axil_write(16'h018, 32'h0010);
    axil_write(16'h410, 32'd16);

    // Eleven commands given earlier have not finished
    expect_refusal_waits(producer, 32'd11, "refusal behind eleven commands");
    finish_commands(10);
    expect_refusal_waits(producer, 32'd11, "refusal behind one command");
    axil_read(16'h018, d);
    expect_eq("CMD_DONE from the finished commands", d[4], 1);
    axil_write(16'h018, 32'h0010);
    finish_commands(1);
    expect_refusal(cmds[0], producer, seq, 32'd12, "first refusal");
    axil_read(16'h018, d);
    expect_eq("CMD_DONE from the refusal", d[4], 1);
    axil_write(16'h018, 32'h0010);

    // The next capture-out is given, and the refusal behind it waits for it
    take_command(cmds[1], "capture-out with address bits [63:32] zero");
    expect_refusal_waits(producer + 1, 32'd13, "refusal behind a capture-out");
    finish_commands(1);
    expect_refusal(cmds[2], producer + 1, seq + 1, 32'd14, "second refusal");

    // A search ignores word 4
    take_command(cmds[3], "search with address bits [63:32] set");
    expect_refusal_waits(producer + 2, 32'd15, "refusal behind a search");
    finish_commands(1);
    expect_refusal(cmds[4], producer + 2, seq + 2, 32'd16, "third refusal");
    read_expect(16'h460, seq + 3, "result SEQUENCE after three refusals");
    wait_cycles(100);
    expect_eq("no command given after the last refusal", cmd_valid, 0);
  endtask

  task automatic run_capout(logic [1:0] region, int offset, int words, logic [31:0] addr,
                            bit want_error);
    bit got_done = 0;
    bit got_error = 0;
    @(negedge clk);
    capout_region <= region;
    capout_word_offset <= WordAddrW'(offset);
    capout_words <= (WordAddrW + 1)'(words);
    capout_address <= {32'h0, addr};
    capout_valid <= 1'b1;
    do @(sampled); while (!s_capout);
    @(negedge clk);
    capout_valid <= 1'b0;
    for (int k = 0; k < 20000 && !got_done; k++) begin
      @(sampled);
      if (s_capout_done) begin
        got_done  = 1;
        got_error = s_capout_error;
      end
    end
    expect_eq("capture-out done", got_done, 1);
    expect_eq("capture-out error flag", got_error, want_error);
    if (!want_error) begin
      for (int k = 0; k < words; k++) begin
        expect_eq($sformatf("capture-out word %0d", k), u_mem.read_word(addr + 32'(8 * k)),
                  dma_word(region, offset + k));
      end
    end
  endtask

  // Abort a long stream after a number of clocks and check the bound
  int capout_abort_worst = 0;

  task automatic run_capout_abort(int words, int abort_after, logic [31:0] addr);
    int start_aw;
    int clocks;
    bit got_done = 0;
    int aw_after = 0;
    @(negedge clk);
    capout_region <= 2'd1;
    capout_word_offset <= WordAddrW'(3);
    capout_words <= (WordAddrW + 1)'(words);
    capout_address <= {32'h0, addr};
    capout_valid <= 1'b1;
    do @(sampled); while (!s_capout);
    @(negedge clk);
    capout_valid <= 1'b0;
    repeat (abort_after) @(negedge clk);
    capout_abort <= 1'b1;
    @(negedge clk);
    capout_abort <= 1'b0;
    clocks = 0;
    while (!got_done && clocks < 20000) begin
      @(sampled);
      clocks++;
      if (m_awvalid && m_awready && clocks > 1) aw_after++;
      if (s_capout_done) got_done = 1;
    end
    expect_eq("capture-out done after an abort", got_done, 1);
    expect_eq("no burst starts after the abort", aw_after <= 1, 1);
    if (clocks > capout_abort_worst) capout_abort_worst = clocks;
    $display("[%0d] capture-out abort after %0d clocks of %0d words: done %0d clocks later", cycle,
             abort_after, words, clocks);
    // Every word written before the abort is the stream's own word
    for (int k = 0; k < words; k++) begin
      logic [63:0] got = u_mem.read_word(addr + 32'(8 * k));
      if (got != 64'h0 && got != dma_word(2'd1, 3 + k)) begin
        fail($sformatf("capture-out word %0d after an abort: %h", k, got));
      end
    end
    checks++;
  endtask

  task automatic test_capture_out_abort();
    $display("[%0d] test: capture-out abort", cycle);
    u_mem.max_latency   = 200;
    u_mem.ready_percent = 30;
    run_capout_abort(16000, 40, 32'h5800_0000);
    run_capout_abort(16384, 600, 32'h5900_0000);
    run_capout_abort(300, 0, 32'h5A00_0000);
    u_mem.max_latency   = 12;
    u_mem.ready_percent = 70;
    // An abort without a stream has no effect
    @(negedge clk);
    capout_abort <= 1'b1;
    @(negedge clk);
    capout_abort <= 1'b0;
    run_capout(2'd3, 9, 33, 32'h5B00_0000, 1'b0);
    $display(
        "[%0d] capture-out abort: worst %0d clocks from abort to done (memory latency up to 200)",
        cycle, capout_abort_worst);
    expect_eq("capture-out abort within 8,192 clocks", capout_abort_worst <= 8192, 1);
  endtask

  task automatic test_capture_out();
    $display("[%0d] test: capture-out stream", cycle);
    run_capout(2'd1, 100, 70, 32'h5000_0FC0, 1'b0);
    run_capout(2'd3, 0, 1, 32'h5001_0008, 1'b0);
    run_capout(2'd0, 0, 0, 32'h5002_0000, 1'b0);
    u_mem.b_errors[4] = 1;
    run_capout(2'd2, 5, 40, 32'h5003_0000, 1'b1);
  endtask

  task automatic test_reset_in_dma();
    logic [31:0] d;
    record_t r;
    bit ready_seen;
    $display("[%0d] test: reset in mid-DMA and an access in the first clock after it", cycle);
    u_mem.max_latency = 40;
    @(negedge clk);
    capout_region <= 2'd1;
    capout_word_offset <= '0;
    capout_words <= (WordAddrW + 1)'(300);
    capout_address <= 64'h6000_0000;
    capout_valid <= 1'b1;
    do @(sampled); while (!s_capout);
    @(negedge clk);
    capout_valid <= 1'b0;
    begin
      int base = u_mem.writes_done[4];
      do @(posedge clk); while (u_mem.writes_done[4] < base + 3);
    end
    @(negedge clk);
    rst_n <= 1'b0;
    mem_drop_partial <= 1'b1;
    monitor_on = 1'b0;
    @(negedge clk);
    mem_drop_partial <= 1'b0;
    ready_seen = 0;
    for (int k = 0; k < 5; k++) begin
      @(sampled);
      if (s_any_ready) ready_seen = 1;
    end
    expect_eq("nothing accepted or offered in reset", ready_seen, 0);
    expect_eq("stale responses remain after reset", u_mem.b_queue.size() > 0, 1);
    // Release reset with an access already presented
    @(negedge clk);
    rst_n <= 1'b1;
    monitor_on = 1'b1;
    awaddr  <= 16'h104;
    awvalid <= 1'b1;
    wdata   <= 32'h1357_9BDF;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    @(sampled);
    expect_eq("no ready in the first clock after reset", s_awready || s_wready, 0);
    do @(sampled); while (!(s_aw && s_w));
    @(negedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(sampled); while (!s_b);
    @(negedge clk);
    bready <= 1'b0;
    read_expect(16'h104, 32'h1357_9BDF, "write from the first clock after reset");
    read_expect(16'h400 + 16'(64 * 1) + 16'h0C, 32'h0, "rings disabled after reset");
    wait_cycles(100);
    expect_eq("stale responses drained", u_mem.b_queue.size(), 0);
    u_mem.max_latency = 12;
    // Let a writer other than the first go first after reset, with the result ring idle
    ring_setup(3, 32'h3100_0000, 3);
    r = random_record(8'h03, 400);
    offer_dump(r);
    wait_reg(16'h4D0, 32'd1, "dump ring as the first writer after reset");
    expect_eq("dump record as the first write after reset", mem_record(32'h3100_0000) == with_seq(
              r, 0), 1);
    // The manager works after reset
    ring_setup(1, 32'h1100_0000, 4);
    r = random_record(8'h01, 500);
    offer_result(r);
    wait_reg(16'h450, 32'd1, "result ring after reset");
    expect_eq("record after reset", mem_record(32'h1100_0000) == with_seq(r, 0), 1);
    run_capout(2'd2, 7, 20, 32'h6100_0000, 1'b0);
  endtask

  task automatic test_events();
    logic [31:0] d;
    $display("[%0d] test: interrupts, lock loss and performance counters", cycle);
    check_irq_pin = 1'b1;
    axil_write(16'h018, 32'h3FFF);
    axil_write(16'h01C, 32'h3FD0);
    for (int k = 0; k < 300; k++) begin
      @(negedge clk);
      fft_busy <= $urandom_range(0, 1);
      search_active <= $urandom_range(0, 3) == 0;
      cmd_done <= $urandom_range(0, 40) == 0;
      abort_done <= $urandom_range(0, 40) == 0;
      epoch_event <= $urandom_range(0, 40) == 0;
      time_mark_event <= $urandom_range(0, 40) == 0;
      pps_event <= $urandom_range(0, 40) == 0;
      capture_done <= ($urandom_range(0, 40) == 0) ? 4'($urandom()) : 4'h0;
      capture_refused <= ($urandom_range(0, 40) == 0) ? 4'($urandom()) : 4'h0;
      lock_lost <= ($urandom_range(0, 40) == 0) ? 24'(1 << $urandom_range(0, 23)) : 24'h0;
      if (k % 25 == 0) begin
        fork
          axil_read(16'h030, d);
        join_none
      end
    end
    @(negedge clk);
    {cmd_done, abort_done, epoch_event, time_mark_event, pps_event} <= '0;
    capture_done <= '0;
    capture_refused <= '0;
    lock_lost <= '0;
    wait_cycles(20);
    axil_read(16'h018, d);
    axil_read(16'h020, d);
    axil_read(16'h030, d);
    axil_read(16'h034, d);
    axil_write(16'h02C, 32'h1);
    axil_read(16'h030, d);
    axil_write(16'h020, 32'hFF_FFFF);
    axil_write(16'h018, 32'h3FFF);
    wait_cycles(4);
    expect_eq("irq low after clearing", irq, 0);
    check_irq_pin = 1'b0;
    fft_busy <= 1'b0;
    search_active <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    $display("tb_host_if: start");
    model_reset();
    do_reset(5);
    monitor_on = 1'b1;
    wait_cycles(2);
    test_reset_values();
    test_registers();
    test_commits();
    test_refusal();
    test_handoff();
    test_window_sweep();
    test_replace();
    test_copy();
    test_handoff_at_take();
    test_handoff_burst();
    test_pool_commit_all();
    test_search();
    test_databits();
    test_reads_at_most();
    test_notch_bank();
    test_result_ring();
    test_dump_ring_error();
    test_dump_drops();
    test_ring_error_in_flight();
    test_ring_rate();
    test_meas_ring();
    test_command_ring();
    test_command_refusal();
    test_capture_out();
    test_capture_out_abort();
    test_reset_in_dma();
    test_bank_access_after_reset();
    test_events();
    wait_cycles(10);
    expect_eq("memory protocol errors", u_mem.protocol_errors, 0);
    $display(
        "tb_host_if: %0d checks, %0d errors, %0d takes, %0d commit-take meetings, %0d refusals",
        checks, errors, applies, commit_apply_coincidences, commit_refusals);
    $display("tb_host_if: %0d handoffs, %0d replaced banks, %0d loop processor reads", handoffs,
             replacements, active_reads);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    wait (cycle >= WatchdogCycles);
    $display("TEST FAILED: watchdog at cycle %0d (aw %b/%b w %b/%b b %b/%b ar %b/%b r %b/%b)",
             cycle, awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid,
             rready);
    $finish;
  end

endmodule
