Correlator lane (bul_corr_lane)
===============================

A correlator lane tracks 12 channels. The top level has two lanes, and lane
``LaneIndex`` serves channel ``c = 12 * LaneIndex + s`` in slot ``s``. The lane
holds each DFE sample for 12 clocks and gives every slot one clock of it, in
slot order 0 to 11. In its clock a slot reads its own state from per-slot
register arrays, correlates the sample with its replica, and writes the new
state back. The pipeline is six stages long, shorter than the 12-clock slot
period, so a slot never reads state that its previous pass has not written yet.

Every slot has a carrier NCO, a code NCO, a C/A replica with five taps (very
early, early, prompt, late, very late), five complex accumulators and a dump
register. At the end of a dump interval the sums go into the slot's dump
register and the slot number is pushed to the loop processor. The lane also
takes committed configuration from the host interface at code epochs, applies
NCO updates from the loop processor on their sample, and emits a measurement
entry per slot on measurement-epoch samples.

Everything in this document is bit-exact. The reference model of the dumps,
apply events and measurement entries is written from it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - 98.208 MHz clock
   * - ``rst_ni``
     - in
     - logic
     - Asynchronous active-low reset
   * - ``dfe_valid_i``
     - in
     - logic
     - DFE sample strobe, at most one clock in twelve
   * - ``dfe_sample_i``
     - in
     - ``dfe_sample_t``
     - 4-bit signed I and Q, valid with ``dfe_valid_i``
   * - ``sample_time_i``
     - in
     - ``sample_time_t``
     - Time of the sample, valid with ``dfe_valid_i``
   * - ``pending_take_i``
     - in
     - ``chan_take_t [11:0]``
     - Fields of each pending bank that decide its take (``enable``,
       ``reload``, ``handoff``, ``prn``, ``dump_len``), index = slot
   * - ``pending_generation_i``
     - in
     - ``logic [11:0][GenW-1:0]``
     - Generation of each pending bank
   * - ``pending_valid_i``
     - in
     - ``logic [11:0]``
     - A pending bank waits to be applied
   * - ``apply_o``
     - out
     - ``bank_apply_t``
     - The lane took a pending bank in this clock (channel and generation are
       meaningful only with ``valid``)
   * - ``slot_return_i``
     - in
     - ``slot_return_t``
     - Slot fields of a taken bank, three clocks after the take
   * - ``nco_update_valid_i``
     - in
     - logic
     - NCO update strobe (shared by both lanes)
   * - ``nco_update_i``
     - in
     - ``nco_update_t``
     - NCO update
   * - ``dump_push_valid_o``
     - out
     - logic
     - A dump register was written, at most one per clock
   * - ``dump_push_slot_o``
     - out
     - ``logic [SlotW-1:0]``
     - Slot of the written dump register
   * - ``dump_read_slot_i``
     - in
     - ``logic [SlotW-1:0]``
     - Dump register to read
   * - ``dump_read_o``
     - out
     - ``dump_t``
     - Contents of the dump register selected in the previous clock
   * - ``meas_valid_o``
     - out
     - logic
     - A measurement entry is on ``meas_entry_o``
   * - ``meas_entry_o``
     - out
     - ``meas_entry_t``
     - Measurement entry of one slot

Slot timing
-----------

When ``dfe_valid_i`` is asserted in clock T, the lane captures the sample and
its time, and slot ``s`` processes that sample in the clocks below. You must
keep ``dfe_valid_i`` at least 12 clocks apart (an assertion checks it). Longer
gaps are allowed.

.. list-table::
   :header-rows: 1

   * - Clock
     - Event for slot ``s`` (0 to 11)
   * - T
     - ``dfe_valid_i``, ``dfe_sample_i`` and ``sample_time_i``
   * - T + 1 + s
     - First stage. The slot's stored NCO update is read. An update presented
       in this clock or later is not seen by this pass.
   * - T + 3 + s
     - ``pending_valid_i[s]``, ``pending_take_i[s]`` and
       ``pending_generation_i[s]`` are sampled, and ``apply_o`` is asserted
       in this same clock if the bank is taken.
   * - T + 6 + s
     - ``slot_return_i`` with the slot fields of a bank taken in T + 3 + s
   * - T + 4 + s
     - ``meas_valid_o`` with the slot's entry, if ``sample_time_i.meas_epoch``
       was set
   * - T + 7 + s
     - ``dump_push_valid_o`` with ``dump_push_slot_o = s``, if the pass closed
       a dump. The dump register holds the new dump from this clock on, and
       ``dump_read_o`` shows it one clock after ``dump_read_slot_i`` selects
       it. ``dump_push_slot_o`` is zero in clocks without a push.

A measurement epoch therefore gives 12 entries in 12 consecutive clocks
(T + 4 to T + 15), and they are finished before the entries of the next sample
can start. Every DFE sample may be a measurement epoch, and no buffering is
needed.

Slot state
----------

Every slot keeps the registers below. Reset clears all of them, so every slot
starts disabled with generation 0 and assignment count 0.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Meaning
   * - mode
     - 2
     - Disabled, Waiting (assigned, before its start sample), Running or
       Stopped
   * - cfg
     - fields of ``chan_cfg_t``
     - Copy of the last bank taken: ``prn``, ``dump_len``, ``spacing``,
       ``very_early_offset``, ``very_late_offset``, ``start_sample``,
       ``carrier_freq``, ``code_rate``, ``code_chip``, ``code_frac``
   * - generation
     - 16
     - Generation of the last bank taken
   * - assignment
     - 8
     - Assignment count, wraps modulo 256
   * - carrier phase P
     - 32
     - Carrier phase in 2^-32 cycle
   * - carrier cycles K
     - 32, signed
     - Whole carrier cycles, wraps modulo 2^32
   * - carrier word CF
     - 32, signed
     - Carrier phase advance per DFE sample
   * - chip C
     - 10
     - Prompt chip, 0 to 1,022
   * - code fraction F
     - 32
     - Prompt chip fraction in 2^-32 chip
   * - code word CR
     - 32
     - Code phase advance per DFE sample in 2^-32 chip (nominal 2^29)
   * - epochs E
     - 32
     - Code epochs since the restart, wraps modulo 2^32
   * - first seen
     - 1
     - The assignment has passed its first code epoch
   * - epoch phase R
     - 5
     - (E - 1) mod 20 after the first epoch, 19 before it
   * - interval epochs L
     - 5
     - Code epochs in the running dump interval
   * - bit sync, bit edge
     - 1, 5
     - Bit edges known, and the epoch count modulo 20 of the epochs that end a
       data bit
   * - weak
     - 1
     - 20 ms dumps of weak-signal mode
   * - realign
     - 1
     - Bit sync arrived, the next epoch closes the interval
   * - accumulators
     - 10 x 32, signed
     - I and Q of the five taps, 8 bits below the dump value
   * - stored update
     - ``nco_update_t`` fields and a valid bit, including ``weak_mode``,
       ``bit_sync`` and ``bit_edge``
     - Newest NCO update for the slot
   * - dump register
     - ``dump_t`` without ``channel``
     - Last closed dump

Carrier NCO and wipe-off
------------------------

The sample of a pass is correlated with the phases that the slot holds for
that sample. After correlation the phases advance by one sample:

* ``P' = (P + CF) mod 2^32``, where CF is taken as its unsigned bit pattern.
* ``K' = K + carry - sign(CF)``, where ``carry`` is the carry out of that
  32-bit unsigned addition and ``sign(CF)`` is 1 when CF is negative.

The accumulated carrier phase in 1/1,024 cycle is the 42-bit signed value
``{K, P[31:22]}``.

The carrier is removed with a 16-entry table indexed by ``k = P[31:28]``. The
entries are ``round(3.5 cos(2 pi (k + 1/2) / 16))`` and
``round(3.5 sin(2 pi (k + 1/2) / 16))``:

.. list-table::
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - COS[k]
     - 3
     - 3
     - 2
     - 1
     - -1
     - -2
     - -3
     - -3
     - -3
     - -3
     - -2
     - -1
     - 1
     - 2
     - 3
     - 3
   * - SIN[k]
     - 1
     - 2
     - 3
     - 3
     - 3
     - 3
     - 2
     - 1
     - -1
     - -2
     - -3
     - -3
     - -3
     - -3
     - -2
     - -1

With the sample ``(I, Q)`` (each -8 to 7) the wiped sample is the product with
``exp(-j theta)``, exactly:

* ``WI = I * COS[k] + Q * SIN[k]``
* ``WQ = Q * COS[k] - I * SIN[k]``

Both lie in -48 to 48. A positive CF therefore tracks a signal whose phase
advances with time.

Code NCO
--------

After correlation the code phase advances by CR. With ``S = F + CR`` as a
33-bit sum, ``F' = S mod 2^32`` and ``carry = S[32]``. The chip advances by
``carry`` and wraps from 1,022 to 0. A code epoch happens on the sample whose
advance wraps the chip, so the epoch sample is the last sample of the code
period that it ends, and ``E`` increments in that pass. CR is less than 2^32,
so the chip advances at most once per sample.

C/A generator
-------------

The code of PRN ``p`` (field value ``p - 1``) is ``G1[i] xor G2[(i - D) mod
1023]``, where G1 and G2 are the stage-10 outputs of the standard G1
(1 + x^3 + x^10) and G2 (1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10) registers
started from all ones, ``i = 0`` at the epoch, and D is the G2 delay that the
standard G2 phase taps give. A chip value 0 is a replica of +1, and 1 is -1.

.. list-table::
   :header-rows: 1

   * - PRN
     - 1 to 4
     - 5 to 8
     - 9 to 12
     - 13 to 16
     - 17 to 20
     - 21 to 24
     - 25 to 28
     - 29 to 32
   * - D (chips)
     - 5, 6, 7, 8
     - 17, 18, 139, 140
     - 141, 251, 252, 254
     - 255, 256, 257, 258
     - 469, 470, 471, 472
     - 473, 474, 509, 512
     - 513, 514, 515, 516
     - 859, 860, 861, 862

The G1 and G2 sequences are constant tables computed at elaboration from the
register definitions. In every pass the generator returns a window of four
chips ``W[j] = code[(C - 1 + j) mod 1023]``, ``j = 0`` to 3, for the slot's
PRN, so each tap below is one lookup into the window. The first ten chips of
PRN 1 to 4 are 1440, 1620, 1710 and 1744 in octal, as the interface
specification for the GPS signal (Table 3-Ia) lists.

Taps and soft replica
---------------------

A tap sits at a whole number of sixteenths of a chip from prompt. Early is
advanced, which means its code phase is larger than prompt's, so early
correlates best when the received code is ahead of the replica.

.. list-table::
   :header-rows: 1

   * - Tap
     - Offset o in 1/16 chip
   * - very early
     - ``+min(very_early_offset, 16)``
   * - early
     - ``+Es``
   * - prompt
     - 0
   * - late
     - ``-Es``
   * - very late
     - ``-min(very_late_offset, 16)``

``Es`` is 8, 4, 2 or 1 for ``spacing`` Spacing1, SpacingHalf, SpacingQuarter
or SpacingEighth, so the early-late spacing is ``2 Es`` sixteenths.

The DFE gives exactly 8 samples per chip. A hard replica would leave every sum
unchanged while the code phase moves inside a 1/8-chip cell, so the replica is
the mean of the code over the sample, taken as 1/8 chip from the tap's phase.
Only the sample whose 1/8 chip straddles a chip edge is affected, and there
the two chips are weighted with 8 bits of the code fraction. The sums are then
a continuous function of code phase with 1/2,048-chip steps, finer than the
thermal code jitter of a 1 Hz DLL at 50 dB-Hz (about 0.0008 chip). For one
tap:

#. ``u = F[31:28] + o``, a signed sum in -16 to 31.
#. ``n = -1`` if ``u < 0``, ``n = 0`` if ``u < 16``, otherwise ``n = 1``.
   ``sub = u mod 16``.
#. ``A = W[n + 1]`` and ``B = W[n + 2]`` (the tap's chip and the next chip),
   each mapped to +1 or -1.
#. If ``sub >= 14`` the sample straddles the edge. With the 8-bit weight
   ``w = {sub[0], F[27:21]}`` (0 to 255), the replica is
   ``r = A * (256 - w) + B * w``.
#. Otherwise ``r = 256 * A``.

The replica r lies in -256 to 256 and is the same for the I and Q sums of the
tap. The window is fixed at the last 1/8 chip of every chip and does not
follow CR.

Correlators and saturation
--------------------------

In a pass whose sample belongs to a running assignment, each tap's I and Q
accumulators add ``WI * r`` and ``WQ * r``. The accumulators are 32 bits
(CorrW + 8), and each addition saturates to -2^31 or 2^31 - 1. A dump reports
bits 31 to 8 of the accumulator (the value divided by 256 and rounded toward
minus infinity) as the CorrW-bit sum.

A product is at most 48 * 256 = 12,288 in magnitude, so saturation needs more
than (2^31 - 1) / 12,288 = 174,762 samples of full-scale input in phase with
the replica, which is 21.35 ms. Any dump of up to 21 code periods (the largest
is a first dump of 20 epochs plus its fold) does not saturate while CR stays
within 1.6 % of 2^29. The saturation logic covers configurations outside that
range.

Discriminator zero against a float correlator
---------------------------------------------

If you compare the lane with a floating-point correlator of the same DFE
samples, use the replica of this document (the mean of the code over the 1/8
chip after each tap) at the lane's own NCO phases, and compare the zeros of
the normalized early-minus-late envelope discriminator. The zero of the lane
then differs from the float zero only by the amounts below, measured by ``make
test-corr_lane_zero`` at 1/8-chip spacing behind a 2 MHz front-end filter with
chip edges 1/64, 3/64, 5/64 and 7/64 chip before a DFE sample, over 26 dumps
of 1 ms.

.. list-table::
   :header-rows: 1

   * - Source
     - Lane zero minus float zero
   * - Weight floored to 1/2,048 chip
     - 0 to +1/2,048 chip (+0.00021 to +0.00028 chip with the replica half a
       step off the grid)
   * - Sums, with the carrier table value constant over the dump
     - within 0.00004 chip, noise-free and at 50 dB-Hz
   * - CORDIC and divider of the loop processor on the dump sums
     - up to 0.00017 chip more
   * - A change of the carrier table sector inside every dump, at 50 dB-Hz
     - -0.00030, -0.00040, -0.00420 and -0.00001 chip at the four positions

The last row is not a bias of the lane. The carrier table weights each sample
with one of 16 complex values, and neighbouring sectors differ by up to 37
degrees (3 + j and 3 - j about a quarter cycle). While the carrier phase stays
inside one sector the weight is a constant factor, so the lane's sums are the
float sums times that factor and share their noise exactly. When the phase
crosses a sector edge inside a dump, which a PLL holding the signal on a
multiple of 1/16 cycle does all the time, the noise of the samples on either
side is weighted differently, so the lane's discriminator noise is no longer
the noise of a float correlator of the raw samples. Noise that such a test
subtracts then stays in the difference, by calculation up to about a third
(tan 18.4 degrees) of the resting point's own noise when a dump is split
evenly between two sectors. To share the noise, the float correlator must wipe each
sample with the lane's table entry for the lane's carrier phase, or the test
must hold the carrier phase inside one sector.

Dump intervals
--------------

A restart begins an assignment. The samples before its first code epoch are
folded into the first interval, and after that the intervals end on regular
boundaries. With ``P' = E' mod 20``, the epoch count after the epoch modulo 20
(equal to ``(R' + 1) mod 20``), epoch number ``E'`` is a regular boundary when
it is not the first epoch and one of these holds:

* realign is set,
* bit sync is clear and ``R' mod N = 0``,
* bit sync is set and ``((P' - bit_edge) mod 20) mod N = 0``.

N is 20 while weak is set. Otherwise it comes from ``dump_len`` (1, 2, 4, 5,
10 or 20, and 1 for the unused codes 6 and 7). Without bit sync a first
interval has ``N + 1`` epochs and every later regular interval has N, counted
from the first epoch, so with N above 1 a dump can hold a data-bit transition.
With bit sync every bit edge is a regular boundary for every N, so no dump
holds a bit edge inside it.

Bit sync, bit edge and weak come from the NCO updates. An update that applies
(see NCO updates) also writes its ``weak_mode``, ``bit_sync`` and ``bit_edge``
fields. When it sets bit sync on a slot that had it clear, realign is set, and
the next epoch closes the running interval as a regular dump and clears
realign. From there the intervals are aligned to the bit edges and last at
most 20 epochs. A restart clears bit sync, bit edge, weak and realign.

A dump also closes on the epoch where a bank is taken (see Commits) and on a
stop. L counts the epochs of the running interval, and the dump reports it as
``length_ms``.

Dump register and push
----------------------

A closing pass writes the slot's dump register and pushes the slot number. The
fields are:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``channel``
     - ``12 * LaneIndex + slot``, added by the read multiplexer
   * - ``prn``
     - ``cfg.prn`` during the interval
   * - ``generation``
     - generation during the interval (before a bank taken in this pass)
   * - ``assignment``
     - assignment count during the interval
   * - ``length_ms``
     - L including the closing epoch, if any
   * - ``partial``
     - a bank was taken at an epoch that is not a regular boundary
   * - ``superseded``
     - the pass stopped the channel, or took a bank that disables or
       reassigns it
   * - ``epoch_count``
     - E after this pass
   * - ``epoch_phase``
     - ``E mod 20`` after this pass (0 to 19)
   * - ``close_sample``
     - ``sample_time_i.sample_count`` of the closing sample
   * - five ``corr_t`` sums
     - accumulators including the closing sample, bits 31 to 8

``dump_read_o`` is a register loaded every clock from the dump register that
``dump_read_slot_i`` selects, so it shows that register one clock later.
``dump_read_slot_i`` values 12 to 15 read all zeros. A dump register holds its
value until the slot closes its next dump.

The loop processor must read a pushed dump before the slot closes the next one.
A regular or partial dump covers at least one code period, so a slot closes at
most one such dump per code period. An assertion flags a push to a slot whose
previous dump was not read, where a read is any clock in which
``dump_read_slot_i`` selects the slot after its push.

Commits
-------

The host interface shows the take fields of every channel's pending bank.
The lane samples ``pending_valid_i[s]`` in clock T + 3 + s of every pass and
takes the bank when:

* the slot is Running, the sample is a code epoch, it is not the
  assignment's first epoch, and either the bank keeps ``dump_len``, bit sync
  is clear, or the epoch ends a data bit (``P' = bit_edge``), or
* the slot is Disabled, Waiting or Stopped (any sample).

A bank that changes ``dump_len`` is a coherent-length change. After bit sync
it waits as a whole, every field with it, for the next epoch that ends a data
bit, and because every bit edge is a regular boundary it never closes a
partial dump. Without bit sync it applies at the next code epoch like any
other bank.

In the clock where it takes the bank, ``apply_o`` carries ``valid = 1``, the
channel and ``pending_generation_i[s]`` as sampled. In other clocks
``apply_o.valid`` is 0 and the other fields are undefined. The host interface clears the pending bank unless a
new commit lands on that channel in the same clock. A bank that lands later
is taken at the following epoch.

The take writes ``prn``, ``dump_len``, the generation and the assignment
count of the slot at once. The other fields of ``cfg`` (``spacing``, the two
offsets and the start fields) come back from the host interface on
``slot_return_i`` three clocks after the take, and the lane writes them in
that clock. The pass that takes the bank has used them by then, and the
slot's next pass starts at least six clocks later, so the slot sees the new
fields exactly from the sample after the take. Assertions check that a return
comes only for a slot with a take outstanding and that no pass of a slot
starts while its fields are outstanding.

A bank taken at an epoch applies from the next sample. The sample of the epoch
belongs to the old configuration and generation, and a measurement on that
sample reports the state before the commit. If the epoch is a regular
boundary, the regular dump closes under the old generation. If it is not, the
interval is closed there as a partial dump under the old generation, and a new
interval under the new generation runs to the next regular boundary.

The closing dump is judged against the old N, and the next boundary against
the new N.

The bank is not taken on an assignment's first epoch. That epoch ends the
fold, and a partial dump there could hold less than one code period.

A bank replaces ``cfg`` and generation. It counts as a reassignment when
``enable`` is set and either the slot is Disabled, ``prn`` differs from
``cfg.prn``, or ``reload`` or ``handoff`` is set. A reassignment increments the
assignment count and moves the slot to Waiting. A bank with ``enable`` clear
moves the slot to Disabled. Any other bank leaves the mode alone, and the NCO
phases and words run on. The fields ``carrier_freq``, ``code_rate``,
``code_chip``, ``code_frac`` and ``start_sample`` are used only at a restart.

Restart
-------

A Waiting slot restarts at the first sample, after the pass that took its bank,
for which ``sample_count[31:0] - start_sample`` is zero or positive as a
32-bit signed number. A Waiting slot that takes a bank in a pass does not
restart in that pass. At the restart the sample is correlated with
``C = code_chip`` (1,023 loads as 0), ``F = code_frac``, ``P = 0``, ``K = 0``,
and the words ``CF = carrier_freq`` and ``CR = code_rate`` are loaded. E, L and
the accumulators start at zero, R at 19, and the slot becomes Running. The
restart sample is the first sample of the assignment, and it can itself be an
epoch.

If the old assignment was running, its last interval closed as a superseded
dump at the epoch where the bank was taken. No sample between that epoch and
the restart is correlated.

NCO updates
-----------

The lane stores an update whose ``channel`` lies in ``12 * LaneIndex`` to
``12 * LaneIndex + 11`` at the end of the clock in which
``nco_update_valid_i`` is set. The slot keeps only the newest update. In the
first stage of a pass (clock T + 1 + s) a stored update with
``d = sample_count[31:0] - apply_sample`` (32-bit signed):

* applies if ``d = 0``, the slot is Running and ``assignment`` matches the
  slot's assignment count,
* is dropped in every other case with ``d >= 0``,
* is kept while ``d < 0``.

An update that arrives in that same clock is stored and kept.

An update applied on a sample replaces CF and CR from the phase advance after
that sample, so the sample itself keeps the phases it had. Its ``weak_mode``,
``bit_sync`` and ``bit_edge`` take effect for the epoch tests of the next
sample on, so an epoch on the apply sample itself is judged with the old
values. If ``stop`` is set,
the words are not changed. The sample is the last one correlated, the interval
closes as a superseded dump in that pass, and the slot becomes Stopped. Such a
dump can be shorter than a code period. A Stopped slot holds its NCOs and
leaves that mode only through a bank.

Measurement latch
-----------------

On a sample with ``sample_time_i.meas_epoch`` set, every slot copies its state
in its pass and the lane emits it in clock T + 4 + s. All 24 channels of both
lanes therefore latch the same sample.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``active``
     - the sample is correlated in this pass (Running, or the restart sample)
   * - ``channel``
     - ``12 * LaneIndex + slot``
   * - ``prn``, ``generation``, ``assignment``
     - slot values before a bank taken in this pass
   * - ``epoch_number``, ``sample_count``
     - from ``sample_time_i``
   * - ``code_chip``, ``code_frac_1024``
     - C and ``F[31:22]`` of the sample
   * - ``code_epochs``
     - E before this pass's epoch
   * - ``carrier_phase_1024``
     - ``{K, P[31:22]}`` of the sample
   * - ``carrier_freq``, ``code_rate``
     - CF and CR that advanced the phases to this sample (before an update
       applied on it)

When ``active`` is 0 the code, carrier and word fields are zero. At a restart
sample the entry shows the start values, E = 0 and the new words.

Order of one pass
-----------------

The model can follow the steps below for slot ``s`` and one sample. ``U`` is
the stored update as seen at T + 1 + s, and ``pv``, ``pcfg`` and ``pgen`` are
the pending inputs at T + 3 + s.

#. Update: compute ``d``. ``due = U.valid and d = 0 and mode = Running and
   U.assignment = assignment``. Clear U if ``d >= 0``.
#. Restart candidate: ``cand = mode = Waiting and sample_count[31:0] -
   cfg.start_sample >= 0``.
#. Phases of the sample: the start values if ``cand``, else the slot values.
   Words ``CF0, CR0``: the start words if ``cand``, else CF and CR.
   Advance words: U's words if ``due`` and not ``U.stop``, else ``CF0, CR0``.
#. Epoch: chip 1,022 and a carry from ``F + CR_advance``.
#. Take: as in Commits, from the mode, bit sync and bit edge before the pass.
   ``restart = cand and not take``. ``run = mode = Running or restart``.
#. Correlate if ``run``. A restart starts from zero accumulators.
#. Close if ``mode = Running`` and any of: a regular boundary (from realign,
   bit sync, bit edge, weak and ``dump_len`` before the pass), a take, or
   ``due and U.stop``.
#. Measurement entry, from the phases, words, mode, ``cfg``, generation and
   assignment count as they were before the write-back below.
#. Write back if ``run``: advanced phases, the advance words, E, first seen,
   R, and L (zero after a close). If ``due``, write U's ``weak_mode``, ``bit_sync``
   and ``bit_edge``, and set realign when ``U.bit_sync`` is set and bit sync
   was clear. Otherwise realign is cleared on an epoch. A restart clears bit sync, bit
   edge, weak and realign. On a take write ``cfg``, generation and the
   assignment count, and set the mode: Disabled if ``enable`` is clear, Waiting
   for a reassignment, else Stopped on a stop, else unchanged. Without a take,
   a restart sets Running and a stop sets Stopped.

Reset
-----

``rst_ni`` clears every slot to Disabled, empties the stored updates, and
clears the accumulators and dump registers. During reset ``apply_o``,
``dump_push_valid_o`` and ``meas_valid_o`` are low, no NCO update is stored,
and no pending bank is taken. The first ``dfe_valid_i`` after reset starts a
normal pass in which every slot is Disabled, so a pending bank with
``enable`` set is taken then and the channel restarts on a later sample.

Assertions
----------

The lane checks that ``dfe_valid_i`` pulses are at least 12 clocks apart, that
no dump register is written while its previous dump is unread, that pushed
slot numbers are below 12, that a running slot takes a bank only at an epoch,
that a restart never closes a dump, and that its strobes are never unknown
outside reset.

Testbench
---------

``make test-corr_lane`` runs one lane (``LaneIndex`` 1) on four C/A signals in
noise from a signal generator in the testbench. A reference model written from
this document checks every ``apply_o``, measurement entry, push and dump
bit-exactly. The test also checks, without the model, the first chips of PRN 1
to 4, that an aligned replica gives far more prompt power than an absent PRN,
that early is stronger than late with the replica a quarter chip behind, that
the prompt sum falls at every 1/64-chip step between 1/8 and 1/4 chip of offset,
and the commit, update, restart and reset rules below:

* a commit swept over 12 clocks around an epoch that is also a measurement
  sample, against a commit already pending,
* a commit before an assignment's first epoch, which waits for the second,
* an NCO update latched on its sample and on the next one, a stale update, a
  stop, and an update for the other lane,
* reassignment by a new PRN, by reload with a past start sample, by handoff and
  by enable, with the superseded dump and the folded first dump,
* a bank taken on a start sample, which delays the restart by one sample,
* reset in mid-tracking, an update during reset (refused), and commits, an
  update and a sample in the first clock after each reset,
* all 12 slots closing dumps on the same sample for five epochs in a row,
* bit sync and weak-signal intervals carried by the updates: a coherent-length
  commit that waits for the bit edge and is followed by 4 ms dumps on the
  bit edges, 20 ms dumps on the bit edges, a reassignment in weak-signal
  mode that returns to 1 ms dumps without bit sync while the old
  assignment's updates still carry weak mode and one of them falls due after
  the restart (dropped as stale), and a return to 1 ms dumps that again
  waits for a bit edge.

``make test-corr_lane_zero`` measures the figures of Discriminator zero
against a float correlator. It runs 12 slots on four satellites behind the
front-end filter, three per chip-edge position with the replica 1/16 chip early,
aligned and 1/16 chip late, correlates every DFE sample in floating point at the
lane's NCO phases, and finds each zero from the mean discriminators of 26 dumps.
It checks that the lane's zero lies within 0.0001 chip of the float zero
noise-free and at 50 dB-Hz with the carrier inside one table sector, and within
0.0001 chip of the float zero with the 8-bit weight (and from -0.0001 to
1/2,048 + 0.0001 chip above the exact one) with the replica half a weight step
off the grid. The run
with one sector change in every dump is measured and not checked.

Known limitations
-----------------

* A dump closed by a stop can be shorter than one code period.
* The dump registers of a lane hold 4,332 bits in flops, kept as per-field
  arrays of 4,096 bits or less.
* The port has no read strobe, so the unread-dump assertion counts any clock in
  which ``dump_read_slot_i`` selects a slot as a read of it.
