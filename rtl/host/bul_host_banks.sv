// Host channel and search banks

`include "bul_assert.svh"

module bul_host_banks
  import bul_pkg::*;
  import bul_host_bank_pkg::*;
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

  // A committed bank is never marked as a handoff
  function automatic chan_cfg_t commit_bank(chan_cfg_t cfg);
    chan_cfg_t result;
    result = cfg;
    result.handoff = 1'b0;
    return result;
  endfunction

  // The handoff's channel is decoded apart
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chan_cfg_t handoff_bank(chan_cfg_t cfg, handoff_t handoff);
    chan_cfg_t result;
    result              = cfg;
    result.prn          = handoff.prn;
    result.start_sample = handoff.start_sample;
    result.carrier_freq = handoff.carrier_freq;
    result.code_rate    = handoff.code_rate;
    result.code_chip    = handoff.code_chip;
    result.code_frac    = handoff.code_frac;
    result.enable       = 1'b1;
    result.handoff      = 1'b1;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */


  // Bank state
  chan_cfg_t     [NumChannels-1:0]                shadow_q;
  logic          [NumChannels-1:0]                dirty_q;
  chan_cfg_t     [NumChannels-1:0]                pending_q;
  logic          [NumChannels-1:0][     GenW-1:0] pending_gen_q;
  logic          [NumChannels-1:0]                pending_valid_q;
  chan_cfg_t     [NumChannels-1:0]                active_q;
  logic          [NumChannels-1:0][     GenW-1:0] active_gen_q;
  logic          [NumChannels-1:0]                refused_q;
  logic          [NumChannels-1:0]                refuse;
  logic          [NumChannels-1:0]                apply;
  logic          [NumChannels-1:0]                handoff_here;
  logic          [       GenW-1:0]                last_gen_q;

  search_cfg_t                                    search_shadow_q;
  assist_entry_t [    NumPrns-1:0]                assist_shadow_q;
  logic                                           search_dirty_q;
  search_cfg_t                                    search_pending_q;
  assist_entry_t [    NumPrns-1:0]                assist_pending_q;
  logic          [       GenW-1:0]                search_pending_gen_q;
  logic                                           search_pending_valid_q;
  search_cfg_t                                    search_active_q;
  assist_entry_t [    NumPrns-1:0]                assist_active_q;
  logic          [       GenW-1:0]                search_active_gen_q;

  logic          [NumChannels-1:0]                wr_chan;
  logic          [  ChanSlots-1:0]                wr_chan_word_sel;
  logic                                           wr_search;
  logic          [SearchSlots-1:0]                wr_search_word_sel;
  logic          [    NumPrns-1:0]                wr_assist;
  logic          [AssistWords-1:0]                wr_assist_word_sel;
  logic                                           wr_databit;
  logic                                           wr_refused;
  logic          [NumChannels-1:0]                wr_refused_clear;
  logic                                           commit;
  logic          [       GenW-1:0]                commit_gen;
  logic          [WriteGroups-1:0][AxilDataW-1:0] wr_data;
  logic          [WriteGroups-1:0][          3:0] wr_strb;
  logic          [  AxilDataW-1:0]                wr_search_data;
  logic          [            3:0]                wr_search_strb;
  bank_read_t                                     read;
  logic                                           handoff_take;

  // Write selects and read enables
  bul_host_bank_decode u_decode (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .reg_wr_i            (reg_wr_i),
      .reg_wr_addr_i       (reg_wr_addr_i),
      .reg_wr_data_i       (reg_wr_data_i),
      .reg_wr_strb_i       (reg_wr_strb_i),
      .aw_load_i           (aw_load_i),
      .aw_addr_i           (aw_addr_i),
      .w_load_i            (w_load_i),
      .w_data_i            (w_data_i),
      .w_strb_i            (w_strb_i),
      .wr_hit_o            (wr_hit_o),
      .rd_start_i          (rd_start_i),
      .hit_addr_i          (hit_addr_i),
      .rd_hit_o            (rd_hit_o),
      .wr_chan_o           (wr_chan),
      .wr_chan_word_sel_o  (wr_chan_word_sel),
      .wr_search_o         (wr_search),
      .wr_search_word_sel_o(wr_search_word_sel),
      .wr_assist_o         (wr_assist),
      .wr_assist_word_sel_o(wr_assist_word_sel),
      .wr_databit_o        (wr_databit),
      .wr_refused_o        (wr_refused),
      .wr_refused_clear_o  (wr_refused_clear),
      .commit_o            (commit),
      .commit_gen_o        (commit_gen),
      .wr_data_o           (wr_data),
      .wr_strb_o           (wr_strb),
      .wr_search_data_o    (wr_search_data),
      .wr_search_strb_o    (wr_search_strb),
      .read_o              (read)
  );

  assign handoff_take = handoff_valid_i && handoff_ready_o;

  // Decode the apply, handoff and refusal of each channel
  always_comb begin
    apply        = '0;
    handoff_here = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (bank_apply_i[l].valid) begin
        apply[bank_apply_i[l].channel] = 1'b1;
      end
    end
    if (handoff_take) begin
      handoff_here[handoff_i.channel] = 1'b1;
    end
    refuse = commit ? dirty_q & (pool_busy_i | handoff_here) : '0;
  end

  // Channel banks. Later assignments win, so a commit replaces the bank that
  // an apply takes in the same clock and a handoff replaces both.
  for (genvar c = 0; c < NumChannels; c++) begin : gen_chan_banks
    logic [AxilDataW-1:0] data;
    logic [          3:0] strb;

    assign data = wr_data[c/GroupChannels];
    assign strb = wr_strb[c/GroupChannels];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q[c]        <= ChanReset;
        dirty_q[c]         <= 1'b0;
        pending_q[c]       <= ChanReset;
        pending_gen_q[c]   <= '0;
        pending_valid_q[c] <= 1'b0;
        active_q[c]        <= ChanReset;
        active_gen_q[c]    <= '0;
      end else begin
        // Apply at the channel's code epoch
        if (apply[c]) begin
          active_q[c]        <= pending_q[c];
          active_gen_q[c]    <= pending_gen_q[c];
          pending_valid_q[c] <= 1'b0;
        end

        // Write the addressed shadow word
        if (wr_chan[c]) begin
          dirty_q[c] <= 1'b1;
          for (int unsigned w = 0; w < ChanSlots; w++) begin
            if (wr_chan_word_sel[w] && chan_field_word(5'(w))) begin
              shadow_q[c] <= chan_word_set(shadow_q[c], 5'(w),
                                           strobe_merge(chan_word(shadow_q[c], 5'(w)), data, strb));
            end
          end
        end

        // Commit the dirty bank unless it is refused
        if (commit && dirty_q[c] && !refuse[c]) begin
          pending_q[c]       <= commit_bank(shadow_q[c]);
          pending_gen_q[c]   <= commit_gen;
          pending_valid_q[c] <= 1'b1;
          dirty_q[c]         <= 1'b0;
        end

        // Hand off on top of the newest bank of the channel
        if (handoff_here[c]) begin
          pending_q[c] <= handoff_bank(pending_valid_q[c] ? pending_q[c] : active_q[c], handoff_i);
          pending_gen_q[c] <= last_gen_q;
          pending_valid_q[c] <= 1'b1;
          shadow_q[c].prn <= handoff_i.prn;
          shadow_q[c].start_sample <= handoff_i.start_sample;
          shadow_q[c].carrier_freq <= handoff_i.carrier_freq;
          shadow_q[c].code_rate <= handoff_i.code_rate;
          shadow_q[c].code_chip <= handoff_i.code_chip;
          shadow_q[c].code_frac <= handoff_i.code_frac;
          shadow_q[c].enable <= 1'b1;
        end
      end
    end
  end

  // Clear refusals, a new refusal wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q  <= '0;
      last_gen_q <= '0;
    end else begin
      if (wr_refused || refuse != '0) begin
        refused_q <= (wr_refused ? refused_q & ~wr_refused_clear : refused_q) | refuse;
      end
      if (commit) begin
        last_gen_q <= commit_gen;
      end
    end
  end

  // Write the search shadow bank, commit it and take it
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
      if (wr_search) begin
        for (int unsigned w = 0; w < SearchSlots; w++) begin
          if (wr_search_word_sel[w]) begin
            search_shadow_q <= search_word_set(
                search_shadow_q,
                4'(w),
                strobe_merge(
                    search_word(search_shadow_q, 4'(w)), wr_search_data, wr_search_strb)
            );
          end
        end
      end
      if (wr_assist != '0) begin
        for (int unsigned p = 0; p < NumPrns; p++) begin
          for (int unsigned w = 0; w < AssistWords; w++) begin
            if (wr_assist[p] && wr_assist_word_sel[w]) begin
              assist_shadow_q[p] <= assist_word_set(
                  assist_shadow_q[p],
                  2'(w),
                  strobe_merge(
                      assist_word(assist_shadow_q[p], 2'(w)), wr_search_data, wr_search_strb)
              );
            end
          end
        end
      end
      if (wr_search || wr_assist != '0 || wr_databit) begin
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

  // Register the addressed word in the third clock of a read
  logic [AxilDataW-1:0] rd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
    end else begin
      case (read.kind)
        ReadGlobal: begin
          case (read.word[2:0])
            3'd0: rd_data_q <= 32'(last_gen_q);
            3'd1: rd_data_q <= 32'(pending_valid_q);
            3'd2: rd_data_q <= 32'(refused_q);
            3'd3: begin
              rd_data_q <= {
                search_active_gen_q, 13'b0, search_dirty_q, search_active_i, search_pending_valid_q
              };
            end
            default: rd_data_q <= 32'(dirty_q);
          endcase
        end
        ReadChan: begin
          if (read.bank == 2'(BankShadow)) begin
            rd_data_q <= chan_word(shadow_q[read.index], read.word);
          end else if (read.bank == 2'(BankPending)) begin
            if (read.word == ChanPendingGen) begin
              rd_data_q <= 32'(pending_gen_q[read.index]);
            end else if (read.word == ChanPendingValid) begin
              rd_data_q <= 32'(pending_valid_q[read.index]);
            end else begin
              rd_data_q <= chan_word(pending_q[read.index], read.word);
            end
          end else if (read.word == ChanActiveGen) begin
            rd_data_q <= 32'(active_gen_q[read.index]);
          end else begin
            rd_data_q <= chan_word(active_q[read.index], read.word);
          end
        end
        ReadSearch: begin
          if (read.bank == 2'd0) begin
            rd_data_q <= search_word(search_shadow_q, read.word[3:0]);
          end else if (read.word[3:0] == SearchGeneration) begin
            rd_data_q <= 32'(search_active_gen_q);
          end else begin
            rd_data_q <= search_word(search_active_q, read.word[3:0]);
          end
        end
        ReadAssist: begin
          if (read.bank == 2'd0) begin
            rd_data_q <= assist_word(assist_shadow_q[read.index], read.word[1:0]);
          end else begin
            rd_data_q <= assist_word(assist_active_q[read.index], read.word[1:0]);
          end
        end
        default: rd_data_q <= '0;
      endcase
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
  `BUL_ASSERT(HandoffChannelInRange, handoff_valid_i |-> handoff_i.channel < ChanCount, clk_i,
              rst_ni)
  `BUL_ASSERT(
      CommitNeverDropped,
      commit |=> (pending_valid_q | refused_q | dirty_q) == ((pending_valid_q | refused_q | dirty_q) | $past
      (dirty_q)), clk_i, rst_ni)

endmodule
