// Host notch bank

`include "bul_assert.svh"

module bul_host_notch_bank
  import bul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 reg_wr_i,
    input  logic [AxilAddrW-1:0] reg_wr_addr_i,
    input  logic [AxilDataW-1:0] reg_wr_data_i,
    input  logic [          3:0] reg_wr_strb_i,
    output logic                 wr_hit_o,
    input  logic [AxilAddrW-1:0] hit_addr_i,
    input  logic [AxilAddrW-1:0] reg_rd_addr_i,
    output logic [AxilDataW-1:0] rd_data_o,
    output logic                 rd_hit_o,

    input notch_status_t [NumNotches-1:0] notch_status_i,
    input logic          [      GenW-1:0] notch_generation_i,

    output notch_cfg_t [NumNotches-1:0] notch_pending_o,
    output logic                        notch_pending_valid_o,
    output logic       [      GenW-1:0] notch_pending_generation_o,
    input  logic                        notch_apply_i,
    input  logic       [      GenW-1:0] notch_apply_generation_i
);

  localparam logic [AxilAddrW-1:0] AddrCommit = 16'h0008;
  localparam logic [AxilAddrW-1:0] AddrNotchGeneration = 16'h0190;
  localparam logic [AxilAddrW-1:0] AddrNotchPending = 16'h0194;

  function automatic logic [31:0] notch_word(notch_cfg_t cfg, logic word);
    logic [31:0] data;
    data = '0;
    if (word) begin
      data = $unsigned(cfg.freq);
    end else begin
      data[0]     = cfg.enable;
      data[1]     = cfg.adapt;
      data[11:8]  = cfg.bandwidth_log2;
      data[19:16] = cfg.rate_log2;
    end
    return data;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic notch_cfg_t notch_word_set(notch_cfg_t cfg, logic word, logic [31:0] data);
    notch_cfg_t result;
    result = cfg;
    if (word) begin
      result.freq = $signed(data);
    end else begin
      result.enable         = data[0];
      result.adapt          = data[1];
      result.bandwidth_log2 = data[11:8];
      result.rate_log2      = data[19:16];
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] strobe_merge(logic [31:0] old_data, logic [31:0] new_data,
                                               logic [3:0] strb);
    logic [31:0] data;
    for (int unsigned b = 0; b < 4; b++) begin
      data[8*b+:8] = strb[b] ? new_data[8*b+:8] : old_data[8*b+:8];
    end
    return data;
  endfunction

  // Address blocks: shadow 0x160, active 0x180, status 0x190 and 0x1A0
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic shadow_block(logic [AxilAddrW-1:0] addr);
    return addr[15:4] == 12'h016 && addr[1:0] == 2'b00;
  endfunction

  function automatic logic active_block(logic [AxilAddrW-1:0] addr);
    return addr[15:4] == 12'h018 && addr[1:0] == 2'b00;
  endfunction

  function automatic logic found_block(logic [AxilAddrW-1:0] addr);
    return addr[15:4] == 12'h01A && addr[1:0] == 2'b00;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic notch_hit(logic [AxilAddrW-1:0] addr);
    return shadow_block(addr) || active_block(addr) || found_block(addr) ||
        addr == AddrNotchGeneration || addr == AddrNotchPending;
  endfunction

  notch_cfg_t [NumNotches-1:0] shadow_q;
  logic                        dirty_q;
  notch_cfg_t [NumNotches-1:0] pending_q;
  logic       [      GenW-1:0] pending_gen_q;
  logic                        pending_valid_q;
  notch_cfg_t [NumNotches-1:0] active_q;

  logic                        shadow_write;
  logic                        commit;
  logic                        apply;
  logic                        wr_notch;
  logic                        wr_word;

  assign shadow_write = reg_wr_i && shadow_block(reg_wr_addr_i);
  assign commit = reg_wr_i && reg_wr_addr_i == AddrCommit;
  assign wr_notch = reg_wr_addr_i[3];
  assign wr_word = reg_wr_addr_i[2];

  // Take the pending bank only if the generation the DFE read is still pending
  assign apply = notch_apply_i && pending_valid_q && notch_apply_generation_i == pending_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q        <= '0;
      dirty_q         <= 1'b0;
      pending_q       <= '0;
      pending_gen_q   <= '0;
      pending_valid_q <= 1'b0;
      active_q        <= '0;
    end else begin
      // Write the shadow bank
      if (shadow_write) begin
        shadow_q[wr_notch] <= notch_word_set(
            shadow_q[wr_notch],
            wr_word,
            strobe_merge(
                notch_word(shadow_q[wr_notch], wr_word), reg_wr_data_i, reg_wr_strb_i)
        );
        dirty_q <= 1'b1;
      end

      // Apply, a commit in the same clock stays pending
      if (apply) begin
        active_q        <= pending_q;
        pending_valid_q <= 1'b0;
      end

      // Commit the dirty bank
      if (commit && dirty_q) begin
        pending_q       <= shadow_q;
        pending_gen_q   <= reg_wr_data_i[GenW-1:0];
        pending_valid_q <= 1'b1;
        dirty_q         <= 1'b0;
      end
    end
  end

  assign wr_hit_o = notch_hit(reg_wr_addr_i);
  assign rd_hit_o = notch_hit(hit_addr_i);

  // Read multiplexer
  always_comb begin
    logic notch;
    logic word;
    notch = reg_rd_addr_i[3];
    word = reg_rd_addr_i[2];
    rd_data_o = '0;
    if (shadow_block(reg_rd_addr_i)) begin
      rd_data_o = notch_word(shadow_q[notch], word);
    end else if (active_block(reg_rd_addr_i)) begin
      rd_data_o = notch_word(active_q[notch], word);
    end else if (found_block(reg_rd_addr_i)) begin
      rd_data_o = word ? notch_status_i[notch].power : $unsigned(notch_status_i[notch].freq);
    end else if (reg_rd_addr_i == AddrNotchGeneration) begin
      rd_data_o = 32'(notch_generation_i);
    end else if (reg_rd_addr_i == AddrNotchPending) begin
      rd_data_o = 32'(pending_valid_q);
    end
  end

  assign notch_pending_o            = pending_q;
  assign notch_pending_valid_o      = pending_valid_q;
  assign notch_pending_generation_o = pending_gen_q;

  // The DFE takes the pending bank one clock before its apply, so only a
  // commit in that clock can leave another generation pending
  `BUL_ASSERT(ApplyPendingValid, notch_apply_i |-> pending_valid_q, clk_i, rst_ni)
  `BUL_ASSERT(ApplyGenerationTaken,
              notch_apply_i |-> notch_apply_generation_i == pending_gen_q || $past
              (commit && dirty_q), clk_i, rst_ni)
  `BUL_ASSERT(CommitLeavesPending, commit && dirty_q |=> pending_valid_q && !dirty_q, clk_i, rst_ni)

endmodule
