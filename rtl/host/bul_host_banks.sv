// Host channel and search banks

`include "bul_assert.svh"

module bul_host_banks
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 reg_wr_i,
    input  logic [AxilAddrW-1:0] reg_wr_addr_i,
    input  logic [AxilDataW-1:0] reg_wr_data_i,
    input  logic [          3:0] reg_wr_strb_i,
    input  logic                 aw_load_i,
    input  logic [AxilAddrW-1:0] aw_addr_i,
    input  logic                 w_load_i,
    input  logic [AxilDataW-1:0] w_data_i,
    input  logic [          3:0] w_strb_i,
    output logic                 wr_hit_o,
    input  logic                 rd_start_i,
    input  logic [AxilAddrW-1:0] hit_addr_i,
    output logic [AxilDataW-1:0] rd_data_o,
    output logic                 rd_hit_o,

    output chan_cfg_t   [NumChannels-1:0]           chan_pending_o,
    output logic        [NumChannels-1:0][GenW-1:0] chan_pending_generation_o,
    output logic        [NumChannels-1:0]           chan_pending_valid_o,
    output chan_cfg_t   [NumChannels-1:0]           chan_active_o,
    input  bank_apply_t [   NumLanes-1:0]           bank_apply_i,

    output search_cfg_t                 search_cfg_o,
    output assist_entry_t [NumPrns-1:0] assist_o,
    output logic          [   GenW-1:0] search_generation_o,
    input  logic                        search_take_i,
    input  logic                        search_active_i,
    output logic                        search_commit_o,
    output logic                        search_taken_o,

    input  logic                       handoff_valid_i,
    output logic                       handoff_ready_o,
    input  handoff_t                   handoff_i,
    input  logic     [NumChannels-1:0] pool_busy_i,

    output logic commit_refused_o
);

  localparam logic [4:0] ChanWords = 5'd13;
  localparam logic [4:0] ChanPendingGen = 5'd13;
  localparam logic [4:0] ChanPendingValid = 5'd14;
  localparam logic [4:0] ChanActiveGen = 5'd13;
  localparam logic [4:0] ChanExtraFirst = 5'd16;
  localparam logic [4:0] ChanExtraLast = 5'd20;
  localparam logic [3:0] SearchWords = 4'd5;
  localparam logic [3:0] SearchGeneration = 4'd5;
  localparam logic [3:0] SearchCheck = 4'd8;
  localparam logic [3:0] SearchVerify = 4'd9;
  localparam logic [1:0] AssistWords = 2'd3;
  localparam logic [1:0] DatabitWords = 2'd3;
  localparam logic [ChanW-1:0] ChanCount = ChanW'(NumChannels);
  localparam int unsigned ChanSlots = 21;
  localparam int unsigned SearchSlots = 10;
  localparam int unsigned WriteGroups = 6;
  localparam int unsigned GroupChannels = NumChannels / WriteGroups;

  localparam logic [AxilAddrW-1:0] AddrCommit = 16'h0008;
  localparam logic [AxilAddrW-1:0] AddrCommitPending = 16'h000C;
  localparam logic [AxilAddrW-1:0] AddrCommitRefused = 16'h0010;
  localparam logic [AxilAddrW-1:0] AddrSearchStatus = 16'h0014;
  localparam logic [AxilAddrW-1:0] AddrShadowDirty = 16'h0038;

  // Channel bank word layout
  function automatic logic [31:0] chan_word(chan_cfg_t cfg, logic [4:0] word);
    logic [31:0] data;
    data = '0;
    case (word)
      5'd0: begin
        data[0]     = cfg.enable;
        data[1]     = cfg.reload;
        data[2]     = cfg.handoff;
        data[12:8]  = cfg.prn;
        data[18:16] = cfg.dump_len;
        data[21:20] = cfg.spacing;
        data[24]    = cfg.pll_third_order;
        data[25]    = cfg.fallback_stop;
      end
      5'd1: begin
        data[4:0]  = cfg.very_early_offset;
        data[12:8] = cfg.very_late_offset;
      end
      5'd2: data = cfg.start_sample;
      5'd3: data = $unsigned(cfg.carrier_freq);
      5'd4: data = cfg.code_rate;
      5'd5: data[ChipW-1:0] = cfg.code_chip;
      5'd6: data = cfg.code_frac;
      5'd7: data = {cfg.fll_k2, cfg.fll_k1};
      5'd8: data = {cfg.pll_k2, cfg.pll_k1};
      5'd9: data[15:0] = cfg.pll_k3;
      5'd10: data = {cfg.dll_k2, cfg.dll_k1};
      5'd11: data = {cfg.fll_lock_threshold, cfg.pll_lock_threshold};
      5'd12: begin
        data[7:0]   = cfg.lock_count;
        data[10:8]  = cfg.lock_average;
        data[13:12] = cfg.cn0_average;
      end
      5'd16: data[23:0] = {cfg.bit_sync_threshold, cfg.bit_sync_min_count};
      5'd17: data[0] = cfg.weak_enable;
      5'd18: data = {cfg.weak_exit_cn0, cfg.weak_enter_cn0};
      5'd19: data = {cfg.weak_pll_k2, cfg.weak_pll_k1};
      5'd20: data = {cfg.weak_dll_k2, cfg.weak_dll_k1};
      default: data = '0;
    endcase
    return data;
  endfunction

  function automatic chan_cfg_t chan_word_set(chan_cfg_t cfg, logic [4:0] word, logic [31:0] data);
    chan_cfg_t result;
    result = cfg;
    case (word)
      5'd0: begin
        result.enable          = data[0];
        result.reload          = data[1];
        result.prn             = data[12:8];
        result.dump_len        = dump_len_e'(data[18:16]);
        result.spacing         = spacing_e'(data[21:20]);
        result.pll_third_order = data[24];
        result.fallback_stop   = data[25];
      end
      5'd1: begin
        result.very_early_offset = data[4:0];
        result.very_late_offset  = data[12:8];
      end
      5'd2: result.start_sample = data;
      5'd3: result.carrier_freq = $signed(data);
      5'd4: result.code_rate = data;
      5'd5: result.code_chip = data[ChipW-1:0];
      5'd6: result.code_frac = data;
      5'd7: {result.fll_k2, result.fll_k1} = data;
      5'd8: {result.pll_k2, result.pll_k1} = data;
      5'd9: result.pll_k3 = data[15:0];
      5'd10: {result.dll_k2, result.dll_k1} = data;
      5'd11: {result.fll_lock_threshold, result.pll_lock_threshold} = data;
      5'd12: begin
        result.lock_count   = data[7:0];
        result.lock_average = data[10:8];
        result.cn0_average  = data[13:12];
      end
      5'd16: {result.bit_sync_threshold, result.bit_sync_min_count} = data[23:0];
      5'd17: result.weak_enable = data[0];
      5'd18: {result.weak_exit_cn0, result.weak_enter_cn0} = data;
      5'd19: {result.weak_pll_k2, result.weak_pll_k1} = data;
      5'd20: {result.weak_dll_k2, result.weak_dll_k1} = data;
      default: result = cfg;
    endcase
    return result;
  endfunction

  // Search bank word layout
  function automatic logic [31:0] search_word(search_cfg_t cfg, logic [3:0] word);
    logic [31:0] data;
    data = '0;
    case (word)
      4'd0: data[15:0] = cfg.threshold_factor;
      4'd1: data[19:0] = {cfg.fine_steps, cfg.fine_step_hz};
      4'd2: data[15:0] = cfg.cold_range_hz;
      4'd3: data[NumChannels-1:0] = cfg.handoff_pool;
      4'd4: data[15:0] = {cfg.verify_margin, cfg.check_margin};
      4'd8: data[26:0] = {cfg.max_candidates, cfg.leak_margin, cfg.doppler_tolerance_hz};
      4'd9: data[19:0] = {cfg.verify_steps, cfg.verify_step_hz};
      default: data = '0;
    endcase
    return data;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic search_cfg_t search_word_set(search_cfg_t cfg, logic [3:0] word,
                                                  logic [31:0] data);
    search_cfg_t result;
    result = cfg;
    case (word)
      4'd0: result.threshold_factor = data[15:0];
      4'd1: {result.fine_steps, result.fine_step_hz} = data[19:0];
      4'd2: result.cold_range_hz = data[15:0];
      4'd3: result.handoff_pool = data[NumChannels-1:0];
      4'd4: {result.verify_margin, result.check_margin} = data[15:0];
      4'd8: {result.max_candidates, result.leak_margin, result.doppler_tolerance_hz} = data[26:0];
      4'd9: {result.verify_steps, result.verify_step_hz} = data[19:0];
      default: result = cfg;
    endcase
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] assist_word(assist_entry_t entry, logic [1:0] word);
    logic [31:0] data;
    data = '0;
    case (word)
      2'd0:    data = {entry.doppler_half_width_hz, entry.doppler_center_hz};
      2'd1: begin
        data[CellW-1:0]     = entry.code_center;
        data[16+CellW-1:16] = entry.code_half_width;
      end
      2'd2:    data[0] = entry.enable;
      default: data = '0;
    endcase
    return data;
  endfunction

  function automatic assist_entry_t assist_word_set(assist_entry_t entry, logic [1:0] word,
                                                    logic [31:0] data);
    assist_entry_t result;
    result = entry;
    case (word)
      2'd0:    {result.doppler_half_width_hz, result.doppler_center_hz} = data;
      2'd1: begin
        result.code_center     = data[CellW-1:0];
        result.code_half_width = data[16+CellW-1:16];
      end
      2'd2:    result.enable = data[0];
      default: result = entry;
    endcase
    return result;
  endfunction

  function automatic logic [31:0] strobe_merge(logic [31:0] old_data, logic [31:0] new_data,
                                               logic [3:0] strb);
    logic [31:0] data;
    for (int unsigned b = 0; b < 4; b++) begin
      data[8*b+:8] = strb[b] ? new_data[8*b+:8] : old_data[8*b+:8];
    end
    return data;
  endfunction

  function automatic chan_cfg_t chan_reset();
    chan_cfg_t cfg;
    cfg = '0;
    cfg.code_rate = 32'h2000_0000;
    return cfg;
  endfunction

  localparam chan_cfg_t ChanReset = chan_reset();

  // Word classes of the bank layouts
  function automatic logic chan_field_word(logic [4:0] word);
    return word < ChanWords || (word >= ChanExtraFirst && word <= ChanExtraLast);
  endfunction

  function automatic logic search_field_word(logic [3:0] word);
    return word < SearchWords || word == SearchCheck || word == SearchVerify;
  endfunction

  // Bank state
  chan_cfg_t     [NumChannels-1:0]           shadow_q;
  chan_cfg_t     [NumChannels-1:0]           shadow_d;
  logic          [NumChannels-1:0]           dirty_q;
  logic          [NumChannels-1:0]           dirty_d;
  chan_cfg_t     [NumChannels-1:0]           pending_q;
  chan_cfg_t     [NumChannels-1:0]           pending_d;
  logic          [NumChannels-1:0][GenW-1:0] pending_gen_q;
  logic          [NumChannels-1:0][GenW-1:0] pending_gen_d;
  logic          [NumChannels-1:0]           pending_valid_q;
  logic          [NumChannels-1:0]           pending_valid_d;
  chan_cfg_t     [NumChannels-1:0]           active_q;
  chan_cfg_t     [NumChannels-1:0]           active_d;
  logic          [NumChannels-1:0][GenW-1:0] active_gen_q;
  logic          [NumChannels-1:0][GenW-1:0] active_gen_d;
  logic          [NumChannels-1:0]           refused_q;
  logic          [NumChannels-1:0]           refused_d;
  logic          [NumChannels-1:0]           refuse;
  logic          [NumChannels-1:0]           apply;
  logic          [       GenW-1:0]           last_gen_q;

  search_cfg_t                               search_shadow_q;
  search_cfg_t                               search_shadow_d;
  assist_entry_t [    NumPrns-1:0]           assist_shadow_q;
  assist_entry_t [    NumPrns-1:0]           assist_shadow_d;
  logic                                      search_dirty_q;
  search_cfg_t                               search_pending_q;
  assist_entry_t [    NumPrns-1:0]           assist_pending_q;
  logic          [       GenW-1:0]           search_pending_gen_q;
  logic                                      search_pending_valid_q;
  search_cfg_t                               search_active_q;
  assist_entry_t [    NumPrns-1:0]           assist_active_q;
  logic          [       GenW-1:0]           search_active_gen_q;

  // Decode the write address
  function automatic logic chan_write(logic [AxilAddrW-1:0] addr);
    return addr[1:0] == 2'b00 && addr[15:12] == 4'h2 && addr[11:7] < ChanCount &&
        chan_field_word(addr[6:2]);
  endfunction

  function automatic logic search_write(logic [AxilAddrW-1:0] addr);
    return addr[1:0] == 2'b00 && addr[15:6] == 10'h020 && search_field_word(addr[5:2]);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic assist_write(logic [AxilAddrW-1:0] addr);
    return addr[1:0] == 2'b00 && addr[15:9] == 7'h08 && addr[3:2] < AssistWords;
  endfunction
  function automatic logic databit_write(logic [AxilAddrW-1:0] addr);
    return addr[1:0] == 2'b00 && addr[15:9] == 7'h0C && addr[3:2] < DatabitWords;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Write selects. The slave holds the write address and data for at least
  // one clock before it performs the write, so the banks decode them when they
  // are accepted and keep one-hot selects and copies of the data per group of
  // channels. The write is then performed from registers in the same clock as
  // the rest of the block, and no write net drives a whole bank.
  logic [NumChannels-1:0]                wr_chan_sel_q;
  logic [  ChanSlots-1:0]                wr_chan_word_sel_q;
  logic                                  wr_search_sel_q;
  logic [SearchSlots-1:0]                wr_search_word_sel_q;
  logic [    NumPrns-1:0]                wr_assist_sel_q;
  logic [AssistWords-1:0]                wr_assist_word_sel_q;
  logic                                  wr_databit_sel_q;
  logic                                  wr_commit_sel_q;
  logic                                  wr_refused_sel_q;
  logic [       GenW-1:0]                wr_gen_q;
  logic [NumChannels-1:0]                wr_refused_clear_q;
  logic [WriteGroups-1:0][AxilDataW-1:0] wr_data_q;
  logic [WriteGroups-1:0][          3:0] wr_strb_q;
  logic [  AxilDataW-1:0]                wr_search_data_q;
  logic [            3:0]                wr_search_strb_q;
  logic [NumChannels-1:0]                wr_chan;
  logic                                  wr_search;
  logic [    NumPrns-1:0]                wr_assist;
  logic                                  wr_refused;
  logic [       GenW-1:0]                commit_gen;
  logic                                  commit;
  logic                                  handoff_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_chan_sel_q        <= '0;
      wr_chan_word_sel_q   <= '0;
      wr_search_sel_q      <= 1'b0;
      wr_search_word_sel_q <= '0;
      wr_assist_sel_q      <= '0;
      wr_assist_word_sel_q <= '0;
      wr_databit_sel_q     <= 1'b0;
      wr_commit_sel_q      <= 1'b0;
      wr_refused_sel_q     <= 1'b0;
      wr_gen_q             <= '0;
      wr_refused_clear_q   <= '0;
    end else begin
      if (aw_load_i) begin
        for (int unsigned c = 0; c < NumChannels; c++) begin
          wr_chan_sel_q[c] <= chan_write(aw_addr_i) && aw_addr_i[11:7] == ChanW'(c);
        end
        for (int unsigned w = 0; w < ChanSlots; w++) begin
          wr_chan_word_sel_q[w] <= aw_addr_i[6:2] == 5'(w);
        end
        wr_search_sel_q <= search_write(aw_addr_i);
        for (int unsigned w = 0; w < SearchSlots; w++) begin
          wr_search_word_sel_q[w] <= aw_addr_i[5:2] == 4'(w);
        end
        for (int unsigned p = 0; p < NumPrns; p++) begin
          wr_assist_sel_q[p] <= assist_write(aw_addr_i) && aw_addr_i[8:4] == PrnW'(p);
        end
        for (int unsigned w = 0; w < AssistWords; w++) begin
          wr_assist_word_sel_q[w] <= aw_addr_i[3:2] == 2'(w);
        end
        wr_databit_sel_q <= databit_write(aw_addr_i);
        wr_commit_sel_q  <= aw_addr_i == AddrCommit;
        wr_refused_sel_q <= aw_addr_i == AddrCommitRefused;
      end
      if (w_load_i) begin
        wr_gen_q           <= w_data_i[GenW-1:0];
        wr_refused_clear_q <= w_data_i[NumChannels-1:0];
      end
    end
  end

  // Copy the data per group, kept apart in synthesis
  for (genvar g = 0; g < WriteGroups; g++) begin : gen_write_copies
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (w_load_i) begin
        wr_data_q[g] <= w_data_i;
        wr_strb_q[g] <= w_strb_i;
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (w_load_i) begin
      wr_search_data_q <= w_data_i;
      wr_search_strb_q <= w_strb_i;
    end
  end

  // Qualify the selects with the write
  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      wr_chan[c] = reg_wr_i && wr_chan_sel_q[c];
    end
    for (int unsigned p = 0; p < NumPrns; p++) begin
      wr_assist[p] = reg_wr_i && wr_assist_sel_q[p];
    end
  end

  assign wr_search = reg_wr_i && wr_search_sel_q;
  assign wr_refused = reg_wr_i && wr_refused_sel_q;
  assign commit = reg_wr_i && wr_commit_sel_q;
  assign commit_gen = wr_gen_q;
  assign handoff_take = handoff_valid_i && handoff_ready_o;

  // Next state of the channel banks
  always_comb begin
    shadow_d        = shadow_q;
    dirty_d         = dirty_q;
    pending_d       = pending_q;
    pending_gen_d   = pending_gen_q;
    pending_valid_d = pending_valid_q;
    active_d        = active_q;
    active_gen_d    = active_gen_q;
    refuse          = '0;
    apply           = '0;

    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (bank_apply_i[l].valid) begin
        apply[bank_apply_i[l].channel] = 1'b1;
      end
    end

    for (int unsigned c = 0; c < NumChannels; c++) begin
      logic      handoff_here;
      chan_cfg_t handoff_cfg;

      handoff_here = handoff_take && handoff_i.channel == ChanW'(c);

      // Apply at the channel's code epoch
      if (apply[c]) begin
        active_d[c]        = pending_q[c];
        active_gen_d[c]    = pending_gen_q[c];
        pending_valid_d[c] = 1'b0;
      end

      // Write the shadow bank
      for (int unsigned w = 0; w < ChanSlots; w++) begin
        if (wr_chan[c] && wr_chan_word_sel_q[w] && chan_field_word(5'(w))) begin
          shadow_d[c] = chan_word_set(
            shadow_q[c],
            5'(w),
            strobe_merge(
              chan_word(shadow_q[c], 5'(w)), wr_data_q[c/GroupChannels], wr_strb_q[c/GroupChannels])
          );
        end
      end
      if (wr_chan[c]) begin
        dirty_d[c] = 1'b1;
      end

      // Commit or refuse the dirty bank
      if (commit && dirty_q[c]) begin
        if (pool_busy_i[c] || handoff_here) begin
          refuse[c] = 1'b1;
        end else begin
          pending_d[c]         = shadow_q[c];
          pending_d[c].handoff = 1'b0;
          pending_gen_d[c]     = commit_gen;
          pending_valid_d[c]   = 1'b1;
          dirty_d[c]           = 1'b0;
        end
      end

      // Hand off on top of the newest bank of the channel, the select is
      // qualified by the handoff so that it is not a flop with a wide fanout
      handoff_cfg              = (handoff_here && pending_valid_q[c]) ? pending_q[c] : active_q[c];
      handoff_cfg.prn          = handoff_i.prn;
      handoff_cfg.start_sample = handoff_i.start_sample;
      handoff_cfg.carrier_freq = handoff_i.carrier_freq;
      handoff_cfg.code_rate    = handoff_i.code_rate;
      handoff_cfg.code_chip    = handoff_i.code_chip;
      handoff_cfg.code_frac    = handoff_i.code_frac;
      handoff_cfg.enable       = 1'b1;
      handoff_cfg.handoff      = 1'b1;
      if (handoff_here) begin
        pending_d[c]             = handoff_cfg;
        pending_gen_d[c]         = last_gen_q;
        pending_valid_d[c]       = 1'b1;
        shadow_d[c].prn          = handoff_i.prn;
        shadow_d[c].start_sample = handoff_i.start_sample;
        shadow_d[c].carrier_freq = handoff_i.carrier_freq;
        shadow_d[c].code_rate    = handoff_i.code_rate;
        shadow_d[c].code_chip    = handoff_i.code_chip;
        shadow_d[c].code_frac    = handoff_i.code_frac;
        shadow_d[c].enable       = 1'b1;
      end
    end

    // Clear refusals, a new refusal wins
    refused_d = refused_q;
    if (wr_refused) begin
      refused_d = refused_q & ~wr_refused_clear_q;
    end
    refused_d = refused_d | refuse;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q        <= '{default: ChanReset};
      dirty_q         <= '0;
      pending_q       <= '{default: ChanReset};
      pending_gen_q   <= '0;
      pending_valid_q <= '0;
      active_q        <= '{default: ChanReset};
      active_gen_q    <= '0;
      refused_q       <= '0;
      last_gen_q      <= '0;
    end else begin
      shadow_q        <= shadow_d;
      dirty_q         <= dirty_d;
      pending_q       <= pending_d;
      pending_gen_q   <= pending_gen_d;
      pending_valid_q <= pending_valid_d;
      active_q        <= active_d;
      active_gen_q    <= active_gen_d;
      refused_q       <= refused_d;
      if (commit) begin
        last_gen_q <= commit_gen;
      end
    end
  end

  // Write the search shadow bank
  always_comb begin
    search_shadow_d = search_shadow_q;
    assist_shadow_d = assist_shadow_q;
    for (int unsigned w = 0; w < SearchSlots; w++) begin
      if (wr_search && wr_search_word_sel_q[w]) begin
        search_shadow_d = search_word_set(
          search_shadow_q,
          4'(w),
          strobe_merge(
            search_word(search_shadow_q, 4'(w)), wr_search_data_q, wr_search_strb_q)
        );
      end
    end
    for (int unsigned p = 0; p < NumPrns; p++) begin
      for (int unsigned w = 0; w < AssistWords; w++) begin
        if (wr_assist[p] && wr_assist_word_sel_q[w]) begin
          assist_shadow_d[p] = assist_word_set(
            assist_shadow_q[p],
            2'(w),
            strobe_merge(
              assist_word(assist_shadow_q[p], 2'(w)), wr_search_data_q, wr_search_strb_q)
          );
        end
      end
    end
  end

  // Commit and take the search bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_shadow_q        <= '0;
      assist_shadow_q        <= '0;
      search_dirty_q         <= 1'b0;
      search_pending_q       <= '0;
      assist_pending_q       <= '0;
      search_pending_gen_q   <= '0;
      search_pending_valid_q <= 1'b0;
      search_active_q        <= '0;
      assist_active_q        <= '0;
      search_active_gen_q    <= '0;
    end else begin
      search_shadow_q <= search_shadow_d;
      assist_shadow_q <= assist_shadow_d;
      if (wr_search || wr_assist != '0 || (reg_wr_i && wr_databit_sel_q)) begin
        search_dirty_q <= 1'b1;
      end
      if (search_take_i && search_pending_valid_q) begin
        search_active_q        <= search_pending_q;
        assist_active_q        <= assist_pending_q;
        search_active_gen_q    <= search_pending_gen_q;
        search_pending_valid_q <= 1'b0;
      end
      if (commit && search_dirty_q) begin
        search_pending_q       <= search_shadow_q;
        assist_pending_q       <= assist_shadow_q;
        search_pending_gen_q   <= commit_gen;
        search_pending_valid_q <= 1'b1;
        search_dirty_q         <= 1'b0;
      end
    end
  end

  // Decode every address of the banks
  function automatic logic bank_hit(logic [AxilAddrW-1:0] addr);
    logic [ChanW-1:0] channel;
    logic [4:0] word;
    logic hit;
    channel = addr[11:7];
    word = addr[6:2];
    hit = addr == AddrCommit || addr == AddrCommitPending || addr == AddrCommitRefused ||
        addr == AddrSearchStatus || addr == AddrShadowDirty;
    if (addr[1:0] == 2'b00) begin
      if (addr[15:12] == 4'h2 && channel < ChanCount && chan_field_word(word)) begin
        hit = 1'b1;
      end
      if (addr[15:12] == 4'h4 && channel < ChanCount && (chan_field_word(
              word
          ) || word == ChanPendingGen || word == ChanPendingValid)) begin
        hit = 1'b1;
      end
      if (addr[15:12] == 4'h6 && channel < ChanCount && (chan_field_word(
              word
          ) || word == ChanActiveGen)) begin
        hit = 1'b1;
      end
      if (addr[15:6] == 10'h020 && search_field_word(addr[5:2])) begin
        hit = 1'b1;
      end
      if (addr[15:6] == 10'h024 && (search_field_word(
              addr[5:2]
          ) || addr[5:2] == SearchGeneration)) begin
        hit = 1'b1;
      end
      if ((addr[15:9] == 7'h08 || addr[15:9] == 7'h0A) && addr[3:2] < AssistWords) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  assign wr_hit_o = bank_hit(reg_wr_addr_i);
  assign rd_hit_o = bank_hit(hit_addr_i);

  // Read pipeline. The clock after the address is held registers one-hot
  // selects of the bank, channel and word, the next clock registers one
  // enable per register word, and the third clock registers the AND-OR of
  // every word with its enable. No select then drives more than a few dozen
  // loads, because synthesis does not buffer the outputs of flops.
  localparam int unsigned ChanBanks = 3;
  localparam int unsigned GlobalWords = 5;
  localparam int unsigned SearchBanks = 2;
  localparam int unsigned AssistBanks = 2;
  localparam int unsigned BankShadow = 0;
  localparam int unsigned BankPending = 1;
  localparam int unsigned BankActive = 2;

  function automatic logic chan_readable(int unsigned bank, logic [4:0] word);
    logic readable;
    readable = chan_field_word(word);
    if (bank == BankPending && (word == ChanPendingGen || word == ChanPendingValid)) begin
      readable = 1'b1;
    end
    if (bank == BankActive && word == ChanActiveGen) begin
      readable = 1'b1;
    end
    return readable;
  endfunction

  logic                                                     rd_start;
  logic [  ChanBanks-1:0][NumChannels-1:0]                  chan_sel_q;
  logic [  ChanSlots-1:0]                                   chan_word_sel_q;
  logic [GlobalWords-1:0]                                   global_sel_q;
  logic [SearchBanks-1:0][SearchSlots-1:0]                  search_sel_q;
  logic [AssistBanks-1:0][    NumPrns-1:0]                  assist_sel_q;
  logic [AssistWords-1:0]                                   assist_word_sel_q;
  logic [  ChanBanks-1:0][NumChannels-1:0][  ChanSlots-1:0] chan_en_q;
  logic [GlobalWords-1:0]                                   global_en_q;
  logic [SearchBanks-1:0][SearchSlots-1:0]                  search_en_q;
  logic [AssistBanks-1:0][    NumPrns-1:0][AssistWords-1:0] assist_en_q;
  logic [  AxilDataW-1:0]                                   rd_data_q;
  logic [  AxilDataW-1:0]                                   rd_data_d;

  assign rd_start = rd_start_i && bank_hit(hit_addr_i);

  // Decode into one-hot selects
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_sel_q        <= '0;
      chan_word_sel_q   <= '0;
      global_sel_q      <= '0;
      search_sel_q      <= '0;
      assist_sel_q      <= '0;
      assist_word_sel_q <= '0;
    end else begin
      for (int unsigned b = 0; b < ChanBanks; b++) begin
        for (int unsigned c = 0; c < NumChannels; c++) begin
          chan_sel_q[b][c] <= rd_start && hit_addr_i[15:12] == 4'(2 + 2 * b) &&
              hit_addr_i[11:7] == ChanW'(c) && chan_readable(b, hit_addr_i[6:2]);
        end
      end
      for (int unsigned w = 0; w < ChanSlots; w++) begin
        chan_word_sel_q[w] <= rd_start && hit_addr_i[6:2] == 5'(w);
      end
      global_sel_q[0] <= rd_start && hit_addr_i == AddrCommit;
      global_sel_q[1] <= rd_start && hit_addr_i == AddrCommitPending;
      global_sel_q[2] <= rd_start && hit_addr_i == AddrCommitRefused;
      global_sel_q[3] <= rd_start && hit_addr_i == AddrSearchStatus;
      global_sel_q[4] <= rd_start && hit_addr_i == AddrShadowDirty;
      for (int unsigned w = 0; w < SearchSlots; w++) begin
        search_sel_q[0][w] <= rd_start && hit_addr_i[15:6] == 10'h020 && hit_addr_i[5:2] == 4'(w);
        search_sel_q[1][w] <= rd_start && hit_addr_i[15:6] == 10'h024 && hit_addr_i[5:2] == 4'(w);
      end
      for (int unsigned p = 0; p < NumPrns; p++) begin
        assist_sel_q[0][p] <= rd_start && hit_addr_i[15:9] == 7'h08 && hit_addr_i[8:4] == PrnW'(p);
        assist_sel_q[1][p] <= rd_start && hit_addr_i[15:9] == 7'h0A && hit_addr_i[8:4] == PrnW'(p);
      end
      for (int unsigned w = 0; w < AssistWords; w++) begin
        assist_word_sel_q[w] <= rd_start && hit_addr_i[3:2] == 2'(w);
      end
    end
  end

  // Form one enable per register word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_en_q   <= '0;
      global_en_q <= '0;
      search_en_q <= '0;
      assist_en_q <= '0;
    end else begin
      for (int unsigned b = 0; b < ChanBanks; b++) begin
        for (int unsigned c = 0; c < NumChannels; c++) begin
          for (int unsigned w = 0; w < ChanSlots; w++) begin
            chan_en_q[b][c][w] <= chan_sel_q[b][c] && chan_word_sel_q[w];
          end
        end
      end
      global_en_q <= global_sel_q;
      search_en_q <= search_sel_q;
      for (int unsigned k = 0; k < AssistBanks; k++) begin
        for (int unsigned p = 0; p < NumPrns; p++) begin
          for (int unsigned w = 0; w < AssistWords; w++) begin
            assist_en_q[k][p][w] <= assist_sel_q[k][p] && assist_word_sel_q[w];
          end
        end
      end
    end
  end

  // Merge every enabled word
  always_comb begin
    rd_data_d = '0;
    if (global_en_q[0]) rd_data_d = rd_data_d | 32'(last_gen_q);
    if (global_en_q[1]) rd_data_d = rd_data_d | 32'(pending_valid_q);
    if (global_en_q[2]) rd_data_d = rd_data_d | 32'(refused_q);
    if (global_en_q[3]) begin
      rd_data_d = rd_data_d | {
        search_active_gen_q, 13'b0, search_dirty_q, search_active_i, search_pending_valid_q
      };
    end
    if (global_en_q[4]) rd_data_d = rd_data_d | 32'(dirty_q);
    for (int unsigned c = 0; c < NumChannels; c++) begin
      for (int unsigned w = 0; w < ChanSlots; w++) begin
        if (chan_en_q[BankShadow][c][w]) begin
          rd_data_d = rd_data_d | chan_word(shadow_q[c], 5'(w));
        end
        if (chan_en_q[BankPending][c][w]) begin
          if (5'(w) == ChanPendingGen) begin
            rd_data_d = rd_data_d | 32'(pending_gen_q[c]);
          end else if (5'(w) == ChanPendingValid) begin
            rd_data_d = rd_data_d | 32'(pending_valid_q[c]);
          end else begin
            rd_data_d = rd_data_d | chan_word(pending_q[c], 5'(w));
          end
        end
        if (chan_en_q[BankActive][c][w]) begin
          if (5'(w) == ChanActiveGen) begin
            rd_data_d = rd_data_d | 32'(active_gen_q[c]);
          end else begin
            rd_data_d = rd_data_d | chan_word(active_q[c], 5'(w));
          end
        end
      end
    end
    for (int unsigned w = 0; w < SearchSlots; w++) begin
      if (search_en_q[0][w]) rd_data_d = rd_data_d | search_word(search_shadow_q, 4'(w));
      if (search_en_q[1][w]) begin
        if (4'(w) == SearchGeneration) begin
          rd_data_d = rd_data_d | 32'(search_active_gen_q);
        end else begin
          rd_data_d = rd_data_d | search_word(search_active_q, 4'(w));
        end
      end
    end
    for (int unsigned p = 0; p < NumPrns; p++) begin
      for (int unsigned w = 0; w < AssistWords; w++) begin
        if (assist_en_q[0][p][w]) rd_data_d = rd_data_d | assist_word(assist_shadow_q[p], 2'(w));
        if (assist_en_q[1][p][w]) rd_data_d = rd_data_d | assist_word(assist_active_q[p], 2'(w));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
    end else begin
      rd_data_q <= rd_data_d;
    end
  end

  assign rd_data_o                 = rd_data_q;

  // Outputs
  assign chan_pending_o            = pending_q;
  assign chan_pending_generation_o = pending_gen_q;
  assign chan_pending_valid_o      = pending_valid_q;
  assign chan_active_o             = active_q;
  assign search_cfg_o              = search_active_q;
  assign assist_o                  = assist_active_q;
  assign search_generation_o       = search_active_gen_q;
  assign commit_refused_o          = |refuse;

  // The data-bit table follows the search bank's commit and take
  assign search_commit_o           = commit && search_dirty_q;
  assign search_taken_o            = search_take_i && search_pending_valid_q;

  // Accept handoffs whenever out of reset
  logic handoff_enable_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handoff_enable_q <= 1'b0;
    end else begin
      handoff_enable_q <= 1'b1;
    end
  end
  assign handoff_ready_o = handoff_enable_q;

  // Invariants of the apply protocol
  for (genvar l = 0; l < NumLanes; l++) begin : gen_apply_checks
    `BUL_ASSERT(ApplyChannelInRange, bank_apply_i[l].valid |-> bank_apply_i[l].channel < ChanCount,
                clk_i, rst_ni)
    `BUL_ASSERT(
        ApplyOwnLane,
        bank_apply_i[l].valid |-> (bank_apply_i[l].channel >= ChanW'(SlotsPerLane)) == (l == 1),
        clk_i, rst_ni)
    `BUL_ASSERT(ApplyPendingValid,
                bank_apply_i[l].valid |-> pending_valid_q[bank_apply_i[l].channel], clk_i, rst_ni)
    `BUL_ASSERT(ApplyGenerationMatches,
                bank_apply_i[l].valid |->
                bank_apply_i[l].generation == pending_gen_q[bank_apply_i[l].channel],
                clk_i, rst_ni)
  end
  `BUL_ASSERT(WriteOneChannel, $onehot0(wr_chan_sel_q), clk_i, rst_ni)
  `BUL_ASSERT(WriteOneEntry, $onehot0(wr_assist_sel_q), clk_i, rst_ni)
  `BUL_ASSERT(
      WriteSelectsMatch,
      reg_wr_i |-> (wr_chan_sel_q != '0) == chan_write(reg_wr_addr_i
      ) && wr_commit_sel_q == (reg_wr_addr_i == AddrCommit) && wr_data_q[0] == reg_wr_data_i && wr_strb_q[0] == reg_wr_strb_i,
      clk_i, rst_ni)
  `BUL_ASSERT(HandoffChannelInRange, handoff_valid_i |-> handoff_i.channel < ChanCount, clk_i,
              rst_ni)
  `BUL_ASSERT(
      CommitNeverDropped,
      commit |=> (pending_valid_q | refused_q | dirty_q) == ((pending_valid_q | refused_q | dirty_q) | $past
      (dirty_q)), clk_i, rst_ni)

endmodule
