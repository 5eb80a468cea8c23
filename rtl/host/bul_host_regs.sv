// Host control and status registers

`include "bul_assert.svh"

module bul_host_regs
  import bul_pkg::*;
#(
    parameter int unsigned NumRings = 4,
    parameter int unsigned NumIrqs  = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 reg_wr_i,
    input  logic [AxilAddrW-1:0] reg_wr_addr_i,
    input  logic [AxilDataW-1:0] reg_wr_data_i,
    input  logic [          3:0] reg_wr_strb_i,
    output logic                 wr_hit_o,
    input  logic                 reg_rd_i,
    input  logic [AxilAddrW-1:0] hit_addr_i,
    input  logic [AxilAddrW-1:0] reg_rd_addr_i,
    output logic [AxilDataW-1:0] rd_data_o,
    output logic                 rd_hit_o,

    output dfe_cfg_t     dfe_cfg_o,
    // The notch status is read in the notch bank
    /* verilator lint_off UNUSEDSIGNAL */
    input  dfe_status_t  dfe_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output time_cfg_t    time_cfg_o,
    output logic         meas_request_o,
    input  time_status_t time_status_i,

    output region_cfg_t    [NumRegions-1:0] region_cfg_o,
    output logic                            region_cmd_valid_o,
    output logic           [   RegionW-1:0] region_cmd_region_o,
    output region_cmd_e                     region_cmd_o,
    input  region_status_t [NumRegions-1:0] region_status_i,

    input  chan_status_t [NumChannels-1:0] chan_status_i,
    input  logic         [NumChannels-1:0] lock_lost_i,
    input  logic         [    NumIrqs-1:0] irq_set_i,
    input  logic                           fft_busy_i,
    input  logic                           search_active_i,
    output logic                           abort_o,
    output logic                           irq_o,

    output logic [NumRings-1:0][AxiAddrW-1:0] ring_base_o,
    output logic [NumRings-1:0][         4:0] ring_size_log2_o,
    output logic [NumRings-1:0]               ring_enable_o,
    output logic [NumRings-1:0]               ring_restart_o,
    output logic [NumRings-1:0][        31:0] ring_host_index_o,
    input  logic [NumRings-1:0][        31:0] ring_block_index_i,
    input  logic [NumRings-1:0]               ring_stopped_i,
    input  logic [NumRings-1:0][         1:0] ring_resp_i,
    input  logic [NumRings-1:0][        31:0] ring_dropped_i,
    input  logic [NumRings-1:0][        31:0] ring_sequence_i,
    input  logic [        31:0]               epochs_dropped_i
);

  localparam logic [31:0] IdValue = 32'h4255_4C47;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam int unsigned MeasRing = 2;

  // Global
  localparam logic [AxilAddrW-1:0] AddrId = 16'h0000;
  localparam logic [AxilAddrW-1:0] AddrVersion = 16'h0004;
  localparam logic [AxilAddrW-1:0] AddrIrqStatus = 16'h0018;
  localparam logic [AxilAddrW-1:0] AddrIrqEnable = 16'h001C;
  localparam logic [AxilAddrW-1:0] AddrLockLost = 16'h0020;
  localparam logic [AxilAddrW-1:0] AddrAbort = 16'h0024;
  localparam logic [AxilAddrW-1:0] AddrMeasRequest = 16'h0028;
  localparam logic [AxilAddrW-1:0] AddrPerfControl = 16'h002C;
  localparam logic [AxilAddrW-1:0] AddrPerfFftBusy = 16'h0030;
  localparam logic [AxilAddrW-1:0] AddrPerfSearchActive = 16'h0034;

  // DFE
  localparam logic [AxilAddrW-1:0] AddrDfeControl = 16'h0100;
  localparam logic [AxilAddrW-1:0] AddrIfFreq = 16'h0104;
  localparam logic [AxilAddrW-1:0] AddrBlankerThreshold = 16'h0108;
  localparam logic [AxilAddrW-1:0] AddrBlankerWindow = 16'h010C;
  localparam logic [AxilAddrW-1:0] AddrBlankerHold = 16'h0110;
  localparam logic [AxilAddrW-1:0] AddrBlankedCount = 16'h0114;
  localparam logic [AxilAddrW-1:0] AddrAgcWindow = 16'h0118;
  localparam logic [AxilAddrW-1:0] AddrAgcTarget = 16'h011C;
  localparam logic [AxilAddrW-1:0] AddrAgcLimits = 16'h0120;
  localparam logic [AxilAddrW-1:0] AddrAgcStatus = 16'h0124;
  localparam logic [31:0] DfeControlMask = 32'h003F_0F07;
  localparam logic [31:0] AgcLimitsMask = 32'h010F_3F3F;
  localparam logic [31:0] AgcLimitsReset = 32'h0000_3F00;

  // Time base
  localparam logic [AxilAddrW-1:0] AddrTbControl = 16'h0200;
  localparam logic [AxilAddrW-1:0] AddrEpochPeriod = 16'h0204;
  localparam logic [AxilAddrW-1:0] AddrPpsPeriod = 16'h0208;
  localparam logic [AxilAddrW-1:0] AddrPpsPhase = 16'h020C;
  localparam logic [AxilAddrW-1:0] AddrPpsWidth = 16'h0210;
  localparam logic [AxilAddrW-1:0] AddrSampleCountLo = 16'h0214;
  localparam logic [AxilAddrW-1:0] AddrSampleCountHi = 16'h0218;
  localparam logic [AxilAddrW-1:0] AddrMsCount = 16'h021C;
  localparam logic [AxilAddrW-1:0] AddrTimeMarkLo = 16'h0220;
  localparam logic [AxilAddrW-1:0] AddrTimeMarkHi = 16'h0224;
  localparam logic [AxilAddrW-1:0] AddrEpochNumber = 16'h0228;

  // Word offsets inside a region and a ring block
  localparam logic [2:0] RegionConfig = 3'd0;
  localparam logic [2:0] RegionStartMs = 3'd1;
  localparam logic [2:0] RegionCommand = 3'd2;
  localparam logic [2:0] RegionStatus = 3'd3;
  localparam logic [2:0] RegionTimeTag = 3'd4;
  localparam logic [2:0] RegionWrap = 3'd5;

  localparam logic [3:0] RingBaseLo = 4'd0;
  localparam logic [3:0] RingBaseHi = 4'd1;
  localparam logic [3:0] RingSizeLog2 = 4'd2;
  localparam logic [3:0] RingControl = 4'd3;
  localparam logic [3:0] RingProducer = 4'd4;
  localparam logic [3:0] RingConsumer = 4'd5;
  localparam logic [3:0] RingStatus = 4'd6;
  localparam logic [3:0] RingDropped = 4'd7;
  localparam logic [3:0] RingSequence = 4'd8;
  localparam logic [3:0] RingEpochsDropped = 4'd9;

  function automatic logic [31:0] strobe_merge(logic [31:0] old_data, logic [31:0] new_data,
                                               logic [3:0] strb);
    logic [31:0] data;
    for (int unsigned b = 0; b < 4; b++) begin
      data[8*b+:8] = strb[b] ? new_data[8*b+:8] : old_data[8*b+:8];
    end
    return data;
  endfunction

  // Region and ring address fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic region_block(logic [AxilAddrW-1:0] addr);
    return addr[15:7] == 9'h006 && addr[4:0] < 5'h18 && addr[1:0] == 2'b00;
  endfunction

  function automatic logic ring_block(logic [AxilAddrW-1:0] addr);
    return addr[15:8] == 8'h04 && addr[1:0] == 2'b00;
  endfunction

  function automatic logic agc_hist_block(logic [AxilAddrW-1:0] addr);
    return addr[15:5] == 11'h00A && addr[1:0] == 2'b00;
  endfunction

  function automatic logic status_block(logic [AxilAddrW-1:0] addr);
    return addr[15:9] == 7'h40 && addr[8:4] < 5'(NumChannels) && addr[3:0] == 4'h0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Register state
  logic        [           31:0]               dfe_control_q;
  logic        [           31:0]               if_freq_q;
  logic        [           15:0]               blanker_threshold_q;
  logic        [           15:0]               blanker_window_q;
  logic        [           15:0]               blanker_hold_q;
  logic        [  AgcCountW-1:0]               agc_window_q;
  logic        [           15:0]               agc_target_q;
  logic        [           31:0]               agc_limits_q;
  logic        [            2:0]               tb_control_q;
  logic        [           15:0]               epoch_period_q;
  logic        [           31:0]               pps_period_q;
  logic        [           31:0]               pps_phase_q;
  logic        [           31:0]               pps_width_q;
  logic        [           15:0]               sample_count_hi_q;
  region_cfg_t [ NumRegions-1:0]               region_cfg_q;
  logic                                        region_cmd_valid_q;
  logic        [    RegionW-1:0]               region_cmd_region_q;
  region_cmd_e                                 region_cmd_q;
  logic        [    NumIrqs-1:0]               irq_status_q;
  logic        [    NumIrqs-1:0]               irq_enable_q;
  logic                                        irq_q;
  logic        [NumChannels-1:0]               lock_lost_q;
  logic                                        abort_q;
  logic                                        meas_request_q;
  logic        [           31:0]               perf_fft_busy_q;
  logic        [           31:0]               perf_search_active_q;
  logic                                        fft_busy_q;
  logic                                        search_active_q;
  logic        [           31:0]               perf_fft_busy;
  logic        [           31:0]               perf_search_active;
  logic        [   NumRings-1:0][AxiAddrW-1:6] ring_base_lo_q;
  logic        [   NumRings-1:0][        31:0] ring_base_hi_q;
  logic        [   NumRings-1:0][         4:0] ring_size_log2_q;
  logic        [   NumRings-1:0]               ring_enable_q;
  logic        [   NumRings-1:0]               ring_restart_q;
  logic        [   NumRings-1:0][        31:0] ring_host_index_q;

  // Decode the write
  logic                                        wr_region;
  logic        [    RegionW-1:0]               wr_region_index;
  logic        [            2:0]               wr_region_word;
  logic                                        wr_ring;
  logic        [            1:0]               wr_ring_index;
  logic        [            3:0]               wr_ring_word;

  assign wr_region       = region_block(reg_wr_addr_i);
  assign wr_region_index = reg_wr_addr_i[6:5];
  assign wr_region_word  = reg_wr_addr_i[4:2];
  assign wr_ring         = ring_block(reg_wr_addr_i);
  assign wr_ring_index   = reg_wr_addr_i[7:6];
  assign wr_ring_word    = reg_wr_addr_i[5:2];

  // Write the direct registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_control_q       <= '0;
      if_freq_q           <= 32'h4000_0000;
      blanker_threshold_q <= '0;
      blanker_window_q    <= '0;
      blanker_hold_q      <= '0;
      agc_window_q        <= '0;
      agc_target_q        <= '0;
      agc_limits_q        <= AgcLimitsReset;
      tb_control_q        <= '0;
      epoch_period_q      <= 16'd1000;
      pps_period_q        <= 32'd16_368_000;
      pps_phase_q         <= '0;
      pps_width_q         <= 32'd16_368;
      irq_enable_q        <= '0;
      for (int unsigned r = 0; r < NumRegions; r++) begin
        region_cfg_q[r].first_segment <= SegmentW'(4 * r);
        region_cfg_q[r].num_segments  <= (SegmentW + 1)'(4);
        region_cfg_q[r].start_ms      <= '0;
      end
      ring_base_lo_q    <= '0;
      ring_base_hi_q    <= '0;
      ring_size_log2_q  <= '{default: 5'd4};
      ring_enable_q     <= '0;
      ring_host_index_q <= '0;
    end else if (reg_wr_i) begin
      case (reg_wr_addr_i)
        AddrIrqEnable:
        irq_enable_q <= NumIrqs'(strobe_merge(32'(irq_enable_q), reg_wr_data_i, reg_wr_strb_i));
        AddrDfeControl:
        dfe_control_q <= strobe_merge(dfe_control_q, reg_wr_data_i, reg_wr_strb_i) & DfeControlMask;
        AddrIfFreq: if_freq_q <= strobe_merge(if_freq_q, reg_wr_data_i, reg_wr_strb_i);
        AddrBlankerThreshold:
        blanker_threshold_q <= 16'(strobe_merge(
            32'(blanker_threshold_q), reg_wr_data_i, reg_wr_strb_i
        ));
        AddrBlankerWindow:
        blanker_window_q <= 16'(strobe_merge(32'(blanker_window_q), reg_wr_data_i, reg_wr_strb_i));
        AddrBlankerHold:
        blanker_hold_q <= 16'(strobe_merge(32'(blanker_hold_q), reg_wr_data_i, reg_wr_strb_i));
        AddrAgcWindow:
        agc_window_q <= AgcCountW'(strobe_merge(32'(agc_window_q), reg_wr_data_i, reg_wr_strb_i));
        AddrAgcTarget:
        agc_target_q <= 16'(strobe_merge(32'(agc_target_q), reg_wr_data_i, reg_wr_strb_i));
        AddrAgcLimits:
        agc_limits_q <= strobe_merge(agc_limits_q, reg_wr_data_i, reg_wr_strb_i) & AgcLimitsMask;
        AddrTbControl:
        tb_control_q <= 3'(strobe_merge(32'(tb_control_q), reg_wr_data_i, reg_wr_strb_i));
        AddrEpochPeriod:
        epoch_period_q <= 16'(strobe_merge(32'(epoch_period_q), reg_wr_data_i, reg_wr_strb_i));
        AddrPpsPeriod: pps_period_q <= strobe_merge(pps_period_q, reg_wr_data_i, reg_wr_strb_i);
        AddrPpsPhase: pps_phase_q <= strobe_merge(pps_phase_q, reg_wr_data_i, reg_wr_strb_i);
        AddrPpsWidth: pps_width_q <= strobe_merge(pps_width_q, reg_wr_data_i, reg_wr_strb_i);
        default: ;
      endcase

      if (wr_region && wr_region_word == RegionConfig) begin
        {region_cfg_q[wr_region_index].num_segments,
         region_cfg_q[wr_region_index].first_segment} <= 9'(strobe_merge(
            32'({
              region_cfg_q[wr_region_index].num_segments,
              region_cfg_q[wr_region_index].first_segment
            }),
            reg_wr_data_i,
            reg_wr_strb_i
        ));
      end
      if (wr_region && wr_region_word == RegionStartMs) begin
        region_cfg_q[wr_region_index].start_ms <=
            strobe_merge(region_cfg_q[wr_region_index].start_ms, reg_wr_data_i, reg_wr_strb_i);
      end

      if (wr_ring) begin
        case (wr_ring_word)
          RingBaseLo:
          ring_base_lo_q[wr_ring_index] <= strobe_merge(
              {ring_base_lo_q[wr_ring_index], 6'b0}, reg_wr_data_i, reg_wr_strb_i
          ) [31:6];
          RingBaseHi:
          ring_base_hi_q[wr_ring_index] <= strobe_merge(
              ring_base_hi_q[wr_ring_index], reg_wr_data_i, reg_wr_strb_i
          );
          RingSizeLog2:
          ring_size_log2_q[wr_ring_index] <= 5'(strobe_merge(
              32'(ring_size_log2_q[wr_ring_index]), reg_wr_data_i, reg_wr_strb_i
          ));
          RingControl: begin
            if (reg_wr_strb_i[0]) begin
              ring_enable_q[wr_ring_index] <= reg_wr_data_i[0];
            end
          end
          RingProducer: begin
            if (wr_ring_index == 2'd0) begin
              ring_host_index_q[0] <=
                  strobe_merge(ring_host_index_q[0], reg_wr_data_i, reg_wr_strb_i);
            end
          end
          RingConsumer: begin
            if (wr_ring_index != 2'd0) begin
              ring_host_index_q[wr_ring_index] <=
                  strobe_merge(ring_host_index_q[wr_ring_index], reg_wr_data_i, reg_wr_strb_i);
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Issue command pulses one clock after the write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_cmd_valid_q  <= 1'b0;
      region_cmd_region_q <= '0;
      region_cmd_q        <= RegionCmdNone;
      abort_q             <= 1'b0;
      meas_request_q      <= 1'b0;
      ring_restart_q      <= '0;
    end else begin
      region_cmd_valid_q <= reg_wr_i && wr_region && wr_region_word == RegionCommand;
      if (reg_wr_i && wr_region && wr_region_word == RegionCommand) begin
        region_cmd_region_q <= wr_region_index;
        region_cmd_q        <= region_cmd_e'(reg_wr_data_i[1:0]);
      end
      abort_q        <= reg_wr_i && reg_wr_addr_i == AddrAbort && reg_wr_data_i[0];
      meas_request_q <= reg_wr_i && reg_wr_addr_i == AddrMeasRequest && reg_wr_data_i[0];
      for (int unsigned n = 0; n < NumRings; n++) begin
        ring_restart_q[n] <= reg_wr_i && wr_ring && wr_ring_index == 2'(n) &&
            wr_ring_word == RingControl && reg_wr_data_i[1];
      end
    end
  end

  // Collect interrupt and lock status, a new event wins over a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      lock_lost_q  <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~((reg_wr_i && reg_wr_addr_i == AddrIrqStatus) ?
                                        reg_wr_data_i[NumIrqs-1:0] : '0)) | irq_set_i;
      lock_lost_q <= (lock_lost_q & ~((reg_wr_i && reg_wr_addr_i == AddrLockLost) ?
                                      reg_wr_data_i[NumChannels-1:0] : '0)) | lock_lost_i;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // Count busy clocks. The inputs are registered before the adders and added
  // back where the counts are read, so a read sees every clock up to the one
  // before it, as without the register, while the input ports only reach a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_fft_busy_q      <= '0;
      perf_search_active_q <= '0;
      fft_busy_q           <= 1'b0;
      search_active_q      <= 1'b0;
    end else if (reg_wr_i && reg_wr_addr_i == AddrPerfControl && reg_wr_data_i[0]) begin
      perf_fft_busy_q      <= '0;
      perf_search_active_q <= '0;
      fft_busy_q           <= 1'b0;
      search_active_q      <= 1'b0;
    end else begin
      perf_fft_busy_q      <= perf_fft_busy;
      perf_search_active_q <= perf_search_active;
      fft_busy_q           <= fft_busy_i;
      search_active_q      <= search_active_i;
    end
  end

  assign perf_fft_busy      = perf_fft_busy_q + 32'(fft_busy_q);
  assign perf_search_active = perf_search_active_q + 32'(search_active_q);

  // Copy the sample count upper bits on a read of the lower word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_count_hi_q <= '0;
    end else if (reg_rd_i && reg_rd_addr_i == AddrSampleCountLo) begin
      sample_count_hi_q <= time_status_i.sample_count[47:32];
    end
  end

  // Decode every address of these registers
  function automatic logic regs_hit(logic [AxilAddrW-1:0] addr);
    logic hit;
    case (addr)
      AddrId, AddrVersion, AddrIrqStatus, AddrIrqEnable, AddrLockLost, AddrAbort,
          AddrMeasRequest, AddrPerfControl, AddrPerfFftBusy, AddrPerfSearchActive,
          AddrDfeControl, AddrIfFreq, AddrBlankerThreshold, AddrBlankerWindow, AddrBlankerHold,
          AddrBlankedCount, AddrAgcWindow, AddrAgcTarget, AddrAgcLimits, AddrAgcStatus,
          AddrTbControl, AddrEpochPeriod, AddrPpsPeriod, AddrPpsPhase, AddrPpsWidth,
          AddrSampleCountLo, AddrSampleCountHi, AddrMsCount, AddrTimeMarkLo, AddrTimeMarkHi,
          AddrEpochNumber:
      hit = 1'b1;
      default: hit = 1'b0;
    endcase
    if (region_block(addr)) begin
      hit = 1'b1;
    end
    if (ring_block(addr) && addr[5:2] <= RingSequence) begin
      hit = 1'b1;
    end
    if (ring_block(addr) && addr[5:2] == RingEpochsDropped && addr[7:6] == 2'(MeasRing)) begin
      hit = 1'b1;
    end
    if (status_block(addr) || agc_hist_block(addr)) begin
      hit = 1'b1;
    end
    return hit;
  endfunction

  assign wr_hit_o = regs_hit(reg_wr_addr_i);
  assign rd_hit_o = regs_hit(hit_addr_i);

  // Read multiplexer
  always_comb begin
    logic [RegionW-1:0] region;
    logic [1:0] ring;
    logic [ChanW-1:0] channel;
    region = reg_rd_addr_i[6:5];
    ring = reg_rd_addr_i[7:6];
    channel = reg_rd_addr_i[8:4];
    rd_data_o = '0;
    case (reg_rd_addr_i)
      AddrId: rd_data_o = IdValue;
      AddrVersion: rd_data_o = VersionValue;
      AddrIrqStatus: rd_data_o = 32'(irq_status_q);
      AddrIrqEnable: rd_data_o = 32'(irq_enable_q);
      AddrLockLost: rd_data_o = 32'(lock_lost_q);
      AddrPerfFftBusy: rd_data_o = perf_fft_busy;
      AddrPerfSearchActive: rd_data_o = perf_search_active;
      AddrDfeControl: rd_data_o = dfe_control_q;
      AddrIfFreq: rd_data_o = if_freq_q;
      AddrBlankerThreshold: rd_data_o = 32'(blanker_threshold_q);
      AddrBlankerWindow: rd_data_o = 32'(blanker_window_q);
      AddrBlankerHold: rd_data_o = 32'(blanker_hold_q);
      AddrBlankedCount: rd_data_o = dfe_status_i.blanked_count;
      AddrAgcWindow: rd_data_o = 32'(agc_window_q);
      AddrAgcTarget: rd_data_o = 32'(agc_target_q);
      AddrAgcLimits: rd_data_o = agc_limits_q;
      AddrAgcStatus: rd_data_o = {dfe_status_i.window_count, 10'b0, dfe_status_i.gain};
      AddrTbControl: rd_data_o = 32'(tb_control_q);
      AddrEpochPeriod: rd_data_o = 32'(epoch_period_q);
      AddrPpsPeriod: rd_data_o = pps_period_q;
      AddrPpsPhase: rd_data_o = pps_phase_q;
      AddrPpsWidth: rd_data_o = pps_width_q;
      AddrSampleCountLo: rd_data_o = time_status_i.sample_count[31:0];
      AddrSampleCountHi: rd_data_o = 32'(sample_count_hi_q);
      AddrMsCount: rd_data_o = time_status_i.ms_count;
      AddrTimeMarkLo: rd_data_o = time_status_i.time_mark_count[31:0];
      AddrTimeMarkHi:
      rd_data_o = {time_status_i.time_mark_valid, 15'b0, time_status_i.time_mark_count[47:32]};
      AddrEpochNumber: rd_data_o = time_status_i.epoch_number;
      default: rd_data_o = '0;
    endcase

    if (region_block(reg_rd_addr_i)) begin
      case (reg_rd_addr_i[4:2])
        RegionConfig:
        rd_data_o = 32'({region_cfg_q[region].num_segments, region_cfg_q[region].first_segment});
        RegionStartMs: rd_data_o = region_cfg_q[region].start_ms;
        RegionStatus: begin
          rd_data_o[1:0] = region_status_i[region].state;
          rd_data_o[6:4] = region_status_i[region].owners;
          rd_data_o[8]   = region_status_i[region].refused;
        end
        RegionTimeTag: rd_data_o = region_status_i[region].time_tag_ms;
        RegionWrap: rd_data_o = 32'(region_status_i[region].wrap_offset);
        default: rd_data_o = '0;
      endcase
    end

    if (ring_block(reg_rd_addr_i)) begin
      case (reg_rd_addr_i[5:2])
        RingBaseLo: rd_data_o = {ring_base_lo_q[ring], 6'b0};
        RingBaseHi: rd_data_o = ring_base_hi_q[ring];
        RingSizeLog2: rd_data_o = 32'(ring_size_log2_q[ring]);
        RingControl: rd_data_o = 32'(ring_enable_q[ring]);
        RingProducer: rd_data_o = ring == 2'd0 ? ring_host_index_q[0] : ring_block_index_i[ring];
        RingConsumer: rd_data_o = ring == 2'd0 ? ring_block_index_i[0] : ring_host_index_q[ring];
        RingStatus: rd_data_o = {29'b0, ring_resp_i[ring], ring_stopped_i[ring]};
        RingDropped: rd_data_o = ring == 2'd0 ? '0 : ring_dropped_i[ring];
        RingSequence: rd_data_o = ring == 2'd0 ? '0 : ring_sequence_i[ring];
        RingEpochsDropped: rd_data_o = epochs_dropped_i;
        default: rd_data_o = '0;
      endcase
    end

    if (agc_hist_block(reg_rd_addr_i)) begin
      rd_data_o = 32'(dfe_status_i.histogram[reg_rd_addr_i[4:2]]);
    end

    if (status_block(reg_rd_addr_i)) begin
      rd_data_o[1:0]   = chan_status_i[channel].mode;
      rd_data_o[4]     = chan_status_i[channel].pll_lock;
      rd_data_o[5]     = chan_status_i[channel].fll_lock;
      rd_data_o[6]     = chan_status_i[channel].bit_sync;
      rd_data_o[12:8]  = chan_status_i[channel].bit_edge_ms;
      rd_data_o[31:16] = chan_status_i[channel].cn0;
    end
  end

  // Outputs
  always_comb begin
    dfe_cfg_o                     = '0;
    dfe_cfg_o.three_bit           = dfe_control_q[0];
    dfe_cfg_o.agc_enable          = dfe_control_q[1];
    dfe_cfg_o.blanker_enable      = dfe_control_q[2];
    dfe_cfg_o.requant_shift       = dfe_control_q[11:8];
    dfe_cfg_o.manual_gain         = dfe_control_q[21:16];
    dfe_cfg_o.if_freq             = if_freq_q;
    dfe_cfg_o.blanker_threshold   = blanker_threshold_q;
    dfe_cfg_o.blanker_window      = blanker_window_q;
    dfe_cfg_o.blanker_hold        = blanker_hold_q;
    dfe_cfg_o.agc_window          = agc_window_q;
    dfe_cfg_o.agc_target          = agc_target_q;
    dfe_cfg_o.agc_gain_min        = agc_limits_q[5:0];
    dfe_cfg_o.agc_gain_max        = agc_limits_q[13:8];
    dfe_cfg_o.agc_step            = agc_limits_q[19:16];
    dfe_cfg_o.agc_hold            = agc_limits_q[24];

    time_cfg_o                    = '0;
    time_cfg_o.epoch_enable       = tb_control_q[0];
    time_cfg_o.epoch_on_time_mark = tb_control_q[1];
    time_cfg_o.pps_enable         = tb_control_q[2];
    time_cfg_o.epoch_period_ms    = epoch_period_q;
    time_cfg_o.pps_period         = pps_period_q;
    time_cfg_o.pps_phase          = pps_phase_q;
    time_cfg_o.pps_width          = pps_width_q;

    for (int unsigned n = 0; n < NumRings; n++) begin
      ring_base_o[n] = {ring_base_lo_q[n], 6'b0};
      if (ring_size_log2_q[n] == 5'd0) begin
        ring_size_log2_o[n] = 5'd1;
      end else if (ring_size_log2_q[n] > 5'd16) begin
        ring_size_log2_o[n] = 5'd16;
      end else begin
        ring_size_log2_o[n] = ring_size_log2_q[n];
      end
    end
  end

  assign region_cfg_o        = region_cfg_q;
  assign region_cmd_valid_o  = region_cmd_valid_q;
  assign region_cmd_region_o = region_cmd_region_q;
  assign region_cmd_o        = region_cmd_q;
  assign abort_o             = abort_q;
  assign meas_request_o      = meas_request_q;
  assign irq_o               = irq_q;
  assign ring_enable_o       = ring_enable_q;
  assign ring_restart_o      = ring_restart_q;
  assign ring_host_index_o   = ring_host_index_q;

  // Pulses last one clock
  `BUL_ASSERT(AbortPulse, abort_q |=> !abort_q, clk_i, rst_ni)
  `BUL_ASSERT(RegionCmdPulse, region_cmd_valid_q |=> !region_cmd_valid_q, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(IrqKnown, irq_q, clk_i, rst_ni)

endmodule
