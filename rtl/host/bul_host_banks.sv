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
    output logic                 rd_wait_o,
    output logic                 rd_done_o,
    output logic                 wr_hold_o,
    input  logic [AxilAddrW-1:0] wr_held_addr_i,

    output chan_take_t   [NumChannels-1:0]           chan_take_o,
    output logic         [NumChannels-1:0][GenW-1:0] chan_pending_generation_o,
    output logic         [NumChannels-1:0]           chan_pending_valid_o,
    input  bank_apply_t  [   NumLanes-1:0]           bank_apply_i,
    output slot_return_t [   NumLanes-1:0]           slot_return_o,
    input  logic                                     active_read_i,
    input  logic         [      ChanW-1:0]           active_channel_i,
    output logic                                     active_ready_o,
    output chan_cfg_t                                active_cfg_o,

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


  // Bank state
  logic          [NumChannels-1:0]                dirty;
  logic          [NumChannels-1:0]                pending_valid;
  logic          [NumChannels-1:0]                pending_due;
  logic          [NumChannels-1:0][     GenW-1:0] pending_gen;
  logic          [NumChannels-1:0][     GenW-1:0] active_gen;
  logic          [NumChannels-1:0]                refused_q;
  logic          [NumChannels-1:0]                refuse;
  logic          [       GenW-1:0]                last_gen_q;
  logic                                           chan_busy;
  logic                                           copying;
  logic                                           chan_rd_valid;
  logic          [  AxilDataW-1:0]                chan_rd_data;

  search_cfg_t                                    search_shadow_q;
  assist_entry_t [    NumPrns-1:0]                assist_shadow_q;
  logic                                           search_dirty_q;
  search_cfg_t                                    search_pending_q;
  assist_entry_t [    NumPrns-1:0]                assist_pending_q;
  logic          [       GenW-1:0]                search_pending_gen_q;
  logic                                           search_pending_valid_q;
  logic          [       DueW-1:0]                search_window_q;
  search_cfg_t                                    search_active_q;
  assist_entry_t [    NumPrns-1:0]                assist_active_q;
  logic          [       GenW-1:0]                search_active_gen_q;
  logic                                           search_take;

  logic          [NumChannels-1:0]                wr_chan;
  logic          [            4:0]                wr_chan_word;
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
  logic                                           chan_word_read;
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
      .wr_chan_word_o      (wr_chan_word),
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

  // Channel banks in SRAM
  bul_host_chan_banks u_chan_banks (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .wr_chan_i                (wr_chan),
      .wr_word_i                (wr_chan_word),
      .wr_data_i                (wr_data[0]),
      .wr_strb_i                (wr_strb[0]),
      .commit_i                 (commit),
      .commit_gen_i             (commit_gen),
      .last_gen_i               (last_gen_q),
      .pool_busy_i              (pool_busy_i),
      .refuse_o                 (refuse),
      .busy_o                   (chan_busy),
      .copying_o                (copying),
      .rd_req_i                 (chan_word_read),
      .rd_bank_i                (read.bank),
      .rd_channel_i             (read.index),
      .rd_word_i                (read.word),
      .rd_valid_o               (chan_rd_valid),
      .rd_data_o                (chan_rd_data),
      .handoff_take_i           (handoff_take),
      .handoff_i                (handoff_i),
      .chan_take_o              (chan_take_o),
      .chan_pending_generation_o(chan_pending_generation_o),
      .chan_pending_ready_o     (chan_pending_valid_o),
      .bank_apply_i             (bank_apply_i),
      .slot_return_o            (slot_return_o),
      .active_read_i            (active_read_i),
      .active_channel_i         (active_channel_i),
      .active_ready_o           (active_ready_o),
      .active_cfg_o             (active_cfg_o),
      .dirty_o                  (dirty),
      .pending_valid_o          (pending_valid),
      .pending_due_o            (pending_due),
      .pending_gen_o            (pending_gen),
      .active_gen_o             (active_gen)
  );

  // Hold a bank write while the banks are busy or a handoff is offered
  function automatic logic bank_write(logic [AxilAddrW-1:0] addr);
    return addr == AddrCommit || addr[15:11] == 5'b00001 || addr[15:13] == 3'b001 ||
        (addr[15:12] == 4'h1 && !addr[10]);
  endfunction

  assign wr_hold_o = bank_write(wr_held_addr_i) && (chan_busy || handoff_valid_i);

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

  // A pending search bank is taken at a command start on or after its due clock
  logic search_due;

  assign search_due  = search_pending_valid_q && search_window_q == '0;
  assign search_take = search_take_i && search_due;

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
      search_window_q        <= '0;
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
      if (search_window_q != '0) begin
        search_window_q <= search_window_q - 1'b1;
      end
      if (search_take) begin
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
        search_window_q        <= DueW'(SetupWindow - 1);
        search_dirty_q         <= 1'b0;
      end
    end
  end

  // Register the addressed word in the third clock of a read. Channel bank
  // words come from the macros when the lane's port is free, and the read
  // then ends later.
  logic [AxilDataW-1:0] rd_data_q;
  logic                 rd_done_q;

  assign chan_word_read = read.kind == ReadChan &&
      !(read.bank == 2'(BankPending) && (read.word == ChanPendingGen || read.word == ChanPendingValid)) &&
      !(read.bank == 2'(BankActive) && read.word == ChanActiveGen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
      rd_done_q <= 1'b0;
    end else begin
      rd_done_q <= read.kind != ReadNone && !chan_word_read || chan_rd_valid;
      case (read.kind)
        ReadGlobal: begin
          case (read.word[2:0])
            3'd0: rd_data_q <= 32'(last_gen_q);
            3'd1: rd_data_q <= 32'(pending_valid);
            3'd2: rd_data_q <= 32'(refused_q);
            3'd3: begin
              rd_data_q <= {
                search_active_gen_q,
                11'b0,
                copying,
                search_due,
                search_dirty_q,
                search_active_i,
                search_pending_valid_q
              };
            end
            default: rd_data_q <= 32'(dirty);
          endcase
        end
        ReadChan: begin
          if (read.bank == 2'(BankPending) && read.word == ChanPendingGen) begin
            rd_data_q <= 32'(pending_gen[read.index]);
          end else if (read.bank == 2'(BankPending) && read.word == ChanPendingValid) begin
            rd_data_q <= {30'b0, pending_due[read.index], pending_valid[read.index]};
          end else if (read.bank == 2'(BankActive) && read.word == ChanActiveGen) begin
            rd_data_q <= 32'(active_gen[read.index]);
          end else begin
            rd_data_q <= '0;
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
        default: rd_data_q <= chan_rd_valid ? chan_rd_data : '0;
      endcase
    end
  end

  assign rd_data_o           = rd_data_q;
  assign rd_done_o           = rd_done_q;
  assign rd_wait_o           = chan_word_read;

  // Outputs
  assign search_cfg_o        = search_active_q;
  assign assist_o            = assist_active_q;
  assign search_generation_o = search_active_gen_q;
  assign commit_refused_o    = |refuse;

  // The data-bit table follows the search bank's commit and take
  assign search_commit_o     = commit && search_dirty_q;
  assign search_taken_o      = search_take;

  // Accept handoffs whenever out of reset
  logic handoff_enable_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handoff_enable_q <= 1'b0;
    end else begin
      handoff_enable_q <= 1'b1;
    end
  end
  assign handoff_ready_o = handoff_enable_q && !chan_busy;

  // Invariants of the apply protocol
  for (genvar l = 0; l < NumLanes; l++) begin : gen_apply_checks
    `BUL_ASSERT(ApplyChannelInRange, bank_apply_i[l].valid |-> bank_apply_i[l].channel < ChanCount,
                clk_i, rst_ni)
    `BUL_ASSERT(
        ApplyOwnLane,
        bank_apply_i[l].valid |-> (bank_apply_i[l].channel >= ChanW'(SlotsPerLane)) == (l == 1),
        clk_i, rst_ni)
    `BUL_ASSERT(ApplyOnlyDue, bank_apply_i[l].valid |-> pending_due[bank_apply_i[l].channel], clk_i,
                rst_ni)
    `BUL_ASSERT(ApplyGenerationMatches,
                bank_apply_i[l].valid |->
                bank_apply_i[l].generation == pending_gen[bank_apply_i[l].channel],
                clk_i, rst_ni)
  end
  `BUL_ASSERT(NoBankWriteWhileBusy, !(wr_hold_o && reg_wr_i && reg_wr_addr_i == wr_held_addr_i),
              clk_i, rst_ni)
  `BUL_ASSERT(HandoffChannelInRange, handoff_valid_i |-> handoff_i.channel < ChanCount, clk_i,
              rst_ni)
  `BUL_ASSERT(
      CommitNeverDropped,
      commit |=> (pending_valid | refused_q | dirty) == ((pending_valid | refused_q | dirty) | $past
      (dirty)), clk_i, rst_ni)

endmodule
