// Host bank address decode

`include "bul_assert.svh"

module bul_host_bank_decode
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
    output logic                 rd_hit_o,

    // Writes
    output logic   [NumChannels-1:0]                wr_chan_o,
    output logic   [            4:0]                wr_chan_word_o,
    output logic                                    wr_table_o,
    output table_e                                  wr_table_kind_o,
    output logic   [       PrnW-1:0]                wr_table_index_o,
    output logic   [            3:0]                wr_table_word_o,
    output logic                                    wr_refused_o,
    output logic   [NumChannels-1:0]                wr_refused_clear_o,
    output logic                                    commit_o,
    output logic   [       GenW-1:0]                commit_gen_o,
    output logic   [WriteGroups-1:0][AxilDataW-1:0] wr_data_o,
    output logic   [WriteGroups-1:0][          3:0] wr_strb_o,
    output logic   [  AxilDataW-1:0]                wr_search_data_o,
    output logic   [            3:0]                wr_search_strb_o,

    // Read
    output bank_read_t read_o
);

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
  logic   [NumChannels-1:0]                wr_chan_sel_q;
  logic   [            4:0]                wr_chan_word_q;
  logic                                    wr_table_sel_q;
  table_e                                  wr_table_kind_q;
  logic   [       PrnW-1:0]                wr_table_index_q;
  logic   [            3:0]                wr_table_word_q;
  logic                                    wr_commit_sel_q;
  logic                                    wr_refused_sel_q;
  logic   [       GenW-1:0]                wr_gen_q;
  logic   [NumChannels-1:0]                wr_refused_clear_q;
  logic   [WriteGroups-1:0][AxilDataW-1:0] wr_data_q;
  logic   [WriteGroups-1:0][          3:0] wr_strb_q;
  logic   [  AxilDataW-1:0]                wr_search_data_q;
  logic   [            3:0]                wr_search_strb_q;

  logic   [NumChannels-1:0]                wr_chan;
  logic                                    wr_refused;
  logic                                    commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_chan_sel_q      <= '0;
      wr_chan_word_q     <= '0;
      wr_table_sel_q     <= 1'b0;
      wr_table_kind_q    <= TableSearch;
      wr_table_index_q   <= '0;
      wr_table_word_q    <= '0;
      wr_commit_sel_q    <= 1'b0;
      wr_refused_sel_q   <= 1'b0;
      wr_gen_q           <= '0;
      wr_refused_clear_q <= '0;
    end else begin
      if (aw_load_i) begin
        for (int unsigned c = 0; c < NumChannels; c++) begin
          wr_chan_sel_q[c] <= chan_write(aw_addr_i) && aw_addr_i[11:7] == ChanW'(c);
        end
        wr_chan_word_q <= aw_addr_i[6:2];
        wr_table_sel_q <= search_write(
            aw_addr_i
        ) || assist_write(
            aw_addr_i
        ) || databit_write(
            aw_addr_i
        );
        if (search_write(aw_addr_i)) begin
          wr_table_kind_q <= TableSearch;
          wr_table_word_q <= aw_addr_i[5:2];
        end else begin
          wr_table_kind_q <= assist_write(aw_addr_i) ? TableAssist : TableDatabit;
          wr_table_word_q <= {2'b00, aw_addr_i[3:2]};
        end
        wr_table_index_q <= aw_addr_i[8:4];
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
  end

  assign wr_refused = reg_wr_i && wr_refused_sel_q;
  assign commit = reg_wr_i && wr_commit_sel_q;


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
      if ((addr[15:9] == 7'h0C || addr[15:9] == 7'h0E) && addr[3:2] < DatabitWords) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  assign wr_hit_o = bank_hit(reg_wr_addr_i);
  assign rd_hit_o = bank_hit(hit_addr_i);

  // Read pipeline. The clock after the address is held registers the decoded
  // read, the next clock moves it to the banks, and the banks register the
  // addressed word in the third clock. The index and word load only on a
  // read, so an idle clock moves no more than the kind.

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

  // Classify a bank address
  function automatic bank_read_t read_decode(logic [AxilAddrW-1:0] addr);
    bank_read_t read;
    read = '0;
    read.index = addr[11:7];
    read.word = addr[6:2];
    for (int unsigned b = 0; b < ChanBanks; b++) begin
      if (addr[15:12] == 4'(2 + 2 * b) && addr[11:7] < ChanCount && chan_readable(
              b, addr[6:2]
          )) begin
        read.kind = ReadChan;
        read.bank = 2'(b);
      end
    end
    if (addr[15:6] == 10'h020 || addr[15:6] == 10'h024) begin
      read.kind  = ReadSearch;
      read.bank  = {1'b0, addr[8]};
      read.index = '0;
      read.word  = {1'b0, addr[5:2]};
    end
    if (addr[15:9] == 7'h08 || addr[15:9] == 7'h0A) begin
      read.kind  = ReadAssist;
      read.bank  = {1'b0, addr[10]};
      read.index = addr[8:4];
      read.word  = {3'b0, addr[3:2]};
    end
    if (addr[15:9] == 7'h0C || addr[15:9] == 7'h0E) begin
      read.kind  = ReadDatabit;
      read.bank  = {1'b0, addr[10]};
      read.index = addr[8:4];
      read.word  = {3'b0, addr[3:2]};
    end
    if (addr == AddrCommit) begin
      read.kind = ReadGlobal;
      read.word = 5'd0;
    end
    if (addr == AddrCommitPending) begin
      read.kind = ReadGlobal;
      read.word = 5'd1;
    end
    if (addr == AddrCommitRefused) begin
      read.kind = ReadGlobal;
      read.word = 5'd2;
    end
    if (addr == AddrSearchStatus) begin
      read.kind = ReadGlobal;
      read.word = 5'd3;
    end
    if (addr == AddrShadowDirty) begin
      read.kind = ReadGlobal;
      read.word = 5'd4;
    end
    return read;
  endfunction

  logic       rd_start;
  bank_read_t read_q;
  bank_read_t read_en_q;

  assign rd_start = rd_start_i && bank_hit(hit_addr_i);

  // Decode the held address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else if (rd_start) begin
      read_q <= read_decode(hit_addr_i);
    end else begin
      read_q.kind <= ReadNone;
    end
  end

  // Pass the read to the banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_en_q <= '0;
    end else if (read_q.kind != ReadNone) begin
      read_en_q <= read_q;
    end else begin
      read_en_q.kind <= ReadNone;
    end
  end

  // Outputs
  assign wr_chan_o          = wr_chan;
  assign wr_chan_word_o     = wr_chan_word_q;
  assign wr_table_o         = reg_wr_i && wr_table_sel_q;
  assign wr_table_kind_o    = wr_table_kind_q;
  assign wr_table_index_o   = wr_table_index_q;
  assign wr_table_word_o    = wr_table_word_q;
  assign wr_refused_o       = wr_refused;
  assign wr_refused_clear_o = wr_refused_clear_q;
  assign commit_o           = commit;
  assign commit_gen_o       = wr_gen_q;
  assign wr_data_o          = wr_data_q;
  assign wr_strb_o          = wr_strb_q;
  assign wr_search_data_o   = wr_search_data_q;
  assign wr_search_strb_o   = wr_search_strb_q;
  assign read_o             = read_en_q;

  `BUL_ASSERT(WriteOneChannel, $onehot0(wr_chan_sel_q), clk_i, rst_ni)
  `BUL_ASSERT(
      WriteSelectsMatch,
      reg_wr_i |-> (wr_chan_sel_q != '0) == chan_write(reg_wr_addr_i
      ) && wr_commit_sel_q == (reg_wr_addr_i == AddrCommit) && wr_data_q[0] == reg_wr_data_i && wr_strb_q[0] == reg_wr_strb_i,
      clk_i, rst_ni)

endmodule
