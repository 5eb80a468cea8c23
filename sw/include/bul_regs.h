/* Bulrush-GPS register map and host records */

#ifndef BUL_REGS_H
#define BUL_REGS_H

#include <stdint.h>

/* Global */
#define BUL_ID                     0x0000u
#define BUL_VERSION                0x0004u
#define BUL_COMMIT                 0x0008u
#define BUL_COMMIT_PENDING         0x000Cu
#define BUL_COMMIT_REFUSED         0x0010u
#define BUL_SEARCH_STATUS          0x0014u
#define BUL_IRQ_STATUS             0x0018u
#define BUL_IRQ_ENABLE             0x001Cu
#define BUL_LOCK_LOST              0x0020u
#define BUL_ABORT                  0x0024u
#define BUL_MEAS_REQUEST           0x0028u
#define BUL_PERF_CONTROL           0x002Cu
#define BUL_PERF_FFT_BUSY          0x0030u
#define BUL_PERF_SEARCH_ACTIVE     0x0034u
#define BUL_SHADOW_DIRTY           0x0038u

#define BUL_ID_VALUE               0x42554C47u
#define BUL_VERSION_VALUE          0x00010000u

#define BUL_SEARCH_STATUS_PENDING        (1u << 0)
#define BUL_SEARCH_STATUS_BUSY           (1u << 1)
#define BUL_SEARCH_STATUS_DIRTY          (1u << 2)
#define BUL_SEARCH_STATUS_COPYING        (1u << 4)
#define BUL_SEARCH_STATUS_GEN_SHIFT      16
#define BUL_SEARCH_STATUS_GEN_MASK       0xFFFF0000u

/* Interrupt bits */
#define BUL_IRQ_RESULT_PROGRESS    (1u << 0)
#define BUL_IRQ_MEAS_PROGRESS      (1u << 1)
#define BUL_IRQ_DUMP_PROGRESS      (1u << 2)
#define BUL_IRQ_CMD_CONSUMED       (1u << 3)
#define BUL_IRQ_CMD_DONE           (1u << 4)
#define BUL_IRQ_RING_ERROR         (1u << 5)
#define BUL_IRQ_LOCK_LOST          (1u << 6)
#define BUL_IRQ_TIME_MARK          (1u << 7)
#define BUL_IRQ_PPS                (1u << 8)
#define BUL_IRQ_MEAS_EPOCH         (1u << 9)
#define BUL_IRQ_CAPTURE_DONE       (1u << 10)
#define BUL_IRQ_CAPTURE_REFUSED    (1u << 11)
#define BUL_IRQ_COMMIT_REFUSED     (1u << 12)
#define BUL_IRQ_ABORT_DONE         (1u << 13)
#define BUL_IRQ_ALL                0x00003FFFu

/* DFE */
#define BUL_DFE_CONTROL            0x0100u
#define BUL_IF_FREQ                0x0104u
#define BUL_BLANKER_THRESHOLD      0x0108u
#define BUL_BLANKER_WINDOW         0x010Cu
#define BUL_BLANKER_HOLD           0x0110u
#define BUL_BLANKED_COUNT          0x0114u
#define BUL_AGC_WINDOW             0x0118u
#define BUL_AGC_TARGET             0x011Cu
#define BUL_AGC_LIMITS             0x0120u
#define BUL_AGC_STATUS             0x0124u
#define BUL_AGC_HIST(k)            (0x0140u + 0x4u * (k))

#define BUL_DFE_THREE_BIT          (1u << 0)
#define BUL_DFE_AGC_ENABLE         (1u << 1)
#define BUL_DFE_BLANKER_ENABLE     (1u << 2)
#define BUL_DFE_REQUANT_SHIFT      8
#define BUL_DFE_REQUANT_MASK       0x00000F00u
#define BUL_DFE_MANUAL_GAIN_SHIFT  16
#define BUL_DFE_MANUAL_GAIN_MASK   0x003F0000u

#define BUL_AGC_GAIN_MIN_MASK      0x0000003Fu
#define BUL_AGC_GAIN_MAX_SHIFT     8
#define BUL_AGC_GAIN_MAX_MASK      0x00003F00u
#define BUL_AGC_STEP_SHIFT         16
#define BUL_AGC_STEP_MASK          0x000F0000u
#define BUL_AGC_HOLD               (1u << 24)
#define BUL_AGC_STATUS_GAIN_MASK   0x0000003Fu
#define BUL_AGC_STATUS_WINDOWS_SHIFT 16
#define BUL_AGC_STATUS_WINDOWS_MASK 0xFFFF0000u
#define BUL_AGC_HIST_MASK          0x00FFFFFFu

/* Notch bank, notch n in 0 and 1 */
#define BUL_NUM_NOTCHES            2u
#define BUL_NOTCH_SHADOW(n)        (0x0160u + 0x8u * (n))
#define BUL_NOTCH_ACTIVE(n)        (0x0180u + 0x8u * (n))
#define BUL_NOTCH_CONTROL          0x0u
#define BUL_NOTCH_FREQ             0x4u
#define BUL_NOTCH_GENERATION       0x0190u
#define BUL_NOTCH_PENDING          0x0194u
#define BUL_NOTCH_FOUND(n)         (0x01A0u + 0x8u * (n))
#define BUL_NOTCH_POWER(n)         (0x01A4u + 0x8u * (n))

#define BUL_NOTCH_ENABLE           (1u << 0)
#define BUL_NOTCH_ADAPT            (1u << 1)
#define BUL_NOTCH_BANDWIDTH_SHIFT  8
#define BUL_NOTCH_BANDWIDTH_MASK   0x00000F00u
#define BUL_NOTCH_RATE_SHIFT       16
#define BUL_NOTCH_RATE_MASK        0x000F0000u

/* Time base */
#define BUL_TB_CONTROL             0x0200u
#define BUL_EPOCH_PERIOD_MS        0x0204u
#define BUL_PPS_PERIOD             0x0208u
#define BUL_PPS_PHASE              0x020Cu
#define BUL_PPS_WIDTH              0x0210u
#define BUL_SAMPLE_COUNT_LO        0x0214u
#define BUL_SAMPLE_COUNT_HI        0x0218u
#define BUL_MS_COUNT               0x021Cu
#define BUL_TIME_MARK_LO           0x0220u
#define BUL_TIME_MARK_HI           0x0224u
#define BUL_EPOCH_NUMBER           0x0228u

#define BUL_TB_EPOCH_ENABLE        (1u << 0)
#define BUL_TB_EPOCH_ON_TIME_MARK  (1u << 1)
#define BUL_TB_PPS_ENABLE          (1u << 2)
#define BUL_TIME_MARK_HI_VALID     (1u << 31)

/* Regions */
#define BUL_NUM_REGIONS            4u
#define BUL_REGION(r)              (0x0300u + 0x20u * (r))
#define BUL_REGION_CONFIG          0x00u
#define BUL_REGION_START_MS        0x04u
#define BUL_REGION_COMMAND         0x08u
#define BUL_REGION_STATUS          0x0Cu
#define BUL_REGION_TIME_TAG        0x10u
#define BUL_REGION_WRAP            0x14u

#define BUL_REGION_FIRST_SEGMENT_SHIFT 0
#define BUL_REGION_FIRST_SEGMENT_MASK  0x0000000Fu
#define BUL_REGION_NUM_SEGMENTS_SHIFT  4
#define BUL_REGION_NUM_SEGMENTS_MASK   0x000001F0u
#define BUL_REGION_CMD_NONE        0u
#define BUL_REGION_CMD_SNAPSHOT    1u
#define BUL_REGION_CMD_RING        2u
#define BUL_REGION_CMD_FREEZE      3u
#define BUL_REGION_STATE_MASK      0x00000003u
#define BUL_REGION_OWNERS_SHIFT    4
#define BUL_REGION_OWNERS_MASK     0x00000070u
#define BUL_REGION_REFUSED         (1u << 8)

/* Rings */
#define BUL_RING_COMMAND           0u
#define BUL_RING_RESULT            1u
#define BUL_RING_MEAS              2u
#define BUL_RING_DUMP              3u
#define BUL_RING(n)                (0x0400u + 0x40u * (n))
#define BUL_RING_BASE_LO           0x00u
#define BUL_RING_BASE_HI           0x04u
#define BUL_RING_SIZE_LOG2         0x08u
#define BUL_RING_CONTROL           0x0Cu
#define BUL_RING_PRODUCER          0x10u
#define BUL_RING_CONSUMER          0x14u
#define BUL_RING_STATUS            0x18u
#define BUL_RING_DROPPED           0x1Cu
#define BUL_RING_SEQUENCE          0x20u
#define BUL_RING_EPOCHS_DROPPED    0x24u

#define BUL_RING_CONTROL_ENABLE    (1u << 0)
#define BUL_RING_CONTROL_RESTART   (1u << 1)
#define BUL_RING_STATUS_STOPPED    (1u << 0)
#define BUL_RING_STATUS_RESP_SHIFT 1
#define BUL_RING_STATUS_RESP_MASK  0x00000006u
#define BUL_RECORD_BYTES           64u

/* Search bank */
#define BUL_SEARCH_SHADOW          0x0800u
#define BUL_SEARCH_ACTIVE          0x0900u
#define BUL_SEARCH_THRESHOLD       0x00u
#define BUL_SEARCH_FINE            0x04u
#define BUL_SEARCH_COLD_RANGE      0x08u
#define BUL_SEARCH_POOL            0x0Cu
#define BUL_SEARCH_MARGIN          0x10u
#define BUL_SEARCH_GENERATION      0x14u
#define BUL_SEARCH_CHECK           0x20u
#define BUL_SEARCH_VERIFY          0x24u

#define BUL_SEARCH_FINE_STEP_MASK  0x0000FFFFu
#define BUL_SEARCH_FINE_STEPS_SHIFT 16
#define BUL_SEARCH_FINE_STEPS_MASK 0x000F0000u
#define BUL_SEARCH_CHECK_MARGIN_MASK  0x000000FFu
#define BUL_SEARCH_VERIFY_MARGIN_SHIFT 8
#define BUL_SEARCH_VERIFY_MARGIN_MASK 0x0000FF00u
#define BUL_SEARCH_DOPPLER_TOLERANCE_MASK 0x0000FFFFu
#define BUL_SEARCH_LEAK_MARGIN_SHIFT 16
#define BUL_SEARCH_LEAK_MARGIN_MASK 0x00FF0000u
#define BUL_SEARCH_LEAK_MARGIN_RECOMMENDED 36u  /* 9 dB, allows for echoes within a chip */
#define BUL_SEARCH_MAX_CANDIDATES_SHIFT 24
#define BUL_SEARCH_MAX_CANDIDATES_MASK 0x07000000u
#define BUL_SEARCH_VERIFY_STEP_MASK 0x0000FFFFu
#define BUL_SEARCH_VERIFY_STEPS_SHIFT 16
#define BUL_SEARCH_VERIFY_STEPS_MASK 0x000F0000u

/* Assistance entries, entry p is PRN p + 1 */
#define BUL_NUM_PRNS               32u
#define BUL_ASSIST_SHADOW(p)       (0x1000u + 0x10u * (p))
#define BUL_ASSIST_ACTIVE(p)       (0x1400u + 0x10u * (p))
#define BUL_ASSIST_DOPPLER         0x0u
#define BUL_ASSIST_CODE            0x4u
#define BUL_ASSIST_ENABLE          0x8u

#define BUL_ASSIST_DOPPLER_CENTER_MASK 0x0000FFFFu
#define BUL_ASSIST_DOPPLER_HALF_SHIFT  16
#define BUL_ASSIST_DOPPLER_HALF_MASK   0xFFFF0000u
#define BUL_ASSIST_CODE_CENTER_MASK    0x000007FFu
#define BUL_ASSIST_CODE_HALF_SHIFT     16
#define BUL_ASSIST_CODE_HALF_MASK      0x07FF0000u

/* Data-bit entries, entry p is PRN p + 1 */
#define BUL_DATABIT_SHADOW(p)      (0x1800u + 0x10u * (p))
#define BUL_DATABIT_ACTIVE(p)      (0x1C00u + 0x10u * (p))
#define BUL_DATABIT_EDGE_MS        0x0u
#define BUL_DATABIT_EDGE           0x4u
#define BUL_DATABIT_SIGNS          0x8u

#define BUL_DATABIT_EDGE_SAMPLE_MASK   0x000007FFu
#define BUL_DATABIT_BIT_COUNT_SHIFT    16
#define BUL_DATABIT_BIT_COUNT_MASK     0x003F0000u
#define BUL_DATABIT_MAX_BITS           32u

/* Channel banks */
#define BUL_NUM_CHANNELS           24u
#define BUL_CH_SHADOW(c)           (0x2000u + 0x80u * (c))
#define BUL_CH_PENDING(c)          (0x4000u + 0x80u * (c))
#define BUL_CH_ACTIVE(c)           (0x6000u + 0x80u * (c))
#define BUL_CH_STATUS(c)           (0x8000u + 0x10u * (c))

#define BUL_CH_CONTROL             0x00u
#define BUL_CH_OFFSETS             0x04u
#define BUL_CH_START_SAMPLE        0x08u
#define BUL_CH_CARRIER_FREQ        0x0Cu
#define BUL_CH_CODE_RATE           0x10u
#define BUL_CH_CODE_CHIP           0x14u
#define BUL_CH_CODE_FRAC           0x18u
#define BUL_CH_FLL_COEF            0x1Cu
#define BUL_CH_PLL_COEF            0x20u
#define BUL_CH_PLL_COEF2           0x24u
#define BUL_CH_DLL_COEF            0x28u
#define BUL_CH_LOCK                0x2Cu
#define BUL_CH_LOCK_COUNT          0x30u
#define BUL_CH_BIT_SYNC            0x40u
#define BUL_CH_WEAK                0x44u
#define BUL_CH_WEAK_CN0            0x48u
#define BUL_CH_WEAK_PLL_COEF       0x4Cu
#define BUL_CH_WEAK_DLL_COEF       0x50u
#define BUL_CH_PENDING_GENERATION  0x34u
#define BUL_CH_PENDING_VALID       0x38u
#define BUL_CH_ACTIVE_GENERATION   0x34u

#define BUL_CH_PENDING_VALID_VALID (1u << 0)
#define BUL_CH_PENDING_VALID_DUE   (1u << 1)

/* Setup window of a commit in clocks, and the copy bound */
#define BUL_COMMIT_SETUP_CLOCKS    512u
#define BUL_COMMIT_COPY_CLOCKS     200u

#define BUL_CH_ENABLE              (1u << 0)
#define BUL_CH_RELOAD              (1u << 1)
#define BUL_CH_HANDOFF             (1u << 2)
#define BUL_CH_PRN_SHIFT           8
#define BUL_CH_PRN_MASK            0x00001F00u
#define BUL_CH_DUMP_LEN_SHIFT      16
#define BUL_CH_DUMP_LEN_MASK       0x00070000u
#define BUL_CH_SPACING_SHIFT       20
#define BUL_CH_SPACING_MASK        0x00300000u
#define BUL_CH_PLL_THIRD_ORDER     (1u << 24)
#define BUL_CH_FALLBACK_STOP       (1u << 25)
#define BUL_CH_VERY_EARLY_MASK     0x0000001Fu
#define BUL_CH_VERY_LATE_SHIFT     8
#define BUL_CH_VERY_LATE_MASK      0x00001F00u
#define BUL_CH_CODE_CHIP_MASK      0x000003FFu
#define BUL_CH_COEF_K1_MASK        0x0000FFFFu
#define BUL_CH_COEF_K2_SHIFT       16
#define BUL_CH_COEF_K2_MASK        0xFFFF0000u
#define BUL_CH_LOCK_COUNT_MASK     0x000000FFu
#define BUL_CH_LOCK_AVERAGE_SHIFT  8
#define BUL_CH_LOCK_AVERAGE_MASK   0x00000700u
#define BUL_CH_CN0_AVERAGE_SHIFT   12
#define BUL_CH_CN0_AVERAGE_MASK    0x00003000u
#define BUL_CH_BIT_SYNC_MIN_COUNT_MASK 0x0000FFFFu
#define BUL_CH_BIT_SYNC_THRESHOLD_SHIFT 16
#define BUL_CH_BIT_SYNC_THRESHOLD_MASK 0x00FF0000u
#define BUL_CH_WEAK_ENABLE         (1u << 0)
#define BUL_CH_WEAK_ENTER_CN0_MASK 0x0000FFFFu
#define BUL_CH_WEAK_EXIT_CN0_SHIFT 16
#define BUL_CH_WEAK_EXIT_CN0_MASK  0xFFFF0000u

#define BUL_CH_MODE_MASK           0x00000003u
#define BUL_CH_PLL_LOCK            (1u << 4)
#define BUL_CH_FLL_LOCK            (1u << 5)
#define BUL_CH_BIT_SYNC_FOUND      (1u << 6)
#define BUL_CH_BIT_EDGE_MS_SHIFT   8
#define BUL_CH_BIT_EDGE_MS_MASK    0x00001F00u
#define BUL_CH_CN0_SHIFT           16
#define BUL_CH_CN0_MASK            0xFFFF0000u

/* Record types, opcodes and result codes */
#define BUL_RECORD_RESULT          0x01u
#define BUL_RECORD_MEASUREMENT     0x02u
#define BUL_RECORD_DUMP            0x03u
#define BUL_RECORD_SOFT_BIT        0x04u

#define BUL_CMD_NOP                0x00u
#define BUL_CMD_SEARCH_COLD        0x01u
#define BUL_CMD_SEARCH_ASSISTED    0x02u
#define BUL_CMD_CAPTURE_OUT        0x03u

#define BUL_RESULT_OK              0x00u
#define BUL_RESULT_MALFORMED       0x01u
#define BUL_RESULT_REGION_NOT_VALID 0x02u
#define BUL_RESULT_NO_VERIFY_SPAN  0x03u
#define BUL_RESULT_ABORTED         0x04u
#define BUL_RESULT_BUS_ERROR       0x05u
#define BUL_RESULT_CROSS_REJECTED  0x06u
#define BUL_RESULT_NOT_CONFIRMED   0x07u
#define BUL_RESULT_DATA_BITS_MISSING 0x08u

/* Check record (phase 1), words 5 and 6 */
#define BUL_CHECK_LEAK_LOG_MASK        0x00001FFFu
#define BUL_CHECK_SOURCES_SHIFT        16
#define BUL_CHECK_SOURCES_MASK         0x003F0000u
#define BUL_CHECK_SOURCE_SHIFT         24
#define BUL_CHECK_SOURCE_MASK          0x3F000000u
#define BUL_CHECK_EXHAUSTED            (1u << 30)
#define BUL_CHECK_ANY_SOURCE           (1u << 31)
#define BUL_CHECK_LATCH_MISSING        (1ull << 32)
#define BUL_CHECK_SOURCE_POWER_MASK    0x00FFFFFFu
#define BUL_CHECK_SOURCE_ASSIGN_SHIFT  24
#define BUL_CHECK_SOURCE_ASSIGN_MASK   0xFF000000u

/*
 * Records are 64 bytes in little-endian host memory. The bit fields below
 * assume the usual little-endian allocation of GCC and Clang, lowest bits
 * first.
 */
struct bul_record_header {
  uint32_t seq_number;
  uint16_t generation;
  uint8_t record_type;
  uint8_t flags;
};

struct bul_command {
  uint32_t host_sequence;
  uint16_t command_id;
  uint8_t opcode;
  uint8_t flags;             /* bit 0 hand off detections */
  uint32_t prn_mask;         /* bit p searches PRN p + 1 */
  uint32_t search_region : 2;
  uint32_t verify_region : 2;
  uint32_t verify_enable : 1;
  uint32_t reserved1 : 27;
  uint16_t search_start_ms;
  uint16_t search_length_ms;
  uint16_t verify_start_ms;
  uint16_t verify_length_ms;
  uint8_t k_ms;
  uint8_t n;
  uint8_t verify_k_ms;
  uint8_t verify_n;
  uint32_t reserved3;
  uint64_t capture_address;
  uint32_t capture_words;
  uint32_t reserved5;
  uint64_t reserved6;
  uint64_t reserved7;
};

struct bul_peak_word {
  uint64_t power : 24;
  uint64_t code_cell : 11;
  uint64_t reserved : 29;
};

struct bul_result_record {
  struct bul_record_header header;   /* flags carry the result status */
  uint16_t command_id;
  uint8_t bin_slot;
  uint8_t prn : 5;
  uint8_t phase : 2;                 /* 0 search, 1 check, 2 verification */
  uint8_t detected : 1;
  uint32_t saturated : 1;            /* a power of the pass was clipped */
  uint32_t last_of_command : 1;
  uint32_t reserved1a : 2;
  uint32_t power_scale_mult : 8;     /* power = P * mult * 2^(2e - shift) */
  uint32_t power_scale_shift : 6;
  uint32_t reserved1 : 14;
  uint32_t time_tag_ms;
  int32_t doppler_hz;
  uint32_t floor;
  uint32_t threshold;
  struct bul_peak_word peaks[4];     /* strongest first */
};

struct bul_meas_record {
  struct bul_record_header header;
  uint32_t epoch_number;
  uint8_t channel;
  uint8_t prn;                       /* PRN minus one */
  uint8_t assignment;
  uint8_t mode : 2;
  uint8_t pll_lock : 1;
  uint8_t fll_lock : 1;
  uint8_t reserved1 : 4;
  uint64_t sample_count : 48;
  uint64_t reserved2 : 16;
  uint32_t code_phase_1024 : 20;     /* chip times 1024 plus fraction */
  uint32_t reserved3 : 12;
  uint32_t code_epochs;
  int64_t carrier_phase_1024;
  int32_t carrier_freq;
  uint32_t code_rate;
  uint64_t cn0 : 16;
  uint64_t reserved6 : 48;
  uint64_t reserved7;
};

struct bul_corr_word {
  int32_t i;
  int32_t q;
};

struct bul_dump_record {
  struct bul_record_header header;   /* flags bit 0 stale, bit 1 partial */
  uint32_t epoch_count;
  uint8_t channel;
  uint8_t prn;
  uint8_t assignment;
  uint8_t length_ms : 5;
  uint8_t reserved1 : 3;
  struct bul_corr_word very_early;
  struct bul_corr_word early;
  struct bul_corr_word prompt;
  struct bul_corr_word late;
  struct bul_corr_word very_late;
  uint64_t close_sample : 48;
  uint64_t reserved7 : 16;
};

struct bul_softbit_record {
  struct bul_record_header header;   /* flags bit 1 partial */
  uint32_t epoch_count;
  uint8_t channel;
  uint8_t prn;
  uint8_t assignment;
  uint8_t length_ms : 5;
  uint8_t reserved1 : 3;
  struct bul_corr_word prompt;       /* prompt sum over the bit */
  uint64_t close_sample : 48;
  uint64_t reserved3 : 16;
  uint32_t bit_number;               /* data bits since bit sync */
  uint32_t reserved4;
  uint64_t reserved5;
  uint64_t reserved6;
  uint64_t reserved7;
};

#endif /* BUL_REGS_H */
