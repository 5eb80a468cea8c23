=======
bul_fft
=======

bul_fft is the 2,048-point FFT of the search engine. It is a radix-2\ :sup:`2`
single-path delay feedback (SDF) pipeline of eleven butterfly stages that takes
one complex sample per clock and gives one per clock. Frames can follow each
other with no gap, and each frame is a forward or an inverse transform as its
tag says. Samples are 16-bit complex numbers in block floating point: the value
of a sample is the sample times 2 to the power of the frame exponent, and the
FFT returns a new exponent with every output frame.

The pipeline runs on its own while a frame is inside it, so the last frame comes
out without any further input.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 18 6 16 60

   * - port
     - dir
     - type
     - meaning
   * - clk_i
     - in
     - logic
     - clock
   * - rst_ni
     - in
     - logic
     - asynchronous active-low reset
   * - in_valid_i
     - in
     - logic
     - input sample valid
   * - in_first_i
     - in
     - logic
     - first sample of a frame, only together with in_valid_i
   * - in_data_i
     - in
     - fft_cplx_t
     - input sample, 16-bit signed re and im
   * - in_tag_i
     - in
     - fft_tag_t
     - frame tag, sampled with the first sample only
   * - out_valid_o
     - out
     - logic
     - output sample valid
   * - out_first_o
     - out
     - logic
     - first output sample of a frame
   * - out_last_o
     - out
     - logic
     - last output sample of a frame
   * - out_index_o
     - out
     - logic [10:0]
     - frequency index (forward) or time index (inverse) of the output sample
   * - out_data_o
     - out
     - fft_cplx_t
     - output sample
   * - out_tag_o
     - out
     - fft_tag_t
     - the frame's tag with the output exponent, valid with out_valid_o
   * - busy_o
     - out
     - logic
     - a frame is inside the pipeline

The tag fields are used as follows.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - field
     - use
   * - inverse
     - 0 for the forward transform, 1 for the inverse transform
   * - mag_bits
     - m, the number of bits used by the largest component magnitude of the
       frame (0 to 15), which sets the scaling of the frame
   * - exponent
     - input exponent e\ :sub:`in`, 8-bit two's complement
   * - user
     - carried to out_tag_o unchanged

On out_tag_o, inverse, mag_bits and user are the input values, and exponent is
the output exponent e\ :sub:`in` + m - 3.

Input rules
===========

You must keep to these rules. Each is checked by an assertion in the RTL.

* A frame is exactly 2,048 samples on consecutive clocks. in_first_i is high
  with the first, and in_valid_i stays high for the 2,048 cycles that start
  there.
* in_valid_i is never high outside a frame, and in_first_i is never high inside
  one.
* Frames may follow each other with no gap or with a gap of any length.
* Every component v of a frame with m below 15 satisfies -2\ :sup:`m` <= v <=
  2\ :sup:`m`. With m = 15 any 16-bit value is allowed, -32768 included. A
  producer that sets m to the bit count of its largest magnitude (every
  \|v\| < 2\ :sup:`m`) meets this with a margin of one.
* e\ :sub:`in` + m - 3 lies in the range -128 to 127.

A frame that breaks a rule still keeps the pipeline in step. The FFT takes
the 2,048 cycles that start at an accepted in_first_i as the frame, so a sample
missing inside a frame (in_valid_i low) is taken as zero, an in_first_i inside
a frame is ignored, and in_valid_i outside a frame is ignored. Components
beyond the bound go through the arithmetic below with every saturation in
place, so nothing wraps, but the output then carries no accuracy promise.

Transform and scaling
=====================

For input samples x[n], n = 0 to 2,047 in arrival order, the forward frame
computes

   X[k] = sum over n of x[n] e\ :sup:`-j2πnk/2048`

and the inverse frame computes the conjugate-twiddle transform with no 1/N,

   x[n] = sum over k of X[k] e\ :sup:`+j2πnk/2048`.

Every output is the exact transform of the integer input scaled by
2\ :sup:`-(m-3)`, plus the rounding error given under Accuracy. The output
exponent makes up for the scaling, so the output value (sample times
2\ :sup:`exponent`) equals the transform of the input value. For an inverse
frame you get the sum without a division by 2,048. If you want the usual
inverse DFT, subtract 11 from the exponent.

The scaling is fixed per frame by m and planned for the worst input that the
bound allows. The input is first normalized so that its components are at most
2\ :sup:`13` in magnitude (a left shift by 13 - m, or a rounded right shift by 1
or 2 for m = 14 or 15). Each later stage receives its input halved, so each of
the eleven butterflies can at most double a complex magnitude of at most
√2·2\ :sup:`13` and never more. This keeps every stage's output below √2 ·
2\ :sup:`14` = 23,170.5 plus the accumulated rounding, whatever the phases of
the data, and the twiddle rotations cannot exceed 16 bits. Normalizing at the
input instead of shifting late keeps every stage near full scale, which gives
the best precision that a fixed, overflow-free plan can give.

Note that the plan is sized for coherent growth. A noise-like frame grows by
√2 per stage, not 2, so its output RMS is 2\ :sup:`-5.5` times the RMS of the
normalized input. A frame whose RMS is half its peak therefore comes out with
an RMS of about 181 LSB.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - quantity
     - value
   * - total right shift
     - m - 3 (from -3 for m = 0 to 12 for m = 15)
   * - output exponent
     - e\ :sub:`in` + m - 3, 8-bit two's complement
   * - largest component at any stage output
     - 23,190, for any input inside the bound
   * - all samples -32768 - j32768, m = 15
     - X[0] = -16384 - j16384 and every other output 0, no saturation

Output order and latency
========================

Output samples leave in bit-reversed order. The p-th output sample of a frame
(p = 0 to 2,047) carries index bitrev\ :sub:`11`\ (p) on out_index_o, which is
the frequency index k of a forward frame or the time index n of an inverse
frame. out_first_o is high with p = 0 and out_last_o with p = 2,047.

The latency is fixed. out_first_o is high exactly 2,111 cycles after the cycle
in which in_first_i is sampled high, and the output frame then takes 2,048
consecutive cycles. Output frames leave in input order with the same spacing
as the input frames, so back-to-back input gives back-to-back output. Every
output sample is presented with the tag of its own frame, also when the next
frame follows without a gap, so a user that keys its per-frame fields on the
user field of the tag (the search datapath's pass tag) gets each frame's own
fields.

busy_o is high from the cycle after in_first_i is sampled through the cycle in
which out_last_o is high. With back-to-back frames it stays high without a
break.

Bit-exact arithmetic
====================

This section defines every output bit. A reference model that follows it gives
the same outputs as the RTL. The testbench's reference model
(dv/tb/fft/fft_model.svh) is written from this section.

Notation
--------

All values are signed integers.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - operation
     - definition
   * - sat(v)
     - min(max(v, -32768), 32767)
   * - R\ :sub:`s`\ (v), s >= 1
     - floor((v + 2\ :sup:`s-1` - 1 + b) / 2\ :sup:`s`), where b = floor(v / 2\ :sup:`s`) mod 2.
       This is a division by 2\ :sup:`s` rounded to nearest with ties to
       even (convergent rounding).
   * - swap(re, im)
     - (im, re)
   * - bitrev\ :sub:`11`\ (p)
     - p with its 11 bits in reverse order
   * - bit\ :sub:`i`\ (n)
     - bit i of n, bit 0 the least significant

Twiddle table
-------------

The table holds 257 entries, i = 0 to 256:

   C[i] = round(32767 · cos(2πi/2048)),   S[i] = round(32767 · sin(2πi/2048))

rounded to nearest. No entry lies within 0.001 of a tie, so any
double-precision cos and sin give the same table. C[0] = 32767, S[0] = 0 and
C[256] = S[256] = 23170.

The pair (c, s) for an exponent e from 0 to 2,047 is built from the table by
symmetry. Let q = floor(e / 512) and r = e mod 512. If r <= 256, (c0, s0) =
(C[r], S[r]), else (c0, s0) = (S[512 - r], C[512 - r]). Then:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - q
     - c
     - s
   * - 0
     - c0
     - s0
   * - 1
     - -s0
     - c0
   * - 2
     - -c0
     - -s0
   * - 3
     - s0
     - -c0

(c, s) stands for 32767 · (cos θ, sin θ) with θ = 2πe/2048, and the twiddle
factor is W\ :sup:`e` = (c - js) / 32768. The table is generated by
dv/scripts/gen_fft_twiddle.py into rtl/acq/bul_fft_twiddle_rom.sv.

Frame computation
-----------------

Hold the frame in an array x[0..2047] of (re, im) pairs, in arrival order.

1. Swap. For an inverse frame, replace every x[n] by swap(x[n]).
2. Normalize. Let h = 13 - m. If h >= 0, replace every component v by
   sat(v · 2\ :sup:`h`). If h < 0, replace it by R\ :sub:`-h`\ (v).
3. For stage t = 1 to 11, with D = 2\ :sup:`11-t`:

   a. Butterfly. For every n with bit\ :sub:`11-t`\ (n) = 0, take a = x[n]
      and b = x[n + D] and set x[n] = sat(a + b) and x[n + D] = sat(a - b),
      component by component.
   b. If t is 1, 3, 5, 7 or 9 (trivial rotation): replace every component v by
      R\ :sub:`1`\ (v). Then, for every n with bit\ :sub:`11-t`\ (n) = 1 and
      bit\ :sub:`10-t`\ (n) = 1, replace (re, im) by (im, -re), which is a
      multiplication by -j.
   c. If t is 2, 4, 6, 8 or 10 (twiddle): let L = 4D and λ = log2(L). For
      every n, let k1 = bit\ :sub:`λ-1`\ (n), k2 = bit\ :sub:`λ-2`\ (n),
      n3 = n mod (L/4) and e = n3 · (k1 + 2·k2) · (2048 / L). With (c, s) from
      the twiddle table for e, replace (re, im) by

         (sat(R\ :sub:`16`\ (re·c + im·s)), sat(R\ :sub:`16`\ (im·c - re·s)))

      The products and sums are exact (they fit in 32 bits).
   d. After stage 11 nothing further is applied.

4. Output. Position p of the array is the p-th output sample, with index
   bitrev\ :sub:`11`\ (p). For an inverse frame, the output sample is
   swap(x[p]), otherwise x[p].

The operations of one step are independent of each other, so their order
inside a step does not matter. In steps 3b and 3c the halving before the next
butterfly is built in: R\ :sub:`1` for the trivial rotation, and R\ :sub:`16`
instead of R\ :sub:`15` for the twiddle. Inside the bound no sat() ever
changes a value, and R\ :sub:`1` keeps every component within ±16384, so the
negation in step 3b cannot overflow.

The inverse frame is the forward computation between two swaps. Because
swap(z) = j·conj(z), this equals the conjugate-twiddle transform exactly, and
the rounding is the same as in a forward frame.

The table below shows where each stage sits in the pipeline.

.. list-table::
   :header-rows: 1
   :widths: 10 12 22 28 28

   * - stage
     - delay D
     - delay line
     - after the butterfly
     - latency (cycles)
   * - 1
     - 1,024
     - bul_sram_2p 1024x32
     - -j and halving
     - 1,025 + 2
   * - 2
     - 512
     - bul_sram_2p 512x32
     - twiddle, W\ :sub:`2048`
     - 513 + 8
   * - 3
     - 256
     - bul_sram_2p 256x32
     - -j and halving
     - 257 + 2
   * - 4
     - 128
     - flops
     - twiddle, W\ :sub:`512`
     - 129 + 8
   * - 5
     - 64
     - flops
     - -j and halving
     - 65 + 2
   * - 6
     - 32
     - flops
     - twiddle, W\ :sub:`128`
     - 33 + 8
   * - 7
     - 16
     - flops
     - -j and halving
     - 17 + 2
   * - 8
     - 8
     - flops
     - twiddle, W\ :sub:`32`
     - 9 + 8
   * - 9
     - 4
     - flops
     - -j and halving
     - 5 + 2
   * - 10
     - 2
     - flops
     - twiddle, W\ :sub:`8`
     - 3 + 8
   * - 11
     - 1
     - flops
     - none
     - 2

The input register and the normalization add 2 cycles and the output register
1, for 2,111 in all. The delay lines held in flops total 255 words of 32 bits
(8,160 flops).

Accuracy
========

Let Y be the exact transform of the integer input (computed in floating point)
times 2\ :sup:`-(m-3)`. The error of an output component is its difference
from the same component of Y.

Every rounding R\ :sub:`1` or R\ :sub:`16` changes a component by at most 0.5,
so a complex error of at most 0.71 enters the frame at the input of a stage.
The remaining butterflies double it and the remaining halvings undo all but one
doubling, so it reaches the output at most 1.41 in magnitude. Ten roundings
(eleven for m = 14 or 15) give at most 15.6. The quantized table has
\|W\ :sup:`e` - e\ :sup:`-j2πe/2048`\| <= 5.0 · 10\ :sup:`-5`, which on a
sample of at most 23,190 is an error of 0.58 after the halving and 1.16 at the
output, 5.8 for the five twiddle stages. The error of any output component is
therefore at most 22 LSB (21.4 rounded up), which is 6.7 · 10\ :sup:`-4` of
the 16-bit full scale.

The errors are in practice much smaller. A rounding error that enters before
stage t reaches the output with its variance multiplied by 2\ :sup:`t-10`, so
the last stages dominate and the expected RMS error is about 0.66 LSB per
component. The testbench holds every frame to the bounds below.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - figure
     - bound
     - measured by the fft test (make test)
   * - largest output component error
     - 22 LSB
     - 2.74 LSB
   * - largest RMS error of a frame
     - 1.0 LSB
     - 0.674 LSB
   * - largest component at a stage output
     - 23,190
     - 21,406

Reset
=====

rst_ni clears all control state at once. The frames inside the pipeline are
dropped and give no output, out_valid_o and busy_o go low, and input samples
are ignored while rst_ni is low. A new frame can start on the first clock edge
after rst_ni rises. The delay lines and data registers are not reset, and
their contents never reach a valid output.

Implementation notes
====================

Each stage keeps its delay line as a FIFO that advances on every cycle,
whether or not a sample arrives. A gap between frames therefore passes through
the pipeline as a gap, and the stage timing is taken from a frame-start pulse
that each stage delays by its own latency. The delay lines of 1,024, 512 and
256 words are two-port SRAMs addressed by free-running pointers and read two
cycles ahead, because the macro output is registered before the butterfly. The
macros are enabled only while busy_o is high (one cycle later, from a local
register). The delay lines of 128 words and below are shift registers without
an enable, which saves a multiplexer and a large enable net on each of their
8,160 flops. When no frame is inside, the input register feeds zeros, so the
shift registers stop toggling a few hundred cycles after the last frame
leaves.

The input register takes the 2,048 cycles from an accepted first sample as
the frame and pushes the frame's tag, with its output exponent, into a
four-entry queue. Up to three frames can be inside the pipeline at once. The
output register reads the tag of the frame at the head of the queue, swaps the
components back for an inverse frame and pops the tag with the last sample.

The butterfly is a single 17-bit add or subtract with saturation, so the
halving of a stage's input is done in the unit before it, outside the SDF
feedback. A twiddle unit computes the exponent from the output position of its
stage, looks up the folded table, and then multiplies in four register stages.
Each 16 x 16 product is split by the high (signed) and low (unsigned) byte of
the twiddle, so the first stage forms eight 16 x 8 products, the second adds
the products of equal weight, the third joins the two weights in a 32-bit sum,
and the fourth rounds and saturates. The split shortens the multiplier stage to
fit the clock period at the slow corner, and it changes no result, because
every sum is exact.

About 4,600 flops hold the control, the pipeline registers and the tag queue,
next to the 8,160 of the short delay lines. The five twiddle units use eight
16 x 8 multipliers each.

Verification
============

The fft unit test (make test) drives 47 frames from the NumPy script
dv/scripts/fft_reference.py: impulses, tones, the all -32768 - j32768 frame,
full-scale random and square-wave frames that reach the largest growth, 2-bit
and summed 2-bit samples, random frames for every m, an all-zero frame, and
components at exactly ±2\ :sup:`m`. Forward and inverse frames alternate, first
back to back and then with gaps from 1 to 5,000 cycles. A reset is applied in
the middle of an input frame while an earlier frame is leaving, and again
while a frame is in flight with no input, and each is followed by a frame that
starts on the first clock edge after the reset.

Every output sample is compared bit for bit with the reference model of this
document, and with the floating-point transform against the bounds under
Accuracy. The test also checks the latency, the output order, out_first_o and
out_last_o, every tag field, busy_o on every cycle, that the model never
saturates and that no output exceeds 23,190.
