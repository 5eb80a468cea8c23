============
Register map
============

The registers sit behind the AXI4-Lite slave of bul_host_if, with 32-bit data
and a 16-bit byte address. Every access is one aligned 32-bit word. The tables
give byte offsets from the base of the block, reset values in hexadecimal, and
the access type of each field.

Access rules
============

.. csv-table::
   :header: "type", "read", "write"
   :widths: 10, 40, 50

   "RW", "current value", "each byte lane with its strobe set is written, other bytes keep their value"
   "RO", "current value", "ignored (OKAY)"
   "W", "see the register", "acts on the whole data word, strobes ignored"
   "W1", "0", "each data bit that is 1 starts its action, strobes ignored"
   "W1C", "current value", "each data bit that is 1 clears its status bit, strobes ignored"

An address that is not listed, including the unlisted words inside a block
and an address whose two low bits are not zero, is unmapped. A write to an
unmapped address has no effect and gets SLVERR. A read of an unmapped address
returns 0 with SLVERR. Reserved bits read 0 and writes to them are ignored.
AWPROT and ARPROT are ignored.

A write to a shadow register marks its bank as written (dirty) even when no
strobe is set. A status bit that is set by an event in the same clock in which
a W1C write clears it stays set.

Global registers (0x0000)
=========================

.. csv-table::
   :header: "offset", "name", "type", "bits", "reset", "description"
   :widths: 8, 20, 6, 8, 12, 46

   "0x000", "ID", "RO", "31:0", "42554C47", "ASCII ""BULG"""
   "0x004", "VERSION", "RO", "31:0", "00010000", "major [31:16], minor [15:0]"
   "0x008", "COMMIT", "W", "15:0", "0000", "write: commit every bank written since the last commit with this generation; read: last generation written"
   "0x00C", "COMMIT_PENDING", "RO", "23:0", "000000", "bit c: channel c has a pending bank"
   "0x010", "COMMIT_REFUSED", "W1C", "23:0", "000000", "bit c: a commit to channel c was refused"
   "0x014", "SEARCH_STATUS", "RO", "see below", "0", "search bank and scheduler state"
   "0x018", "IRQ_STATUS", "W1C", "13:0", "0000", "interrupt status, bits in the interrupt table"
   "0x01C", "IRQ_ENABLE", "RW", "13:0", "0000", "interrupt enable, same bits"
   "0x020", "LOCK_LOST", "W1C", "23:0", "000000", "bit c: channel c lost lock"
   "0x024", "ABORT", "W1", "0", "0", "abort the running search command"
   "0x028", "MEAS_REQUEST", "W1", "0", "0", "request a measurement epoch"
   "0x02C", "PERF_CONTROL", "W1", "0", "0", "clear both performance counters"
   "0x030", "PERF_FFT_BUSY", "RO", "31:0", "00000000", "clocks with the FFT busy"
   "0x034", "PERF_SEARCH_ACTIVE", "RO", "31:0", "00000000", "clocks with a search command running"
   "0x038", "SHADOW_DIRTY", "RO", "23:0", "000000", "bit c: channel c shadow bank written since its last commit"

SEARCH_STATUS fields:

.. csv-table::
   :header: "bits", "name", "meaning"
   :widths: 10, 24, 66

   "0", "pending", "a committed search bank waits for the next command start"
   "1", "busy", "the scheduler runs a command (search active)"
   "2", "dirty", "the search shadow bank was written since the last commit"
   "3", "reserved", "reads as zero"
   "4", "copying", "a commit copies shadow banks into their pending copies"
   "31:16", "active_generation", "generation of the active search bank"

Both performance counters count every clock in which their input is high, wrap
at 2^32, and are cleared by PERF_CONTROL. A clock in which a counter is cleared
is not counted.

COMMIT, the W1C registers and PERF_CONTROL act in the clock in which the write
is performed (see bul_host_if, AXI4-Lite slave). ABORT, MEAS_REQUEST and
REGION_COMMAND each give a pulse of one clock to the scheduler, the time base or
the capture buffer in the clock after the write. A ring ``restart`` also acts in
the clock after the write.

Interrupts
----------

``irq_o`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. A status bit
is set by its event whether or not it is enabled. Bits 4 and 6 to 13 are set at
the end of the clock in which their event input is high. Bits 0 to 3 and 5 are
set one clock after the ring index advances or the ring stops.

.. csv-table::
   :header: "bit", "name", "set when"
   :widths: 6, 24, 70

   "0", "RESULT_PROGRESS", "the result ring PRODUCER advances"
   "1", "MEAS_PROGRESS", "the measurement ring PRODUCER advances"
   "2", "DUMP_PROGRESS", "the dump ring PRODUCER advances"
   "3", "CMD_CONSUMED", "the command ring CONSUMER advances"
   "4", "CMD_DONE", "the last result record of a command is taken for the result ring"
   "5", "RING_ERROR", "any ring stops on an error response"
   "6", "LOCK_LOST", "any channel loses lock (LOCK_LOST says which)"
   "7", "TIME_MARK", "the time base captures a time mark"
   "8", "PPS", "the time base starts a PPS pulse"
   "9", "MEAS_EPOCH", "the time base raises a measurement epoch"
   "10", "CAPTURE_DONE", "any region finishes a capture"
   "11", "CAPTURE_REFUSED", "any region refuses a capture"
   "12", "COMMIT_REFUSED", "a commit is refused on any channel"
   "13", "ABORT_DONE", "the scheduler finishes an abort"

DFE registers (0x0100)
======================

The registers from 0x100 to 0x15C drive the DFE directly and are not banked.
The notch registers form the notch bank, which is committed by generation like
the channel and search banks.

.. csv-table::
   :header: "offset", "name", "type", "bits", "reset", "description"
   :widths: 8, 20, 6, 8, 12, 46

   "0x100", "DFE_CONTROL", "RW", "see below", "00000000", "input, AGC, blanker and requantizer control"
   "0x104", "IF_FREQ", "RW", "31:0", "40000000", "IF NCO phase advance per front-end sample (4.092 MHz at reset)"
   "0x108", "BLANKER_THRESHOLD", "RW", "15:0", "0000", "large-magnitude samples within the window that declare a pulse"
   "0x10C", "BLANKER_WINDOW", "RW", "15:0", "0000", "blanker window in front-end samples"
   "0x110", "BLANKER_HOLD", "RW", "15:0", "0000", "front-end samples blanked after the pulse ends"
   "0x114", "BLANKED_COUNT", "RO", "31:0", "00000000", "front-end samples blanked, wraps at 2^32"
   "0x118", "AGC_WINDOW", "RW", "23:0", "000000", "front-end samples per histogram window"
   "0x11C", "AGC_TARGET", "RW", "15:0", "0000", "target share of samples with the largest magnitude code, Q0.16"
   "0x120", "AGC_LIMITS", "RW", "24:0", "00003F00", "``gain_min`` [5:0], ``gain_max`` [13:8], ``step`` [19:16], ``hold`` [24]"
   "0x124", "AGC_STATUS", "RO", "31:16, 5:0", "0", "``gain`` [5:0], ``window_count`` [31:16]"
   "0x140", "AGC_HIST0 to AGC_HIST7", "RO", "23:0", "000000", "count of input code k = {sign, mag1, mag0} in the last complete window, at 0x140 + 4k"

DFE_CONTROL fields: ``three_bit`` [0], ``agc_enable`` [1], ``blanker_enable``
[2], ``requant_shift`` [11:8], ``manual_gain`` [21:16].

Notch bank (0x0160 shadow, 0x0180 active)
-----------------------------------------

Notch n (0 or 1) has two words at 0x160 + 8n in the shadow bank and the same
layout at 0x180 + 8n in the active bank, which is RO.

.. csv-table::
   :header: "offset", "name", "type", "bits", "reset", "description"
   :widths: 8, 20, 6, 8, 12, 46

   "+0x0", "NOTCH_CONTROL", "RW", "19:0", "00000000", "``enable`` [0], ``adapt`` [1], ``bandwidth_log2`` [11:8], ``rate_log2`` [19:16]"
   "+0x4", "NOTCH_FREQ", "RW", "31:0", "00000000", "initial frequency, signed phase advance per DFE sample"

.. csv-table::
   :header: "offset", "name", "type", "bits", "reset", "description"
   :widths: 8, 20, 6, 8, 12, 46

   "0x190", "NOTCH_GENERATION", "RO", "15:0", "0000", "generation of the active notch bank"
   "0x194", "NOTCH_PENDING", "RO", "0", "0", "a committed notch bank waits for its apply sample"
   "0x1A0", "NOTCH0_FOUND", "RO", "31:0", "00000000", "frequency notch 0 follows, same format as NOTCH_FREQ"
   "0x1A4", "NOTCH0_POWER", "RO", "31:0", "00000000", "interferer power seen by notch 0"
   "0x1A8", "NOTCH1_FOUND", "RO", "31:0", "00000000", "frequency notch 1 follows"
   "0x1AC", "NOTCH1_POWER", "RO", "31:0", "00000000", "interferer power seen by notch 1"

A write to a notch shadow register marks the notch bank dirty. A commit copies
a dirty notch bank to the pending notch bank with its generation, and the DFE
makes it active at the apply sample given in the bul_dfe unit document. The
active bank at 0x180 is the bank the DFE took at that sample, and
NOTCH_GENERATION is the generation the DFE reports as applied.

AGC_STATUS, AGC_HIST0 to AGC_HIST7, BLANKED_COUNT, NOTCH_GENERATION and
NOTCH0_FOUND to NOTCH1_POWER return the DFE status of the clock in which the
read is performed (see bul_host_if, AXI4-Lite slave). The first clock that
shows each new value is given in the bul_dfe unit document, under Status.
No snapshot is taken, so AGC_STATUS and a histogram read one after the other
can belong to different windows.

Time base registers (0x0200)
============================

.. csv-table::
   :header: "offset", "name", "type", "bits", "reset", "description"
   :widths: 8, 20, 6, 8, 12, 46

   "0x200", "TB_CONTROL", "RW", "2:0", "0", "``epoch_enable`` [0], ``epoch_on_time_mark`` [1], ``pps_enable`` [2]"
   "0x204", "EPOCH_PERIOD_MS", "RW", "15:0", "03E8", "measurement epoch period in ms"
   "0x208", "PPS_PERIOD", "RW", "31:0", "00F9C180", "PPS period in front-end samples (1 s)"
   "0x20C", "PPS_PHASE", "RW", "31:0", "00000000", "PPS phase in front-end samples"
   "0x210", "PPS_WIDTH", "RW", "31:0", "00003FF0", "PPS width in front-end samples (1 ms)"
   "0x214", "SAMPLE_COUNT_LO", "RO", "31:0", "0", "sample counter [31:0]; the read copies bits [47:32] to SAMPLE_COUNT_HI"
   "0x218", "SAMPLE_COUNT_HI", "RO", "15:0", "0", "sample counter [47:32] as copied by the last SAMPLE_COUNT_LO read"
   "0x21C", "MS_COUNT", "RO", "31:0", "0", "receiver millisecond count"
   "0x220", "TIME_MARK_LO", "RO", "31:0", "0", "time-mark sample count [31:0]"
   "0x224", "TIME_MARK_HI", "RO", "31, 15:0", "0", "valid [31], time-mark sample count [47:32] in [15:0]"
   "0x228", "EPOCH_NUMBER", "RO", "31:0", "0", "number of measurement epochs since reset, 0 before the first epoch and n after the n-th, which is the number the next epoch will carry"

The RO values come from the time base status as it is in the clock of the read.

Region registers (0x0300 + 0x20 r)
==================================

Region r is 0 to 3.

.. csv-table::
   :header: "offset", "name", "type", "bits", "reset", "description"
   :widths: 8, 20, 6, 8, 12, 46

   "+0x00", "REGION_CONFIG", "RW", "8:0", "see below", "``first_segment`` [3:0], ``num_segments`` [8:4] (1 to 16)"
   "+0x04", "REGION_START_MS", "RW", "31:0", "00000000", "receiver ms of a snapshot start"
   "+0x08", "REGION_COMMAND", "W", "1:0", "0", "region command (0 none, 1 snapshot, 2 ring, 3 freeze); reads 0"
   "+0x0C", "REGION_STATUS", "RO", "see below", "0", "region state"
   "+0x10", "REGION_TIME_TAG", "RO", "31:0", "0", "receiver ms of the oldest sample"
   "+0x14", "REGION_WRAP", "RO", "17:0", "0", "buffer offset of the oldest sample"

REGION_CONFIG resets to ``first_segment`` = 4r and ``num_segments`` = 4, so the
four regions divide the buffer evenly (reset value 0x40 + 4r). Every write to
REGION_COMMAND, whatever its value, gives one pulse on ``region_cmd_valid_o``
with the region number and bits [1:0]. REGION_STATUS holds ``state`` [1:0] (0
idle, 1 capturing, 2 valid, 3 owned), ``owners`` [6:4] and the sticky
``refused`` flag [8].

Ring registers (0x0400 + 0x40 n)
================================

Ring n is 0 for commands, 1 for results, 2 for measurements and 3 for
correlator dumps. Each ring holds 2^SIZE_LOG2 records of 64 bytes.

.. csv-table::
   :header: "offset", "name", "type", "bits", "reset", "description"
   :widths: 8, 20, 6, 8, 12, 46

   "+0x00", "BASE_LO", "RW", "31:6", "00000000", "ring base address; bits [5:0] read 0"
   "+0x04", "BASE_HI", "RW", "31:0", "00000000", "upper address word, held for software and not driven on the 32-bit bus"
   "+0x08", "SIZE_LOG2", "RW", "4:0", "04", "log2 of the number of records"
   "+0x0C", "CONTROL", "RW, W1", "1:0", "0", "``enable`` [0] (RW), ``restart`` [1] (W1)"
   "+0x10", "PRODUCER", "RW (ring 0), RO", "31:0", "00000000", "free-running producer record index"
   "+0x14", "CONSUMER", "RO (ring 0), RW", "31:0", "00000000", "free-running consumer record index"
   "+0x18", "STATUS", "RO", "2:0", "0", "``stopped`` [0], response code of the error [2:1]"
   "+0x1C", "DROPPED", "RO", "31:0", "00000000", "records dropped (rings 1 to 3)"
   "+0x20", "SEQUENCE", "RO", "31:0", "00000000", "next sequence number (rings 1 to 3)"
   "+0x24", "EPOCHS_DROPPED", "RO", "31:0", "00000000", "measurement epochs dropped; ring 2 only, unmapped in rings 0, 1 and 3"

Record k of a ring is at BASE_LO + (k mod 2^SIZE_LOG2) x 64. SIZE_LOG2 reads back
as written. A value of 0 acts as 1 and a value above 16 acts as 16. A ring is
full when PRODUCER - CONSUMER (modulo 2^32) is 2^SIZE_LOG2 or more.

For ring 0 the host writes PRODUCER and the block advances CONSUMER. For rings 1
to 3 the block advances PRODUCER and the host writes CONSUMER. The byte strobes
apply to the RW half of CONTROL and to the writable index. DROPPED and
SEQUENCE read 0 in ring 0, and the three counters wrap at 2^32. You should
change BASE_LO, SIZE_LOG2 and the indices only while the ring is disabled and
no record is in flight.

A ring that receives an error response stops and sets STATUS. Writing 1 to
``restart`` clears STATUS and empties the ring's record FIFO. The record
behaviour is described in bul_host_if under Rings.

Search bank (0x0800 shadow, 0x0900 active)
==========================================

The search bank is the search parameters below plus the 32 assistance entries
and the 32 data-bit entries. A write to any of them marks the search bank dirty.

.. csv-table::
   :header: "offset", "name", "type", "bits", "reset", "description"
   :widths: 8, 20, 6, 8, 12, 46

   "0x800", "SEARCH_THRESHOLD", "RW", "15:0", "0000", "``threshold_factor``, Q8.8"
   "0x804", "SEARCH_FINE", "RW", "19:0", "00000", "``fine_step_hz`` [15:0], ``fine_steps`` [19:16]"
   "0x808", "SEARCH_COLD_RANGE", "RW", "15:0", "0000", "``cold_range_hz``"
   "0x80C", "SEARCH_POOL", "RW", "23:0", "000000", "``handoff_pool``, bit c for channel c"
   "0x810", "SEARCH_MARGIN", "RW", "15:0", "0000", "``check_margin`` [7:0], ``verify_margin`` [15:8], dB/4"
   "0x820", "SEARCH_CHECK", "RW", "26:0", "0000000", "``doppler_tolerance_hz`` [15:0], ``leak_margin`` [23:16] dB/4, ``max_candidates`` [26:24] (0 acts as 1, above 4 as 4)"
   "0x824", "SEARCH_VERIFY", "RW", "19:0", "00000", "``verify_step_hz`` [15:0], ``verify_steps`` [19:16], fine steps each side of the candidate"

The active bank at 0x900 to 0x910, 0x920 and 0x924 has the same layout and is RO. The word at
0x914 (SEARCH_GENERATION, RO, bits [15:0], reset 0) is the generation of the
active search bank.

Assistance entries (0x1000 + 0x10 p shadow, 0x1400 + 0x10 p active)
-------------------------------------------------------------------

Entry p (0 to 31) is for PRN p + 1. The active entries at 0x1400 are RO.

.. csv-table::
   :header: "offset", "name", "type", "bits", "reset", "description"
   :widths: 8, 20, 6, 8, 12, 46

   "+0x0", "ASSIST_DOPPLER", "RW", "31:0", "00000000", "``doppler_center_hz`` [15:0] signed, ``doppler_half_width_hz`` [31:16]"
   "+0x4", "ASSIST_CODE", "RW", "26:0", "00000000", "``code_center`` [10:0], ``code_half_width`` [26:16], code cells"
   "+0x8", "ASSIST_ENABLE", "RW", "0", "0", "``enable``"

Data-bit entries (0x1800 + 0x10 p shadow, 0x1C00 + 0x10 p active)
-----------------------------------------------------------------

Entry p (0 to 31) holds the host data bits of PRN p + 1 for a coherent length
above 20 ms. The fields and the rule that places the bits on the samples of a
span are given in the interface specification under Data bits for
high-sensitivity search. The active entries at 0x1C00 are RO, and every entry
resets to zero.

.. csv-table::
   :header: "offset", "name", "type", "bits", "reset", "description"
   :widths: 8, 20, 6, 8, 12, 46

   "+0x0", "DATABIT_EDGE_MS", "RW", "31:0", "00000000", "``edge_ms``, receiver ms in which bit 0 starts"
   "+0x4", "DATABIT_EDGE", "RW", "21:0", "000000", "``edge_sample`` [10:0], acquisition sample of that ms, ``bit_count`` [21:16], bits held"
   "+0x8", "DATABIT_SIGNS", "RW", "31:0", "00000000", "``signs``, bit j negates data bit j"

A ``bit_count`` above 32 is written as 32, so the register reads back 32.

Channel banks (0x2000 shadow, 0x4000 pending, 0x6000 active, + 0x80 c)
======================================================================

Channel c is 0 to 23. The three banks share one layout of 18 words. The pending
and active banks are RO. Every bank, including the pending and active banks,
resets to the values in the table.

.. csv-table::
   :header: "offset", "name", "bits", "reset", "fields"
   :widths: 8, 16, 10, 12, 54

   "+0x00", "CH_CONTROL", "25:0", "00000000", "``enable`` [0], ``reload`` [1], ``handoff`` [2], ``prn`` [12:8] (PRN minus one), ``dump_len`` [18:16], ``spacing`` [21:20], ``pll_third_order`` [24], ``fallback_stop`` [25]"
   "+0x04", "CH_OFFSETS", "12:0", "0000", "``very_early_offset`` [4:0], ``very_late_offset`` [12:8], 1/16 chip"
   "+0x08", "CH_START_SAMPLE", "31:0", "00000000", "``start_sample``"
   "+0x0C", "CH_CARRIER_FREQ", "31:0", "00000000", "``carrier_freq``, signed, per DFE sample"
   "+0x10", "CH_CODE_RATE", "31:0", "20000000", "``code_rate``, chip fraction per DFE sample (1.023 MHz at reset)"
   "+0x14", "CH_CODE_CHIP", "9:0", "000", "``code_chip``"
   "+0x18", "CH_CODE_FRAC", "31:0", "00000000", "``code_frac``"
   "+0x1C", "CH_FLL_COEF", "31:0", "00000000", "``fll_k1`` [15:0], ``fll_k2`` [31:16]"
   "+0x20", "CH_PLL_COEF", "31:0", "00000000", "``pll_k1`` [15:0], ``pll_k2`` [31:16]"
   "+0x24", "CH_PLL_COEF2", "15:0", "0000", "``pll_k3`` [15:0]"
   "+0x28", "CH_DLL_COEF", "31:0", "00000000", "``dll_k1`` [15:0], ``dll_k2`` [31:16]"
   "+0x2C", "CH_LOCK", "31:0", "00000000", "``pll_lock_threshold`` [15:0], ``fll_lock_threshold`` [31:16]"
   "+0x30", "CH_LOCK_COUNT", "13:0", "0000", "``lock_count`` [7:0], ``lock_average`` [10:8], lock metric average of about 2^(4 + n) dumps (n up to 5), ``cn0_average`` [13:12], C/N0 average of 2^(7 - n) dumps"
   "+0x40", "CH_BIT_SYNC", "23:0", "000000", "``bit_sync_min_count`` [15:0], ``bit_sync_threshold`` [23:16] Q0.8"
   "+0x44", "CH_WEAK", "0", "0", "``weak_enable`` [0]"
   "+0x48", "CH_WEAK_CN0", "31:0", "00000000", "``weak_enter_cn0`` [15:0], ``weak_exit_cn0`` [31:16], 0.01 dB-Hz"
   "+0x4C", "CH_WEAK_PLL_COEF", "31:0", "00000000", "``weak_pll_k1`` [15:0], ``weak_pll_k2`` [31:16]"
   "+0x50", "CH_WEAK_DLL_COEF", "31:0", "00000000", "``weak_dll_k1`` [15:0], ``weak_dll_k2`` [31:16]"

``handoff`` is written only by a search handoff. In the shadow bank it reads 0
and ignores writes, and a host commit copies it to the pending bank as 0.

The pending bank adds two RO words and the active bank adds one:

.. csv-table::
   :header: "offset", "name", "bank", "bits", "reset", "description"
   :widths: 8, 22, 10, 8, 10, 42

   "+0x34", "CH_PENDING_GENERATION", "pending", "15:0", "0000", "generation of the pending bank"
   "+0x38", "CH_PENDING_VALID", "pending", "1:0", "0", "``valid`` [0], the pending bank waits for the channel's take, ``due`` [1], it has reached its due clock"
   "+0x34", "CH_ACTIVE_GENERATION", "active", "15:0", "0000", "generation of the active bank"

Channel status (0x8000 + 0x10 c)
================================

.. csv-table::
   :header: "offset", "name", "type", "bits", "description"
   :widths: 8, 16, 6, 10, 60

   "+0x0", "CH_STATUS", "RO", "31:16, 12:0", "``mode`` [1:0] (0 FLL, 1 PLL, 2 weak signal, 3 stopped), ``pll_lock`` [4], ``fll_lock`` [5], ``bit_sync`` [6], ``bit_edge_ms`` [12:8], ``cn0`` [31:16] in 0.01 dB-Hz"

Commits
=======

A write of generation G to COMMIT does the following in the clock of the write,
for every bank that is dirty:

* A channel bank whose channel is in the scheduler's handoff pool while a
  handing-off command runs (``pool_busy``) is refused. Its COMMIT_REFUSED bit
  and IRQ bit 12 are set, and the shadow bank stays dirty so that a later
  commit carries it. The slave never performs COMMIT in the clock of a handoff
  handshake, so a commit and a handoff never reach a bank together.
* Every other dirty channel bank is copied to its pending bank with generation G
  and ``handoff`` = 0. Its pending valid bit is set and its dirty bit cleared.
  A bank already pending on that channel is replaced.
* A dirty search bank is copied to the pending search bank with generation G.
* A dirty notch bank is copied to the pending notch bank with generation G.

COMMIT then reads back G, and G becomes the newest committed generation that a
handoff is stamped with, even when no bank was dirty. The contents reach the
pending channel and search banks in the background, within 200 clocks, and
every pending channel bank is due S = 512 clocks after the write. A pending
channel bank becomes active at the channel's first code epoch at or after its
due clock, a pending search bank at the first command start after the clock
of the write, once its copy has ended, and a pending notch bank at the DFE's
apply sample. A shadow write or COMMIT that
the slave would perform while the copy runs is held until it ends. The rules for commits that meet an epoch, a handoff or
a command start in one clock are given in bul_host_if under Banks.
