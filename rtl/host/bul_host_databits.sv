// Host data-bit table of the search bank

`include "bul_assert.svh"

module bul_host_databits
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 reg_wr_i,
    input  logic [AxilAddrW-1:0] reg_wr_addr_i,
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

    input logic search_commit_i,
    input logic search_take_i,

    input  logic                      databit_read_i,
    input  logic           [PrnW-1:0] databit_prn_i,
    output databit_entry_t            databit_entry_o
);

  localparam int unsigned EntryWords = 3;
  localparam logic [5:0] MaxBits = 6'd32;
  localparam logic [6:0] ShadowBase = 7'h0C;
  localparam logic [6:0] ActiveBase = 7'h0E;

  // Entry word layout
  function automatic logic [31:0] entry_word(databit_entry_t entry, int unsigned word);
    logic [31:0] data;
    data = '0;
    case (word)
      0:       data = entry.edge_ms;
      1: begin
        data[CellW-1:0] = entry.edge_sample;
        data[21:16]     = entry.bit_count;
      end
      2:       data = entry.signs;
      default: data = '0;
    endcase
    return data;
  endfunction

  // A bit count above the 32 sign bits is written as 32
  function automatic databit_entry_t entry_word_set(databit_entry_t entry, int unsigned word,
                                                    logic [31:0] data);
    databit_entry_t result;
    result = entry;
    case (word)
      0: result.edge_ms = data;
      1: begin
        result.edge_sample = data[CellW-1:0];
        result.bit_count   = (data[21:16] > MaxBits) ? MaxBits : data[21:16];
      end
      2: result.signs = data;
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

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic table_hit(logic [AxilAddrW-1:0] addr, logic [6:0] base);
    return addr[1:0] == 2'b00 && addr[15:9] == base && addr[3:2] < 2'(EntryWords);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Table state
  databit_entry_t [   NumPrns-1:0] shadow_q;
  databit_entry_t [   NumPrns-1:0] pending_q;
  databit_entry_t [   NumPrns-1:0] active_q;

  // Write selects, decoded when the slave accepts the address and data
  logic           [   NumPrns-1:0] wr_entry_sel_q;
  logic           [EntryWords-1:0] wr_word_sel_q;
  logic           [ AxilDataW-1:0] wr_data_q;
  logic           [           3:0] wr_strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_entry_sel_q <= '0;
      wr_word_sel_q  <= '0;
    end else if (aw_load_i) begin
      for (int unsigned p = 0; p < NumPrns; p++) begin
        wr_entry_sel_q[p] <= table_hit(aw_addr_i, ShadowBase) && aw_addr_i[8:4] == PrnW'(p);
      end
      for (int unsigned w = 0; w < EntryWords; w++) begin
        wr_word_sel_q[w] <= aw_addr_i[3:2] == 2'(w);
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (w_load_i) begin
      wr_data_q <= w_data_i;
      wr_strb_q <= w_strb_i;
    end
  end

  // Write the addressed shadow word, commit with the search bank and take at
  // a command start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q  <= '0;
      pending_q <= '0;
      active_q  <= '0;
    end else begin
      if (reg_wr_i && wr_entry_sel_q != '0) begin
        for (int unsigned p = 0; p < NumPrns; p++) begin
          for (int unsigned w = 0; w < EntryWords; w++) begin
            if (wr_entry_sel_q[p] && wr_word_sel_q[w]) begin
              shadow_q[p] <= entry_word_set(
                  shadow_q[p], w, strobe_merge(entry_word(shadow_q[p], w), wr_data_q, wr_strb_q));
            end
          end
        end
      end
      if (search_commit_i) begin
        pending_q <= shadow_q;
      end
      if (search_take_i) begin
        active_q <= pending_q;
      end
    end
  end

  // A write to the active table is ignored with OKAY, as for every RO register
  assign wr_hit_o = table_hit(reg_wr_addr_i, ShadowBase) || table_hit(reg_wr_addr_i, ActiveBase);
  assign rd_hit_o = table_hit(hit_addr_i, ShadowBase) || table_hit(hit_addr_i, ActiveBase);

  // Register read, in step with the bank read pipeline. The table, entry and
  // word are decoded in the first clock, moved in the second, and the
  // addressed word is registered in the third.
  typedef struct packed {
    logic valid;
    logic active;
    logic [PrnW-1:0] prn;
    logic [1:0] word;
  } table_read_t;

  table_read_t                 read_q;
  table_read_t                 read_en_q;
  logic                        rd_shadow;
  logic                        rd_active;
  logic        [AxilDataW-1:0] rd_data_q;

  assign rd_shadow = rd_start_i && table_hit(hit_addr_i, ShadowBase);
  assign rd_active = rd_start_i && table_hit(hit_addr_i, ActiveBase);

  // Decode the held address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else if (rd_shadow || rd_active) begin
      read_q.valid  <= 1'b1;
      read_q.active <= rd_active;
      read_q.prn    <= hit_addr_i[8:4];
      read_q.word   <= hit_addr_i[3:2];
    end else begin
      read_q.valid <= 1'b0;
    end
  end

  // Move the read a clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_en_q <= '0;
    end else if (read_q.valid) begin
      read_en_q <= read_q;
    end else begin
      read_en_q.valid <= 1'b0;
    end
  end

  // Register the addressed word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
    end else if (!read_en_q.valid) begin
      rd_data_q <= '0;
    end else if (read_en_q.active) begin
      rd_data_q <= entry_word(active_q[read_en_q.prn], 32'(read_en_q.word));
    end else begin
      rd_data_q <= entry_word(shadow_q[read_en_q.prn], 32'(read_en_q.word));
    end
  end

  assign rd_data_o = rd_data_q;

  // Scheduler read port. The PRN is registered in the first clock and the
  // active entry in the second, so the entry is that of the active table
  // after the clock of the read, and it is held between reads.
  logic                      port_valid_q;
  logic           [PrnW-1:0] port_prn_q;
  databit_entry_t            port_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      port_prn_q   <= '0;
    end else begin
      port_valid_q <= databit_read_i;
      if (databit_read_i) begin
        port_prn_q <= databit_prn_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_entry_q <= '0;
    end else if (port_valid_q) begin
      port_entry_q <= active_q[port_prn_q];
    end
  end

  assign databit_entry_o = port_entry_q;

  `BUL_ASSERT(WriteOneEntry, $onehot0(wr_entry_sel_q), clk_i, rst_ni)
  `BUL_ASSERT(ReadOneTable, !(rd_shadow && rd_active), clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(PortReadKnown, databit_read_i, clk_i, rst_ni)
  `BUL_ASSERT_KNOWN(PortPrnKnown, databit_read_i ? databit_prn_i : '0, clk_i, rst_ni)
  for (genvar p = 0; p < NumPrns; p++) begin : gen_entry_checks
    `BUL_ASSERT(BitCountInRange,
                shadow_q[p].bit_count <= MaxBits && pending_q[p].bit_count <= MaxBits &&
                active_q[p].bit_count <= MaxBits,
                clk_i, rst_ni)
  end

endmodule
