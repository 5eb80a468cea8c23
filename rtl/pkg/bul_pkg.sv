// Bulrush-GPS shared definitions

package bul_pkg;

  // ---------------------------------------------------------------------------
  // Rates and sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned ClocksPerFeSample = 6;
  localparam int unsigned ClocksPerDfeSample = 12;
  localparam int unsigned FeSamplesPerMs = 16368;
  localparam int unsigned DfeSamplesPerMs = 8184;
  localparam int unsigned AcqSamplesPerMs = 2048;
  localparam int unsigned CaChips = 1023;

  localparam int unsigned NumChannels = 24;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned SlotsPerLane = 12;
  localparam int unsigned NumPrns = 32;
  localparam int unsigned NumRegions = 4;
  localparam int unsigned NumSegments = 16;
  localparam int unsigned SegmentWords = 1024;
  localparam int unsigned SamplesPerWord = 16;
  localparam int unsigned BufferSamples = NumSegments * SegmentWords * SamplesPerWord;
  localparam int unsigned FftPoints = 2048;
  localparam int unsigned NcoUpdateDelay = 1024;  // DFE samples after the closing epoch

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned ChanW = 5;
  localparam int unsigned SlotW = 4;
  localparam int unsigned LaneW = 1;
  localparam int unsigned PrnW = 5;  // PRN number minus one
  localparam int unsigned GenW = 16;
  localparam int unsigned AssignW = 8;
  localparam int unsigned MsW = 32;
  localparam int unsigned SampleCountW = 48;
  localparam int unsigned StartSampleW = 32;  // low bits of the sample counter
  localparam int unsigned DfeW = 4;
  localparam int unsigned AcqW = 2;
  localparam int unsigned NcoW = 32;
  localparam int unsigned ChipW = 10;
  localparam int unsigned CorrW = 24;
  localparam int unsigned EpochCountW = 32;
  localparam int unsigned RegionW = 2;
  localparam int unsigned SegmentW = 4;
  localparam int unsigned BufferAddrW = 18;  // sample offset inside the buffer
  localparam int unsigned BufferLenW = 19;  // sample count up to the whole buffer
  localparam int unsigned WordAddrW = 14;  // 64-bit word offset inside the buffer
  localparam int unsigned FftW = 16;
  localparam int unsigned FftIndexW = 11;
  localparam int unsigned FftExpW = 8;
  localparam int unsigned NcaW = 24;
  localparam int unsigned PowerMultW = 8;
  localparam int unsigned PowerShiftW = 6;
  localparam int unsigned CellW = 11;
  localparam int unsigned ReplicaPhaseW = 21;  // 1/2048 chip over one code period
  localparam int unsigned BinSlotW = 6;
  localparam int unsigned CoefW = 16;
  localparam int unsigned CmdIdW = 16;
  localparam int unsigned RecordBits = 512;
  localparam int unsigned RecordBeats = 8;
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxilAddrW = 16;
  localparam int unsigned AxilDataW = 32;

  // ---------------------------------------------------------------------------
  // Sample streams
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [DfeW-1:0] i;
    logic signed [DfeW-1:0] q;
  } dfe_sample_t;

  // Sign and magnitude, value (mag ? 3 : 1) * (sign ? -1 : +1)
  typedef struct packed {
    logic sign;
    logic mag;
  } acq_component_t;

  typedef struct packed {
    acq_component_t i;
    acq_component_t q;
  } acq_sample_t;

  // Time of one DFE output sample, valid together with the DFE sample strobe
  typedef struct packed {
    logic [SampleCountW-1:0] sample_count;  // front-end samples, advances by 2 per DFE sample
    logic [MsW-1:0] ms_count;
    logic ms_start;  // first DFE sample of the receiver millisecond
    logic meas_epoch;  // every slot latches its state on this DFE sample
    logic [EpochCountW-1:0] epoch_number;
  } sample_time_t;

  // ---------------------------------------------------------------------------
  // DFE configuration
  // ---------------------------------------------------------------------------
  localparam int unsigned NumNotches = 2;
  localparam int unsigned AgcCodes = 8;  // {sign, mag1, mag0}
  localparam int unsigned AgcCountW = 24;

  // Direct registers, not banked
  typedef struct packed {
    logic three_bit;
    logic [NcoW-1:0] if_freq;  // phase advance per front-end sample
    logic [3:0] requant_shift;
    logic [5:0] manual_gain;
    logic agc_enable;
    logic blanker_enable;
    logic [15:0] blanker_threshold;  // large-magnitude samples in the window that declare a pulse
    logic [15:0] blanker_window;  // front-end samples
    logic [15:0] blanker_hold;  // front-end samples blanked after the pulse ends
    logic [AgcCountW-1:0] agc_window;  // front-end samples per histogram window
    logic [15:0] agc_target;  // target share of samples with the largest magnitude code, Q0.16
    logic [5:0] agc_gain_min;
    logic [5:0] agc_gain_max;
    logic [3:0] agc_step;  // gain codes per window at most
    logic agc_hold;  // keep the gain, histograms still run
  } dfe_cfg_t;

  // One notch, banked and committed by generation
  typedef struct packed {
    logic enable;
    logic adapt;  // follow the interferer, else hold the given frequency
    logic [3:0] bandwidth_log2;  // pole radius 1 - 2^-bandwidth_log2
    logic [3:0] rate_log2;  // adaptation step 2^-rate_log2
    logic signed [NcoW-1:0] freq;  // initial frequency, phase advance per DFE sample
  } notch_cfg_t;

  typedef struct packed {
    logic signed [NcoW-1:0] freq;  // frequency the notch follows
    logic [31:0] power;  // interferer power estimate
  } notch_status_t;

  typedef struct packed {
    logic [5:0] gain;
    logic [15:0] window_count;  // complete histogram windows, wraps
    logic [AgcCodes-1:0][AgcCountW-1:0] histogram;  // last complete window, index {sign, mag1, mag0}
    logic [31:0] blanked_count;  // front-end samples blanked, wraps
    notch_status_t [NumNotches-1:0] notch;
    logic [GenW-1:0] notch_generation;  // generation of the active notch bank
  } dfe_status_t;

  // ---------------------------------------------------------------------------
  // Time base configuration and status
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic epoch_enable;
    logic [15:0] epoch_period_ms;
    logic epoch_on_time_mark;
    logic pps_enable;
    logic [31:0] pps_period;  // front-end samples
    logic [31:0] pps_phase;
    logic [31:0] pps_width;
  } time_cfg_t;

  typedef struct packed {
    logic [SampleCountW-1:0] sample_count;
    logic [MsW-1:0] ms_count;
    logic [SampleCountW-1:0] time_mark_count;
    logic time_mark_valid;
    logic [EpochCountW-1:0] epoch_number;
  } time_status_t;

  // ---------------------------------------------------------------------------
  // Capture buffer regions
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RegionIdle = 2'd0,
    RegionCapturing = 2'd1,
    RegionValid = 2'd2,
    RegionOwned = 2'd3
  } region_state_e;

  typedef enum logic [1:0] {
    RegionCmdNone = 2'd0,
    RegionCmdSnapshot = 2'd1,
    RegionCmdRing = 2'd2,
    RegionCmdFreeze = 2'd3
  } region_cmd_e;

  typedef struct packed {
    logic [SegmentW-1:0] first_segment;
    logic [SegmentW:0] num_segments;  // 1 to 16
    logic [MsW-1:0] start_ms;  // snapshot start
  } region_cfg_t;

  typedef struct packed {
    region_state_e state;
    logic [2:0] owners;
    logic [MsW-1:0] time_tag_ms;  // receiver ms of the oldest sample
    logic [BufferAddrW-1:0] wrap_offset;  // buffer offset of the oldest sample
    logic refused;  // sticky, capture refused on an owned region
    logic [SegmentW:0] num_segments;  // size taken when the capture started
  } region_status_t;

  // ---------------------------------------------------------------------------
  // FFT
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [FftW-1:0] re;
    logic signed [FftW-1:0] im;
  } fft_cplx_t;

  typedef struct packed {
    logic inverse;
    logic [3:0] mag_bits;  // bits used by the largest input component magnitude, 0 to 15
    logic signed [FftExpW-1:0] exponent;  // value = sample * 2^exponent
    logic [15:0] user;  // carried unchanged, meaning set by the frame's producer
  } fft_tag_t;

  // ---------------------------------------------------------------------------
  // Search datapath operations
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    DpOpSum = 3'd0,
    DpOpForward = 3'd1,
    DpOpCode = 3'd2,
    DpOpInverse = 3'd3,
    DpOpLeak = 3'd4,
    DpOpReplica = 3'd5
  } dp_op_kind_e;

  // Inverse-output power scale of a pass, power = P * mult * 2^(2e - shift)
  typedef struct packed {
    logic [PowerShiftW-1:0] shift;
    logic [PowerMultW-1:0]  mult;
  } power_scale_t;

  typedef struct packed {
    dp_op_kind_e kind;
    // sum
    logic read_port;
    logic [RegionW-1:0] region;
    logic [BufferAddrW-1:0] start_offset;  // samples after the region's oldest sample
    logic [7:0] k_ms;
    logic sum_bank;
    logic signed [NcoW-1:0] fine_freq0;  // phase advance per acquisition sample
    logic signed [NcoW-1:0] fine_freq1;
    logic signed [NcoW-1:0] code_drift;  // samples of code drift per sample, Q0.32
    logic [7:0] data_signs;  // sign per 20 ms data bit, bit 0 first
    logic [4:0] bit_edge_ms;
    logic [CellW-1:0] bit_edge_sample;
    // forward, code and inverse
    logic sum_lane;
    logic spectrum_bank;
    logic code_bank;
    logic [PrnW-1:0] prn;
    logic signed [5:0] rotate_bins;  // -16 to 15
    logic [ReplicaPhaseW-1:0] replica_phase;  // replica start, 1/2048 chip
    // accumulator frame
    logic [BinSlotW-1:0] bin_slot;
    logic [CellW-1:0] cell_offset;
    logic first_block;
    logic last_block;
    power_scale_t power_scale;
    logic [GenW-1:0] generation;  // pass tag returned with the bin results
  } dp_op_t;

  typedef struct packed {
    dp_op_kind_e kind;
    logic sum_bank;
    logic spectrum_bank;
    logic code_bank;
  } dp_done_t;

  // Inverse-output power into the accumulator
  typedef struct packed {
    logic [BinSlotW-1:0] bin_slot;
    logic [CellW-1:0] code_cell;  // code cell after the index offset
    logic [NcaW-1:0] power;
    logic clipped;  // power limited to 2^24 - 1
    logic first_block;
    logic last_block;
    logic frame_last;
    power_scale_t power_scale;
    logic [GenW-1:0] generation;
  } nca_sample_t;

  typedef struct packed {
    logic [BinSlotW:0] num_bins;  // 1 to 32
    logic [3:0] cells_log2;  // 6 to 11
    logic [CellW-1:0] window_start;  // first code cell of the window
    logic [15:0] threshold_factor;  // Q8.8
  } nca_pass_t;

  typedef struct packed {
    logic [CellW-1:0] code_cell;
    logic [NcaW-1:0]  power;
  } peak_t;

  typedef struct packed {
    logic [BinSlotW-1:0] bin_slot;
    logic [31:0] floor;
    logic [31:0] threshold;
    peak_t [3:0] peaks;  // peaks[0] strongest
    logic saturated;  // any kept power of the pass clipped
    power_scale_t power_scale;  // tag of the pass's last frame
    logic [GenW-1:0] generation;
  } nca_bin_result_t;

  // ---------------------------------------------------------------------------
  // Channel banks
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    DumpLen1  = 3'd0,
    DumpLen2  = 3'd1,
    DumpLen4  = 3'd2,
    DumpLen5  = 3'd3,
    DumpLen10 = 3'd4,
    DumpLen20 = 3'd5
  } dump_len_e;

  typedef enum logic [1:0] {
    Spacing1 = 2'd0,
    SpacingHalf = 2'd1,
    SpacingQuarter = 2'd2,
    SpacingEighth = 2'd3
  } spacing_e;

  typedef enum logic [1:0] {
    TrackFll = 2'd0,
    TrackPll = 2'd1,
    TrackWeak = 2'd2,
    TrackStopped = 2'd3
  } track_mode_e;

  typedef struct packed {
    logic enable;
    logic reload;  // restart the NCOs from the start fields
    logic handoff;  // written by a search handoff
    logic [PrnW-1:0] prn;
    dump_len_e dump_len;
    spacing_e spacing;
    logic [4:0] very_early_offset;  // 1/16 chip
    logic [4:0] very_late_offset;
    logic pll_third_order;
    logic fallback_stop;
    logic [StartSampleW-1:0] start_sample;
    logic signed [NcoW-1:0] carrier_freq;  // phase advance per DFE sample
    logic [NcoW-1:0] code_rate;  // chip fraction per DFE sample
    logic [ChipW-1:0] code_chip;
    logic [NcoW-1:0] code_frac;
    logic [CoefW-1:0] fll_k1;
    logic [CoefW-1:0] fll_k2;
    logic [CoefW-1:0] pll_k1;
    logic [CoefW-1:0] pll_k2;
    logic [CoefW-1:0] pll_k3;
    logic [CoefW-1:0] dll_k1;
    logic [CoefW-1:0] dll_k2;
    logic [CoefW-1:0] pll_lock_threshold;
    logic [CoefW-1:0] fll_lock_threshold;
    logic [7:0] lock_count;
    logic [2:0] lock_average;  // lock metric filter of 2^(3 + min(n, 5)) dumps
    logic [1:0] cn0_average;  // C/N0 average of 2^(7 - n) dumps
    // bit sync
    logic [15:0] bit_sync_min_count;  // prompt sign changes before a decision
    logic [7:0] bit_sync_threshold;  // share of the changes in the winning bin, Q0.8
    // weak-signal mode
    logic weak_enable;
    logic [15:0] weak_enter_cn0;  // 0.01 dB-Hz
    logic [15:0] weak_exit_cn0;
    logic [CoefW-1:0] weak_pll_k1;
    logic [CoefW-1:0] weak_pll_k2;
    logic [CoefW-1:0] weak_dll_k1;
    logic [CoefW-1:0] weak_dll_k2;
  } chan_cfg_t;

  // Lane to host interface: the pending bank of one channel was taken this cycle
  typedef struct packed {
    logic valid;
    logic [ChanW-1:0] channel;
    logic [GenW-1:0] generation;
  } bank_apply_t;

  // Host interface to lane: the pending bank fields that decide a take
  typedef struct packed {
    logic enable;
    logic reload;
    logic handoff;
    logic [PrnW-1:0] prn;
    dump_len_e dump_len;
  } chan_take_t;

  // Host interface to lane: the slot fields of a taken bank
  typedef struct packed {
    spacing_e spacing;
    logic [4:0] very_early_offset;
    logic [4:0] very_late_offset;
    logic [StartSampleW-1:0] start_sample;
    logic signed [NcoW-1:0] carrier_freq;
    logic [NcoW-1:0] code_rate;
    logic [ChipW-1:0] code_chip;
    logic [NcoW-1:0] code_frac;
  } slot_fields_t;

  // Slot fields read back from the new active bank after a take
  typedef struct packed {
    logic valid;
    logic [SlotW-1:0] slot;
    slot_fields_t fields;
  } slot_return_t;

  // Scheduler to host interface: a detection handed to a channel
  typedef struct packed {
    logic [ChanW-1:0] channel;
    logic [PrnW-1:0] prn;
    logic [StartSampleW-1:0] start_sample;
    logic signed [NcoW-1:0] carrier_freq;
    logic [NcoW-1:0] code_rate;
    logic [ChipW-1:0] code_chip;
    logic [NcoW-1:0] code_frac;
  } handoff_t;

  // ---------------------------------------------------------------------------
  // Search bank
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic enable;
    logic signed [15:0] doppler_center_hz;
    logic [15:0] doppler_half_width_hz;
    logic [CellW-1:0] code_center;  // code cell, 2 cells per chip
    logic [CellW-1:0] code_half_width;
  } assist_entry_t;

  // Host data bits of one PRN for wipe-off in high-sensitivity search
  typedef struct packed {
    logic [31:0] edge_ms;  // receiver ms in which bit 0 starts
    logic [CellW-1:0] edge_sample;  // acquisition sample of that ms
    logic [5:0] bit_count;  // bits held, 0 to 32
    logic [31:0] signs;  // bit j negates data bit j
  } databit_entry_t;

  typedef struct packed {
    logic [15:0] threshold_factor;  // Q8.8
    logic [15:0] fine_step_hz;
    logic [3:0] fine_steps;  // fine frequencies per coarse bin
    logic [15:0] cold_range_hz;
    logic [NumChannels-1:0] handoff_pool;
    logic [7:0] check_margin;  // dB/4
    logic [7:0] verify_margin;
    // check phase
    logic [15:0] doppler_tolerance_hz;  // distance from a whole number of kHz
    logic [7:0] leak_margin;  // dB/4 above the predicted leakage
    logic [2:0] max_candidates;  // candidates per PRN, 1 to 4
    // verification phase
    logic [15:0] verify_step_hz;
    logic [3:0] verify_steps;  // fine steps each side of the candidate
  } search_cfg_t;

  // ---------------------------------------------------------------------------
  // Tracking records between units
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [CorrW-1:0] i;
    logic signed [CorrW-1:0] q;
  } corr_t;

  typedef struct packed {
    logic [ChanW-1:0] channel;
    logic [PrnW-1:0] prn;
    logic [GenW-1:0] generation;
    logic [AssignW-1:0] assignment;
    logic [4:0] length_ms;
    logic partial;  // closed early by a commit
    logic superseded;  // last dump of an assignment that was replaced or stopped
    logic [EpochCountW-1:0] epoch_count;  // code epochs since the assignment
    logic [4:0] epoch_phase;  // epoch_count modulo 20
    logic [SampleCountW-1:0] close_sample;  // sample count of the closing epoch
    corr_t very_early;
    corr_t early;
    corr_t prompt;
    corr_t late;
    corr_t very_late;
  } dump_t;

  typedef struct packed {
    logic [ChanW-1:0] channel;
    logic [AssignW-1:0] assignment;
    logic stop;
    logic [StartSampleW-1:0] apply_sample;
    logic signed [NcoW-1:0] carrier_freq;
    logic [NcoW-1:0] code_rate;
    logic weak_mode;  // 20 ms dumps on bit edges
    logic bit_sync;
    logic [4:0] bit_edge;  // epoch count modulo 20 of the epochs that end a bit
  } nco_update_t;

  typedef struct packed {
    logic active;
    logic [ChanW-1:0] channel;
    logic [PrnW-1:0] prn;
    logic [GenW-1:0] generation;
    logic [AssignW-1:0] assignment;
    logic [EpochCountW-1:0] epoch_number;
    logic [SampleCountW-1:0] sample_count;
    logic [ChipW-1:0] code_chip;
    logic [9:0] code_frac_1024;
    logic [EpochCountW-1:0] code_epochs;
    logic signed [41:0] carrier_phase_1024;  // accumulated carrier phase, 1/1024 cycle
    logic signed [NcoW-1:0] carrier_freq;
    logic [NcoW-1:0] code_rate;
  } meas_entry_t;

  typedef struct packed {
    track_mode_e mode;
    logic pll_lock;
    logic fll_lock;
    logic [15:0] cn0;  // 0.01 dB-Hz
    logic bit_sync;
    logic [4:0] bit_edge_ms;  // code epoch of the bit edge, 0 to 19
  } chan_status_t;

  // ---------------------------------------------------------------------------
  // Host records: 64 bytes, eight 64-bit words, word 0 at the lowest address
  // and in the least significant bits of the packed type
  // ---------------------------------------------------------------------------
  typedef enum logic [7:0] {
    RecordResult = 8'h01,
    RecordMeasurement = 8'h02,
    RecordDump = 8'h03,
    RecordSoftBit = 8'h04
  } record_type_e;

  typedef enum logic [7:0] {
    CmdNop = 8'h00,
    CmdSearchCold = 8'h01,
    CmdSearchAssisted = 8'h02,
    CmdCaptureOut = 8'h03
  } cmd_opcode_e;

  typedef enum logic [7:0] {
    ResultOk = 8'h00,
    ResultMalformed = 8'h01,
    ResultRegionNotValid = 8'h02,
    ResultNoVerifySpan = 8'h03,
    ResultAborted = 8'h04,
    ResultBusError = 8'h05,
    ResultCrossRejected = 8'h06,
    ResultNotConfirmed = 8'h07,
    ResultDataBitsMissing = 8'h08
  } result_status_e;

  typedef logic [RecordBits-1:0] record_t;

  // Word 0 of every ring record, sequence filled in by the ring writer
  typedef struct packed {
    logic [7:0] flags;
    record_type_e record_type;
    logic [GenW-1:0] generation;
    logic [31:0] seq_number;
  } record_header_t;

  typedef struct packed {
    logic [63:0] reserved7;
    logic [63:0] reserved6;
    logic [31:0] reserved5;
    logic [31:0] capture_words;
    logic [63:0] capture_address;
    logic [31:0] reserved3;
    logic [7:0] verify_n;
    logic [7:0] verify_k_ms;
    logic [7:0] n;
    logic [7:0] k_ms;
    logic [15:0] verify_length_ms;
    logic [15:0] verify_start_ms;
    logic [15:0] search_length_ms;
    logic [15:0] search_start_ms;
    logic [26:0] reserved1;
    logic verify_enable;
    logic [RegionW-1:0] verify_region;
    logic [RegionW-1:0] search_region;
    logic [31:0] prn_mask;  // bit p searches PRN p + 1
    logic [7:0] flags;  // bit 0 hand off detections
    cmd_opcode_e opcode;
    logic [CmdIdW-1:0] command_id;
    logic [31:0] host_sequence;
  } command_t;

  typedef struct packed {
    logic [28:0] reserved;
    peak_t peak;
  } peak_word_t;

  typedef struct packed {
    peak_word_t [3:0] peaks;  // words 4 to 7, strongest first
    logic [31:0] threshold;
    logic [31:0] floor;
    logic signed [31:0] doppler_hz;
    logic [MsW-1:0] time_tag_ms;
    logic [13:0] reserved1;
    power_scale_t power_scale;  // bits 49:44 shift, 43:36 mult
    logic [1:0] reserved1a;
    logic last_of_command;
    logic saturated;
    logic detected;
    logic [1:0] phase;  // 0 search, 1 check, 2 verification
    logic [PrnW-1:0] prn;
    logic [7:0] bin_slot;
    logic [CmdIdW-1:0] command_id;
    record_header_t header;  // flags carry the result status
  } result_record_t;

  typedef struct packed {
    logic [63:0] reserved7;
    logic [47:0] reserved6;
    logic [15:0] cn0;
    logic [NcoW-1:0] code_rate;
    logic signed [NcoW-1:0] carrier_freq;
    logic signed [63:0] carrier_phase_1024;
    logic [EpochCountW-1:0] code_epochs;
    logic [11:0] reserved3;
    logic [19:0] code_phase_1024;  // chip times 1024 plus fraction
    logic [15:0] reserved2;
    logic [SampleCountW-1:0] sample_count;
    logic [3:0] reserved1;
    logic fll_lock;
    logic pll_lock;
    track_mode_e mode;
    logic [AssignW-1:0] assignment;
    logic [7:0] prn;
    logic [7:0] channel;
    logic [EpochCountW-1:0] epoch_number;
    record_header_t header;
  } meas_record_t;

  typedef struct packed {
    logic signed [31:0] q;
    logic signed [31:0] i;
  } corr_word_t;

  typedef struct packed {
    logic [15:0] reserved7;
    logic [SampleCountW-1:0] close_sample;
    corr_word_t very_late;
    corr_word_t late;
    corr_word_t prompt;
    corr_word_t early;
    corr_word_t very_early;
    logic [2:0] reserved1;
    logic [4:0] length_ms;
    logic [AssignW-1:0] assignment;
    logic [7:0] prn;
    logic [7:0] channel;
    logic [EpochCountW-1:0] epoch_count;
    record_header_t header;  // flags bit 0 stale, bit 1 partial
  } dump_record_t;

  // Soft bit, written to the dump ring
  typedef struct packed {
    logic [63:0] reserved7;
    logic [63:0] reserved6;
    logic [63:0] reserved5;
    logic [31:0] reserved4;
    logic [31:0] bit_number;  // data bits since bit sync
    logic [15:0] reserved3;
    logic [SampleCountW-1:0] close_sample;  // sample count of the epoch that ends the bit
    corr_word_t prompt;  // prompt sum over the bit
    logic [2:0] reserved1;
    logic [4:0] length_ms;
    logic [AssignW-1:0] assignment;
    logic [7:0] prn;
    logic [7:0] channel;
    logic [EpochCountW-1:0] epoch_count;
    record_header_t header;  // flags bit 1 partial
  } softbit_record_t;

endpackage
