// Host bank layout

package bul_host_bank_pkg;
  import bul_pkg::*;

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
  localparam int unsigned WriteGroups = 1;

  localparam logic [AxilAddrW-1:0] AddrCommit = 16'h0008;
  localparam logic [AxilAddrW-1:0] AddrCommitPending = 16'h000C;
  localparam logic [AxilAddrW-1:0] AddrCommitRefused = 16'h0010;
  localparam logic [AxilAddrW-1:0] AddrSearchStatus = 16'h0014;
  localparam logic [AxilAddrW-1:0] AddrShadowDirty = 16'h0038;

  // Read pipeline banks
  localparam int unsigned ChanBanks = 3;
  localparam int unsigned BankShadow = 0;
  localparam int unsigned BankPending = 1;
  localparam int unsigned BankActive = 2;

  // One register read of the banks, decoded from its address
  typedef enum logic [2:0] {
    ReadNone = 3'd0,
    ReadGlobal = 3'd1,
    ReadChan = 3'd2,
    ReadSearch = 3'd3,
    ReadAssist = 3'd4,
    ReadDatabit = 3'd5
  } bank_read_e;

  typedef struct packed {
    bank_read_e kind;
    logic [1:0] bank;  // shadow, pending or active copy
    logic [ChanW-1:0] index;  // channel or PRN
    logic [4:0] word;  // word of the bank, or global register
  } bank_read_t;

  // Channel banks in SRAM, one macro set per lane
  localparam int unsigned MacroW = 64;
  localparam int unsigned MacroCount = 7;
  localparam int unsigned SetupWindow = 512;
  localparam int unsigned DueW = 10;
  localparam int unsigned CopyClocks = 200;
  localparam logic [1:0] CopyShadow = 2'd0;

  // Search bank in SRAM: one row per PRN for its assistance and data-bit
  // entries and one row for the search fields, in three copies
  localparam int unsigned SearchMacroCount = 3;
  localparam int unsigned TableIndexW = 6;
  localparam logic [TableIndexW-1:0] CfgIndex = 6'd32;

  typedef enum logic [1:0] {
    TableSearch  = 2'd0,
    TableAssist  = 2'd1,
    TableDatabit = 2'd2
  } table_e;

  // Word classes of the bank layouts
  function automatic logic chan_field_word(logic [4:0] word);
    return word < ChanWords || (word >= ChanExtraFirst && word <= ChanExtraLast);
  endfunction

  function automatic logic search_field_word(logic [3:0] word);
    return word < SearchWords || word == SearchCheck || word == SearchVerify;
  endfunction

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

  function automatic chan_cfg_t chan_reset();
    chan_cfg_t cfg;
    cfg = '0;
    cfg.code_rate = 32'h2000_0000;
    return cfg;
  endfunction

  // A committed bank is never marked as a handoff
  function automatic chan_cfg_t commit_bank(chan_cfg_t cfg);
    chan_cfg_t result;
    result = cfg;
    result.handoff = 1'b0;
    return result;
  endfunction

endpackage
