Loop processor (bul_loop_processor)
===================================

The loop processor closes the carrier and code loops of all 24 channels. The
correlator lanes push the slot number of every closed dump, and the loop
processor takes the dumps one at a time in arrival order. For each dump it
reads the five complex sums from the lane, runs the discriminators on a shared
iterative CORDIC and a shared sequential divider, updates the channel's loop
filters on one shared multiplier (17 x 17 bits signed, which covers a 16 x 16
product of signed or unsigned operands), updates the lock detectors and the
tracking mode, and sends new NCO words back to the lanes. Every dump also
leaves as a correlator-dump record towards the host's dump ring.

Channel c is slot c mod 12 of lane c / 12.

The C/N0 estimator, the bit-edge histogram, bit synchronization, data-bit
records and the weak-signal mode are not built. ``chan_status_o.cn0`` is 0, the
mode ``TrackWeak`` is never entered, and no soft-bit record is produced. Their
place in the processing order is after the lock detectors (see Processing
order).

Ports
-----

=======================  =========  =============================  ================================================
Port                     Direction  Type                           Description
=======================  =========  =============================  ================================================
``clk_i``                in         logic                          98.208 MHz clock
``rst_ni``               in         logic                          Asynchronous active-low reset
``dump_push_valid_i``    in         logic [1:0]                    Lane closed a dump this clock
``dump_push_slot_i``     in         logic [1:0][3:0]               Slot of that dump
``dump_read_slot_o``     out        logic [1:0][3:0]               Slot whose dump register the lane shows
``dump_read_i``          in         ``dump_t`` [1:0]               Dump register of that slot, combinational
``active_cfg_i``         in         ``chan_cfg_t`` [23:0]          Active bank of every channel
``sample_time_i``        in         ``sample_time_t``              Time base, used for the update-deadline check
``nco_update_valid_o``   out        logic                          One-clock strobe of a new NCO update
``nco_update_o``         out        ``nco_update_t``               Channel, assignment, stop, apply sample, words
``dump_record_valid_o``  out        logic                          Dump record available
``dump_record_ready_i``  in         logic                          Ring writer takes the record
``dump_record_o``        out        ``dump_record_t``              Dump record
``chan_status_o``        out        ``chan_status_t`` [23:0]       Mode and lock flags per channel
``lock_lost_o``          out        logic [23:0]                   One-clock pulse on loss of lock
=======================  =========  =============================  ================================================

Dump queue
----------

The queue is a 24-entry FIFO of channel numbers with two write ports. A push
from lane L with slot s writes channel 12 L + s. When both lanes push in the
same clock, lane 0's channel is written first. Because a channel has at most
one dump waiting or in processing, the queue can never overflow, and an
assertion checks it.

To process a dump, the loop processor pops the head, drives the slot on
``dump_read_slot_o`` of that lane from a register, and one clock later
registers ``dump_read_i`` and the channel's ``active_cfg_i`` entry. The lane
must hold the dump register until the next dump of that slot, at least one
millisecond later. The loop processor uses the active bank as it stands when it
reads the dump.

Processing order
----------------

Each dump goes through these steps:

1. Read the dump and the active bank.
2. If the dump has ``superseded`` set, it is stale. It goes to the record
   FIFO with flag bit 0 set, and nothing else happens: no state is written and
   no NCO update is sent.
3. If the channel holds no loop state since reset, or the dump's
   ``assignment`` differs from the stored one, the dump starts a new
   assignment and the loop state is initialized (see New assignment).
4. If the channel is in ``TrackStopped`` (and the assignment is not new), the
   dump goes to the record FIFO and nothing else happens.
5. Otherwise the discriminators, loop filters, NCO words, lock detectors and
   mode change are computed, the loop state is written back, the NCO update is
   sent and the record is pushed.

The C/N0 estimator, bit-edge histogram and data bits would run between the lock
detectors and the write-back.

Fixed-point conventions
-----------------------

All numbers are two's complement integers unless marked unsigned. The
following notation is used below.

* ``x >>> n`` is an arithmetic right shift, which rounds towards minus
  infinity.
* ``sat32(v)`` clamps v to the range -2^31 to 2^31 - 1.
* ``SP(X, M, S)`` is the scaled product ``floor((X * M + 2^(S-1)) / 2^S)``,
  where X is a signed 32-bit value, M an unsigned 16-bit value and S is 1 to 16.
  The product is exact, so this is X M / 2^S rounded to the nearest integer
  with halves rounded up. Every use below gives a result inside the signed
  32-bit range.
* L is the dump's ``length_ms`` (1 to 31, unsigned).
* The coefficients ``fll_k1``, ``fll_k2``, ``pll_k1``, ``pll_k2``, ``pll_k3``,
  ``dll_k1`` and ``dll_k2`` are unsigned 16-bit values.

The carrier NCO unit is one 2^-32 cycle per DFE sample (8.184 MHz / 2^32, about
1.905 mHz). The code NCO unit is one 2^-32 chip per DFE sample.

Loop state
----------

=================  ======  ==============================================  ===========================
Field              Bits    Unit                                            Initial value
=================  ======  ==============================================  ===========================
``freq``           32      2^-8 carrier NCO unit                           ``sat32(carrier_freq * 256)``
``rate``           32      2^-20 carrier NCO unit per ms                   0
``code``           32      2^-16 code NCO unit                             see New assignment
``prev_angle``     16      2^-16 cycle                                     0
``prev_valid``     1                                                       0
``pll_metric``     16      2^-16 cycle, unsigned                           16,384
``fll_metric``     16      2^-16 cycle, unsigned                           16,384
``pll_count``      8       dumps                                           0
``fll_count``      8       dumps                                           0
``pll_lock``       1                                                       0
``fll_lock``       1                                                       0
``mode``           2       ``track_mode_e``                                ``TrackFll``
``assignment``     8                                                       dump's ``assignment``
``carrier_word``   32      carrier NCO unit, last word sent                set by every dump
``code_word``      32      code NCO unit, last word sent                   set by every dump
=================  ======  ==============================================  ===========================

The range of ``freq`` is about +/-16 kHz, of ``rate`` about +/-3.9 Hz per ms,
and of ``code`` about +/-62 chip/s around the carrier-aided rate.

The integrators, the previous angle, the metrics, the counts and the last words
are held in a 256 x 32 two-port RAM behind ``bul_sram_2p``, eight words per
channel at address 8 c + w.

=====  ==========================================================
Word   Contents
=====  ==========================================================
0      ``freq``
1      ``rate``
2      ``code``
3      ``{prev_angle, pll_metric}``
4      ``{fll_metric, pll_count, fll_count}``
5      ``carrier_word``
6      ``code_word``
7      unused
=====  ==========================================================

The valid flag, ``assignment``, ``prev_valid``, ``mode`` and the lock flags are
held in flops, so that reset clears them. The RAM contents are never assumed
after reset.

New assignment
--------------

With ``carrier_freq`` and ``code_rate`` the start fields of the active bank:

1. ``freq = sat32(carrier_freq * 256)``, ``rate = 0``.
2. ``aid0 = (SP(carrier_freq, 43577, 16) + 512) >>> 10``, the carrier aiding of
   the start frequency (see Code loop).
3. ``d = code_rate - 2^29 - aid0``, computed without overflow (``code_rate`` is
   unsigned), and ``code = d * 2^16`` clamped to the signed 32-bit range.
4. The previous angle is marked invalid, both metrics are set to 16,384, both
   counts and both lock flags to 0, the mode to ``TrackFll``, and the stored
   assignment to the dump's.

The dump is then processed as an ordinary dump.

Discriminators
--------------

CORDIC
~~~~~~

The CORDIC works in vectoring mode on 27-bit signed x and y and a 16-bit angle
z in units of 2^-16 cycle. Starting from a 24-bit correlator sum (I, Q):

* If I < 0 then x = -I, y = -Q and z = -32,768 (half a cycle), else x = I,
  y = Q and z = 0.
* For i = 0 to 13: if y >= 0 then x' = x + (y >>> i), y' = y - (x >>> i),
  z' = z + A[i], else x' = x - (y >>> i), y' = y + (x >>> i), z' = z - A[i].
  The angle z wraps modulo 2^16.

The angle is z and the magnitude is x after the last iteration (about 1.6468
times the true magnitude). The table A[i] = round(2^16 atan(2^-i) / (2 pi)) is
8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1.

The prompt sum gives the angle ``theta``, and the early and late sums give the
magnitudes ``mag_e`` and ``mag_l``. The very-early and very-late sums are not
used by the loops.

Carrier discriminators
~~~~~~~~~~~~~~~~~~~~~~

``fold(v)`` takes the low 15 bits of a 16-bit angle and sign-extends bit 14,
which maps the angle modulo half a cycle into -16,384 to 16,383.

* PLL (Costas): ``e_p = fold(theta)``.
* FLL: ``d_f = fold(theta - prev_angle)`` (16-bit wrapping difference) when
  ``prev_valid`` is set, else 0. ``d_f`` is the phase change between the two
  dumps modulo half a cycle, which makes it insensitive to data bits. Because
  it already grows with the dump interval, it is used without a length factor.

After the loop filters, ``prev_angle = theta`` and ``prev_valid = 1``.

Sign convention: a positive angle means that the signal phase leads the
replica, and a positive ``e_p`` or ``d_f`` raises the carrier frequency.

Code discriminator
~~~~~~~~~~~~~~~~~~

With ``sum = mag_e + mag_l`` and ``diff = mag_e - mag_l``:

* ``q = floor(|diff| * 2^15 / sum)`` (0 to 32,768), or 0 when ``sum`` is 0,
  from a 16-step restoring divider.
* ``D = q`` if ``diff >= 0``, else ``-q``.
* ``e_c = D - (D >>> (s + 1))``, where s is the channel's ``spacing`` value
  (0 for 1 chip, 1 for 1/2, 2 for 1/4, 3 for 1/8). This is D times
  (1 - d/2), the slope of the normalized early-minus-late envelope for
  spacing d, so ``e_c`` is the code error in units of 2^-15 chip.

A positive ``e_c`` (early stronger than late) raises the code rate.

Loop filters
------------

The filter steps run in this order, and each step uses the values left by
the steps before it. "PLL" means that the channel's mode was ``TrackPll`` when
the dump was read. In ``TrackFll`` the PLL steps are skipped and
``prop`` is 0.

=====  ============================================================  ============================
Step   Operation                                                     Condition
=====  ============================================================  ============================
1      ``rate = sat32(rate + SP(d_f, fll_k2, 2))``                   FLL, or ``pll_third_order``
2      ``rate = sat32(rate + SP(e_p * L, pll_k3, 9))``               PLL and ``pll_third_order``
3      ``freq = sat32(freq + SP(d_f, fll_k1, 8))``                   always
4      ``freq = sat32(freq + SP(e_p * L, pll_k2, 12))``              PLL
5      ``freq = sat32(freq + SP(rate, L, 12))``                      FLL, or ``pll_third_order``
6      ``prop = SP(e_p, pll_k1, 16)``                                PLL, else ``prop = 0``
7      ``code = sat32(code + SP(e_c * L, dll_k2, 12))``              always
8      ``cprop = SP(e_c, dll_k1, 2)``                                always
=====  ============================================================  ============================

The FLL is second order (steps 1, 3 and 5). The PLL adds a proportional term
(step 6) and an integral term (step 4) and, when ``pll_third_order`` is set, a
second integral (step 2). The FLL steps keep running in PLL mode, which is the
FLL assistance. A third-order PLL shares the rate integrator with the FLL. A
second-order PLL has no rate integrator, so in PLL mode with
``pll_third_order`` clear, steps 1 and 5 are skipped, ``rate`` holds its value
and the FLL assistance is first order (step 3). Without this, a rate left over
from the FLL pull-in would act on the PLL as a frequency ramp that a
second-order loop can only follow with a constant phase error. The DLL is
second order (steps 7 and 8) around the carrier aiding.

The coefficients are per millisecond. Every integrator input that
represents an error held over the dump is multiplied by L, so a partial dump of
3 ms moves the integrators as three 1 ms dumps with the same error would. The
proportional terms are not scaled.

A new coefficient takes effect on the next dump read after the active bank
changes. The integrators are never touched by a coefficient change. Because
the same FLL coefficients serve the pull-in and the assistance, you will
normally commit narrower FLL coefficients once ``chan_status_o`` shows
``TrackPll``. An assistance as wide as the pull-in loop pulls the phase away
from the PLL's own equilibrium.

For a loop of noise bandwidth B (Hz) the usual analog designs give the
following coefficients (second order with w0 = B / 0.53 and a damping of
0.707, third order with w0 = B / 0.7845 and the factors 1.1 and 2.4). Values
above 65,535 cannot be set, which bounds B.

============  ==============  =============
Coefficient   Second order    Third order
============  ==============  =============
``pll_k1``    1,400 B         1,605 B
``pll_k2``    29.9 B^2        15.0 B^2
``pll_k3``    unused          8.9 B^3
``fll_k1``    1,400 B
``fll_k2``    119.5 B^2
``dll_k1``    11,200 B
``dll_k2``    15,300 B^2
============  ==============  =============

NCO words
---------

=====  ================================================================
Step   Operation
=====  ================================================================
9      ``carrier_word = (freq >>> 8) + prop``
10     ``aid = (SP(carrier_word, 43577, 16) + 512) >>> 10``
11     ``v = sat32(code + cprop)``
12     ``code_word = (2^29 + aid + (v >>> 16)) mod 2^32``
=====  ================================================================

The nominal code rate 2^29 is 1/8 chip per DFE sample, 1.023 Mchip/s. The
carrier aiding is the carrier Doppler divided by 1,540 (the ratio of the L1
carrier to the chip rate), which in NCO units is ``carrier_word / 1540``. It is
formed as ``carrier_word * 43577 / 2^26`` with 43,577 = round(2^26 / 1540)
(2^26 / 1540 is 43,577.18, a relative error of -4.2e-6). Step 10 rounds twice,
first to 2^-16 and then to the nearest unit.

No saturation is needed in steps 9 and 12, because ``freq >>> 8`` is within
+/-2^23, ``prop`` within +/-2^14, ``aid`` within +/-2^13 and ``v >>> 16`` within
+/-2^15.

NCO update
----------

For every dump that reaches step 5 of the processing order, one update is sent
as a one-clock strobe on ``nco_update_valid_o``.

=================  ===================================================
Field              Value
=================  ===================================================
``channel``        dump's channel
``assignment``     dump's assignment
``stop``           1 when the fallback stops the channel, else 0
``apply_sample``   ``close_sample[31:0] + 2048`` (mod 2^32)
``carrier_freq``   ``carrier_word``
``code_rate``      ``code_word``
=================  ===================================================

The apply sample is exactly 1,024 DFE samples after the epoch that closed the
dump. The processing budget is 400 clocks per dump, so 24 dumps closing on one
sample are answered within 9,600 of the 12,288 clocks of the delay. A live dump
needs about 150 clocks from the pop to the update (the most for a channel in
``TrackPll`` with a third-order PLL), and a stale or stopped dump 4. The
``loop_processor`` unit test (``make test``) measured at most 157 clocks per
dump, 135 on average, and a smallest margin of 1,494 front-end samples between
an update and its apply sample when 24 dumps close together. An assertion
checks that every update leaves before ``sample_time_i.sample_count`` reaches
its apply sample, and another that no dump takes 400 clocks or more.
``sample_time_i`` is used for nothing else.

Lock detectors and mode
-----------------------

Both detectors filter the absolute error and compare it with a threshold from
the active bank, with a debounce of ``lock_count`` dumps.

* ``pll_metric = pll_metric + ((|e_p| - pll_metric) >>> 3)``, with the
  subtraction in 17 bits.
* ``fll_metric = fll_metric + ((|d_f| - fll_metric) >>> 3)``, only when
  ``prev_valid`` was set before this dump (``d_f`` is real).

For each detector, with ``in = (metric < threshold)`` (``pll_lock_threshold``
or ``fll_lock_threshold``, unsigned) and n = max(``lock_count``, 1): if ``in``
equals the lock flag, the count is set to 0. Otherwise the count increments,
and when it reaches n the lock flag takes the value of ``in`` and the count is
set to 0. The FLL detector keeps its flag and count on a dump where its metric
is not updated.

The mode changes after the detectors, and the new mode applies from the next
dump.

* ``TrackFll``: when ``fll_lock`` is set, the mode becomes ``TrackPll``.
* ``TrackPll``: a fall of ``pll_lock`` or of ``fll_lock`` on this dump is a
  loss of lock. ``lock_lost_o[c]`` is asserted for one clock. If the bank's
  ``fallback_stop`` is set, the mode becomes ``TrackStopped`` and this dump's
  update is sent with ``stop`` set. Otherwise the mode becomes ``TrackFll``,
  both lock flags and counts are cleared and both metrics are set to 16,384.
  The integrators are kept.

``chan_status_o[c]`` gives ``mode``, ``pll_lock`` and ``fll_lock`` from the
flops and ``cn0 = 0``. After reset every channel shows ``TrackFll`` with both
flags clear.

Dump records
------------

Every dump read leaves as one ``dump_record_t``.

==========================  ==============================================
Field                       Value
==========================  ==============================================
``header.seq_number``       0 (the ring writer fills it)
``header.generation``       dump's generation
``header.record_type``      ``RecordDump``
``header.flags``            bit 0 stale (``superseded``), bit 1 ``partial``
``epoch_count``             dump's epoch count
``channel``, ``prn``        dump's channel and PRN field, zero-extended
``assignment``              dump's assignment
``length_ms``               dump's length
``very_early`` to           each sum sign-extended to 32 bits
``very_late``
``close_sample``            dump's close sample
reserved fields             0
==========================  ==============================================

Records go into a four-entry FIFO that drives ``dump_record_valid_o`` and
``dump_record_o``, and a record is taken when ``dump_record_ready_i`` is high
in a clock with valid set. NCO updates never wait for the FIFO. If the FIFO is
full when a record is pushed, that record is dropped and an internal 16-bit
drop counter (saturating) increments. The counter has no port, so a dropped
record is not visible to the host as a sequence gap.

Records leave in the order the dumps were read. A record enters the FIFO at
the clock edge that raises ``nco_update_valid_o`` for the same dump, so it can
be offered in the same clock as the update.

Reset
-----

Reset empties the queue and the record FIFO, clears the valid flags, modes and
lock flags of all channels, and stops any dump in processing. No NCO update and
no record leaves while reset is asserted or for a dump read before it. The
first dump of every channel after reset starts a new assignment.

Verification
------------

The unit testbench ``loop_processor`` (run with
``dv/scripts/run_test.sh loop_processor``) feeds dumps through a model of two
lanes' dump registers and checks every NCO update and the loop state against a
reference model of this document. It runs 24 channels closing dumps on the
same sample, repeatedly, and prints the clocks used per dump against the
budget. It also covers stale dumps, coefficient changes, partial dumps, a
closed-loop run with a phase and frequency plant that pulls in with the FLL
and locks the PLL, and reset in mid-processing.
