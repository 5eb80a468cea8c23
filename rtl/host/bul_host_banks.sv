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

    output search_cfg_t                  search_cfg_o,
    output logic           [NumPrns-1:0] assist_enable_o,
    output logic           [   GenW-1:0] search_generation_o,
    input  logic                         search_take_i,
    output logic                         search_ready_o,
    input  logic                         search_active_i,
    input  logic                         assist_read_i,
    input  logic           [   PrnW-1:0] assist_prn_i,
    output assist_entry_t                assist_entry_o,
    input  logic                         databit_read_i,
    input  logic           [   PrnW-1:0] databit_prn_i,
    output databit_entry_t               databit_entry_o,

    input  logic                       handoff_valid_i,
    output logic                       handoff_ready_o,
    input  handoff_t                   handoff_i,
    input  logic     [NumChannels-1:0] pool_busy_i,

    output logic commit_refused_o
);


  // Bank state
  logic       [NumChannels-1:0]                dirty;
  logic       [NumChannels-1:0]                pending_valid;
  logic       [NumChannels-1:0]                pending_due;
  logic       [NumChannels-1:0][     GenW-1:0] pending_gen;
  logic       [NumChannels-1:0][     GenW-1:0] active_gen;
  logic       [NumChannels-1:0]                refused_q;
  logic       [NumChannels-1:0]                refuse;
  logic       [       GenW-1:0]                last_gen_q;
  logic                                        chan_busy;
  logic                                        copying;
  logic                                        chan_rd_valid;
  logic       [  AxilDataW-1:0]                chan_rd_data;

  logic                                        search_busy;
  logic                                        search_copying;
  logic                                        search_dirty;
  logic                                        search_pending_valid;
  logic       [       GenW-1:0]                search_active_gen;
  logic                                        search_word_read;
  logic                                        search_rd_valid;
  logic       [  AxilDataW-1:0]                search_rd_data;
  table_e                                      search_rd_kind;

  logic       [NumChannels-1:0]                wr_chan;
  logic       [            4:0]                wr_chan_word;
  logic                                        wr_table;
  table_e                                      wr_table_kind;
  logic       [       PrnW-1:0]                wr_table_index;
  logic       [            3:0]                wr_table_word;
  logic                                        wr_refused;
  logic       [NumChannels-1:0]                wr_refused_clear;
  logic                                        commit;
  logic       [       GenW-1:0]                commit_gen;
  logic       [WriteGroups-1:0][AxilDataW-1:0] wr_data;
  logic       [WriteGroups-1:0][          3:0] wr_strb;
  logic       [  AxilDataW-1:0]                wr_search_data;
  logic       [            3:0]                wr_search_strb;
  bank_read_t                                  read;
  logic                                        chan_word_read;
  logic                                        handoff_take;

  // Write selects and read enables
  bul_host_bank_decode u_decode (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_wr_i          (reg_wr_i),
      .reg_wr_addr_i     (reg_wr_addr_i),
      .reg_wr_data_i     (reg_wr_data_i),
      .reg_wr_strb_i     (reg_wr_strb_i),
      .aw_load_i         (aw_load_i),
      .aw_addr_i         (aw_addr_i),
      .w_load_i          (w_load_i),
      .w_data_i          (w_data_i),
      .w_strb_i          (w_strb_i),
      .wr_hit_o          (wr_hit_o),
      .rd_start_i        (rd_start_i),
      .hit_addr_i        (hit_addr_i),
      .rd_hit_o          (rd_hit_o),
      .wr_chan_o         (wr_chan),
      .wr_chan_word_o    (wr_chan_word),
      .wr_table_o        (wr_table),
      .wr_table_kind_o   (wr_table_kind),
      .wr_table_index_o  (wr_table_index),
      .wr_table_word_o   (wr_table_word),
      .wr_refused_o      (wr_refused),
      .wr_refused_clear_o(wr_refused_clear),
      .commit_o          (commit),
      .commit_gen_o      (commit_gen),
      .wr_data_o         (wr_data),
      .wr_strb_o         (wr_strb),
      .wr_search_data_o  (wr_search_data),
      .wr_search_strb_o  (wr_search_strb),
      .read_o            (read)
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

  // Search bank, assistance and data-bit tables in SRAM
  bul_host_search_banks u_search_banks (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_i           (wr_table),
      .wr_kind_i      (wr_table_kind),
      .wr_index_i     (wr_table_index),
      .wr_word_i      (wr_table_word),
      .wr_data_i      (wr_search_data),
      .wr_strb_i      (wr_search_strb),
      .commit_i       (commit),
      .commit_gen_i   (commit_gen),
      .busy_o         (search_busy),
      .copying_o      (search_copying),
      .rd_req_i       (search_word_read),
      .rd_kind_i      (search_rd_kind),
      .rd_active_i    (read.bank[0]),
      .rd_index_i     (read.index),
      .rd_word_i      (read.word[3:0]),
      .rd_valid_o     (search_rd_valid),
      .rd_data_o      (search_rd_data),
      .take_i         (search_take_i),
      .ready_o        (search_ready_o),
      .search_cfg_o   (search_cfg_o),
      .assist_enable_o(assist_enable_o),
      .assist_read_i  (assist_read_i),
      .assist_prn_i   (assist_prn_i),
      .assist_entry_o (assist_entry_o),
      .databit_read_i (databit_read_i),
      .databit_prn_i  (databit_prn_i),
      .databit_entry_o(databit_entry_o),
      .dirty_o        (search_dirty),
      .pending_valid_o(search_pending_valid),
      .active_gen_o   (search_active_gen)
  );

  // Hold a bank write while its banks are busy, while any copy runs, or while
  // a handoff is offered. COMMIT waits for both bank sets.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic chan_write_address(logic [AxilAddrW-1:0] addr);
    return addr[15:13] == 3'b001;
  endfunction

  function automatic logic search_write_address(logic [AxilAddrW-1:0] addr);
    return addr[15:11] == 5'b00001 || (addr[15:12] == 4'h1 && !addr[10]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    wr_hold_o = 1'b0;
    if (wr_held_addr_i == AddrCommit) begin
      wr_hold_o = chan_busy || search_busy || handoff_valid_i;
    end else if (chan_write_address(wr_held_addr_i)) begin
      wr_hold_o = chan_busy || search_copying || handoff_valid_i;
    end else if (search_write_address(wr_held_addr_i)) begin
      wr_hold_o = search_busy || copying || handoff_valid_i;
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

  // Register the addressed word in the third clock of a read. Channel bank
  // words come from the macros when the lane's port is free, and the read
  // then ends later.
  logic [AxilDataW-1:0] rd_data_q;
  logic                 rd_done_q;

  assign chan_word_read = read.kind == ReadChan &&
      !(read.bank == 2'(BankPending) && (read.word == ChanPendingGen || read.word == ChanPendingValid)) &&
      !(read.bank == 2'(BankActive) && read.word == ChanActiveGen);

  // Every search word but the active generation comes from the macros
  assign search_word_read = read.kind == ReadAssist || read.kind == ReadDatabit ||
      (read.kind == ReadSearch && !(read.bank[0] && read.word[3:0] == SearchGeneration));

  always_comb begin
    unique case (read.kind)
      ReadAssist: search_rd_kind = TableAssist;
      ReadDatabit: search_rd_kind = TableDatabit;
      default: search_rd_kind = TableSearch;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
      rd_done_q <= 1'b0;
    end else begin
      rd_done_q <= read.kind != ReadNone && !chan_word_read && !search_word_read ||
          chan_rd_valid || search_rd_valid;
      case (read.kind)
        ReadGlobal: begin
          case (read.word[2:0])
            3'd0: rd_data_q <= 32'(last_gen_q);
            3'd1: rd_data_q <= 32'(pending_valid);
            3'd2: rd_data_q <= 32'(refused_q);
            3'd3: begin
              rd_data_q <= {
                search_active_gen,
                11'b0,
                copying || search_copying,
                1'b0,
                search_dirty,
                search_active_i,
                search_pending_valid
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
          rd_data_q <= search_word_read ? '0 : 32'(search_active_gen);
        end
        ReadAssist, ReadDatabit: rd_data_q <= '0;
        default: begin
          if (chan_rd_valid) begin
            rd_data_q <= chan_rd_data;
          end else if (search_rd_valid) begin
            rd_data_q <= search_rd_data;
          end else begin
            rd_data_q <= '0;
          end
        end
      endcase
    end
  end

  assign rd_data_o           = rd_data_q;
  assign rd_done_o           = rd_done_q;
  assign rd_wait_o           = chan_word_read || search_word_read;

  // Outputs
  assign search_generation_o = search_active_gen;
  assign commit_refused_o    = |refuse;

  // Accept handoffs out of reset while no bank job or copy runs
  logic handoff_enable_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handoff_enable_q <= 1'b0;
    end else begin
      handoff_enable_q <= 1'b1;
    end
  end
  assign handoff_ready_o = handoff_enable_q && !chan_busy && !search_copying;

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
  `BUL_ASSERT(OneBankReadAtATime, !(chan_rd_valid && search_rd_valid), clk_i, rst_ni)
  `BUL_ASSERT(HandoffChannelInRange, handoff_valid_i |-> handoff_i.channel < ChanCount, clk_i,
              rst_ni)
  `BUL_ASSERT(
      CommitNeverDropped,
      commit |=> (pending_valid | refused_q | dirty) == ((pending_valid | refused_q | dirty) | $past
      (dirty)), clk_i, rst_ni)

endmodule
