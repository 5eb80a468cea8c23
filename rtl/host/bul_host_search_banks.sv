// Host search bank in SRAM

`include "bul_assert.svh"

module bul_host_search_banks
  import bul_pkg::*;
  import bul_host_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Shadow writes and commits, in the clock the slave performs them
    input  logic                   wr_i,
    input  table_e                 wr_kind_i,
    input  logic   [     PrnW-1:0] wr_index_i,
    input  logic   [          3:0] wr_word_i,
    input  logic   [AxilDataW-1:0] wr_data_i,
    input  logic   [          3:0] wr_strb_i,
    input  logic                   commit_i,
    input  logic   [     GenW-1:0] commit_gen_i,
    output logic                   busy_o,
    output logic                   copying_o,

    // Register reads of table words
    input  logic                   rd_req_i,
    input  table_e                 rd_kind_i,
    input  logic                   rd_active_i,
    input  logic   [     PrnW-1:0] rd_index_i,
    input  logic   [          3:0] rd_word_i,
    output logic                   rd_valid_o,
    output logic   [AxilDataW-1:0] rd_data_o,

    // Scheduler, every read answered two clocks after it
    input  logic                         take_i,
    output logic                         ready_o,
    output search_cfg_t                  search_cfg_o,
    output logic           [NumPrns-1:0] assist_enable_o,
    input  logic                         assist_read_i,
    input  logic           [   PrnW-1:0] assist_prn_i,
    output assist_entry_t                assist_entry_o,
    input  logic                         databit_read_i,
    input  logic           [   PrnW-1:0] databit_prn_i,
    output databit_entry_t               databit_entry_o,

    // Register state
    output logic            dirty_o,
    output logic            pending_valid_o,
    output logic [GenW-1:0] active_gen_o
);

  localparam int unsigned RowW = SearchMacroCount * MacroW;
  localparam int unsigned RowAddrW = 2 + TableIndexW;
  localparam int unsigned DatabitW = $bits(databit_entry_t);
  localparam int unsigned AssistW = $bits(assist_entry_t);
  localparam int unsigned CfgW = $bits(search_cfg_t);
  localparam int unsigned UsedW = CfgW > DatabitW + AssistW ? CfgW : DatabitW + AssistW;
  localparam logic [5:0] MaxBits = 6'd32;
  localparam logic [1:0] LastCopy = 2'd2;

  // Row of one copy of a table entry
  function automatic logic [RowAddrW-1:0] row_address(logic [1:0] copy,
                                                      logic [TableIndexW-1:0] index);
    return {copy, index};
  endfunction

  // Copy of the pair that the select names
  function automatic logic [1:0] pair_copy(logic select);
    return select ? 2'd2 : 2'd1;
  endfunction

  function automatic logic [TableIndexW-1:0] table_index(table_e kind, logic [PrnW-1:0] index);
    return kind == TableSearch ? CfgIndex : {1'b0, index};
  endfunction

  // Row layouts
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic databit_entry_t row_databit(logic [RowW-1:0] row);
    return databit_entry_t'(row[DatabitW-1:0]);
  endfunction

  function automatic assist_entry_t row_assist(logic [RowW-1:0] row);
    return assist_entry_t'(row[DatabitW+:AssistW]);
  endfunction

  function automatic search_cfg_t row_cfg(logic [RowW-1:0] row);
    return search_cfg_t'(row[CfgW-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [RowW-1:0] entry_row(assist_entry_t assist, databit_entry_t databit);
    return RowW'({assist, databit});
  endfunction

  function automatic logic [RowW-1:0] cfg_row(search_cfg_t cfg);
    return RowW'(cfg);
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

  // Assistance entry word layout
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

  // Data-bit entry word layout
  function automatic logic [31:0] databit_word(databit_entry_t entry, logic [1:0] word);
    logic [31:0] data;
    data = '0;
    case (word)
      2'd0:    data = entry.edge_ms;
      2'd1: begin
        data[CellW-1:0] = entry.edge_sample;
        data[21:16]     = entry.bit_count;
      end
      2'd2:    data = entry.signs;
      default: data = '0;
    endcase
    return data;
  endfunction

  // A bit count above the 32 sign bits is written as 32
  function automatic databit_entry_t databit_word_set(databit_entry_t entry, logic [1:0] word,
                                                      logic [31:0] data);
    databit_entry_t result;
    result = entry;
    case (word)
      2'd0: result.edge_ms = data;
      2'd1: begin
        result.edge_sample = data[CellW-1:0];
        result.bit_count   = (data[21:16] > MaxBits) ? MaxBits : data[21:16];
      end
      2'd2: result.signs = data;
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

  // Write one register word into a row
  function automatic logic [RowW-1:0] row_write(
      logic [RowW-1:0] row, table_e kind, logic [3:0] word, logic [31:0] data, logic [3:0] strb);
    search_cfg_t    cfg;
    assist_entry_t  assist;
    databit_entry_t databit;
    logic [RowW-1:0] result;
    cfg     = row_cfg(row);
    assist  = row_assist(row);
    databit = row_databit(row);
    case (kind)
      TableSearch: begin
        result =
            cfg_row(search_word_set(cfg, word, strobe_merge(search_word(cfg, word), data, strb)));
      end
      TableAssist: begin
        result = entry_row(
            assist_word_set(
                assist, word[1:0], strobe_merge(assist_word(assist, word[1:0]), data, strb)
            ),
            databit
        );
      end
      default: begin
        result = entry_row(
            assist,
            databit_word_set(
                databit, word[1:0], strobe_merge(databit_word(databit, word[1:0]), data, strb))
        );
      end
    endcase
    return result;
  endfunction

  // Read one register word from a row
  function automatic logic [31:0] row_word(logic [RowW-1:0] row, table_e kind, logic [3:0] word);
    logic [31:0] data;
    case (kind)
      TableSearch: data = search_word(row_cfg(row), word);
      TableAssist: data = assist_word(row_assist(row), word[1:0]);
      default: data = databit_word(row_databit(row), word[1:0]);
    endcase
    return data;
  endfunction

  typedef enum logic [1:0] {
    JobNone,
    JobCopy,
    JobRead,
    JobWrite
  } job_e;

  typedef enum logic [1:0] {
    PhaseRead,
    PhaseWait,
    PhaseWrite
  } phase_e;

  // Bank state
  logic                                  dirty_q;
  logic                                  pending_valid_q;
  logic   [       GenW-1:0]              pending_gen_q;
  logic   [       GenW-1:0]              active_gen_q;
  logic                                  select_q;
  logic   [    NumPrns-1:0]              enable_shadow_q;
  logic   [            1:0][NumPrns-1:0] enable_pair_q;
  logic                                  take;
  logic                                  flip;

  // Jobs
  job_e                                  job_q;
  phase_e                                phase_q;
  logic                                  copy_q;
  logic   [TableIndexW-1:0]              copy_index_q;
  logic                                  wr_job_q;
  table_e                                wr_kind_q;
  logic   [TableIndexW-1:0]              wr_index_q;
  logic   [            3:0]              wr_word_q;
  logic   [  AxilDataW-1:0]              wr_data_q;
  logic   [            3:0]              wr_strb_q;
  logic                                  rd_job_q;
  table_e                                rd_kind_q;
  logic                                  rd_active_q;
  logic   [TableIndexW-1:0]              rd_index_q;
  logic   [            3:0]              rd_word_q;
  logic                                  init_q;
  logic   [            1:0]              init_copy_q;
  logic   [TableIndexW-1:0]              init_index_q;

  // Macro port
  logic                                  port_read;
  logic   [   RowAddrW-1:0]              port_addr;
  logic                                  req;
  logic                                  we;
  logic   [   RowAddrW-1:0]              addr;
  logic   [       RowW-1:0]              wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [       RowW-1:0]              rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [      UsedW-1:0]              out_q;
  logic                                  read_last_q;
  logic   [   RowAddrW-1:0]              job_source;
  logic   [   RowAddrW-1:0]              job_target;
  logic                                  job_read;
  logic                                  job_write;

  // A command start takes the pending bank once its copy has ended
  assign ready_o = !copy_q && !init_q;
  assign take = take_i && ready_o;
  assign flip = take && pending_valid_q;

  // The scheduler's reads take the port first, so their data is fixed. A take
  // reads the search fields of the copy that becomes active.
  assign port_read = take || assist_read_i || databit_read_i;

  always_comb begin
    if (take) begin
      port_addr = row_address(pair_copy(select_q ^ pending_valid_q), CfgIndex);
    end else if (assist_read_i) begin
      port_addr = row_address(pair_copy(select_q), {1'b0, assist_prn_i});
    end else begin
      port_addr = row_address(pair_copy(select_q), {1'b0, databit_prn_i});
    end
  end

  // Rows that a job reads and writes
  always_comb begin
    unique case (job_q)
      JobCopy: begin
        job_source = row_address(CopyShadow, copy_index_q);
        job_target = row_address(pair_copy(!select_q), copy_index_q);
      end
      JobRead: begin
        job_source = row_address(rd_active_q ? pair_copy(select_q) : CopyShadow, rd_index_q);
        job_target = job_source;
      end
      default: begin
        job_source = row_address(CopyShadow, wr_index_q);
        job_target = job_source;
      end
    endcase
  end

  assign job_read = job_q != JobNone && phase_q == PhaseRead && !port_read && !init_q;
  assign job_write = (job_q == JobCopy || job_q == JobWrite) && phase_q == PhaseWrite && !port_read;

  // Drive the macro port. RAM contents are never assumed, so every row in use
  // is written with the reset bank before the first job.
  always_comb begin
    req   = 1'b0;
    we    = 1'b0;
    addr  = job_source;
    wdata = RowW'(out_q);
    if (port_read) begin
      req  = 1'b1;
      addr = port_addr;
    end else if (init_q) begin
      req   = 1'b1;
      we    = 1'b1;
      addr  = row_address(init_copy_q, init_index_q);
      wdata = '0;
    end else if (job_read) begin
      req = 1'b1;
    end else if (job_write) begin
      req  = 1'b1;
      we   = 1'b1;
      addr = job_target;
      if (job_q == JobWrite) begin
        wdata = row_write(RowW'(out_q), wr_kind_q, wr_word_q, wr_data_q, wr_strb_q);
      end
    end
  end

  for (genvar m = 0; m < SearchMacroCount; m++) begin : gen_macros
    bul_sram_1p #(
        .Depth(1 << RowAddrW),
        .Width(MacroW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata[m*MacroW+:MacroW]),
        .rdata_o(rdata[m*MacroW+:MacroW])
    );
  end

  // Register the macro output after every read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_last_q <= 1'b0;
    end else begin
      read_last_q <= req && !we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_last_q) begin
      out_q <= rdata[UsedW-1:0];
    end
  end

  // Walk the rows in use once after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q       <= 1'b1;
      init_copy_q  <= '0;
      init_index_q <= '0;
    end else if (init_q && !port_read) begin
      if (init_index_q != CfgIndex) begin
        init_index_q <= init_index_q + 1'b1;
      end else begin
        init_index_q <= '0;
        init_copy_q  <= init_copy_q + 1'b1;
        if (init_copy_q == LastCopy) begin
          init_q <= 1'b0;
        end
      end
    end
  end

  // Run one job at a time: a copy of every row, then a register read, then a
  // shadow write. The row read comes back two clocks later, and a scheduler
  // read in the clock of the write sends the job back to its read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q        <= JobNone;
      phase_q      <= PhaseRead;
      copy_index_q <= '0;
    end else begin
      unique case (phase_q)
        PhaseRead: begin
          if (job_q == JobNone) begin
            if (init_q) begin
              job_q <= JobNone;
            end else if (copy_q) begin
              job_q        <= JobCopy;
              copy_index_q <= '0;
            end else if (rd_job_q) begin
              job_q <= JobRead;
            end else if (wr_job_q) begin
              job_q <= JobWrite;
            end
          end else if (job_read) begin
            phase_q <= PhaseWait;
          end
        end

        PhaseWait: phase_q <= PhaseWrite;

        PhaseWrite: begin
          phase_q <= PhaseRead;
          if (job_q == JobRead) begin
            job_q <= JobNone;
          end else if (job_write) begin
            if (job_q == JobCopy && copy_index_q != CfgIndex) begin
              copy_index_q <= copy_index_q + 1'b1;
            end else begin
              job_q <= JobNone;
            end
          end
        end

        default: phase_q <= PhaseRead;
      endcase
    end
  end

  // Hold each request until its job ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_job_q    <= 1'b0;
      wr_kind_q   <= TableSearch;
      wr_index_q  <= '0;
      wr_word_q   <= '0;
      wr_data_q   <= '0;
      wr_strb_q   <= '0;
      rd_job_q    <= 1'b0;
      rd_kind_q   <= TableSearch;
      rd_active_q <= 1'b0;
      rd_index_q  <= '0;
      rd_word_q   <= '0;
    end else begin
      if (job_q == JobWrite && job_write) begin
        wr_job_q <= 1'b0;
      end
      if (wr_i) begin
        wr_job_q   <= 1'b1;
        wr_kind_q  <= wr_kind_i;
        wr_index_q <= table_index(wr_kind_i, wr_index_i);
        wr_word_q  <= wr_word_i;
        wr_data_q  <= wr_data_i;
        wr_strb_q  <= wr_strb_i;
      end
      if (rd_valid_o) begin
        rd_job_q <= 1'b0;
      end
      if (rd_req_i) begin
        rd_job_q    <= 1'b1;
        rd_kind_q   <= rd_kind_i;
        rd_active_q <= rd_active_i;
        rd_index_q  <= table_index(rd_kind_i, rd_index_i);
        rd_word_q   <= rd_word_i;
      end
    end
  end

  // Commit, take and the enable bits that a command start needs at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q         <= 1'b0;
      pending_valid_q <= 1'b0;
      pending_gen_q   <= '0;
      active_gen_q    <= '0;
      select_q        <= 1'b0;
      enable_shadow_q <= '0;
      enable_pair_q   <= '0;
      copy_q          <= 1'b0;
    end else begin
      if (wr_i) begin
        dirty_q <= 1'b1;
        if (wr_kind_i == TableAssist && wr_word_i == 4'd2 && wr_strb_i[0]) begin
          enable_shadow_q[wr_index_i] <= wr_data_i[0];
        end
      end

      // Flip the pair at a command start, so the take writes no RAM
      if (flip) begin
        select_q        <= !select_q;
        active_gen_q    <= pending_gen_q;
        pending_valid_q <= 1'b0;
      end

      // Mark the commit pending at once and copy its rows in the background
      if (commit_i && dirty_q) begin
        dirty_q                         <= 1'b0;
        pending_valid_q                 <= 1'b1;
        pending_gen_q                   <= commit_gen_i;
        enable_pair_q[!(select_q^flip)] <= enable_shadow_q;
        copy_q                          <= 1'b1;
      end
      if (job_q == JobCopy && job_write && copy_index_q == CfgIndex) begin
        copy_q <= 1'b0;
      end
    end
  end

  // Measure the copy against its bound
  logic [7:0] copy_clocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_clocks_q <= '0;
    end else if (!copy_q) begin
      copy_clocks_q <= '0;
    end else if (copy_clocks_q != '1) begin
      copy_clocks_q <= copy_clocks_q + 1'b1;
    end
  end

  // Outputs
  assign busy_o          = init_q || copy_q || job_q != JobNone || wr_job_q || rd_job_q;
  assign copying_o       = copy_q;
  assign rd_valid_o      = job_q == JobRead && phase_q == PhaseWrite;
  assign rd_data_o       = row_word(RowW'(out_q), rd_kind_q, rd_word_q);
  assign search_cfg_o    = row_cfg(RowW'(out_q));
  assign assist_entry_o  = row_assist(RowW'(out_q));
  assign databit_entry_o = row_databit(RowW'(out_q));
  assign assist_enable_o = enable_pair_q[select_q];
  assign dirty_o         = dirty_q;
  assign pending_valid_o = pending_valid_q;
  assign active_gen_o    = active_gen_q;

  `BUL_ASSERT(PortReadsApart, $onehot0({take, assist_read_i, databit_read_i}), clk_i, rst_ni)
  `BUL_ASSERT(PortReadAfterInit, assist_read_i || databit_read_i |-> !init_q, clk_i, rst_ni)
  `BUL_ASSERT(CopyNeverWritesActive, we && job_q == JobCopy |-> addr[RowAddrW-1-:2] != pair_copy(
                                     select_q), clk_i, rst_ni)
  `BUL_ASSERT(CopyEndsInTime, copy_clocks_q < 8'(CopyClocks), clk_i, rst_ni)
  `BUL_ASSERT(WriteNotDuringJob, wr_i |-> !busy_o, clk_i, rst_ni)
  `BUL_ASSERT(CommitNotDuringJob, commit_i |-> !busy_o, clk_i, rst_ni)
  `BUL_ASSERT(ReadNotDuringRead, rd_req_i |-> !rd_job_q, clk_i, rst_ni)
`ifndef BUL_SYNTH
  // Follow each assistance read to its answer
  logic [1:0] assist_read_q;
  logic [PrnW-1:0] assist_prn_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assist_read_q <= '0;
      assist_prn_q  <= '{default: '0};
    end else begin
      assist_read_q   <= {assist_read_q[0], assist_read_i};
      assist_prn_q[0] <= assist_prn_i;
      assist_prn_q[1] <= assist_prn_q[0];
    end
  end

  `BUL_ASSERT(EnableMatchesRam,
              assist_read_q[1] |-> assist_entry_o.enable == assist_enable_o[assist_prn_q[1]],
              clk_i, rst_ni)
`endif

endmodule
