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
  localparam int unsigned ChanSlots = 21;
  localparam int unsigned SearchSlots = 10;
  localparam int unsigned WriteGroups = 6;
  localparam int unsigned GroupChannels = NumChannels / WriteGroups;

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
    ReadNone   = 3'd0,
    ReadGlobal = 3'd1,
    ReadChan   = 3'd2,
    ReadSearch = 3'd3,
    ReadAssist = 3'd4
  } bank_read_e;

  typedef struct packed {
    bank_read_e kind;
    logic [1:0] bank;  // shadow, pending or active copy
    logic [ChanW-1:0] index;  // channel or PRN
    logic [4:0] word;  // word of the bank, or global register
  } bank_read_t;

  // Word classes of the bank layouts
  function automatic logic chan_field_word(logic [4:0] word);
    return word < ChanWords || (word >= ChanExtraFirst && word <= ChanExtraLast);
  endfunction

  function automatic logic search_field_word(logic [3:0] word);
    return word < SearchWords || word == SearchCheck || word == SearchVerify;
  endfunction

endpackage
