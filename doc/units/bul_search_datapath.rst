===================
bul_search_datapath
===================

bul_search_datapath holds every piece of the FFT search except the FFT itself
and the non-coherent accumulator. It reads K ms of 2-bit samples from the
capture buffer, sums them coherently into 2,048-sample blocks for two fine
frequencies at once, and feeds the FFT with forward frames of those blocks,
forward frames of the C/A replica, and inverse frames of the rotated
conjugate product. The power of every inverse output sample leaves for the
accumulator on the scale that the operation names, which the scheduler sets
per pass so that the noise of one frame's cell is 32 units whatever the
coherent length.

The unit has two engines that run concurrently. The read engine executes Sum
operations through two summing units, one per capture-buffer read port. The
frame engine executes Code, Forward, Inverse, Replica and Leak operations, one
FFT frame each,
and starts a frame in the clock after the previous frame's last input sample
whenever its next operation is ready, so frames reach the FFT back to back.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 6 20 52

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
   * - abort_i
     - in
     - logic
     - drop all work (see Abort)
   * - op_valid_i, op_ready_o
     - in, out
     - logic
     - operation handshake
   * - op_i
     - in
     - dp_op_t
     - operation
   * - done_valid_o
     - out
     - logic
     - one pulse per completed operation
   * - done_o
     - out
     - dp_done_t
     - kind and banks of the completed operation
   * - idle_o
     - out
     - logic
     - no operation queued or running
   * - read_req_valid_o, read_req_ready_i
     - out, in
     - logic [1:0]
     - capture-buffer read request, one per port
   * - read_req_region_o, read_req_offset_o, read_req_length_o
     - out
     - [1:0] of region, sample offset, length
     - request fields
   * - read_valid_i, read_ready_o, read_sample_i, read_last_i
     - in, out, in, in
     - logic [1:0], acq_sample_t [1:0]
     - sample streams
   * - fft_in_valid_o, fft_in_first_o, fft_in_data_o, fft_in_tag_o
     - out
     - logic, fft_cplx_t, fft_tag_t
     - FFT input
   * - fft_out_valid_i, fft_out_first_i, fft_out_last_i, fft_out_index_i,
       fft_out_data_i, fft_out_tag_i
     - in
     - logic, logic [10:0], fft_cplx_t, fft_tag_t
     - FFT output
   * - leak_power_o
     - out
     - logic [23:0]
     - leakage power, valid with the done pulse of a Leak
   * - nca_valid_o, nca_sample_o
     - out
     - logic, nca_sample_t
     - power samples to the accumulator, no backpressure

Operations
==========

An operation is accepted when op_valid_i and op_ready_o are both high.
op_ready_o is high when the queue of the engine that op_i.kind addresses has
room: the read engine queue holds two Sum operations and the frame engine
queue holds four frame operations. op_ready_o therefore depends on op_i.kind.
Every accepted operation that is not aborted gives exactly one done_valid_o
pulse, with done_o.kind and the bank fields copied from the operation (for a
Sum, spectrum_bank and code_bank are 0).

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - kind
     - fields used
     - effect
   * - DpOpSum
     - read_port, region, start_offset, k_ms, sum_bank, fine_freq0,
       fine_freq1, code_drift, data_signs, bit_edge_ms, bit_edge_sample
     - sums K = k_ms blocks into sum bank sum_bank of both lanes
   * - DpOpCode
     - prn, code_bank
     - code spectrum of PRN prn + 1 into code bank code_bank
   * - DpOpForward
     - sum_lane, sum_bank, spectrum_bank
     - spectrum of lane sum_lane, bank sum_bank into spectrum bank
       spectrum_bank
   * - DpOpInverse
     - spectrum_bank, code_bank, rotate_bins, bin_slot, cell_offset,
       first_block, last_block, power_scale, generation
     - one inverse frame, power samples to the accumulator
   * - DpOpReplica
     - prn, replica_phase, spectrum_bank
     - spectrum of the replica of PRN prn + 1 at phase replica_phase into
       spectrum bank spectrum_bank
   * - DpOpLeak
     - spectrum_bank, code_bank, rotate_bins, cell_offset
     - one inverse frame whose power at one cell is returned on
       leak_power_o, nothing to the accumulator

Ordering rules
--------------

Operations of one engine start in issue order. Frame operations also finish in
issue order. The two summing units run concurrently, so a Sum on one read port
can finish before an earlier Sum on the other port.

You must keep to the following rules. The datapath checks the first three
with assertions, and the capture buffer checks that every request offset lies
inside the region.

* A Forward is issued only after the Sum that fills its sum bank is done.
* An Inverse or a Leak is issued only after the Forward or Replica that fills
  its spectrum bank and the Code that fills its code bank are done.
* k_ms is at least 1, rotate_bins lies in -16 to 15, and start_offset +
  2,048 x k_ms does not exceed the region length (a span never wraps past
  the end of the region).

The datapath resolves two hazards itself. A Sum waits at the head of the read
engine queue while a Forward that reads its sum bank is queued or feeding, and
while the other summing unit works on the same sum bank. Refilling a spectrum
or code bank is safe once the Inverse operations that read it have been issued,
because the FFT output of the refilling frame is written after every earlier
frame has been fed, and the products of an earlier frame are formed before it
is fed.

Summing
=======

A Sum reads N\ :sub:`s` = 2,048 x K samples from the read port read_port,
starting start_offset samples after the oldest sample of the region. It
requests them as K requests of 2,048 samples at offsets start_offset + 2,048 j
(j = 0 to K - 1), which the buffer streams without a gap. Stream sample n
(n = 0 to N\ :sub:`s` - 1) is processed in four steps, identical for the two
lanes apart from the fine frequency.

Input value
-----------

A sample component with sign bit s and magnitude bit g has the value
(g ? 3 : 1) x (s ? -1 : +1). Call the components x\ :sub:`i` and
x\ :sub:`q`.

Fine NCO and mixing
-------------------

Lane 0 uses f = fine_freq0 and lane 1 f = fine_freq1. The NCO phase of sample n
is φ(n) = (n · f) mod 2\ :sup:`32`, so the phase is 0 at the first sample and
advances by f for every stream sample, including dropped samples. The table
index is p = φ(n) >> 26, the top six bits. The table gives

   c(p) = round(60 · cos(2πp/64)),   s(p) = round(60 · sin(2πp/64))

rounded to nearest (no entry is within 0.06 of a tie). For p = 0 to 16,
c(p) is 60, 60, 59, 57, 55, 53, 50, 46, 42, 38, 33, 28, 23, 17, 12, 6, 0,
and the rest follows from the symmetry of cos and sin. The mixed sample is
x · (c - js):

   y\ :sub:`re` = x\ :sub:`i` · c(p) + x\ :sub:`q` · s(p)

   y\ :sub:`im` = x\ :sub:`q` · c(p) - x\ :sub:`i` · s(p)

Both components lie in -252 to 252 (3 · (42 + 42) at p = 8). The amplitude of
60 is chosen so that a sum of the longest span, 128 blocks, stays within
128 · 252 = 32,256 and never reaches the saturation of the sum memory, also
when every sample is at full scale and in phase with the NCO. A received carrier exp(+j2πf\ :sub:`d`\ t)
is removed when f = f\ :sub:`d` · 2\ :sup:`32` / 2.048 MHz.

Data-bit wipe-off
-----------------

Three fields of a Sum remove the navigation data from the stream before it is
summed. They count stream samples from the first sample of the span, dropped
samples included, and are the same for both lanes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field
     - meaning
   * - bit_edge_ms, bit_edge_sample
     - the first bit edge, at stream sample E = 2,048 x bit_edge_ms +
       bit_edge_sample (bit_edge_ms 0 to 31, bit_edge_sample 0 to 2,047, so
       the edge can fall on any sample of a ms). Sample E is the first
       sample after the edge.
   * - data_signs
     - bit p negates bit period p. Period 0 runs from the first sample of the
       span up to the edge, and period p >= 1 covers the 40,960 samples
       (20 ms) that follow the edge by 40,960 (p - 1) samples.

Stream sample n therefore belongs to bit period

   b(n) = 0 for n < E, otherwise min(7, 1 + floor((n - E) / 40,960))

and when data_signs[b(n)] is 1 both components of its mixed value y are
negated before it is added. The sign changes exactly between samples E - 1 and
E, and every 40,960 samples after that. With E = 0 period 0 is empty and
data_signs[0] is unused, and with all three fields 0 nothing is negated. For
the fields to follow real data bits, E must be below 40,960, which the
scheduler keeps to. Eight periods cover the longest span of 128 ms from any
first edge, and period 7 runs on to the end of the span. The edge is placed
on stream samples and does not follow the code-Doppler slip, which moves a
received bit edge by at most 1.7 samples over 128 ms at 10 kHz, a negligible
loss. The scheduler derives the fields from the data bits that the host
supplies (*Bulrush-GPS interface specification*, Data bits for
high-sensitivity search).

The search_datapath test of make test checks the sum memories against its
model for edges on the second and the last sample of a ms, on a ms boundary
and at 19 ms + 2,047, and that an edge one sample early leaves a cell out of
phase. With every sample at full scale and in phase with the NCO, the largest
component of a sum is exactly 252 K at K = 20 without data bits and at
K = 128 with a data sign change every 20 ms, below the saturation of the sum
memory.

Code-Doppler slip
-----------------

code_drift d is the growth of the received code delay in samples per sample,
Q0.32 signed (d > 0 for a code that arrives later and later, that is for a
negative Doppler). The slip count of sample n is

   s(n) = floor((n · d + 2\ :sup:`31`) / 2\ :sup:`32`)

computed exactly, so s(0) = 0 and s changes by at most one from sample to
sample. Sample n goes to cell m(n) = n - s(n), except when s(n) = s(n - 1) + 1,
in which case the sample is dropped. When s(n) = s(n - 1) - 1, cell
m(n) - 1 receives no sample in that pass over the block. The code therefore
stays at the delay it had at the first sample of the span.

Accumulation
------------

Cell m belongs to block B = floor(m / 2,048) and sits at position m mod 2,048
of the sum block. The sum memory stores two cells per 64-bit word, so the unit
works on global words G = floor(m / 2), with cells 2G and 2G + 1. Let m\
:sub:`last` be the cell of the last sample that is not dropped. Every global
word from G = 0 to floor(m\ :sub:`last` / 2) is written exactly once, in
increasing order, and the contribution of each of its two cells is the mixed,
sign-corrected sample that landed there, or 0 if none did. If the last word is
below 1,023 (possible only with K = 1 and a positive drift), the words up to
1,023 are then written with two zero contributions.

A word of block 0 is written with its contributions. A word of a later block
is written with old value plus contribution for each of its four components,
saturated to -32,767 to 32,767. A span lies inside one region of the 128 ms
buffer, so K is at most 128 and the saturation is never reached (see Fine NCO
and mixing). It is kept as a guard. The sum block of a lane is the memory content
after the Sum, cell c = 0 to 2,047, as 16-bit complex values.

For each lane the unit tracks M, the largest component magnitude of every
word written during the Sum, intermediate blocks and zero words included. The
bit count of M, b(M) = the number of bits in the binary form of M (0 for
M = 0), is the lane's mag_bits for its Forward frame.

The Sum is done when both lanes have written their last word. The two lanes of
a summing unit share the stream, the slip and the wipe-off, so a Sum always
fills both lanes of its bank.

Frames
======

Replica and code spectrum
-------------------------

The C/A code of PRN prn + 1 is generated by the G1 and G2 registers of the
GPS interface specification, both started at all ones, with the G2 delay of
that PRN. Chip value 0 maps to +1 and chip value 1 to -1. Replica sample n
(n = 0 to 2,047) carries chip floor(1,023 n / 2,048), so code phase 0 is at
sample 0. The Code frame input is (r(n), 0) with tag mag_bits = 1 and
exponent = 0.

The FFT output frame is stored conjugated in code bank code_bank: C(k) =
(re, -im) of the output with index k. The bank also keeps the output exponent
e\ :sub:`C` and m\ :sub:`C` = b(largest component magnitude of the stored
frame).

Forward frame
-------------

The Forward frame input is the sum block of lane sum_lane, bank sum_bank, in
cell order c = 0 to 2,047, unshifted, with tag mag_bits = b(M) of that lane
and exponent = 0. The FFT normalizes the block itself, so the datapath applies
no shift. Output sample k is stored as S(k) in spectrum bank spectrum_bank,
which also keeps the output exponent e\ :sub:`S` and m\ :sub:`S` = b(largest
component magnitude of S).

Inverse frame
-------------

Input sample n (n = 0 to 2,047) of an Inverse frame with rotation k =
rotate_bins is formed from the exact complex product

   P(n) = S((n - k) mod 2,048) · C(n)

with 33-bit signed components. Let q = m\ :sub:`S` + m\ :sub:`C` + 1, which
bounds the bit count of any product component, and h = max(0, q - 14). Each
component v of P(n) is rounded to v for h = 0 and to floor((v + 2\ :sup:`h-1`)
/ 2\ :sup:`h`) for h >= 1 (round half up). The rounded component lies in
-16,384 to 16,384 and is the input sample as it enters the FFT. Let M\
:sub:`P` be the largest rounded component magnitude of the whole frame. The
frame tag is mag_bits = b(M\ :sub:`P`) and exponent = e\ :sub:`S` + e\ :sub:`C`
+ h.

The FFT normalizes a frame from mag_bits, so the bound is taken from the
products themselves and not from the product of the stored maxima, which lies
a few bits higher whenever the largest components of S and C do not meet in
one product. The FFT then scales an inverse frame from its actual largest
input, as it does a forward frame, and noise and correlation peaks leave it
several bits above its rounding. Because mag_bits must be known before the
first sample enters the FFT, the products of a frame are formed one frame
ahead of its feed (see Product stage).

With the FFT's sign convention a rotation by k multiplies the summed signal by
exp(+j2πkn/2,048), that is +k kHz. A received Doppler f\ :sub:`d` therefore
peaks in the frame whose

   f\ :sub:`d` = f\ :sub:`fine` - 1,000 Hz x rotate_bins

where f\ :sub:`fine` = fine_freq x 2.048 MHz / 2\ :sup:`32` of the lane that
made the block.

Product stage
-------------

The product stage takes the frame operations in queue order. It passes every
kind other than Inverse and Leak on to the feed at once. For an Inverse or
Leak it reads S and C at one sample per clock, forms and rounds the products
as above, writes them to the product store and finds M\ :sub:`P`, which takes
2,059 clocks from its start. The feed reads the frame back from the product
store once M\ :sub:`P` is known. The product store has two banks, and Inverse
and Leak frames use them in turn. The stage starts a frame when it has
finished the previous one and the bank is free, that is, when the frame two
Inverse or Leak frames earlier, which used the same bank, has been read by the
feed past its first 1,024 samples. The stage writes a bank in index order
several clocks behind its reads, so it never meets the feed on a macro.
Queued frames therefore still reach the FFT back to back.

After a reset or an abort the next Inverse or Leak frame takes bank 0, both
banks count as free and no frame counts as two frames back. This is safe
because op_ready_o stays low after an abort until the feed has stopped (see
Abort), so no frame from before the abort still reads either bank when the
first product of the next frame is written.

The one frame of look-ahead costs the following, against taking the bound from
the stored maxima:

* The product store, four bul_sram_1p macros of 1024x32 (0.140 mm\ :sup:`2`
  each by the macro's LEF size, 0.56 mm\ :sup:`2` in all). Forming the bound by
  a second read of the spectrum and code stores ahead of the feed would need a
  second copy of both stores (eight macros) and a second product datapath,
  because their single-port macros are already read at one sample per clock.
* 2,060 more clocks from the acceptance of an Inverse or Leak frame at the
  head of an idle frame engine to its first FFT input sample. A frame that
  waits in the queue behind others loses nothing, because its products are
  formed while the earlier frames are fed. The FFT idles for about one frame
  only when the first Inverse frame after a Forward, or the Leak frame after
  its Replica, has to wait for that Forward or Replica to finish.

Replica and leakage frames
--------------------------

A Replica frame is built like a Code frame from the replica of PRN prn + 1,
but started at the phase R = replica_phase (0 to 2,095,103, in 1/2,048
chip): input sample n carries chip floor(((R + 1,023 n) mod 2,095,104) /
2,048). With R = 0 it is the Code frame's replica. The replica generator
reaches the start chip floor(R / 2,048) by ten jumps of 2^b chips of its code
registers, one jump per clock, which it makes while the previous frame is fed.
A Replica with a start chip other than 0 at the head of an idle frame engine
therefore starts up to 11 clocks later than other frames. The input tag is
mag_bits = 1 and exponent = 0. The output is stored unconjugated in spectrum
bank spectrum_bank, with its e\ :sub:`S` and m\ :sub:`S`, exactly as a
Forward frame stores S(k).

A Leak frame has the input, rounding and tag of an Inverse frame built from
spectrum bank spectrum_bank, code bank code_bank and rotation rotate_bins. Its
output goes nowhere except for one sample: the output with time index i for
which (i + cell_offset) mod 2,048 = 0. The leakage power X of that sample is
the power formula below with the fixed leakage scale (mult, shift) =
(128, 29), whatever the power_scale field of the operation. With frame
exponent e, P = re\ :sup:`2` + im\ :sup:`2` and r = 22 - 2e this is

   X = min(floor((P + 2\ :sup:`r-1`) / 2\ :sup:`r`), 2\ :sup:`24` - 1) for
   r >= 1, and min(P · 2\ :sup:`-r`, 2\ :sup:`24` - 1) for r <= 0

On this scale the correlation of a replica frame with the code spectrum of its
own PRN at zero lag and rotation 0 is about 2\ :sup:`22`. The leakage scale
does not follow the pass scale, because a leakage power is only used as a
ratio to that replica peak. X is presented on leak_power_o with the Leak's
done pulse and held until the next one.

Power and code cell
-------------------

The inverse output sample with time index i is the circular correlation of the
sum block with the replica at lag i, times 2,048. Lag i is the code delay: the
received code in the sum block lags the replica by i samples, that is, the
first replica chip starts at cell i of the sum block. Output index i is sent
as code_cell = (i + cell_offset) mod 2,048.

For output data (re, im) with frame exponent e (out_tag.exponent) and the
scale (a, s) = (power_scale.mult, power_scale.shift) of the Inverse operation,
the power is computed as

   P = re\ :sup:`2` + im\ :sup:`2`  (exact, below 2\ :sup:`31`)

   r = s - 2e

   v = floor((a · P + 2\ :sup:`r-1`) / 2\ :sup:`r`) for r >= 1,
   a · P · 2\ :sup:`-r` for r <= 0

   power = min(v, 2\ :sup:`24` - 1),  clipped = (v > 2\ :sup:`24` - 1)

The product a · P is exact (below 2\ :sup:`39`), so the power is a · P ·
2\ :sup:`2e - s` rounded half up, that is a / 2\ :sup:`s` times the squared
output value. clipped goes with the sample to the accumulator, which reports
it in the saturated flag of the pass.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - nca_sample_o field
     - value
   * - bin_slot
     - op bin_slot
   * - code_cell
     - (i + cell_offset) mod 2,048
   * - power
     - as above
   * - clipped
     - v above 2\ :sup:`24` - 1
   * - first_block, last_block
     - op fields
   * - frame_last
     - high on the frame's last output sample
   * - power_scale, generation
     - op fields, the pass tag that the accumulator reports with the pass's
       results

Samples leave in the FFT output order (bit-reversed index order), one per
clock, exactly 8 clocks after the FFT output sample.

Power scale
-----------

The scale of a pass depends only on K, the k_ms of the Sums whose blocks the
pass accumulates. It is indexed by K and not by the data-bit block length,
because the noise of a summed block grows with the number of milliseconds
summed whether or not data bits are wiped off, since the wipe-off only changes
signs. For K = 1 to 128 the scheduler takes

   mult(K) = floor((2\ :sup:`s - 24` + D · K) / (2 · D · K)),  D = 200,613

with shift(K) = s the smallest value for which mult(K) is at least 128, so
mult(K) lies in 128 to 255. That is 2\ :sup:`s - 25` / (D · K) rounded half
up. The table is a generated constant table (rtl/acq/bul_search_power_scale.sv,
written by ``dv/scripts/gen_search_power_scale.py``). Some entries:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - K
     - mult
     - shift
     - noise mean of one cell, units
   * - 1
     - 167
     - 50
     - 31.95
   * - 2
     - 167
     - 51
     - 31.95
   * - 3
     - 223
     - 52
     - 32.00
   * - 4
     - 167
     - 52
     - 31.95
   * - 5
     - 134
     - 52
     - 32.05
   * - 10
     - 134
     - 53
     - 32.05
   * - 20
     - 134
     - 54
     - 32.05
   * - 40
     - 134
     - 55
     - 32.05
   * - 100
     - 214
     - 57
     - 31.99
   * - 128
     - 167
     - 57
     - 31.95

The constant D sets the noise level. For white noise whose I and Q
components have the mean square σ\ :sup:`2` each, the squared inverse output
value of one cell has the mean 2 σ\ :sup:`2` A K 2\ :sup:`33`, where A =
3,582.375 is the mean of c(p)\ :sup:`2` + s(p)\ :sup:`2` over the 64 NCO
entries and 2\ :sup:`33` comes from the 2,048 samples of a block, the
2,048 of the replica spectrum and the unnormalized transform pair. With
σ\ :sup:`2` = 3.5, 2 σ\ :sup:`2` A 2\ :sup:`33` = D · 2\ :sup:`30`, so
the mean power of a noise cell is

   32 · (σ\ :sup:`2` / 3.5) · mult(K) · D · K · 2\ :sup:`25 - shift(K)`

units, which is 32 (σ\ :sup:`2` / 3.5) within 0.4 %. A capture component
of sign and magnitude has σ\ :sup:`2` = 1 + 8f, where f is the fraction at
magnitude 3. The acquisition resampler holds f between 0.25 and 0.375, so
σ\ :sup:`2` lies between 3.0 and 4.0, and 3.5 is the middle of that window.
The noise of one cell then lies between 27.4 and 36.6 units. The headroom of
the accumulator that follows from this level is given in the accumulator
document (bul_nca, Headroom).

FFT tag
-------

Every frame operation, with its pass tag (bin_slot, cell_offset, first_block,
last_block, power_scale and generation), is kept in the datapath's frame
record queue from its feed until its last output sample, and the power stage
takes the fields of the frame at the head of that queue. A frame therefore
always leaves with the fields it was issued with, whatever the issuer has
issued since, and two frames of different passes can follow each other
through the FFT without a gap. The FFT itself carries only its tag.

The datapath uses the user field of the FFT tag for itself. Bits 15:12 hold an
epoch that advances with every abort, so that the output of a frame fed before
an abort can be recognized and dropped, and bits 3:0 hold a frame sequence
number that an assertion compares with the frame record at the output. The
other bits are 0.

Timing
======

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - event
     - clocks
   * - Code, Forward or Replica accepted in clock t with the frame engine
       idle
     - first FFT input sample in clock t + 10
   * - Inverse or Leak accepted in clock t with the frame engine idle
     - first FFT input sample in clock t + 2,070
   * - frame spacing at the FFT input with operations queued
     - 2,048, no gap
   * - FFT output sample to its power sample on nca_sample_o
     - 8
   * - Code, Forward or Replica done_valid_o after the FFT out_last_o
     - 4
   * - Inverse or Leak done_valid_o after its frame's last power sample
     - 3
   * - Sum of K ms on an otherwise idle port
     - about 2,048 K + 20

Every frame source goes through the same eight-stage pipeline from the sample
counter to the FFT input register, so frames of any kind follow each other
without a gap. Inverse and Leak frames enter it from the product store. The summing unit requests 2,048 samples per request, so a Sum
reads at one sample per clock unless the buffer stalls or the word queue of the
unit is full. When several operations complete in the same clock, their done
pulses leave one per clock (Sum of port 0, Sum of port 1, Code, Forward or
Replica, Inverse or Leak).

FFT load
--------

The search_datapath test of make test feeds a sequence shaped like the
benchmark search: Sums of 4 ms alternating between the two read ports and the
two sum banks, and for every pair of fine frequencies two Forward frames and
six Inverse frames, with the next Forward issued before the inverse frames of
the current one. The FFT input was busy in 98,304 of the 100,477 clocks from
the first to the last frame (97.8 %). About 2,060 of the idle clocks are the
wait of the first Inverse frame, which the sequence issues only when the first
Forward is done, for its products. The requirement for the whole benchmark
command is 90 %, which also depends on the scheduler.

Memories
========

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - memory
     - macros
     - layout
   * - sum memory
     - 4 x bul_sram_1p 1024x64
     - one macro per lane and bank; word w holds cells 2w (bits 31:0) and
       2w + 1 (bits 63:32), each as im in the upper and re in the lower 16
       bits
   * - spectrum store
     - 4 x bul_sram_1p 1024x32
     - two macros per bank, index bit 10 selects the macro
   * - code store
     - 4 x bul_sram_1p 1024x32
     - as the spectrum store
   * - product store
     - 4 x bul_sram_1p 1024x32
     - as the spectrum store, one bank per Inverse or Leak frame in turn

Every macro output is registered before any logic. A summing unit reads a
word, adds the contributions to the registered read data two clocks later, and
writes the word back three clocks after the read. A word whose write slot
would meet a read waits in an eight-entry queue between the sample stream and
the memory, and the unit stops taking samples while that queue holds five or
more words. Block-0 words are written without a read.

Abort
=====

When abort_i is high for one clock the unit drops every queued operation,
stops forming products and issues no further read request. A read request that is presented when the abort
comes stays presented until the buffer takes it, as the handshake requires, and
its samples are discarded like those of the other accepted requests. Each summing unit keeps read_ready_o high
until the last sample of every request already accepted has arrived and
discards those samples, so the buffer streams end. A frame that is being fed
to the FFT is fed to its end, because the FFT needs whole frames, and the FFT
output of every frame fed before the abort is ignored. No done pulse is given
for an aborted operation. op_ready_o is low from abort_i until the streams have
ended and the feed has stopped, and idle_o rises in the same clock, at most
about 4,200 clocks after abort_i (two requests of 2,048 samples and one frame,
in parallel). The memory contents and the bank exponents are kept but no
longer count as filled.

Reset
=====

rst_ni clears all control state. op_ready_o, read_req_valid_o, read_ready_o,
fft_in_valid_o, nca_valid_o and done_valid_o are low during reset, and
op_ready_o also stays low in the first clock after reset, so an operation
offered in that clock is accepted in the next one. idle_o is high after reset.
The memories are not cleared and no bank counts as filled after reset.

Differences from the operation contract
=======================================

The search engine's operation contract asks for the summed block to be
normalized to a block exponent before the Forward frame. This document
decides otherwise: the block enters the FFT unshifted with exponent 0, and the
FFT normalizes it from mag_bits, which gives the same precision without a
second pass over the block. op_ready_o is also low while an abort drains, which
the contract does not mention.

