Digital front end (bul_dfe)
===========================

The DFE turns the real low-IF front-end stream (16.368 MS/s, 2 or 3 bits) into
the complex 4-bit stream at 8.184 MS/s that the correlator lanes, the time base
and the acquisition resampler share. A front-end sample is decoded and passes
the pulse blanker, which replaces the samples of a pulse by zero. The AGC
counts the input codes and steers the front-end gain. The IF NCO mixes the
sample to baseband, and an 11-tap half-band filter decimates by 2. Two
adaptive notch filters in cascade then remove up to two narrowband
interferers, and the result is requantized to 4-bit I and Q.

With the blanker, the AGC and both notches disabled, the output is the same,
bit for bit and clock for clock, as that of the plain mixer and filter path.
Everything in this document is bit-exact unless it is marked as a calculated
figure.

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
   * - ``cfg_i``
     - in
     - ``dfe_cfg_t``
     - DFE configuration, direct registers
   * - ``notch_pending_i``
     - in
     - ``notch_cfg_t [1:0]``
     - Pending notch bank, index = notch
   * - ``notch_pending_valid_i``
     - in
     - logic
     - The pending notch bank waits to be applied
   * - ``notch_pending_generation_i``
     - in
     - logic [15:0]
     - Generation of the pending notch bank
   * - ``notch_apply_o``
     - out
     - logic
     - One-clock pulse, the pending bank was made active
   * - ``notch_apply_generation_o``
     - out
     - logic [15:0]
     - Generation that was applied, valid with ``notch_apply_o``
   * - ``status_o``
     - out
     - ``dfe_status_t``
     - Gain, histograms, blanked count, notch status, active generation
   * - ``fe_valid_i``
     - in
     - logic
     - Front-end sample strobe, at most one clock in six
   * - ``fe_sample_i``
     - in
     - logic [2:0]
     - ``{sign, mag1, mag0}``
   * - ``fe_gain_o``
     - out
     - logic [5:0]
     - Gain code to the RF front end, a higher code raises the signal
   * - ``dfe_valid_o``
     - out
     - logic
     - DFE sample strobe, one clock in twelve
   * - ``dfe_sample_o``
     - out
     - ``dfe_sample_t``
     - 4-bit signed I and Q

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``three_bit``
     - 1 selects 3-bit input, 0 selects 2-bit input
   * - ``if_freq``
     - NCO phase advance per front-end sample, in units of 2^-32 cycle
   * - ``requant_shift``
     - Right shift of the 4-bit requantizer, 0 to 15
   * - ``manual_gain``
     - Gain code while the AGC is disabled
   * - ``agc_enable``
     - 1 lets the AGC drive the gain code
   * - ``agc_hold``
     - 1 freezes the gain code while the histograms keep running
   * - ``agc_window``
     - Counted front-end samples per histogram window (0 acts as 1)
   * - ``agc_target``
     - Target share of the largest magnitude code, Q0.16
   * - ``agc_gain_min``, ``agc_gain_max``
     - Limits of the AGC gain code
   * - ``agc_step``
     - Largest change of the gain code per window
   * - ``blanker_enable``
     - 1 enables pulse detection and blanking
   * - ``blanker_threshold``
     - Largest-magnitude samples in the window that declare a pulse (0 never
       declares one)
   * - ``blanker_window``
     - Detection window in front-end samples, 1 to 64 (0 acts as 1, larger
       values as 64)
   * - ``blanker_hold``
     - Front-end samples blanked after the last pulse detection

The notch bank holds one ``notch_cfg_t`` per notch.

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``enable``
     - 1 runs the notch, 0 passes samples through and clears its state
   * - ``adapt``
     - 1 finds and follows an interferer, 0 holds the frequency ``freq``
   * - ``bandwidth_log2``
     - b, pole radius 1 - 2^-b, 0 to 12 (larger values act as 12)
   * - ``rate_log2``
     - R, adaptation step 2^-R
   * - ``freq``
     - Initial or held frequency, signed phase advance per DFE sample in
       units of 2^-32 cycle (1.905 mHz)

``three_bit`` and ``if_freq`` are used as they are in the clock of the
front-end strobe, and ``requant_shift`` as it is 9 clocks after the strobe of
front-end sample 2n + 1. The blanker fields and ``agc_window`` are read ahead
of the sample, in the clocks between it and the previous sample. The other
AGC fields pass one register and are used by the gain update. You should change these fields only while the output is not in
use, because a sample in flight can see old and new values. The notch fields
change only through the notch bank, which is applied between two DFE samples.

Arithmetic
----------

Front-end samples are numbered k = 0, 1, 2, ... and DFE samples n = 0, 1,
2, ... in order of arrival after reset. In the equations below, rnd(v, s) is
rounding to nearest with halves away from zero, computed as
``(v + 2^(s-1) - (v < 0 ? 1 : 0)) >>> s`` for s >= 1 (``>>>`` is the
arithmetic shift), and rnd(v, 0) = v. sat(v, m) limits v to the range -m to
+m. Complex values are pairs (i, q) and every operation on them is carried
out on each component as written.

Input decoding
~~~~~~~~~~~~~~

The sample value x[k] is a 4-bit signed integer, and the magnitude code
m[k] selects the AGC bin and the large flag.

.. list-table::
   :header-rows: 1

   * - Mode
     - x[k]
     - Values
     - Bin c[k]
     - Large L[k]
   * - 3-bit
     - (2 * {mag1, mag0} + 1) * (sign ? -1 : +1)
     - ±1, ±3, ±5, ±7
     - {sign, mag1, mag0}
     - {mag1, mag0} = 3
   * - 2-bit
     - (2 * mag1 + 1) * (sign ? -1 : +1)
     - ±1, ±3
     - {sign, mag1, mag1}
     - mag1 = 1

In 2-bit mode a sample of ±1 goes to bin 0 or 4 and a sample of ±3 to bin 3
or 7, so in both modes bins 3 and 7 hold the largest magnitude. Bins 1, 2, 5
and 6 stay zero in 2-bit mode. ``fe_sample_i[0]`` has no effect in 2-bit mode.

Pulse blanker
~~~~~~~~~~~~~

The blanker counts large samples in a sliding window that ends with the
current sample. With W = ``blanker_window`` limited to 1 to 64,

* N[k] = L[k] + L[k-1] + ... + L[k-W+1], with L[j] = 0 for j < 0
* d[k] = ``blanker_enable`` and ``blanker_threshold`` != 0 and
  N[k] >= ``blanker_threshold``

d[k] declares a pulse at sample k. The large flags are collected from every
sample, whether blanked or not and whether the blanker is enabled or not.
A hold counter h, zero after reset, stretches the blanking:

* B[k] = ``blanker_enable`` and (d[k] or h[k] > 0)
* h[k+1] = 0 if the blanker is disabled, ``blanker_hold`` if d[k], h[k] - 1
  if h[k] > 0, and 0 otherwise

Sample k is blanked when B[k] is set. A pulse is therefore blanked from the
sample on which the window first holds ``blanker_threshold`` large samples
until ``blanker_hold`` samples after the last sample that still satisfies the
count. The first ``blanker_threshold`` - 1 large samples of a pulse pass,
because the blanker adds no delay to the signal path.

A blanked sample enters the mixer with the value zero in place of x[k]. The
mixer then gives zero for both I and Q, and the zero takes its place in the
half-band delay line like any other sample. The NCO phase advances as usual.
Every consumer of the DFE output (the correlator lanes, the acquisition
resampler and so the capture buffer) sees the filtered stream with these
zeros in it.

``blanked_count`` counts the blanked front-end samples, wrapping at 2^32.

AGC
~~~

The AGC counts the bin of every front-end sample, blanked or not. A window
holds ``agc_window`` samples. The window counter f, zero after reset, counts
the samples of the running window. For each sample k:

* The bin c[k] of the running histogram is incremented.
* If f + 1 >= ``agc_window``, the window completes. The running histogram
  with sample k in it is copied to ``histogram``, the running histogram and f
  are cleared, ``window_count`` is incremented (wrapping at 2^16), and the
  gain update below runs with N = f + 1.
* Otherwise f is incremented.

At completion the gain update compares the count of largest-magnitude
samples with the target:

* C = ``histogram[3]`` + ``histogram[7]`` of the completed window
* T = ``agc_target`` * N and M = C * 2^16 (both exact)
* D = abs(M - T)
* s = 0 if D <= floor(T / 8), min(1, ``agc_step``) if D <= floor(T / 2),
  and ``agc_step`` otherwise
* gain' = gain - s if M > T, else gain + s
* gain = min(max(gain', ``agc_gain_min``), ``agc_gain_max``)

The arithmetic is exact, so gain' can lie outside 0 to 63 before the limits are
applied. If ``agc_gain_min`` exceeds ``agc_gain_max``, the result is
``agc_gain_max``. A higher gain code raises the signal, so a share of large
samples above the target lowers the code. The band of ±1/8 of the target
around it gives no change, and the loop moves by one code until the error
exceeds half the target.

A step of ``agc_step`` codes must not carry the share from beyond one edge of
the half-target band to beyond the other, or the loop hunts between two coarse
steps. With a front end of 1 dB per code, the band is about ±2.8 dB wide for a
2-bit input and ±1.3 dB for a 3-bit input at the usual targets, so
``agc_step`` should be at most 4 for a 2-bit input and 2 for a 3-bit input.

The update runs only when ``agc_enable`` is 1 and ``agc_hold`` is 0. While
``agc_enable`` is 0, gain follows ``manual_gain`` one clock later, so an
enabled AGC starts from the manual gain. ``fe_gain_o`` and ``status_o.gain``
are the gain register, which is zero after reset.

The histograms count blanked samples so that a window always completes after
``agc_window`` samples and the blanker can never hold the gain. An input so
strong that the blanker declares a pulse on nearly every sample shows a share
of large samples near one, and the AGC lowers the gain until the share
returns to the target and the blanker releases. The price is that pulses
count as large samples. A pulse duty cycle d raises the share by about d
times the share of small samples, so with a 2-bit input at the 0x5555 target
the AGC settles a calculated 0.7 dB lower at d = 5 %.

The histograms run whatever the AGC setting. With an input of noise at RMS
sigma, the share of the largest magnitude is 2 Q(t / sigma), where t is the
largest decision threshold of the converter, so a target of 0.33 (``agc_target``
= 0x5555) puts t near sigma for a 2-bit input.

IF mixing
~~~~~~~~~

The NCO phase is a 32-bit accumulator that is zero after reset. Sample k uses
phase[k], and then the accumulator advances by ``if_freq`` modulo 2^32, so
phase[k] = k * if_freq mod 2^32 for a constant frequency. The table index is
a[k] = phase[k][31:26], and the table holds 64 signed 8-bit pairs

* C[a] = round(127 * cos(2 * pi * (2a + 1) / 128))
* S[a] = round(127 * sin(2 * pi * (2a + 1) / 128))

for a = 0 to 63. The half-step offset keeps the table free of exact zeros
and ties (no value is within 0.07 of a half). The file
``rtl/dfe/bul_dfe_nco_table.sv`` holds the table and is generated by
``dv/scripts/gen_dfe_nco_table.py``. With v[k] = 0 for a blanked sample and
v[k] = x[k] otherwise, the mixer multiplies by exp(-j phase):

* mi[k] = v[k] * C[a[k]]
* mq[k] = -v[k] * S[a[k]]

Both are 11-bit signed values with magnitude at most 889.

Half-band decimation
~~~~~~~~~~~~~~~~~~~~

The filter has the taps h = [3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3] / 512.
The tap sum is 512, so the DC gain is exactly one. The response is -0.005 dB
at 0.0625 fs (1.023 MHz) and below -65 dB from 0.4375 fs to 0.5 fs, where the
image of the mixer and the alias of the decimation fall.

DFE sample n is computed when front-end sample k = 2n + 1 arrives, from the
eleven front-end samples k - 10 to k. Mixed samples with an index below zero
are taken as zero.

* yi[n] = sum over j = 0 to 10 of h512[j] * mi[2n + 1 - j]
* fi[n] = rnd(yi[n], 9)

with h512 the integer taps above (and the same for Q). The full sum yi fits in
21 bits signed (at most 544,068 in magnitude) and fi fits in 12 bits signed
(at most 1,063). The filter centre tap falls on front-end sample 2n - 4.

Notch filters
~~~~~~~~~~~~~

Each notch is a complex first-order adaptive notch with its zero on the unit
circle at the tracked frequency w and its pole at radius r = 1 - 2^-b on the
same angle:

H(z) = (1 - p z^-1) / (1 - r p z^-1), p = exp(j 2 pi w / 2^32)

It is computed in the form y[n] = x[n] + p e[n-1] with e[n] = r y[n] - x[n],
which needs one complex product per sample. x - y = -p e[n-1] is the output
of the complementary resonator at w, so g[n] = p e[n-1] is the narrowband
component that the notch removes. Notch 0 takes x0[n] = f[n] = (fi[n], fq[n])
and notch 1 takes the output of notch 0. The stream between the stages is
12-bit signed per component.

For notch i, b = min(``bandwidth_log2``, 12), R = ``rate_log2`` and
B_n is the notch's configuration in the bank that is active for DFE sample n
(see Notch bank). The state is e[n] (13-bit), g[n] (14-bit), the frequency w
(32-bit), the power sums A (38-bit) and P (34-bit), the flag E (engaged), the
flag S (slewing) and the fields ``enable`` and ``freq`` of the bank seen by
the previous frequency update. All of it is zero after reset.

For every DFE sample n, with input x[n]:

1. If B_n.enable is 0: out[n] = x[n], e[n] = 0, G[n] = 0, A[n+1] = 0,
   P[n+1] = 0 and E[n+1] = 0. Steps 2 to 5 are skipped.
2. Output:

   * y[n] = sat(x[n] + g[n], 2047)
   * out[n] = y[n] if E[n], else x[n]
   * e[n] = y[n] - rnd(y[n], b) - x[n]

3. Gradient: G[n] = c_i[n] * g_q[n] - c_q[n] * g_i[n] (26-bit), and
   D[n] = rnd(G[n], R) if B_n.adapt, else 0. Both notches use the output of
   the cascade, c[n] = out[n] of notch 1, so step 3 of notch 0 follows step 2
   of notch 1.
4. Power:

   * A[n+1] = A[n] - floor(A[n] / 2^10) + g_i[n]^2 + g_q[n]^2
   * P[n+1] = P[n] - floor(P[n] / 2^10) + x_i[n]^2 + x_q[n]^2

5. Detector: if E[n] is set, E[n+1] = (16 A[n+1] >= P[n+1]), else
   E[n+1] = (8 A[n+1] > P[n+1]).
6. Next product: g[n+1] = (rnd(p_i[n+1] e_i[n] - p_q[n+1] e_q[n], 16),
   rnd(p_i[n+1] e_q[n] + p_q[n+1] e_i[n], 16)), where p[n+1] = cis(w[n+1])
   is the complex exponential below.

If step 1 applies, D[n] is 0. g[n+1] is still formed by step 6 and is zero
because e[n] is zero.

The frequency used for sample n + 2 is formed from the bank active for sample
n + 1, B = B_{n+1}, with F = B.freq and b and R taken from B:

* If B.enable is 0, or the previous update saw ``enable`` = 0, then
  w[n+2] = F and S is cleared. This loads the initial frequency when a notch
  is switched on.
* Otherwise, if S is set, or F differs from the ``freq`` seen by the
  previous update, or B.adapt is 0, the notch slews towards F. With
  d = (F - w[n+1]) mod 2^32 read as signed, w[n+2] = F and S is cleared if
  abs(d) <= 2^14. Otherwise w[n+2] = w[n+1] + 2^14 * sign(d) and S is set.
* Otherwise, if E[n+1] is set, w[n+2] = w[n+1] + D[n] (tracking). If it is
  clear, w[n+2] = w[n+1] + 2^(26 - 2b) (sweep).

Additions to w wrap modulo 2^32. The update then records B.enable and F as
the fields seen, and p[n+2] = cis(w[n+2]). The update runs after every DFE
sample, also when no further sample follows. w[0] = w[1] = 0 and p[0] = p[1]
= (0, 0), which has no effect because the bank of DFE sample 0 is the reset
bank, with the notch disabled.

The gradient is that of abs(c)^2 with respect to w, with the recursion and the
other notch taken as fixed, so a tone at w0 pulls w towards w0 from either
side. G[n] is Im(conj(c[n]) g[n]), and Im(conj(g) g) is zero, so apart from
saturation G[n] of notch 0 is Im(conj(x[n] + g1[n]) g[n]), with g1 the
component that notch 1 removes while it is engaged, and G[n] of notch 1 is
Im(conj(x[n]) g[n]). Far from the tone the pull falls as 2^-b / (w - w0), so a
notch that has not found an interferer sweeps upward through the band at
2^(26 - 2b) per DFE sample. The resonator then spends about 20 of its time
constants (2^b samples) within one notch bandwidth of any frequency, long
enough for the detector to see an interferer. The sweep covers the whole band
in 32 ms at b = 6 and in 0.5 s at b = 8. You can shorten the search by giving
``freq`` near the interferer. When the resonator meets an interferer, the
detector engages and the gradient takes over.

Both notches steer on the cascade output, and not on their own output,
because a second tone biases a notch that sees it. A notch at a tone of power
J0 that also sees a tone of power J1 at a distance d (radians per DFE sample)
settles where the two pulls balance, about (J1 / J0) 2^-2b / d from its tone.
For two equal tones 270 kHz apart this is a calculated 1.56 kHz at b = 6 and
96 Hz at b = 8. In the cascade output the second tone is removed by the
other notch, and the calculated offset falls to 3 Hz with the other notch
290 Hz from its tone and 12 Hz with it 1 kHz away. Notch 1 sees the tone of
notch 0 only as far as notch 0 leaves it in any case, so for notch 1 the
cascade output differs from its own output only where y saturates.

The detector engages the notch when the narrowband power A exceeds 1/8 of
the input power P and releases it below 1/16. White noise alone gives a ratio
of about 2^-(b+1), so b should be at least 4. While the notch is not engaged
its output is its input, bit for bit, and it costs nothing. An engaged notch
removes the signal power within its bandwidth (about 2^-b fs / pi), which is
a calculated loss of about 0.3 dB of C/N0 for a notch on the carrier of a C/A
signal at b = 6 and 0.08 dB at b = 8, and less away from the carrier.

Engaging and releasing switch the output between x and y at once. The
interferer appears or disappears in the output in that sample, and a wideband
signal sees its gain change by the notch loss above. Away from the notch, the
response to a single tone at an offset d (in radians per sample) changes by
about 2^-b / (2 sin(d / 2)), which is 0.2 dB and 1.3 degrees at b = 6 and
930 kHz.

Complex exponential
~~~~~~~~~~~~~~~~~~~

p = cis(w) is computed by a 16-iteration CORDIC in rotation mode on the top 24
bits of w, t = w[31:8], in units of 2^-24 cycle:

* Quadrant: u = (t[23:22] + t[21]) mod 4 and z0 = t[21:0] read as a 22-bit
  signed value, so t = u * 2^22 + z0 with z0 from -2^21 to 2^21 - 1.
* Start: x0 = 636,751 (2^20 divided by the CORDIC gain of 16 iterations,
  1.6467603, rounded) and y0 = 0.
* For i = 0 to 15: if z_i >= 0, x_{i+1} = x_i - (y_i >>> i),
  y_{i+1} = y_i + (x_i >>> i), z_{i+1} = z_i - a_i. Otherwise
  x_{i+1} = x_i + (y_i >>> i), y_{i+1} = y_i - (x_i >>> i),
  z_{i+1} = z_i + a_i.
* Rounding: c = rnd(x_16, 4) and s = rnd(y_16, 4).
* Rotation by u quarter turns: p = (c, s) for u = 0, (-s, c) for u = 1,
  (-c, -s) for u = 2 and (s, -c) for u = 3.

The constants a_i = round(2^24 atan(2^-i) / (2 pi)) are 2,097,152,
1,238,021, 654,136, 332,050, 166,669, 83,416, 41,718, 20,860, 10,430, 5,215,
2,608, 1,304, 652, 326, 163 and 81 for i = 0 to 15. x and y are 22-bit and z
is 24-bit signed, and no value overflows. p has 18-bit signed components
with unit 2^16, so abs(p) = 1 within about 2^-16. The zero lands within
about 1.5 x 10^-5 rad of the nearest CORDIC angle, which bounds the notch
depth at about 60 dB for b = 6 and 36 dB for b = 10.

Notch bank
~~~~~~~~~~

The bank is applied between two DFE samples. Clock j of DFE sample n is the
clock j clocks after the one in which ``fe_valid_i`` carries front-end sample
2n + 1. In clock 12 of DFE sample n, the DFE reads
``notch_pending_valid_i``. If it is high, ``notch_pending_i`` becomes the
bank B_{n+1} and its generation becomes ``status_o.notch_generation``, and
``notch_apply_o`` is high in clock 13 with ``notch_apply_generation_o`` equal
to ``notch_pending_generation_i`` as read in clock 12. Otherwise
B_{n+1} = B_n. B_0 is the reset bank, all fields zero, generation zero. With
the regular strobe, clock 12 of DFE sample n is clock 0 of DFE sample n + 1,
the clock in which ``fe_valid_i`` carries front-end sample 2n + 3. The read
follows every DFE sample, also when no further sample follows.

The host clears its pending bank when it sees ``notch_apply_o`` and the
generation is unchanged. A commit that reaches the pending bank in the clock
of the read or later is not read, so it applies at the next DFE sample. As
the pending bank is read once per DFE sample, the apply comes within 12
clocks of the commit.

A retune keeps the filter state. A change of ``bandwidth_log2`` or
``rate_log2`` moves only the coefficients. A new ``freq`` moves w towards it
by at most 2^14 per DFE sample (31.2 Hz, or 255.8 kHz per ms), so the zero
and the pole never jump. Notch 0 and notch 1 apply the same bank on the same
DFE sample. Switching a notch on loads ``freq`` at once, which is safe
because a notch starts with zero state and is not engaged until the
detector fires. Switching a notch off passes the input from the next DFE
sample. Rewriting the same ``freq`` while the notch follows an interferer does
not retune it.

Requantization
~~~~~~~~~~~~~~

With s = ``requant_shift`` and out1[n] the output of notch 1, the output is

* dfe_i[n] = clamp(rnd(out1_i[n], s), -7, +7)

and the same for Q. Saturation is symmetric, so the value -8 never appears.
A shift of 0 only saturates.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - First clock with the new value
   * - ``gain``
     - AGC gain register
     - Clock 7 of the front-end sample that completes the window. While
       ``agc_enable`` is 0, every clock shows the ``manual_gain`` of the
       clock before.
   * - ``window_count``
     - Completed AGC windows, wraps at 2^16
     - Clock 2 of the completing front-end sample
   * - ``histogram[c]``
     - Count of bin c in the last completed window
     - Clock 2 of the completing front-end sample
   * - ``blanked_count``
     - Blanked front-end samples, wraps at 2^32
     - Clock 2 of the blanked front-end sample
   * - ``notch[i].freq``
     - w[n+2] of notch i
     - Clock 14 + i of DFE sample n
   * - ``notch[i].power``
     - floor(A[n+1] / 2^10) of notch i, the mean of abs(g)^2 over about
       1,024 DFE samples
     - Clock 12 + i of DFE sample n
   * - ``notch_generation``
     - Generation of B_{n+1}
     - Clock 13 of DFE sample n, when the bank is applied

The clock of a front-end sample counts from the clock in which
``fe_valid_i`` carries it. The clocks of DFE sample n count from the clock
in which ``fe_valid_i`` carries front-end sample 2n + 1. ``status_o`` is
driven straight from the registers, with no further stage, so each field
shows its new value from the clock in the table until its next update.
``fe_gain_o`` changes in the same clock as ``gain``.

Timing
------

DFE sample n appears on ``dfe_sample_o`` with ``dfe_valid_o`` high for one
clock exactly 11 clocks after the clock in which ``fe_valid_i`` carried
front-end sample 2n + 1. The main path stages are listed below, and the
clock of the front-end strobe is 0.

.. list-table::
   :header-rows: 1

   * - Clock
     - Stage
   * - 1
     - decoded sample, large flag, bin and NCO table index registered
   * - 2
     - blanked sample, histograms and blanked count registered
   * - 3
     - cosine and sine looked up
   * - 4
     - mixed sample enters the filter delay line
   * - 5 to 8
     - half-band sum and rounding (odd k only)
   * - 9
     - notch 0 output
   * - 10
     - notch 1 output
   * - 11
     - requantized output registered

The side paths use the clocks between samples. The blanker forms the window
count of the previous W - 1 samples in clocks 2 and 3 and compares it with
the threshold in clock 4, so that only the new flag selects the result in
clock 1 of the next sample. The AGC decides in the same way whether the next
sample completes the window, and clears the running histogram in
clock 2. The gain update takes clocks 2 to 6 after a completed window.

Each notch has 12 clocks per DFE sample. Counting from its output clock (9 for
notch 0, 10 for notch 1) as its clock 0, it forms rnd(y, b) and the squares in
clock 0, e, the power sums and the gradient products in clock 1, the gradient
and A and P in clock 2, D and E in clock 3 and w in clock 4. The gradient
products read c in clock 1, which is the output clock of notch 1 for notch 0,
and notch 1 holds c until its next sample.

The CORDIC starts in clock 5. Its first three micro-rotations leave one of
four constant vectors and take one clock, and each of the next thirteen stages
takes one micro-rotation, with the sign of its residual angle registered for
the next stage. It rounds and rotates in clock 19, which is clock 7 of the
next DFE sample. In every DFE sample the products of step 6 take clock 8 and
g[n+1] is registered in clock 10, in time for the next output in clock 12, and
e[n] is held from clock 2 for them. This gives the one-sample delay between
the gradient D[n] and the frequency w[n+2] that it moves. The bank is read in
clock 3 of notch 0, and notch 1 takes its copy one clock later, so both see
the new bank from their clock 4.

The front-end strobe must come at most once in six clocks, because the
blanker count, the AGC and the notch loop use the clocks between samples.
``dfe_sample_o`` holds its value between strobes.

Measured results
----------------

The figures below come from ``make test-dfe``, whose front-end model has
Gaussian noise, tones at the IF and pulses, a gain of 1 dB per gain code and
the converter thresholds of the input decoding above. Every DFE output and
every status field in every clock matched the reference model of this
document in the same run.

.. list-table::
   :header-rows: 1

   * - Case
     - Measured
   * - Interferer 11 dB above the noise at -620 kHz, notch 0 at
       ``bandwidth_log2`` = 5 and ``rate_log2`` = 2, found by the sweep
     - Found 0.09 kHz from the tone, suppressed by 69.9 dB
   * - Two interferers at +310 kHz and -880 kHz, one notch each at
       ``bandwidth_log2`` = 6
     - Followed within 0.15 kHz and 0.07 kHz
   * - Two equal interferers at -178.48 kHz and +91.52 kHz, one notch each
       at ``bandwidth_log2`` = 6, started 15 kHz below them
     - Notch 0 at a mean of 12 Hz from its tone over eight reads (largest
       68 Hz), notch 1 at 13 Hz
   * - Noise only, 80,000 samples of 2-bit input, both notches enabled
     - No sample with a notch engaged
   * - Retune of an engaged notch (narrowed, then moved 40 kHz), test tone
       930 kHz away
     - Largest change between 256-sample blocks 0.49 degrees and 0.026 dB,
       slew 2^14 per sample, notch engaged throughout
   * - AGC from -10 to +9 dB (2-bit) and -12 to +10 dB (3-bit) around the
       target level
     - Gain within 1 code of the level, share of large samples 0.86 to 1.07
       of the target
   * - Input 20 dB above the target level with the blanker at 6 in 8
       (hold 16), AGC started 20 codes too high, 2-bit and 3-bit
     - First window 99.8 % and 99.7 % blanked, gain then within 0 and 1
       code of the level, 11.9 % and 0 % blanked at the end
   * - Pulses of 40 samples every 997 samples, four blanker settings
     - Every pulse sample from the threshold-th on blanked, none blanked
       more than the window and hold after a pulse

Reset
-----

Reset clears the NCO phase, the filter delay line, the decimation phase (the
next front-end sample is k = 0), the blanker window and hold counter, the AGC
histograms, counters and gain, the notch state and bank, and every pipeline
stage. ``dfe_valid_o`` and ``notch_apply_o`` are low, ``dfe_sample_o`` is
zero, ``fe_gain_o`` is zero and ``status_o`` is zero during reset.
