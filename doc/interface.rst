Bulrush-GPS interface specification
====================================

Bulrush-GPS is a GPS L1 C/A baseband with 24 tracking channels and an FFT
search engine that searches samples stored in a 1 Mbit capture buffer. It runs
on one clock, ``clk_i``, at 98.208 MHz. The RF front end delivers real low-IF
samples at 16.368 MS/s as an enable on one clock in six, so every rate in the
block is a whole number of clocks and no signal crosses a clock boundary. The
only asynchronous inputs are ``rst_ni`` and ``time_mark_i``.

You configure the block through AXI4-Lite registers and exchange commands and
records with it through rings in host memory, which the block reads and writes
as an AXI4 manager. This document gives everything that is visible at the
ports. The register fields are listed in *Bulrush-GPS register map*, and the
arithmetic of each unit in its unit document.

Ports
-----

============== ====== ====== ===============================================
Port           Dir    Width  Description
============== ====== ====== ===============================================
clk_i          in     1      Clock, 98.208 MHz, from the front-end PLL
rst_ni         in     1      Asynchronous reset, active low
fe_valid_i     in     1      Front-end sample enable, at most one clock in six
fe_sample_i    in     3      Sign (bit 2) and magnitude (bits 1:0)
fe_gain_o      out    6      Gain code to the RF front end
time_mark_i    in     1      Asynchronous time-mark pulse
pps_o          out    1      Pulse per second
s_axil_*       both   32/16  AXI4-Lite slave, 32-bit data, 16-bit address
m_axi_*        both   64/32  AXI4 manager, 64-bit data, 32-bit address, 4-bit ID
irq_o          out    1      Level interrupt, active high
============== ====== ====== ===============================================

The AXI4-Lite slave has the signals AW (addr, prot, valid, ready), W (data,
strb, valid, ready), B (resp, valid, ready), AR (addr, prot, valid, ready)
and R (data, resp, valid, ready). The AXI4 manager has AW (id, addr, len,
size, burst, cache, prot, valid, ready), W (data, strb, last, valid, ready),
B (id, resp, valid, ready), AR (id, addr, len, size, burst, cache, prot,
valid, ready) and R (id, data, resp, last, valid, ready). Port names are
``s_axil_<channel><signal>_i`` or ``_o`` and ``m_axi_<channel><signal>_i`` or
``_o``, for example ``m_axi_awvalid_o``.

Front-end samples
~~~~~~~~~~~~~~~~~

A sample is taken on every clock with ``fe_valid_i`` high. The valid must
come at most once in six clocks, and the front end runs at 16.368 MS/s with
one valid every six clocks. The DFE holds its state while no valid comes, so
the stream can stop and resume without a reset. In 3-bit mode the sample value is
``(2 * mag + 1) * (sign ? -1 : 1)``, that is ±1, ±3, ±5 or ±7. In 2-bit mode
``fe_sample_i[0]`` is ignored and the value is ±1 or ±3.

``fe_gain_o`` is the gain code for the front end, and a higher code must
raise the signal at the converter. With ``agc_enable`` clear it is
``manual_gain`` from ``DFE_CONTROL``. With ``agc_enable`` set the AGC moves it
by at most ``step`` codes at the end of every window of ``AGC_WINDOW``
samples, 7 clocks after the strobe of the sample that completes the
window, so that the share of samples with the largest magnitude approaches
``AGC_TARGET``. It stays between ``gain_min`` and ``gain_max``. ``AGC_HIST0``
to ``AGC_HIST7`` give the count of each input code in the last window. In
2-bit mode a sample of ±1 is counted in bin 0 or 4 and a sample of ±3 in bin
3 or 7.

The pulse blanker declares a pulse when ``BLANKER_THRESHOLD`` of the last
``BLANKER_WINDOW`` samples (at most 64) have the largest magnitude, and
replaces the samples from there until ``BLANKER_HOLD`` samples after the
pulse by zero before the IF mixer. Blanked samples are counted in
``BLANKED_COUNT`` and are counted in the AGC histograms like any other
sample, so that the blanker cannot stop the AGC. Every correlator
and the capture buffer see the zeros through the DFE filter.

The two notch filters take their configuration from the notch bank. A
commit that finds the notch bank written copies it to the pending notch bank,
and the DFE makes it active between two DFE samples, within 12 clocks. A new
notch frequency is approached at no more than 31.2 Hz per DFE sample, and the
filter state is kept, so a retune causes no step in the phase or gain of the
signal. ``NOTCH_GENERATION`` gives the generation of the active notch bank,
and ``NOTCHn_FOUND`` and ``NOTCHn_POWER`` give the frequency that notch n
follows and the interferer power it sees. The arithmetic is given in the
bul_dfe unit document.

Clock and reset
---------------

``rst_ni`` is asserted asynchronously and released through a two-flop
synchronizer, so the logic leaves reset on the second rising edge of
``clk_i`` after ``rst_ni`` rises. Reset clears every control register,
counter, queue, bank and state machine. RAM contents are never assumed, so
the capture buffer holds no valid region after reset.

While the logic is in reset no port accepts a transfer. ``s_axil_awready_o``,
``s_axil_wready_o`` and ``s_axil_arready_o`` are low, every manager valid is
low and ``irq_o`` and ``pps_o`` are low. An AXI4-Lite access presented in the
first cycle after ``rst_ni`` rises waits with its valid asserted until the
logic has left reset and is then accepted normally.

The channel banks are written with their reset values in the first 64 clocks
after the logic leaves reset. A channel shadow write or ``COMMIT`` accepted
before then is held by the slave until the initialisation has ended, a read
of a channel bank register returns its data after it, and no handoff is
taken before it, so every access sees the reset values.

Responses in flight
~~~~~~~~~~~~~~~~~~~

When ``rst_ni`` is asserted while the manager has transactions outstanding,
those transactions are forgotten. You should reset the interconnect and the
memory together with the block. ``m_axi_bready_o`` and ``m_axi_rready_o`` are
high from the second clock after the logic leaves reset. If the interconnect
still delivers a B or R response after reset, the manager accepts it and
discards it because no transaction with that ID is outstanding. A ring that was
being written at the time of reset restarts from the reset values of its
registers, so the host must set it up again.

Register access
---------------

Accesses must be 32-bit aligned. A write or read of an unmapped address gets
an SLVERR response. The write has no effect and the read returns zero.
Reserved bits read as zero and are ignored on write. Registers that are not
listed as read-only or write-one are plain read-write registers. The complete
map is in *Bulrush-GPS register map*. Its blocks are:

======== ==================================================================
Base     Block
======== ==================================================================
0x0000   Global control, commit, interrupts, abort, performance counters
0x0100   DFE
0x0200   Time base
0x0300   Capture buffer regions, 0x20 bytes each
0x0400   Rings, 0x40 bytes each (command, result, measurement, dump)
0x0800   Search bank, shadow
0x0900   Search bank, active, read-only
0x1000   Assistance table, shadow, 0x10 bytes per PRN
0x1400   Assistance table, active, read-only
0x1800   Data-bit table, shadow, 0x10 bytes per PRN
0x1C00   Data-bit table, active, read-only
0x2000   Channel shadow banks, 0x80 bytes per channel
0x4000   Channel pending banks, read-only
0x6000   Channel active banks, read-only
0x8000   Channel status, 0x10 bytes per channel, read-only
======== ==================================================================

Commits and generations
-----------------------

Every per-channel field and every search field is written to a shadow bank.
Writing a generation number to ``COMMIT`` copies every shadow bank written
since the previous commit into its pending bank, together with that
generation, and marks it pending. Later shadow writes belong to the next
commit. A commit that reaches a bank whose previous commit is still pending
replaces it, so the older generation never becomes active on that bank.

A channel's pending bank becomes active at the channel's first code epoch
at or after its due clock (see Setup window below). If that epoch does not end the running dump interval (N > 1), the channel
closes the interval there as a partial dump under the old generation and
starts a new interval under the new generation. The new interval runs to the
next regular boundary. The tracking loops use the new coefficients from the
first dump processed after the epoch. NCO phases stay continuous and the loop
integrators are kept, unless the commit reassigns the channel.

A commit reassigns a channel when it changes the PRN, sets the reload bit, or
enables a disabled channel. A reassignment restarts the channel's NCOs from
the start fields at the sample given by ``START_SAMPLE`` (or at the next
sample if that time has passed), increments the channel's assignment count
and resets its loop state. The old assignment's running interval is closed as
a dump marked superseded. The samples before the new assignment's first code
epoch are folded into its first dump.

A running channel never applies a pending bank at its assignment's first code
epoch, and a bank that is pending then applies at the second epoch. The first
epoch ends the fold, so it closes no dump, and the samples before it belong to
the first dump. Applying a bank there would either close a partial dump of the
fold, which holds less than one code period and can follow the superseded dump
of the previous assignment by less than one code period, or start the new
generation inside the first dump, which would then mix two generations. The
first rule breaks the one-dump-per-code-period limit on which the dump
registers and the loop processor's status staging rely, and the second the
rule that no record mixes generations. A commit that reaches a channel between
its restart and its first epoch therefore takes effect one code period later
than one that reaches it after the first epoch.

A commit that changes a channel's coherent length (``dump_len``) applies as a
whole, every field of the bank with it, at the channel's next data-bit edge
once the channel has bit sync. The bit edge is a regular dump boundary, so
such a commit never closes a partial dump. Without bit sync it applies at the
next code epoch like any other commit. A channel that is stopped or disabled
has no code epochs, so it applies a pending commit at its first DFE sample
at or after the due clock.

A search bank commit (search fields, the assistance table and the data-bit
table) becomes active at the first command start after the clock in which the
slave performs its COMMIT write. A command that starts in that clock or
earlier runs with the active bank, and the pending bank waits for the next
start. A running command keeps the search bank it started with, so all its
result records carry one generation.

Every output record carries the generation that was active for all of its
data. A dump closed by a commit carries the old generation and the next dump
the new one.

Setup window
~~~~~~~~~~~~

The banks are held in SRAM. A COMMIT write marks each dirty bank pending at
once and then copies its contents from the shadow bank into the pending copy
in the background. Each pending bank therefore carries a due clock, and it is
applied only at a take point whose clock is at or after the due clock. The
clock of a change is known from the clock of its write alone, whatever the
number of dirty banks.

================================ ===============================================
Quantity                         Value
================================ ===============================================
Setup window S                   512 clocks
Due clock of a commit            t + S, where t is the clock in which the slave
                                 performs the COMMIT write
Due clock of a handoff           h + 16, where h is the clock of the handoff
                                 handshake
Take point of channel c on DFE   clock T + 2 + (c mod 12), where T is the clock
sample n                         in which DFE sample n is strobed to the lanes,
                                 11 clocks after the front-end strobe of sample
                                 2n + 1. The lane reads the pending state in
                                 the clock after the take point.
Copy of one commit               ends at most 200 clocks after t, channel
                                 and search banks together
================================ ===============================================

The rules for a channel are as follows.

* The commit acts on the bank state in clock t. The refusals, the dirty bits,
  ``COMMIT_PENDING``, ``CH_PENDING_VALID``, ``CH_PENDING_GENERATION`` and the
  generation that a handoff is stamped with change at the end of clock t, as
  without the window.
* A channel takes its pending bank at the first take point that the rules
  above allow (a code epoch other than the assignment's first, the bit edge
  for a coherent-length change after bit sync, or any DFE sample while the
  channel is not running) and whose clock is at or after the due clock. At a
  take point before the due clock the channel goes on under its active bank.
  With S = 0 this is the rule of a block without the window, in which a write
  performed up to the take point reaches the take.
* A commit or a handoff that reaches a channel whose bank is still pending
  replaces that bank in the clock of its write, whether or not the older bank
  was due, and its own window starts there. The older generation never
  becomes active on the channel.
* ``CH_PENDING_VALID`` bit 1 is set from the due clock until the bank is taken
  or replaced.

The setup window applies to channel banks only, and a search bank has no due
clock. A command start takes the pending search bank as soon as its copy has
ended. If a command would start while the copy of a search bank commit runs,
the start waits until the copy has ended, so the command always runs with
the contents of the newest commit performed before the clock of its start.
To make a command run with a commit, write ``COMMIT``, wait for its write
response and only then advance the command ring's ``PRODUCER``. A command
that is already in the ring or in the scheduler's queue when ``COMMIT`` is
performed can run with either bank, and the generation in its records shows
which.

After reset the search bank, the assistance table and the data-bit table
are written with their reset values in the first 40 clocks. A command
start, a write and a read of these tables wait until then and then complete
as usual, so a read returns the reset value.

While a copy runs, the slave holds a write to a shadow bank (channel, search,
assistance or data-bit) or to ``COMMIT``. It performs the held write in the
clock after the copy ends, and BVALID rises one clock later as for every
write, so a copy never mixes two commits. Such a write is also held while the
banks finish an earlier bank write or bank read, which takes at most 20
clocks, or a handoff, which takes at most 40 clocks. A write to the search
bank, the assistance table or the data-bit table is also held while
``handoff_valid_i`` is high. While a write to a channel shadow bank or to
``COMMIT`` waits in the slave, ``handoff_ready_o`` is low, so such a write
never meets a handoff and waits for at most the copy or the one handoff that
runs and then one bank read. A write to the search bank, the assistance
table or the data-bit table can also wait up to 40 clocks behind a read of
an active search table, because the scheduler's reads of the active tables
take their RAM port
first. Every other write is performed as
usual, but the slave holds one write at a time, so a write that follows a
held write waits behind it. A read of a bank register (0x0800 to 0x1FFF and
0x2000 to 0x7FFF) returns the contents after the copy, and its RVALID can
come up to 250 clocks later than for other registers. ``SEARCH_STATUS`` bit 4
is set while a copy runs.

A handoff is not taken while a copy runs (``handoff_ready_o`` low), so a
handoff never writes a pending bank during a copy. It is taken in the clock
after the copy ends. Its pending bank is written into the pending copy a few
clocks after the handshake, and at a take the lane reads its slot fields from
that copy, so the handoff is due 16 clocks after the handshake, when the write
has ended in every case. The pool channels of a handing-off command are
refused by every commit, so a copy never touches a channel that a handoff
writes.

Handoff
~~~~~~~

When a search command asks for handoff, each candidate that the verification
phase confirms is handed to a channel of the handoff pool (``HANDOFF_POOL`` in the search bank) through
that channel's pending bank. The pending bank gets the channel's active bank
with the PRN, start sample, carrier frequency, code rate and code phase
replaced, enable set and the handoff bit set. It is stamped with the newest
committed generation and reassigns the channel at its first DFE sample or
code epoch at or after its due clock. The PRN and start fields are also copied into the channel's shadow
bank, so a later host commit to that channel (for example a new loop
bandwidth) keeps it on the handed-off satellite.

While a command that hands off is running, the pool channels belong to the
scheduler. A host commit that touches a pool channel is refused for that
channel. The channel's bit is set in ``COMMIT_REFUSED``, the commit-refused
interrupt is raised, and the shadow bank stays marked as written, so the next
commit after the command applies it. Channels outside the pool are committed
normally.

Capture buffer
--------------

The buffer holds 16 segments of 8 ms, 262,144 samples at 2.048 MS/s in all,
each sample two 2-bit components. You define up to four regions, each a run
of whole segments (``first_segment``, ``num_segments``). Regions may share
segments, but a capture into one region is refused while a region sharing a
segment with it is owned.

=============== ===========================================================
State           Meaning
=============== ===========================================================
Idle            Nothing valid (after reset)
Capturing       The writer fills the region
Valid           The region holds samples with a known time tag
Owned           Valid and in use by a command, owner count above zero
=============== ===========================================================

A snapshot command fills the region once, starting with the millisecond
``REGION_START_MS`` (or the next millisecond if that has passed), and makes
it valid with that millisecond as its time tag. A ring command writes the
region round and round from the next millisecond. A freeze command stops a
capturing ring at the end of the current millisecond and makes it valid. Its
time tag is the receiver millisecond of the oldest sample and ``REGION_WRAP``
gives the buffer offset of that sample. Offsets in commands count from the
oldest sample of the region.

A command owns its search region and its verification region from its start
until its last result record or its abort. A capture command (snapshot or
ring) on an owned region is refused. ``REGION_STATUS.refused`` is set and the
capture-refused interrupt is raised. The region keeps its samples. A command
whose region is not valid gets an error result and owns nothing.

A region command and the release of the region's last owner on the same
clock are ordered as follows. The command sees the state at the start of that
clock, so it is refused, and the host must issue it again.

Rings
-----

Every ring is a power-of-two array of 64-byte records in host memory at
``BASE`` with ``2^SIZE_LOG2`` records. ``PRODUCER`` and ``CONSUMER`` are
free-running 32-bit record counts and record ``i`` lives at
``BASE + (i mod 2^SIZE_LOG2) * 64``. The ring is empty when they are equal and
full when ``PRODUCER - CONSUMER`` equals the size.

For the command ring you write commands and advance ``PRODUCER``. The block
reads each command with one 8-beat burst and advances ``CONSUMER``. For the
result, measurement and dump rings the block writes records and advances
``PRODUCER``, and you advance ``CONSUMER`` after reading them.

Each written record carries a sequence number in word 0. The number counts
every record the ring was offered since reset, including dropped ones, so a
gap in the sequence shows a loss. A restart does not clear it, so the records
that a restart removes from the FIFO also show as a gap. For the dump ring this includes
records that the loop processor dropped before they reached the ring.

=========================== ================================================
Condition                   Outcome
=========================== ================================================
Ring full                   Records wait in the ring's FIFO. When the FIFO
                            is full, new records are dropped and counted in
                            ``DROPPED``, and the sequence gap shows it.
AXI error response          That ring stops. ``STATUS`` gives the response,
                            the ring-error interrupt is raised, and the ring
                            stays stopped until you write the restart bit.
Ring disabled               Records offered to it are discarded without
                            a sequence number or a count.
=========================== ================================================

Record formats
--------------

Every record is eight 64-bit words, little-endian, with word 0 at the lowest
address. Bits are numbered within each word.

Word 0 of every written record:

======= ============== ====================================================
Bits    Field          Meaning
======= ============== ====================================================
31:0    seq_number     Sequence number of the ring
47:32   generation     Generation active for all the record's data
55:48   record_type    1 result, 2 measurement, 3 dump, 4 soft bit
63:56   flags          Result status, or dump flags
======= ============== ====================================================

Command
~~~~~~~

====== ======= ================ ===========================================
Word   Bits    Field            Meaning
====== ======= ================ ===========================================
0      31:0    host_sequence    Free for the host, not checked
0      47:32   command_id       Copied into every result record
0      55:48   opcode           0 no operation, 1 cold search, 2 assisted
                                search, 3 capture-out
0      63:56   flags            Bit 0 hands detections off to tracking
1      31:0    prn_mask         Bit p searches PRN p + 1
1      33:32   search_region    Region searched, or streamed by capture-out
1      35:34   verify_region    Region of the verification span
1      36      verify_enable    A verification span is given
2      15:0    search_start_ms  Span start, ms after the oldest sample
2      31:16   search_length_ms Span length in ms
2      47:32   verify_start_ms  Verification span start
2      63:48   verify_length_ms Verification span length
3      7:0     k_ms             Coherent length K in ms
3      15:8    n                Non-coherent blocks N
3      23:16   verify_k_ms      K of the verification dwell
3      31:24   verify_n         N of the verification dwell
4      63:0    capture_address  Host byte address for capture-out. The
                                manager drives bits [31:3] and ignores
                                bits [2:0]. Bits [63:32] must be zero
5      31:0    capture_words    64-bit words to stream for capture-out
====== ======= ================ ===========================================

A search command must give a verification span. One without it is refused at
its start with status 3 and owns nothing. A command with an unknown opcode,
an empty PRN mask, K or N of zero, or a span outside its region gets a result
with status 1.

The manager has a 32-bit address, so a capture-out command whose
``capture_address`` has any of bits [63:32] set is malformed. It gets a result
with status 1, owns nothing and writes nothing to host memory. The other
opcodes ignore word 4.

The host interface decides this refusal itself when it reads the command, and
the command never reaches the scheduler. It holds the command until every
command before it has written its last result record, so results stay in
command order, and then writes one result record and advances CONSUMER. The
record has status 1, the command's ``command_id``, ``last_of_command`` set,
the generation of the search bank that is active at that time and zero in
every other field. CMD_DONE and CMD_CONSUMED are set as for any other
command. The refused command does not start, so a pending search bank commit
stays pending for the next command.

Result
~~~~~~

A search command writes one search record (phase 0) per searched Doppler
bin, then one check record (phase 1) per checked candidate, then one
verification record (phase 2) per verified candidate. Words 4 to 7 of a check
or verification record carry the fields of the second table below in bits
that are reserved in a search record.

====== ======= ================== ===========================================
Word   Bits    Field              Meaning
====== ======= ================== ===========================================
0      63:56   flags              Status: 0 ok, 1 malformed, 2 region not
                                  valid, 3 no verification span, 4 aborted,
                                  5 bus error, 6 rejected as cross-correlation,
                                  7 not confirmed by verification,
                                  8 data bits missing
1      15:0    command_id         From the command
1      23:16   bin_slot           Accumulator slot of the bin in its pass
                                  (phases 0 and 1), peak hypothesis (phase 2)
1      28:24   prn                PRN number minus one
1      30:29   phase              0 search, 1 check, 2 verification
1      31      detected           Phase 0: strongest peak above the
                                  threshold. Phase 1: passed the check.
                                  Phase 2: confirmed.
1      32      saturated          A cell power of this pass was clipped, in
                                  the datapath or in the accumulator
1      33      last_of_command    Final record of the command
1      43:36   power_scale_mult   Power scale multiplier of this pass
1      49:44   power_scale_shift  Power scale right shift of this pass
2      31:0    time_tag_ms        Receiver ms of the span's first sample
2      63:32   doppler_hz         Bin Doppler in Hz, signed
3      31:0    floor              Noise floor of the pass, over every
                                  code cell of its bins
3      63:32   threshold          Floor times the threshold factor
4..7   23:0    power              Peak power, strongest peak in word 4
4..7   34:24   code_cell          Peak code cell, 2,048 cells per code period
====== ======= ================== ===========================================

======= ======== ================ ==========================================
Phase   Bits     Field            Meaning
======= ======== ================ ==========================================
1       w4 36:35 rank             Candidate rank within its PRN, 0 strongest
1       w5 12:0  leak_log         Largest predicted leakage, 1/256 octave
1       w5 21:16 sources          Number of qualifying stronger sources
1       w5 29:24 source           Source of the largest leakage: channel 0
                                  to 23, or 32 + PRN - 1 of a candidate
1       w5 30    exhausted        Rejected, and the PRN's last candidate:
                                  every rank of the PRN was rejected
1       w5 31    any_source       At least one source qualified
1       w5 32    latch_missing    The region's channel latch was given up
                                  (front end stopped), no channel checked
1       w6 23:0  source_power     Power of the source of the largest
                                  leakage: measured power of a channel or
                                  of a candidate with another data-bit
                                  wipe-off, else search power of a
                                  candidate (0 when none)
1       w6 31:24 source_assign    Latched assignment count of that channel
                                  (0 for a candidate or none)
2       w4 39:35 code_frac        Refined code offset in 1/16 cell, signed,
                                  added to word 4's code_cell
2       w5 63:35 refined_doppler  Interpolated Doppler in Hz, signed
======= ======== ================ ==========================================

The powers, floor and threshold of a record are on the power scale of the pass
that produced them, and the record carries that scale. The scale depends only
on the coherent length K of the pass (``k_ms`` for the search and check
phases, ``verify_k_ms`` for the verification phase) and is chosen so that the
mean power of a noise cell is about 32 units per block. The table of
``power_scale_mult`` and ``power_scale_shift`` against K and the exact power
formula are given in the search datapath document (bul_search_datapath, Power
scale). To compare powers of records with different scales, convert each to
power x 2^shift / mult, the squared correlation value.

A search record carries the scale and the saturated flag of its pass. A check
record carries the scale of the command's ``k_ms`` and the saturated flag of
its candidate's search pass, set also when a measurement of one of the
candidate's tracked sources clipped. A verification record carries the scale
and flag of the verification pass of its strongest bin. A record that belongs
to no pass (a status record or a refusal for missing data bits) has both
scale fields and ``saturated`` at 0. ``saturated`` warns that a power of the
pass was limited to 2^24 - 1 and is too low. With the capture levels that the
acquisition resampler keeps, no input sets it at any K and N.

Measurement
~~~~~~~~~~~

One measurement record is written per active channel at each measurement
epoch.

====== ======= ================== =========================================
Word   Bits    Field              Meaning
====== ======= ================== =========================================
0      63:56   flags              Zero
1      31:0    epoch_number       Epoch number, 0 for the first after reset
1      39:32   channel            Channel 0 to 23
1      47:40   prn                PRN number minus one
1      55:48   assignment         Assignment count
1      57:56   mode               0 FLL pull-in, 1 PLL, 2 weak signal,
                                  3 stopped, as of the epoch (see
                                  Measurement epochs)
1      58      pll_lock           PLL lock flag
1      59      fll_lock           FLL lock flag
2      47:0    sample_count       Front-end sample count of the epoch
3      19:0    code_phase_1024    Code phase in 1/1,024 chip
3      63:32   code_epochs        Code epochs since the assignment
4      63:0    carrier_phase_1024 Accumulated carrier phase, 1/1,024 cycle
5      31:0    carrier_freq       Carrier NCO word, phase advance per DFE
                                  sample (Doppler = word x 8.184 MHz / 2^32)
5      63:32   code_rate          Code NCO word, chip fraction per DFE
                                  sample (2^29 is the nominal rate)
6      15:0    cn0                C/N0 in 0.01 dB-Hz, zero in FLL
                                  pull-in
====== ======= ================== =========================================

Correlator dump
~~~~~~~~~~~~~~~

Every dump of every channel is written to the dump ring.

====== ======= ================ ===========================================
Word   Bits    Field            Meaning
====== ======= ================ ===========================================
0      56      stale            The dump's assignment was replaced, nothing
                                was written back from it
0      57      partial          The interval was closed early by a commit
1      31:0    epoch_count      Code epochs since the assignment
1      39:32   channel          Channel 0 to 23
1      47:40   prn              PRN number minus one
1      55:48   assignment       Assignment count
1      60:56   length_ms        Dump length in ms
2      31:0    i                Very-early in-phase sum, sign-extended
2      63:32   q                Very-early quadrature sum
3              early            Same layout
4              prompt           Same layout
5              late             Same layout
6              very_late        Same layout
7      47:0    close_sample     Front-end sample count of the closing epoch
====== ======= ================ ===========================================

Soft bit
~~~~~~~~

After bit sync, every data bit of a channel is written to the dump ring as a
soft-bit record, right after the dump record of the dump that ends it. A bit
that a commit splits gives one record per generation, each marked partial.

====== ======= ================ ===========================================
Word   Bits    Field            Meaning
====== ======= ================ ===========================================
0      57      partial          The bit was split by a commit, and this
                                record holds only the part of one
                                generation
0      58      pll_lock         PLL lock flag from the lock detector of
                                the record's last dump
1      31:0    epoch_count      Code epochs since the assignment at the
                                end of the record's last dump
1      39:32   channel          Channel 0 to 23
1      47:40   prn              PRN number minus one
1      55:48   assignment       Assignment count
1      60:56   length_ms        Code periods in the record
2      31:0    i                Prompt in-phase sum over the bit,
                                sign-extended
2      63:32   q                Prompt quadrature sum over the bit
3      47:0    close_sample     Front-end sample count of the last epoch
4      31:0    bit_number       Bit edges passed since bit sync before the
                                bit's end, equal for the records of a
                                split bit
====== ======= ================ ===========================================

The data bit is the sign of ``i`` once the channel is in PLL or weak-signal
tracking, with the usual half-cycle ambiguity of a Costas loop. Bit sync, the
accumulation rule and the bit numbering are specified in *Loop processor*,
Soft bits.

Search commands
---------------

A search command runs over the PRNs of its mask using the search bank that
became active at its start. Each PRN is searched over a grid of Doppler bins
and code cells. The bins of a cold search cover ±``COLD_RANGE`` in 1 kHz
rotations of the spectrum plus ``FINE_STEPS`` fine frequencies. An assisted
search takes the Doppler and code windows of the PRN's assistance entry.
The grid is centred on 0 Hz for a cold search and on the entry's
``doppler_center_hz`` for an assisted one, and the fine frequencies of each
1 kHz rotation are centred on that rotation, ``fine_step_hz`` apart.
Detection compares the strongest peak of each bin with the noise floor of the
pass times ``THRESHOLD_FACTOR``. The floor is the mean power of a code cell
summed over the blocks of the pass, rounded down. It is taken over all 2,048
cells of every bin of the pass, also when the code window is narrower, so a
peak inside a narrow window raises it about 16 times less than a floor of the
window's 64 cells would. The floor is limited to 2\ :sup:`24` - 1 and sums
the cell powers before the accumulator limits them. Every search record of one
pass carries the same ``floor`` and ``threshold``.

A command runs in three phases. The search phase searches every PRN and
keeps each PRN's strongest distinct peaks as candidates (``max_candidates``
of them). The check phase tests each PRN's best candidate against the
stronger sources of the same span: channels that were tracking when the
region was captured, and the best candidates of the other PRNs. The power of
a tracked channel is measured in the same capture, by searching its latched
PRN at its latched Doppler and code phase over the search span with the
candidate's blocks and data-bit wipe-off. Its C/N0 only selects the channels
that are measured. A candidate of another PRN whose data-bit wipe-off differs
from the candidate's (either has host bits) is measured the same way on fine
Doppler bins 1/(2K) apart across its own search bin (at most four, over the
middle 2/K of a wider bin), and its largest power counts. A source qualifies when it is stronger by
``check_margin`` and its Doppler differs from the candidate's by a whole
number of kHz within a tolerance, the larger of ``doppler_tolerance_hz`` and
the error of the search grid (half a fine step for a tracked channel, a whole
fine step for another PRN's candidate, and 1 kHz bins when ``FINE_STEPS`` is
0 or 1). For each, the block predicts
the cross-correlation leakage by running the source's replica through the FFT
against the candidate's code, and rejects the candidate (status 6) when it
does not exceed the leakage by ``leak_margin`` (36, that is 9 dB, is
recommended and allows for echoes of the source within about a chip). The
PRN's next candidate is then tried. A PRN whose candidates are all rejected
is not verified, and its last check record has ``exhausted`` set. The
verification phase searches each surviving candidate again on the
verification span over ±``verify_steps`` steps of ``verify_step_hz``,
interpolates the peak in Doppler and code phase, and confirms it when the peak
is ``verify_margin`` above the floor and within two cells of the checked peak
(status 7 otherwise). When the command
asks for handoff, the confirmed candidates are handed to the pool channels
with the refined Doppler and code phase. The search scheduler's unit document
gives the exact rules.

The capture of a region (the end of a snapshot or a ring freeze) latches the
state of all channels for the check phase through a measurement epoch, whose
records also enter the measurement ring. The epoch is never dropped: the
time base serves the request with the next DFE sample, and every channel's
entry is stored within 128 clocks of the request, even when the measurement
ring drops that epoch's records. When the front end has stopped
(``fe_valid_i`` low) and no DFE sample comes for 1,024 clocks, the latch is
given up, no tracked channel is checked for that region, and its check
records say so (``latch_missing``). A channel is active in the latch only when it
runs on the epoch sample, so a disabled, stopped or waiting channel and a
pending handoff are not checked as tracked sources. The latch holds each channel's PRN,
assignment count, code phase, Doppler and C/N0, and the check uses nothing
else, so a channel reassigned after the capture is checked as the satellite
it tracked then. For a ring region the block carries each channel's code
phase back to the region's time tag with the channel's own code rate.

Data bits for high-sensitivity search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A coherent length K of up to 20 ms needs no data bits. K from 21 to 128 ms
needs the navigation data bits of the PRN, which the host supplies in a
data-bit entry per PRN. The entries belong to the search bank: they are
written to the shadow table at 0x1800 + 0x10 p, committed with the search
bank's generation, and read by a command from the active table at
0x1C00 + 0x10 p as it stood at the command's start. Every record of the
command carries that generation.

====== ======= ================ ===========================================
Offset Bits    Field            Meaning
====== ======= ================ ===========================================
+0x0   31:0    edge_ms          Receiver ms (the time tag count) in which
                                bit 0 starts
+0x4   10:0    edge_sample      Acquisition sample of that ms, 0 to 2,047,
                                at which bit 0 starts
+0x4   21:16   bit_count        Bits held, 0 to 32 (0: no bits)
+0x8   31:0    signs            Bit j negates the signal of data bit j
====== ======= ================ ===========================================

The edge is given at the satellite's received code phase, as the host
predicts it for the PRN, on the scale of the capture buffer's samples (2,048
per receiver ms, sample 0 at the start of the ms). For a span of a region
whose first sample is at receiver ms T (the region's ``time_tag_ms`` plus the
span's start ms), data bit j covers span samples D + 40,960 j to
D + 40,960 j + 40,959, with D = 2,048 (edge_ms - T) + edge_sample. Each summed
block of K ms starting at span sample s uses the bits that cover samples s to
s + 2,048 K - 1. Only the relative signs matter for detection, so either
polarity of the data may be written. The two polarities give the same peaks,
but the rounding of the FFT can change the low bits of the cell powers, so
the records are not bit-identical.

A block is covered when every bit it uses has an index from 0 to
bit_count - 1. With K above 20 every block of the search and verification
spans must be covered. A PRN with a block that is not covered is not searched
in that phase and gives one record with status 8 (data bits missing). With K
of 20 or less a covered block is summed with wipe-off, and a block that is not
covered is summed without it, so a bit edge inside it can cancel up to all of
the signal.

A capture-out command streams ``capture_words`` words of its search region,
starting at ``search_start_ms``, to ``capture_address`` and writes one result
record.

Abort
~~~~~

Writing ``ABORT`` stops the running command in whichever phase it is. The
block stops issuing FFT frames, drains the pipeline, releases every region
the command owns and writes a result record with status 4, all within 8,192
clocks of the write. A capture-out command that is aborted stops starting
write bursts on the AXI4 manager. Bursts already started are completed and
their responses awaited, and the region is released after the last response,
so the bound holds for any ``capture_words`` as long as the memory answers a
write within about 8,000 clocks. The host memory then holds a whole number of
bursts from the start of the transfer, and the words after them are not
written.
The abort-done interrupt is raised when the regions are released. The write
reaches the search engine in the next clock, and the engine is cleared in the
clock after that. A handoff that the host interface accepts up to and
including the clock of that clear stands, even one first offered in it. A
handoff not accepted by then is withdrawn, and no handoff is offered after
the clear. Commands still queued behind the aborted one run normally.

Tracking
--------

Channel ``c`` runs on lane ``c / 12`` in slot ``c mod 12``. New NCO words
computed from a dump take effect exactly 1,024 DFE samples (2,048 front-end
samples) after the epoch that closed it. An NCO update or a dump that belongs
to a replaced assignment is dropped or marked stale.

A channel starts every assignment in FLL pull-in and moves to PLL tracking
when its FLL locks. Its dumps close every N code epochs, N in {1, 2, 4, 5, 10,
20} from ``dump_len``, counted from the assignment's first epoch. You should
use N = 1 until bit sync, because the bit-edge histogram counts prompt sign
changes only between consecutive 1 ms dumps. The histogram runs while
``bit_sync_min_count`` is not zero. Once it has ``bit_sync_min_count`` changes and its strongest bin holds at least
``bit_sync_threshold`` / 256 of them, the channel has bit sync, and
``CH_STATUS`` shows ``bit_sync`` and ``bit_edge_ms``, the epoch count modulo
20 of the epochs that end a data bit. From the NCO update that carries bit sync
on, the dump intervals end on bit edges (the next epoch closes the running
interval to align them), and soft-bit records are written.

The C/N0 estimate is formed in PLL and weak-signal tracking from pairs of
consecutive prompt sums of one length, the power they have in common against
their total power, so a carrier phase error does not bias it. It is averaged
over 2^(7 - ``cn0_average``) dumps' time constant and published once
64 >> ``cn0_average`` pairs of that length have been counted, so you can set
``cn0_average`` to get a first estimate sooner at the cost of a wider spread.
Its arithmetic and accuracy are given in *Loop processor*, C/N0 estimator.

Both lock detectors average their errors over about 2^(4 + ``lock_average``)
dumps, with ``lock_average`` up to 5. A longer average lets a weak channel hold lock with thresholds that
still detect a lost signal. How to choose ``lock_average``, the thresholds and
``lock_count`` is given in *Loop processor*, Choosing the thresholds.

Weak-signal mode needs ``weak_enable`` and bit sync. The modes change as
follows, and a change applies from the channel's next dump:

============== ================================================= ==============
Mode           Event                                             Next mode
============== ================================================= ==============
FLL pull-in    FLL lock                                          PLL
PLL, weak      loss of lock, ``fallback_stop`` set               Stopped
PLL, weak      loss of lock, ``fallback_stop`` clear             FLL pull-in
PLL            ``weak_enable``, bit sync and a new C/N0          Weak signal
               estimate below ``weak_enter_cn0``
Weak signal    ``weak_enable`` clear, or a new C/N0 estimate     PLL
               above ``weak_exit_cn0``
Stopped        none, only a commit that reassigns the channel    
============== ================================================= ==============

In weak-signal mode the channel closes 20 ms coherent dumps on bit edges,
whatever ``dump_len`` is, and its loops use ``weak_pll_k1``, ``weak_pll_k2``,
``weak_dll_k1`` and ``weak_dll_k2`` in place of the PLL and DLL coefficients,
with no FLL assistance (``fll_k1`` and ``fll_k2`` act as 0 there).
The 20 ms intervals start where the NCO update of the dump that changed the
mode applies, and end again where the update of the dump that leaves the mode
applies. A loss of lock raises the loss-of-lock interrupt and sets
the channel's ``LOCK_LOST`` bit. A fall back to FLL pull-in keeps bit sync and
the loop integrators.

A commit that reassigns a channel in weak-signal mode restarts it like any
reassignment. The old assignment's last dump is marked stale and writes
nothing back, its NCO updates are dropped even when they carry the 20 ms
intervals, the bit in progress is discarded, and the new assignment starts in
FLL pull-in without bit sync.

Every dump and soft-bit record that the loop processor cannot queue because
the dump ring's FIFO is full is counted in the dump ring's ``DROPPED`` and
takes a sequence number, so the ring's sequence shows the gap.

Measurement epochs
~~~~~~~~~~~~~~~~~~

A measurement epoch comes from the programmed period, from the time mark or
from a write to ``MEAS_REQUEST``, and the search scheduler requests one when a
capture region becomes valid. Requests that arrive before the same DFE
sample merge into one epoch. At an epoch every channel latches its state on
the same DFE sample, so all 24 channels are measured simultaneously. A latch
on the sample of a code epoch that applies a commit reports the state before
the commit.

The mode, lock flags and C/N0 of a measurement record belong to the epoch.
They are the status computed from the last dump whose NCO update applied
before the epoch sample, so they change together with the NCO words and do not
depend on when the record is written. A measurement on the sample where an
update applies reports the words and the status from before that update.
After a reassignment the status of the old assignment is shown until
2,048 front-end samples after the close of its stale dump, and the reset
status (FLL pull-in, no flags, C/N0 zero) after that until the new
assignment's first update applies.

The block buffers one epoch's measurements and passes its 24 entries to the
measurement ring one by one, two clocks each unless the ring holds a record
back. It offers a record for each active entry and skips the others. When a
new epoch arrives before or in the clock in which the last entry of the
previous one is taken by the ring or skipped, the new epoch is dropped and
counted, and the epoch numbers in the records show the gap. An epoch in which
no channel is active is passed through like any other, so an epoch that
arrives meanwhile is also dropped and counted.

Time mark and PPS
~~~~~~~~~~~~~~~~~

A rising edge on ``time_mark_i`` is synchronized and latches the front-end
sample count into ``TIME_MARK``. ``pps_o`` is high for ``PPS_WIDTH``
front-end samples starting each time the sample counter passes
``PPS_PHASE`` plus a multiple of ``PPS_PERIOD``.

Interrupts
----------

``irq_o`` is high while any bit of ``IRQ_STATUS`` with its ``IRQ_ENABLE`` bit
is set. Status bits are set by events and cleared by writing one.

==== ======================================================================
Bit  Event
==== ======================================================================
0    Result ring progress (a record was written)
1    Measurement ring progress
2    Dump ring progress
3    Command ring consumed a command
4    Command done
5    Ring error, any ring stopped on an AXI error
6    Loss of lock on any channel (``LOCK_LOST`` says which)
7    Time mark
8    PPS
9    Measurement epoch
10   Capture done
11   Capture refused
12   Commit refused
13   Abort done
==== ======================================================================

Error outcomes
--------------

=============================== ===========================================
Condition                       Outcome
=============================== ===========================================
Ring full                       Records wait in the ring's FIFO, then are
                                dropped and counted, and the sequence gap
                                shows it
AXI error response              That ring stops, ``STATUS`` and the
                                ring-error interrupt say which, and you
                                restart it
Malformed command               Result record with status 1
Search without verification     Result record with status 3, nothing owned
span
Capture on an owned region      Refused, ``REGION_STATUS.refused`` and the
                                capture-refused interrupt
Command on a region that is     Result record with status 2, nothing owned
not valid
Power clipped in a pass         ``saturated`` set in the pass's result
                                records
Unmapped AXI4-Lite address      SLVERR
Host commit to a pool channel   Refused for that channel, ``COMMIT_REFUSED``
during a handing-off command    and the commit-refused interrupt
Loss of lock                    Channel status, ``LOCK_LOST``, interrupt,
                                and the configured fallback (FLL pull-in or
                                stop)
=============================== ===========================================

Where requests meet
-------------------

================================== ========================================
Requests                           Outcome
================================== ========================================
Commit, code epoch and measurement A commit whose due clock is at or before
latch on one sample                the channel's take point applies at that
                                   epoch. One whose due clock is later
                                   applies at a later epoch. The latch
                                   reports the state before the commit.
COMMIT write within S clocks       The bank applies at the first allowed
before an epoch                    epoch at or after t + S, so a COMMIT at
                                   t = P - S or earlier for a take point P
                                   applies there and one at P - S + 1 or
                                   later does not
Commit replaces a pending commit   The newer generation replaces the older
inside its window                  at the clock of its write and its window
                                   restarts there. The older never becomes
                                   active, even when its due clock passes
                                   before the channel's next epoch.
Two commits to one bank before its The last one wins
epoch
Due commits on all 24 channels and Every channel takes its bank at that
epochs on one DFE sample           epoch, and every channel's first dump
                                   after it carries the new generation
Handoff in the clock of an apply   The handoff is built on the bank that
to its channel                     the apply makes active and becomes the
                                   new pending bank, due 16 clocks after
                                   the handshake
Commit or handoff in the take      The replaced bank is not taken at that
point clock of a channel whose     take point, and the new bank waits for
bank is due                        its own due clock
Shadow write or COMMIT during a    Held by the slave and performed in the
copy                               clock after the copy ends
Handoff during a copy              Waits with ``handoff_valid_i`` high and
                                   is taken in the clock after the copy ends
Command start in the clock of a    The command runs with the active search
COMMIT write                       bank, and the committed one waits for the
                                   next command start
Command start during the copy of a The start waits until the copy ends, and
search bank commit                 the command runs with the new search bank
NCO update and commit on one       A reassignment drops the update (stale
sample                             assignment). Otherwise both apply.
Coherent-length commit after bit   Waits for the next bit edge with every
sync                               field of its bank. A newer commit that
                                   keeps ``dump_len`` replaces it and
                                   applies at the next code epoch.
Coherent-length commit and the     The commit is judged by the bit sync
update that brings bit sync on     that the channel had before the sample,
one sample                         so it applies at that epoch
Commit inside a data bit           The partial dump ends the bit's first
                                   soft-bit record under the old
                                   generation, and the bit's end writes a
                                   second one under the new generation,
                                   both marked partial
Commit and a mode change on one    The commit's coefficients are used from
dump                               the first dump read after its epoch,
                                   the new mode from the next dump, each
                                   as soon as it is there
Reassignment in weak-signal mode   The stale dump writes nothing back, the
and an NCO update with 20 ms       update is dropped, the new assignment
intervals                          starts in FLL pull-in with ``dump_len``
Dump or soft-bit record and a      The record is dropped, counted in the
full dump-ring FIFO                dump ring's ``DROPPED``, and the
                                   sequence gap shows it
Capture command and release of     The command sees the region as owned and
the last owner on one clock        is refused
Capture command on a capturing     The new command restarts the capture
region
Abort and handoff                  Handoffs accepted up to the second clock
                                   after the ``ABORT`` write stand, one not
                                   accepted by then is withdrawn, none is
                                   offered later
Back-to-back measurement epochs    One epoch is buffered. A newer epoch is
                                   dropped and counted while the previous
                                   epoch's entries are still being passed
                                   on, even when none of them is active. The
                                   channel latch of a capture is not
                                   affected.
Ring full and FIFO full            New records are dropped and counted
AXI error on one ring              Only that ring stops
AXI responses in flight at reset   Discarded after reset
Access in the first cycle after    Held until the logic leaves reset, then
reset                              accepted
Notch commit and notch apply on    The DFE reads the pending notch bank once
one clock                          per DFE sample. A commit that reaches the
                                   pending bank in the clock of that read or
                                   later is not applied, keeps its pending
                                   state because its generation differs from
                                   the applied one, and applies at the next
                                   DFE sample.
================================== ========================================
