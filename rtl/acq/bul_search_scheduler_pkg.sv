// Search scheduler internal types

package bul_search_scheduler_pkg;

  import bul_pkg::*;

  // Command states
  typedef enum logic [3:0] {
    CmdIdle,
    CmdTake,
    CmdSettle,
    CmdCheck,
    CmdAcquireSearch,
    CmdAcquireVerify,
    CmdBits,
    CmdRefuse,
    CmdSearch,
    CmdCross,
    CmdVerify,
    CmdCapture,
    CmdCaptureWait,
    CmdAbortDrain,
    CmdRelease,
    CmdFinal
  } cmd_state_e;

  // One-hot flags of the command states that the datapath selects on
  typedef struct packed {
    logic check;
    logic refuse;
    logic search;
    logic cross_check;
    logic verify;
    logic final_record;
  } cmd_flags_t;

  // Check phase states
  typedef enum logic [5:0] {
    CheckIdle,
    CheckPick,
    CheckCandidate,
    CheckCandidateLogs,
    CheckCandidateBase,
    CheckSource,
    CheckTracked,
    CheckTrackedWait,
    CheckOther,
    CheckDelta,
    CheckDopplerWait,
    CheckQualify,
    CheckMeasureStart,
    CheckMeasure,
    CheckStored,
    CheckMeasured,
    CheckMeasuredQualify,
    CheckIssueCode,
    CheckIssueReplica,
    CheckIssueLeak,
    CheckFlush,
    CheckDrain,
    CheckDecide,
    CheckRecord,
    CheckDone
  } check_state_e;

  // Pass descriptor ring
  localparam int unsigned RingDepth = 4;
  localparam int unsigned RingIndexW = 2;
  localparam int unsigned RingPtrW = 3;

  // Grid sizes
  localparam int unsigned FineCountW = 5;  // 1 to 15
  localparam int unsigned CoarseW = 6;  // coarse indices and counts up to 32
  localparam int unsigned HzW = 32;

  // Conversion constants
  localparam logic [CoarseW-1:0] MaxCoarse = 6'd32;
  localparam logic [CoarseW-1:0] MaxColdHalfCoarse = 6'd16;
  localparam logic signed [HzW-1:0] CoarseHz = 32'sd1000;
  localparam logic signed [HzW-1:0] HalfCoarseHz = 32'sd500;
  localparam logic signed [63:0] FineWordPerHz = 64'sd137438953;  // 2^48 / 2.048 MHz
  localparam logic signed [63:0] CodeDriftPerHz = 64'sd178667;  // 2^48 / 1575.42 MHz
  localparam logic signed [63:0] CarrierPerHz = 64'sd34393326;  // 2^48 / 8.184 MHz
  localparam logic signed [63:0] CodeRatePerHz = 64'sd5717332;  // 2^53 / 1575.42 MHz
  localparam logic signed [63:0] RoundShift16 = 64'sd32768;
  localparam logic signed [63:0] RoundShift21 = 64'sd1048576;
  localparam logic signed [63:0] RoundShift24 = 64'sd8388608;
  localparam logic [NcoW-1:0] CodeRateNominal = 32'h2000_0000;
  localparam logic [MsW-1:0] HandoffMarginMs = 32'd4;

  // Widen unsigned counts for signed Hz arithmetic
  function automatic logic signed [HzW-1:0] hz_count(logic [CoarseW-1:0] count);
    return $signed({{(HzW - CoarseW) {1'b0}}, count});
  endfunction

  // Candidate table
  localparam int unsigned MaxRanks = 4;
  localparam int unsigned RankW = 2;
  localparam int unsigned RankCountW = 3;
  localparam int unsigned TableWords = 3;
  localparam int unsigned TableAddrW = 10;
  localparam int unsigned NearCells = 2;

  // Log-domain measures, 1/256 octave
  localparam int unsigned LogW = 14;
  localparam logic [12:0] MarginPerQuarterDb = 13'd5443;
  localparam logic [11:0] LogPerCentiDbHz = 12'd3483;
  localparam int unsigned FracStepW = 5;  // signed sixteenths

  // Integer logarithm: the leading-one position and the eight bits below it
  function automatic logic [LogW-1:0] log2_fixed(logic [31:0] value);
    logic [ 4:0] lead;
    // Only the eight bits below the leading one are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] aligned;
    /* verilator lint_on UNUSEDSIGNAL */
    lead = '0;
    for (int unsigned b = 1; b < 32; b++) begin
      if (value[b]) begin
        lead = 5'(b);
      end
    end
    aligned = value << (5'd31 - lead);
    return (value <= 32'd1) ? '0 : {1'b0, lead, aligned[30:23]};
  endfunction

  // Margin in dB/4 to 1/256 octave
  function automatic logic [LogW-1:0] margin_log(logic [7:0] margin);
    logic [20:0] scaled;
    scaled = 21'(margin) * 21'(MarginPerQuarterDb) + 21'd128;
    return LogW'(scaled >> 8);
  endfunction

  // One candidate of the table
  typedef struct packed {
    logic [NcaW-1:0] power;
    logic [CellW-1:0] code_cell;
    logic [BinSlotW-1:0] bin_slot;
    logic signed [HzW-1:0] doppler_hz;
    logic [31:0] floor;
    logic [31:0] threshold;
    logic saturated;  // a power of the candidate's search pass was clipped
  } candidate_t;

  // One latched channel
  typedef struct packed {
    logic active;
    logic [PrnW-1:0] prn;
    logic [AssignW-1:0] assignment;
    logic [31:0] sample_low;  // low bits of the sample count of the latch
    logic [ChipW+9:0] code_phase;  // 1/1024 chip
    logic signed [NcoW-1:0] carrier_freq;
    logic [NcoW-1:0] code_rate;
    logic [15:0] cn0;
  } latch_entry_t;

  // Bin record handed from the result unit to the phase logic
  typedef struct packed {
    logic job_end;
    logic command_end;
    logic verify;
    result_record_t record;
  } bin_record_t;

  // Data bits of one PRN for one phase: the bit and position of the span's first sample
  localparam int unsigned BitIndexW = 10;
  localparam int unsigned BitCountW = 6;
  localparam logic [BitCountW-1:0] MaxBits = 6'd32;
  localparam int unsigned BitMsW = 5;
  localparam logic [BitMsW-1:0] MsPerBit = 5'd20;

  typedef struct packed {
    logic signed [BitIndexW-1:0] index;  // bit j of the span's first sample
    logic [BitMsW-1:0] ms;  // u = 2,048 ms + sample inside bit j
    logic [CellW-1:0] sample;
    logic [BitCountW-1:0] count;  // 0 when the entry covers nothing
    logic [31:0] signs;  // bits from count on cleared
  } databit_plan_t;

  // Divide a count below 1,039 by 20 with a reciprocal
  function automatic logic [5:0] per_bit(logic [9:0] ms);
    logic [17:0] scaled;
    scaled = 18'(ms) * 18'd205;
    return 6'(scaled >> 12);
  endfunction

  // One accumulator pass of one job
  typedef struct packed {
    databit_plan_t bits;
    logic verify;
    logic [PrnW-1:0] prn;
    logic job_first;
    logic job_last;
    logic command_last;
    logic [3:0] cells_log2;
    logic [CellW-1:0] window_start;
    logic [FineCountW-1:0] fine_count;
    logic [CoarseW-1:0] coarse_count;
    logic [BinSlotW:0] num_bins;
    logic signed [CoarseW-1:0] rotate_first;  // rotate_bins of coarse index 0 of the pass
    logic signed [HzW-1:0] doppler_first;  // Doppler of slot 0
    logic signed [HzW-1:0] doppler_sum_first;  // Doppler for the code drift of hypothesis 0
    logic [NcoW-1:0] fine_word_first;  // fine NCO word of hypothesis 0
  } pass_desc_t;

  // Confirmed candidate, and a request to hand it off
  typedef struct packed {
    logic [PrnW-1:0] prn;
    logic signed [HzW-1:0] doppler_hz;
    logic [CellW-1:0] code_cell;
    logic signed [FracStepW-1:0] code_frac;
  } detection_t;

endpackage
