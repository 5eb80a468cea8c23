Loop processor (bul_loop_processor)
===================================

The loop processor closes the carrier and code loops of all 24 channels. The
correlator lanes push the slot number of every closed dump, and the loop
processor takes the dumps one at a time in arrival order. For each dump it
reads the five complex sums from the lane, runs the discriminators on a shared
iterative CORDIC and a shared sequential divider, updates the channel's loop
filters on one shared multiplier (a signed 17-bit by an unsigned 16-bit
operand, summed from four registered byte products, so a product is ready two
clocks after its operands), updates the lock detectors and the
tracking mode, and sends new NCO words back to the lanes. Every dump also
leaves as a correlator-dump record towards the host's dump ring.

Channel c is slot c mod 12 of lane c / 12.

The loop processor also estimates C/N0, finds the data-bit edges from a
histogram of prompt sign changes, forms soft data bits, and moves a channel
between FLL pull-in, PLL and weak-signal tracking.

Ports
-----

=========================  =========  ========================  ================================================
Port                       Direction  Type                      Description
=========================  =========  ========================  ================================================
``clk_i``                  in         logic                     98.208 MHz clock
``rst_ni``                 in         logic                     Asynchronous active-low reset
``dump_push_valid_i``      in         logic [1:0]               Lane closed a dump this clock
``dump_push_slot_i``       in         logic [1:0][3:0]          Slot of that dump
``dump_read_slot_o``       out        logic [1:0][3:0]          Slot whose dump register the lane shows
``dump_read_i``            in         ``dump_t`` [1:0]          Dump register of that slot, one clock later
``active_read_o``          out        logic                     Read one channel's active bank
``active_channel_o``       out        logic [4:0]               Channel of that read
``active_ready_i``         in         logic                     The bank port takes a read in this clock
``active_cfg_i``           in         ``chan_cfg_t``            Active bank of the channel read two clocks before
``dfe_valid_i``            in         logic                     DFE sample strobe, marks a new ``sample_time_i``
``sample_time_i``          in         ``sample_time_t``         Time base, for the deadline check and the status
``nco_update_valid_o``     out        logic                     One-clock strobe of a new NCO update
``nco_update_o``           out        ``nco_update_t``          Channel, assignment, stop, apply sample, words
``dump_record_valid_o``    out        logic                     Dump record available
``dump_record_ready_i``    in         logic                     Ring writer takes the record
``dump_record_o``          out        ``dump_record_t``         Dump or soft-bit record (``softbit_record_t``)
``dump_record_dropped_o``  out        logic                     One-clock pulse for each record dropped
``chan_status_o``          out        ``chan_status_t`` [23:0]  Status per channel (see Channel status)
``lock_lost_o``            out        logic [23:0]              One-clock pulse on loss of lock
=========================  =========  ========================  ================================================

Dump queue
----------

The queue is a 24-entry FIFO of channel numbers with two write ports. A push
from lane L with slot s writes channel 12 L + s. When both lanes push in the
same clock, lane 0's channel is written first. Because a channel has at most
one dump waiting or in processing, the queue can never overflow, and an
assertion checks it.

To process a dump, the loop processor pops the head in a clock where
``active_ready_i`` is high, reads the channel's active bank in that clock,
drives the slot on ``dump_read_slot_o`` of that lane from a register, and two
clocks later registers ``dump_read_i`` (which the lane registers once) and
``active_cfg_i``. The host interface holds ``active_ready_i`` low in the clock
after each take of a bank by either lane and for at most 17 clocks after a
handoff. A channel takes a bank at most once in 24 clocks, and apart from
handoffs at most once in 512 clocks, so the wait adds little to the 400-clock
budget of a dump. The lane
must hold the dump register until the next dump of that slot, at least one
millisecond later. The loop processor uses the active bank as it stands when it
reads the dump.

Processing order
----------------

Each dump goes through these steps:

1. Read the dump and the active bank.
2. If the dump has ``superseded`` set, it is stale. It goes to the record
   FIFO with flag bit 0 set, no loop state is written and no NCO update is
   sent. Unless the channel is in ``TrackStopped``, the dump stages the reset
   status (see Channel status).
3. If the channel holds no loop state since reset, or the dump's
   ``assignment`` differs from the stored one, the dump starts a new
   assignment and the loop state is initialized (see New assignment).
4. If the channel is in ``TrackStopped`` (and the assignment is not new), the
   dump goes to the record FIFO and nothing else happens.
5. Otherwise the discriminators, loop filters and NCO words are computed,
   then the lock detectors, the C/N0 estimator, the bit-edge histogram, the
   soft bit and the mode change, in that order. The loop state is written
   back, the NCO update is sent, the status is staged and the dump record is
   pushed, followed by a soft-bit record when the dump ends one.

Each step below uses the values left by the steps before it on the same dump,
except where it says otherwise. "The mode" of a dump is the channel's mode when
the dump is read (``TrackFll`` for a dump that starts a new assignment), and
the mode change takes effect from the next dump.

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
  ``dll_k1`` and ``dll_k2`` are unsigned 16-bit values. In ``TrackWeak``,
  ``pll_k1``, ``pll_k2``, ``dll_k1`` and ``dll_k2`` are replaced by
  ``weak_pll_k1``, ``weak_pll_k2``, ``weak_dll_k1`` and ``weak_dll_k2``
  everywhere below, and ``fll_k1`` and ``fll_k2`` are taken as 0 (see Loop
  filters).
* ``P`` is the dump's ``epoch_phase``, the epoch count of its closing epoch
  modulo 20 (0 to 19). ``(x - y) mod 20`` is taken in 0 to 19.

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

The estimator, histogram and soft-bit state of the sections below is added to
it. The wide values are held in a 1,024 x 32 two-port RAM behind
``bul_sram_2p``, 32 words per channel at address 32 c + w.

======  ==========================================================
Word    Contents
======  ==========================================================
0       ``freq``
1       ``rate``
2       ``code``
3       ``{prev_angle, pll_metric}``
4       ``{fll_metric, pll_count, fll_count}``
5       ``carrier_word``
6       ``code_word``
7       ``bit_number``
8, 9    ``signal_sum``, low word first (bits 55:32 in word 9)
10, 11  ``power_sum``, low word first (bits 55:32 in word 11)
12      ``soft_i``
13      ``soft_q``
14      ``{hist_max, hist_total}``
16-25   ``hist[2 j + 1]`` in bits 31:16 and ``hist[2 j]`` in bits 15:0 of
        word 16 + j
26, 27  ``prev_i`` and ``prev_q`` in bits 23:0
======  ==========================================================

The valid flag, ``assignment``, ``prev_valid``, ``mode``, the lock flags,
``cn0``, ``cn0_count``, ``cn0_length``, ``bit_sync``, ``bit_edge``,
``hist_bin``, ``prev_one``, ``cn0_pair``, ``soft_armed``, ``soft_split``
and ``soft_length`` are held in flops, so that reset clears them. The RAM contents
are never assumed after reset. Every field of a new assignment starts at zero
unless this document gives another initial value.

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
5. The estimator, the histogram, bit sync and the soft bit start empty:
   ``cn0``, ``cn0_count``, ``cn0_length``, ``signal_sum``, ``power_sum``,
   ``prev_i``, ``prev_q``, ``cn0_pair``, every
   ``hist`` bin, ``hist_total``, ``hist_max``, ``hist_bin``, ``prev_one``,
   ``bit_sync``, ``bit_edge``, ``bit_number``, ``soft_armed``,
   ``soft_split``,
   ``soft_length``, ``soft_i`` and ``soft_q`` are 0.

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
the steps before it. "PLL" means that the mode of the dump is ``TrackPll`` or
``TrackWeak``. In ``TrackFll`` the PLL steps are skipped and ``prop`` is 0.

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

In ``TrackWeak`` the FLL assistance is off, because ``fll_k1`` and ``fll_k2``
are taken as 0. The assistance sums to the PLL's proportional term only while
``d_f`` equals the change of ``e_p``. On a weak 20 ms dump the noise can turn
the prompt by more than a quarter cycle, and then ``d_f`` folds, differs from
that change by half a cycle and leaves a lasting step of ``fll_k1 / 2`` carrier
NCO units (1.33 Hz for ``fll_k1`` = 1,400) in ``freq``. The weak PLL then
pulls the step out as a phase excursion of about 0.1 cycle over 100 to 200 ms,
which can end the lock. The FLL metric is still formed from ``d_f``.

The same fold happens in ``TrackPll`` on 1 ms dumps below about 40 dB-Hz. The
table gives the carrier jitter over its thermal figure from
``dv/scripts/loop_assist.py``, which runs the carrier loop in floating point
(second order, T in ms), and the share of channels whose phase error passed
0.1 cycle in the stated time.

=========  ====  ==============================  ==============================
C/N0       T     With ``fll_k1`` = 1,400         Without assistance
=========  ====  ==============================  ==============================
24.4       20    1.19, 50 of 500 in 2 s          1.04, 2 of 500 in 2 s
30         1     4.43, 200 of 200 in 1.2 s       1.10, 11 of 200 in 1.2 s
35         1     2.02, 9 of 200 in 1.2 s         1.04, none
40         1     1.01, none                      1.00, none
=========  ====  ==============================  ==============================

The 20 ms row is the 5 Hz weak PLL (``weak_pll_k1`` 4,107 with the assistance
and 5,507 without), the 1 ms rows the 15 Hz PLL (``pll_k1`` 18,652 with the
assistance and 20,052 without). For a channel that must track below 40 dB-Hz
in ``TrackPll`` you should therefore commit ``fll_k1`` and ``fll_k2`` of 0,
with ``pll_k1`` designed without assistance, once ``chan_status_o`` shows
``TrackPll``, and commit the pull-in values again on a loss of lock.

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

Coefficient design
~~~~~~~~~~~~~~~~~~

You configure each loop by its noise bandwidth B (Hz) and the dump length T
(ms) it runs on. B is the noise bandwidth of the discrete loop as built, so
that the thermal-noise expressions for the carrier-phase and code jitter hold
with B, T and the C/N0. It is defined on a linear model of the loop: the
discriminator gives the mean phase (or code) error over the dump plus white
noise, the loop filter runs once per dump with the steps above, and the new
words apply 1,024 DFE samples after the closing epoch. With h(t) the replica
phase that follows one unit of discriminator noise in one dump,

  B = (integral of h(t)^2 dt over all t) / (2 T^2)

with T in seconds. This is the replica phase variance, averaged over the time
within the dump, divided by 2 T times the variance of the discriminator noise.

The coefficients keep the shape of the usual analog loops and scale their
natural frequency w0 so that the discrete loop has the bandwidth B. Take the
design bandwidth ``Bd = g B``, with g from the table below for the loop's order,
T and B (interpolate linearly in B between columns), and form:

============  ===================  ======================
Coefficient   Second order         Third order
============  ===================  ======================
``pll_k1``    1,400 Bd - fll_k1    1,605 Bd - fll_k1
``pll_k2``    29.9 Bd^2            15.0 Bd^2 - fll_k2 / 4
``pll_k3``    unused               8.9 Bd^3
``dll_k1``    11,200 Bd
``dll_k2``    15,300 Bd^2
============  ===================  ======================

The second order has w0 = Bd / 0.53 and a damping of 0.707, the third order
w0 = Bd / 0.7845 with the factors 1.1 and 2.4. Each value is rounded to the
nearest integer and must lie in 0 to 65,535, which bounds B. In ``TrackPll``
and ``TrackWeak`` the FLL assistance (step 3) adds ``fll_k1`` to the PLL's
proportional gain, because the sum of the angle differences is the angle
itself, so ``pll_k1`` is the total less ``fll_k1``. In a third-order PLL step 1
adds ``fll_k2 / 4`` to the PLL's integral gain in the same way. The DLL has the
shape of the second-order PLL without assistance, so it takes the same g.
The FLL keeps the analog design for its bandwidth B, ``fll_k1`` = 1,400 B and
``fll_k2`` = 119.5 B^2, because its bandwidth sets the pull-in and no jitter
figure.

=====  ======  ======  ======  ======  ======  ======  ======
Order  T       B = 1   2       5       10      15      20
=====  ======  ======  ======  ======  ======  ======  ======
2      1 ms    0.9963  0.9932  0.9840  0.9692  0.9548  0.9408
2      2 ms    0.9936  0.9878  0.9710  0.9443  0.9191  0.8953
2      4 ms    0.9882  0.9773  0.9460  0.8984  0.8556  0.8170
2      5 ms    0.9856  0.9721  0.9340  0.8772  0.8273  0.7832
2      10 ms   0.9725  0.9470  0.8786  0.7855  0.7112
2      20 ms   0.9474  0.9009  0.7867
3      1 ms    0.9972  0.9944  0.9862  0.9727  0.9596  0.9468
3      2 ms    0.9948  0.9896  0.9744  0.9501  0.9271  0.9053
3      4 ms    0.9900  0.9802  0.9518  0.9083  0.8687  0.8327
3      5 ms    0.9876  0.9755  0.9409  0.8888  0.8424  0.8008
3      10 ms   0.9758  0.9528  0.8902  0.8031  0.7322
3      20 ms   0.9532  0.9107  0.8042
=====  ======  ======  ======  ======  ======  ======  ======

Blank cells have B T above 0.15 and are not supported. The script
``dv/scripts/loop_coefficients.py`` finds g exactly for any B and T by
bisection and prints the coefficients and the noise bandwidth of the discrete
loop. With ``--loop fll`` it prints the FLL words of the rule, and
``--fll-hz`` gives a PLL the assistance of an FLL of that bandwidth. The
coefficients that it gives for the configurations of the jitter and
weak-signal tests are listed below.

=====================================  =======  ===============================================
Loop                                   B, T     Coefficients
=====================================  =======  ===============================================
PLL, second order, ``fll_k1`` = 1,400  15 Hz,   ``pll_k1`` = 18,652, ``pll_k2`` = 6,131
                                       1 ms
DLL, second order                      2 Hz,    ``dll_k1`` = 22,250, ``dll_k2`` = 60,392
                                       1 ms
Weak PLL, without assistance           5 Hz,    ``weak_pll_k1`` = 5,507, ``weak_pll_k2`` = 462
                                       20 ms
Weak DLL                               2 Hz,    ``weak_dll_k1`` = 20,181,
                                       20 ms    ``weak_dll_k2`` = 49,682
Weak DLL                               0.5 Hz,  ``weak_dll_k1`` = 5,447, ``weak_dll_k2`` = 3,620
                                       20 ms
FLL                                    1 Hz     ``fll_k1`` = 1,400, ``fll_k2`` = 120
FLL                                    10 Hz    ``fll_k1`` = 14,000, ``fll_k2`` = 11,950
=====================================  =======  ===============================================

The weak coefficients are used on 20 ms dumps in ``TrackWeak`` without FLL
assistance, so design them for T = 20 ms with ``fll_k1`` and ``fll_k2`` of 0
(the script's default). The analog values without g give a wider loop: the
weak PLL of 5 Hz with 1,400 B in ``weak_pll_k1`` has a noise bandwidth of
6.84 Hz on 20 ms dumps.

Because the assistance is part of the PLL's proportional gain, a PLL exists
for B and T only while ``fll_k1`` is at most 1,400 Bd (second order) or 1,605
Bd (third order). This bounds the FLL that you may leave committed in
``TrackPll``, and not in ``TrackWeak``.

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
``weak_mode``      1 when the mode after this dump is ``TrackWeak``
``bit_sync``       ``bit_sync`` after this dump
``bit_edge``       ``bit_edge`` after this dump
=================  ===================================================

The lane applies ``weak_mode``, ``bit_sync`` and ``bit_edge`` together with the
words (see *Correlator lane*, Dump intervals).

The apply sample is exactly 1,024 DFE samples after the epoch that closed the
dump. The processing budget is 400 clocks per dump, so 24 dumps closing on one
sample are answered within 9,600 of the 12,288 clocks of the delay. A live dump
needs up to about 370 clocks from the pop to the update (the most for a channel in
``TrackPll`` with a third-order PLL and a published C/N0 estimate), and a
stale or stopped dump a few. The figures measured by ``make
test-loop_processor`` are listed in the README. An assertion
checks that every update leaves before ``sample_time_i.sample_count`` reaches
its apply sample, and another that no dump takes 400 clocks or more.
``sample_time_i`` is otherwise used only for the channel status.

Lock detectors and mode
-----------------------

Both detectors filter the absolute error and compare it with a threshold from
the active bank, with a debounce of ``lock_count`` dumps.

* ``pll_metric = pll_metric + ((|e_p| - pll_metric) >>> a)``, with the
  subtraction in 17 bits.
* ``fll_metric = fll_metric + ((|d_f| - fll_metric) >>> a)``, only when
  ``prev_valid`` was set before this dump (``d_f`` is real).

The shift is ``a = 3 + min(lock_average, 5)``, so with ``lock_average`` 0 to 5
each metric averages about 15, 31, 63, 127, 255 or 511 dumps (6 and 7 act as
5).

For each detector, with ``in = (metric < threshold)`` (``pll_lock_threshold``
or ``fll_lock_threshold``, unsigned) and n = max(``lock_count``, 1): if ``in``
equals the lock flag, the count is set to 0. Otherwise the count increments,
and when it reaches n the lock flag takes the value of ``in`` and the count is
set to 0. The FLL detector keeps its flag and count on a dump where its metric
is not updated.

Choosing the thresholds
~~~~~~~~~~~~~~~~~~~~~~~

There are two rules: one for channels that must hold lock only down to about
40 dB-Hz with 1 ms dumps (or 25 dB-Hz with 20 ms dumps), which keeps
``lock_average`` at 0 and reacts within a few tens of dumps, and one for weak
signals below that, which averages the metrics over hundreds of dumps.

With ``lock_average`` 0 each metric averages about 15 dumps, so on a weak signal it moves widely
around its mean, and thresholds that suit a strong signal let noise alone end
the lock of a weak one. The table gives the mean and standard deviation of
both metrics in phase lock, in units of 2^-16 cycle (182 units a degree). The
prompt is a carrier in white Gaussian noise, and the thermal phase error of an
18 Hz PLL (1 ms dumps) or a 5 Hz PLL (20 ms dumps) is added. Without a signal
both metrics have a mean of 8,192 (45 degrees) and a standard deviation of
1,220.

========  =====  =====================  =====================
C/N0      Dump   PLL metric, mean (sd)  FLL metric, mean (sd)
========  =====  =====================  =====================
30 dB-Hz  1 ms   5,873 (1,107)          7,298 (1,307)
34 dB-Hz  1 ms   4,018 (839)            5,525 (1,234)
35 dB-Hz  1 ms   3,568 (750)            4,964 (1,154)
40 dB-Hz  1 ms   1,928 (388)            2,694 (635)
45 dB-Hz  1 ms   1,069 (211)            1,489 (346)
50 dB-Hz  1 ms   597 (118)              832 (193)
20 dB-Hz  20 ms  4,855 (979)            6,219 (1,283)
25 dB-Hz  20 ms  2,651 (544)            3,548 (836)
========  =====  =====================  =====================

You should set the lock settings for the lowest C/N0 at which the channel must
hold lock, with its dump length:

#. Set each threshold to its metric's mean plus 2.5 standard deviations at
   that C/N0.
#. Set ``lock_count`` to 16.
#. If step 1 gives a ``pll_lock_threshold`` above 7,000, set it to 7,000 and
   ``lock_count`` to 64 instead, and keep the FLL threshold of step 1. A PLL threshold close to the noise mean of
   8,192 detects a lost signal late or never.

With the settings of steps 1 and 2, noise alone ends the lock about once in
100,000 to 250,000 dumps (2 to 4 minutes with 1 ms dumps) from 34 to 50 dB-Hz
with 1 ms dumps and at 20 and 25 dB-Hz with 20 ms dumps, and a signal that
disappears ends the lock after 16 to 27 dumps on average (50 at 20 dB-Hz with
20 ms dumps, where step 1 gives 7,305). At 30 dB-Hz with 1 ms dumps step 1
gives 8,640, and a lost signal took 231 dumps. Step 3 there gave no loss to
noise in 2,000 s and ended the lock 366 dumps after the signal disappeared. A
longer ``lock_count`` does not help, because a lost signal must then keep the
metric above the threshold for too many dumps in a row.

At 35 dB-Hz with 1 ms dumps the rule gives 5,443, 7,850 and 16. The same
channel with the 45 dB-Hz channel's settings (6,000, 8,000 and 4) loses lock
to noise about once a second, because its FLL metric is then only 2.6 of its
standard deviations below the threshold and four dumps in a row above it are
enough. The figures come from ``dv/scripts/lock_metrics.py``, which simulates
both detectors with this document's arithmetic.

The FLL threshold from step 1 can lie above 8,192, which is harmless while the
channel tracks, because the PLL detector then detects a lost signal. In
``TrackFll``, however, the same threshold decides frequency lock, and noise can
meet a threshold above 8,192. A channel that enters ``TrackPll`` on noise never
sets ``pll_lock``, so no fall of a lock flag returns it to ``TrackFll``.
Wherever step 1 gives an FLL threshold above 8,192 (below about 35 dB-Hz with
1 ms dumps, and at 20 dB-Hz with 20 ms dumps), you should therefore pull in
with a threshold below 8,192, commit the value of step 1 once
``chan_status_o`` shows ``TrackPll``, as for the FLL coefficients, and commit
the pull-in value again on a loss of lock.

Weak signals
~~~~~~~~~~~~

Below about 40 dB-Hz with 1 ms dumps the rule above leaves too little room
between the metric of a tracking channel and its threshold, and a real channel
has more phase error than the white-noise model of the table. In the
top-level test ``top_bitsync`` a 35 dB-Hz channel in ``TrackPll`` with 1 ms
dumps, an 18 Hz PLL and a 10 Hz FLL assistance had a mean ``|e_p|`` of 5,454
(30 degrees) with a mean ``e_p`` of +3,437, against 3,568 for the table. Its PLL
metric, averaged over about 15 dumps, stayed above the rule's 6,116 for 16
dumps in a row 36 ms after ``pll_lock`` rose, and the fall of ``pll_lock`` sent
the channel back to ``TrackFll``. The FLL metric stayed below its threshold.

For a channel that must hold lock below 40 dB-Hz with 1 ms dumps, or below
25 dB-Hz with 20 ms dumps, you should therefore average longer:

#. Set ``lock_average`` to 5 with 1 ms dumps, or to 2 with 20 ms dumps.
#. Set ``pll_lock_threshold`` to 7,400 (40.6 degrees) and ``lock_count`` to 16.
#. Pull in with an ``fll_lock_threshold`` below 8,192 (for example 8,000), and
   commit 65,535 once ``chan_status_o`` shows ``TrackPll``, which leaves the
   detection of a lost signal to the PLL detector. The FLL metric of a weak
   signal lies within about two of its standard deviations of the noise mean,
   so it cannot tell a lost signal from noise. Commit the pull-in value again
   on a loss of lock.

You should commit this rule for every channel in ``TrackWeak``, including one
that must hold lock only down to 25 dB-Hz, once ``chan_status_o`` shows that
mode. The first rule's 25 dB-Hz row with 20 ms dumps leaves no room for the
larger phase error of a real channel, which matches the table about 2 to 4 dB
lower (see below).

``dv/scripts/lock_metrics.py`` gives these figures for the rule, with the
white-noise model of the table (mean and 99th percentile of the dumps from the
loss of the signal to the fall of ``pll_lock``):

=====  ====  ==============================  ===========================
Dump   C/N0  Losses to noise                 Lost signal detected after
=====  ====  ==============================  ===========================
1 ms   28    none in 2,400 s                 250 dumps, 99% within 442
1 ms   30    none in 2,400 s                 350 dumps, 99% within 579
1 ms   35    none in 2,400 s                 529 dumps, 99% within 710
1 ms   40    none in 2,400 s                 609 dumps, 99% within 871
20 ms  18    one in 900 s                    61 dumps, 99% within 159
20 ms  20    none in 18,000 s                72 dumps, 99% within 159
20 ms  25    none in 18,000 s                89 dumps, 99% within 175
=====  ====  ==============================  ===========================

A lost signal is therefore detected within 1,000 dumps with 1 ms dumps and
within 200 dumps with 20 ms dumps. The time grows with the C/N0, because the
metric of a strong signal starts further below the threshold. In the
``top_bitsync`` run above, the mean ``|e_p|`` of the 40 and 45 dB-Hz channels
matched the table's values about 2 dB lower, and that of the 35 dB-Hz channel
about 4 dB lower. The rule meets the 28 dB-Hz row without a loss, which leaves
about 2 dB for a channel given as 30 dB-Hz.

C/N0 estimator
--------------

The estimator compares the power that two consecutive prompt sums have in
common with their total power. With P = I + jQ the prompt of a dump and P' that
of the previous dump, a signal of amplitude A per dump and noise of variance
sigma^2 in each of I and Q give

  E[Re(P conj(P'))] = A^2 cos(dphi) and E[|P|^2 + |P'|^2] = 2 A^2 + 4 sigma^2

where dphi is the change of the carrier phase error from one dump to the next.
The estimate

  C/N0 = 2 E[Re(P conj(P'))] / ((E[|P|^2 + |P'|^2] - 2 E[Re(P conj(P'))]) T)

for dumps of T seconds depends on the phase error only through dphi, so it is
not biased by a large phase error (for example while the PLL settles after
lock), and its noise term, the power of ``P - P'``, holds no signal. A data-bit
edge between the two dumps negates the product. Where bit sync places the pair
inside one data bit, the product is taken with its sign. Elsewhere its
magnitude is taken, which decides the data transition from the pair itself.

The expectations are exponentially weighted sums of 2^c dumps' time constant,
with ``c = 7 - cn0_average`` (128, 64, 32 or 16 dumps), and the first estimate is
published after ``64 >> cn0_average`` pairs (64, 32, 16 or 8). A shorter average
gives a first estimate sooner and a wider spread (see Accuracy). The logarithm
is formed from the position of the leading one and a fraction found by
repeated squaring, so no divide and no table is needed.

Every live dump takes one of these steps, where ``i``, ``q`` are the dump's
prompt sums and ``prev_i``, ``prev_q`` the stored prompt of the previous dump,
all 24-bit signed with exact products:

==========================================  ==================================================
Dump                                        Step
==========================================  ==================================================
mode ``TrackFll``                           ``signal_sum = power_sum = 0``, ``prev_i = prev_q
                                            = 0``, ``cn0_pair = 0``, ``cn0_count = 0``,
                                            ``cn0_length = 0``, ``cn0 = 0``
mode ``TrackPll`` or ``TrackWeak``,         ``cn0_pair = 0``, nothing else
``partial`` set
mode ``TrackPll`` or ``TrackWeak``,         ``signal_sum = power_sum = 0``, ``cn0_count = 0``,
L different from ``cn0_length``             ``cn0_length = L``, ``prev_i = i``, ``prev_q = q``,
                                            ``cn0_pair = 1``
mode ``TrackPll`` or ``TrackWeak``,         ``prev_i = i``, ``prev_q = q``, ``cn0_pair = 1``
L equal to ``cn0_length``, ``cn0_pair = 0``
mode ``TrackPll`` or ``TrackWeak``,         the pair step below
L equal to ``cn0_length``, ``cn0_pair = 1``
==========================================  ==================================================

The pair step:

#. ``z = i prev_i + q prev_q`` and ``m = i^2 + q^2 + prev_i^2 + prev_q^2``.
#. The pair lies inside one data bit when ``bit_sync`` is set before this dump
   and ``(P - L - bit_edge) mod 20`` is not 0, that is when no bit edge falls on
   the epoch that closed the previous dump. Then ``s = 2 z``, else
   ``s = 2 |z|``.
#. ``signal_sum = signal_sum - (signal_sum >>> c) + s`` and
   ``power_sum = power_sum - (power_sum >> c) + m``.
#. ``prev_i = i``, ``prev_q = q``, ``cn0_count = min(cn0_count + 1, 64)``.

``signal_sum`` is a signed and ``power_sum`` an unsigned 56-bit value, and
neither can overflow, because ``|s| <= m < 2^49``. A pair step that leaves
``cn0_count`` at or above ``64 >> cn0_average`` publishes a new estimate:

* If ``signal_sum <= 0``, ``cn0 = 0``.
* Otherwise, if ``power_sum <= signal_sum``, ``cn0 = 65,535``.
* Otherwise ``D = LG(signal_sum) - LG(power_sum - signal_sum) - LG(cn0_length)``,
  ``v = ((D * 19266 + 8192) >>> 14) + 3000``, and ``cn0`` is v clamped to 0 to
  65,535, in 0.01 dB-Hz.

``LG(x)`` of an unsigned integer x >= 1 is log2(x) in units of 1/256, formed
exactly as follows:

#. e is the bit position of the leading one of x (0 to 55).
#. ``y = x >> (e - 15)`` if e >= 15, else ``y = x << (15 - e)``, so that
   2^15 <= y < 2^16.
#. For k = 1 to 8: ``y = (y * y) >> 15``. If ``y >= 2^16``, then ``f_k = 1``
   and ``y = y >> 1``, else ``f_k = 0``.
#. ``LG(x) = 256 e + f``, where f is the 8-bit number ``f_1 f_2 ... f_8``
   with ``f_1`` the most significant bit.

The constant 19,266 is 2^14 x 100 x 10 log10(2) / 256, and 3,000 is the ms to
s step. ``cn0`` holds its value between estimates and until the first one.
``cn0_average`` may change while a channel tracks. The sums are kept and the
new time constant and publication count apply from the next pair step.

Accuracy
~~~~~~~~

The arithmetic truncates LG by less than 2/256 on each of its three terms,
which keeps the rounding error of ``cn0`` under 0.03 dB. The statistical error
comes from the averaging. The table gives the mean error and the standard
deviation of ``cn0`` in dB for a carrier in white Gaussian noise with 50 bps
data, at the first estimate and after the average has settled (more than eight
time constants), as measured by ``dv/scripts/cn0_accuracy.py`` over 2,000
trials. With bit sync, the figures for 1 ms dumps hold from 30 dB-Hz up and
for 20 ms dumps from 25 dB-Hz up.

=====================  ====  ===================  ===================
Dumps                  C/N0  ``cn0_average`` 0    ``cn0_average`` 3
                             first / settled sd   first / settled sd
=====================  ====  ===================  ===================
1 ms, bit sync         20    4.1 / 2.5 (+0.65)    5.5 / 4.7 (+1.2)
1 ms, bit sync         25    2.4 / 1.06 (+0.23)   5.0 / 3.6
1 ms, bit sync         30    1.23 / 0.59          4.0 / 1.8
1 ms, bit sync         35    0.86 / 0.42          2.5 / 1.18
1 ms                   40    0.71 / 0.36          2.0 / 1.02
1 ms                   45    0.69 / 0.34          2.0 / 0.95
1 ms                   50    0.67 / 0.34          1.9 / 0.96
1 ms                   55    0.67 / 0.34          1.9 / 0.95
20 ms                  20    0.84 / 0.42 (+0.45)  2.4 / 1.14 (+0.48)
20 ms                  25    0.78 / 0.39          2.2 / 1.07
20 ms                  30    0.70 / 0.35          2.0 / 0.99
20 ms                  40 to 55  0.69 / 0.34      1.9 / 0.95
=====================  ====  ===================  ===================

The mean error is below 0.1 dB settled and below 0.5 dB at the first estimate
wherever the table gives none in parentheses. ``cn0_average`` 1 and 2 lie
between the two columns, with standard deviations about 1.4 and 2 times those
of ``cn0_average`` 0. Without bit sync on 1 ms dumps the magnitude of the pair
product reads high at low C/N0, by +1.62 dB at 30 dB-Hz, +5.3 dB at 25 dB-Hz
and +10 dB at 20 dB-Hz (settled, with the standard deviations of the table),
and by +0.13 dB at 35 dB-Hz and less above. You should therefore give a weak
channel bit sync before you rely on its estimate. A change of the carrier phase
error between two dumps (dphi) biases the estimate by 10 log10(cos(dphi)) on
the signal and adds A^2 (1 - cos(dphi)) to the noise term, which is small while
the PLL tracks. The estimator is not used in ``TrackFll``, where the carrier is
not locked, so ``cn0`` reads 0 there.

Bit synchronization
-------------------

Data bits last 20 code periods. Before bit sync the loop processor counts, for
each pair of consecutive 1 ms dumps, whether the prompt changed sign, in a
histogram of 20 bins indexed by the code epoch at which the change happened.
The bin of the data-bit edge collects the changes, and the other bins only
noise.

The histogram step runs on every live dump while ``bit_sync`` is 0 and
``bit_sync_min_count`` is not 0, so a bank that leaves ``bit_sync_min_count``
at its reset value of 0 never gets bit sync. A dump counts when ``prev_valid`` was set before it, its length L is 1 and
``prev_one`` is set (the previous live dump of the assignment had L = 1). A
counted dump changes sign when ``t[15] != t[14]``, where ``t = theta -
prev_angle`` is the 16-bit wrapping difference of the prompt angles, that is
when the prompt turned by more than a quarter cycle. The change lies on the
epoch that closed the previous dump, so its bin is ``b = (P - 1) mod 20``. On
a change:

#. ``hist[b] = hist[b] + 1`` and ``hist_total = hist_total + 1`` (16-bit,
   saturating).
#. If ``hist[b] > hist_max``, then ``hist_max = hist[b]`` and ``hist_bin = b``.
#. If ``hist_total >= bit_sync_min_count``, a decision is made. If
   ``256 * hist_max >= bit_sync_threshold * hist_total``, then ``bit_sync = 1``
   and ``bit_edge = hist_bin``. Otherwise every bin, ``hist_total``,
   ``hist_max`` and ``hist_bin`` are cleared and counting starts again.

After the step, ``prev_one = (L = 1)`` on every live dump. ``bit_sync`` stays set until the next
new assignment, including a fall back to ``TrackFll``.

``bit_edge`` is the epoch count modulo 20 of the epochs on which a data bit
ends. The lane closes dump intervals on them once the update carrying
``bit_sync`` applies.

Soft bits
---------

After bit sync the prompt sums of the dumps inside one data bit are added into
one soft bit, which leaves as a soft-bit record after the dump record of the
dump that ends it. A commit that closes a partial dump inside a bit splits the
bit into one record per generation, each marked partial.

The soft-bit step runs on every live dump with ``bit_sync`` set after the
histogram step. With ``dist = (P - bit_edge) mod 20``, the dump closes on a bit
edge when ``dist = 0``, and it holds a bit edge inside it when L is larger
than ``span`` (``span = 20`` if ``dist = 0``, else ``dist``). The second case
can only happen while the lane does not yet know the bit edge.

=========================================  ==================================================
Case                                       Step
=========================================  ==================================================
A bit edge inside the dump                 ``soft_armed = 0``, then as the next row
``soft_armed = 0``                         if ``dist = 0``: ``soft_armed = 1``,
                                           ``soft_i = soft_q = 0``, ``soft_length = 0``,
                                           ``soft_split = 0``
``soft_armed = 1``                         ``soft_i += I``, ``soft_q += Q``,
                                           ``soft_length += L``. If ``dist = 0`` or the dump
                                           is ``partial``, a record is written and
                                           ``soft_i = soft_q = 0``, ``soft_length = 0``,
                                           ``soft_split = partial``
=========================================  ==================================================

In every case a dump with ``dist = 0`` then increments ``bit_number``. ``soft_i``
and ``soft_q`` are signed 32-bit sums. The soft bits of an assignment that is
replaced or stopped in the middle of a bit are discarded.

The soft-bit record (``softbit_record_t``) has these fields:

==========================  ==============================================
Field                       Value
==========================  ==============================================
``header.seq_number``       0 (the ring writer fills it)
``header.generation``       dump's generation
``header.record_type``      ``RecordSoftBit``
``header.flags``            bit 1 partial (``soft_split`` before the dump, or
                            the dump's ``partial``), bit 2 ``pll_lock`` after
                            the lock detectors of the dump (before a mode
                            change clears it), other bits 0
``epoch_count``             dump's epoch count
``channel``, ``prn``        dump's channel and PRN field, zero-extended
``assignment``              dump's assignment
``length_ms``               ``soft_length`` including this dump
``prompt``                  ``soft_i`` and ``soft_q`` including this dump
``close_sample``            dump's close sample
``bit_number``              ``bit_number`` before this dump
reserved fields             0
==========================  ==============================================

The data bit is the sign of ``prompt.i`` in ``TrackPll`` and ``TrackWeak``,
with the Costas loop's half-cycle ambiguity.

Tracking modes
--------------

The mode changes after the soft-bit step and applies from the next dump. A
loss of lock is a fall of ``pll_lock`` or of ``fll_lock`` on this dump in mode
``TrackPll`` or ``TrackWeak``. A C/N0 condition is tested only on a dump that
publishes an estimate. The first row that matches is taken.

=================  =================================================  ================
Mode               Condition                                          Next mode
=================  =================================================  ================
``TrackFll``       ``fll_lock`` set                                   ``TrackPll``
``TrackPll``,      loss of lock, ``fallback_stop`` set                ``TrackStopped``
``TrackWeak``
``TrackPll``,      loss of lock, ``fallback_stop`` clear              ``TrackFll``
``TrackWeak``
``TrackPll``       ``weak_enable``, ``bit_sync``, an estimate with    ``TrackWeak``
                   ``cn0 < weak_enter_cn0``
``TrackWeak``      ``weak_enable`` clear, or an estimate with         ``TrackPll``
                   ``cn0 > weak_exit_cn0``
=================  =================================================  ================

On a loss of lock, ``lock_lost_o[c]`` is asserted for one clock. A fall back
to ``TrackFll`` clears both lock flags and counts and sets both metrics to
16,384. The integrators, ``bit_sync`` and ``bit_edge`` are kept. A stop sends
this dump's update with ``stop`` set, and a stopped channel leaves
``TrackStopped`` only through a new assignment.

In ``TrackWeak`` the lane closes a dump on every bit edge (20 ms coherent
dumps) from the sample where the update with ``weak_mode`` set applies, and the
loops use the weak coefficients without FLL assistance from the first dump
read after the mode change. Coefficients are per millisecond, so the 1 ms
dumps that close before the lane switches are scaled correctly. The weak PLL
takes ``freq`` as the PLL leaves it. A channel that enters ``TrackWeak``
while its PLL still settles from the start of PLL tracking (a time constant
of 52 ms for the 15 Hz PLL on 1 ms dumps) carries that frequency error into
the narrower weak loop, which turns it into a larger phase excursion. You
should therefore let a channel track in ``TrackPll`` for about 250 ms before
it may enter ``TrackWeak``, for example by committing ``weak_enable`` then. The change of dump length restarts the
C/N0 averaging, and the next decision on C/N0 waits for ``64 >> cn0_average``
pairs of the new
length.

A reassignment of a channel in ``TrackWeak`` starts a new assignment like any
other. Its superseded dump writes nothing back, the lane drops every update of
the old assignment, including one with ``weak_mode`` set, and the new assignment
starts in ``TrackFll`` without bit sync, with 1 ms intervals or those of its
``dump_len``.

Channel status
--------------

``chan_status_o[c]`` gives ``mode``, ``pll_lock``, ``fll_lock``, ``cn0``,
``bit_sync`` and ``bit_edge_ms`` (``bit_edge``) of channel c. They change
together with the NCO words that the same dump produced, so that a
measurement record shows the status that belongs to its epoch and not the
status at the time the record is written.

Every live dump stages its status after processing, with its apply sample A
(``close_sample[31:0] + 2048``). A superseded dump of a channel that is not in
``TrackStopped`` stages the reset status (``TrackFll``, flags 0, ``cn0`` 0,
no bit sync) with the same rule. Take the first DFE sample whose
``sample_count[31:0]`` lies after A (``sample_count[31:0] - A > 0`` as a
32-bit signed number), with ``dfe_valid_i`` in clock T. ``chan_status_o``
shows the staged status from clock T + 4 on, so the measurement entries of
that sample, which reach the host interface in clocks T + 4 to T + 15, see
it. A measurement on the apply sample itself reports the previous status,
just as it reports the words before the update.

One status is staged per channel. A second one is never staged before the
first is shown, because a channel closes dumps at least one code period apart
(an assertion checks it). After reset every channel shows ``TrackFll`` with
all flags and ``cn0`` clear.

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
in a clock with valid set. A soft-bit record travels on the same port as a
``softbit_record_t`` cast to ``dump_record_t`` and is told apart by
``header.record_type``. NCO updates never wait for the FIFO. If the FIFO is
full when a record is pushed and no record leaves in that clock, the record is
dropped and ``dump_record_dropped_o`` is high for one clock. The host
interface counts it as a record of the dump ring, so the ring's sequence
numbers show the gap.

A dump that sends no NCO update (a stale dump, or a dump of a channel in
``TrackStopped``) takes only a few clocks, so a burst of them, for example
when every channel is disabled at once, would overrun the FIFO. Such a dump
therefore waits in its send step while the FIFO is full, and its record is
pushed in the clock after the FIFO has room. The wait is counted from the
clock in which the dump is popped from the queue (``active_read_o`` high),
which is clock 0. The record is pushed in clock 385 at the latest (the
400-clock budget less 15), and dropped as above if the FIFO is still full, so
``dump_record_dropped_o`` of a record that waited the whole time is high in
clock 386. The dumps behind it in the queue keep
their budget, so their NCO updates still meet their apply samples. The reset
status of a stale dump is staged when its record is pushed.

Records leave in the order the dumps were read, a soft-bit record right after
the dump record of the same dump. A dump record enters the FIFO at the clock
edge that raises ``nco_update_valid_o`` for the same dump, so it can be offered
in the same clock as the update.

Reset
-----

Reset empties the queue and the record FIFO, clears the valid flags, modes,
lock flags, staged and shown status and estimator flops of all channels, and
stops any dump in processing. No NCO update and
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
stalled dump ring with the drop pulses counted, 24 stale dumps against a dump
ring that takes a record in 5% of clocks (none dropped) and against a stalled
one (all but four dropped, each drop pulse in clock 386 from its dump's pop),
reset in mid-processing, and a
closed-loop run with a phase and frequency plant that pulls in with the FLL
and locks the PLL. The shown status of all 24 channels is compared with the
model four clocks after every DFE strobe.

A directed run on one channel feeds a 40 dB-Hz signal with 50 bps data and
its bit edge on epoch phase 7. It checks that bit sync finds that edge, that
soft-bit records follow, that the channel enters weak-signal mode below
``weak_enter_cn0`` and returns above ``weak_exit_cn0``, that a commit inside
a 20 ms bit gives two partial records, and that a reassignment in
weak-signal mode restarts in FLL pull-in without bit sync and with the reset
status. The C/N0 estimate is checked against the signal's C/N0 plus the
estimator's stated mean error, within three of its standard deviations, at
30, 45 and 55 dB-Hz with 1 ms dumps and at 20 and 30 dB-Hz with 20 ms dumps,
all without bit sync, at 50 dB-Hz with a static carrier phase error of
0.4 rad, and with ``cn0_average`` 3 after 16 dumps. The random banks draw
``lock_average`` and ``cn0_average`` over their whole ranges, and the
estimator sums and the stored prompt are compared with the model in the
state RAM.
