=======
bul_nca
=======

bul_nca is the non-coherent accumulator of the search engine. It adds the
power samples of the inverse FFT frames into 2,048 cells of 24 bits, one
read-modify-write per clock, and from the stream of the last block of a pass it
forms the noise floor and detection threshold of the pass and the four
strongest cells of every Doppler bin. Passes follow each other without a gap:
the first frame of the next pass may enter in the clock after the last frame
of the current one, while the current pass's results are still being formed
and taken.

A pass is a set of num_bins Doppler bins times W = 2\ :sup:`cells_log2` code
cells, with W from 64 to 2,048 and num_bins x W at most 2,048. The search
datapath sends one frame of 2,048 power samples per bin and block. Only the W
cells of the code window are accumulated, but every sample of the frame counts
in the noise floor.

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
     - clear the pass (see Abort)
   * - pass_valid_i
     - in
     - logic
     - open a pass with pass_i, one clock
   * - pass_ready_o
     - out
     - logic
     - a result set is free, so pass_valid_i is taken
   * - pass_i
     - in
     - nca_pass_t
     - pass shape and threshold factor
   * - in_valid_i, in_sample_i
     - in
     - logic, nca_sample_t
     - power samples, one per clock at most, no backpressure
   * - result_valid_o, result_ready_i
     - out, in
     - logic
     - bin result handshake
   * - result_o
     - out
     - nca_bin_result_t
     - bin result
   * - pass_done_o
     - out
     - logic
     - one pulse after the last result of a pass has been taken
   * - idle_o
     - out
     - logic
     - no pass open, no result waiting, pipeline empty

Pass
====

The unit keeps two result sets, 0 and 1, used in turn from set 0 after reset
and after an abort. A set holds the shape and threshold factor of its pass, the
pass sum S, the saturated flag, the power scale and generation of the pass's
frames and, once formed, the floor and threshold. A set is open from the clock
in which pass_valid_i takes it until the last result of its pass has been taken
(the pass_done_o pulse), and free otherwise.

pass_valid_i opens a pass in the next set in turn. It is taken only when that
set is free, which pass_ready_o shows, and an assertion reports pass_valid_i
without pass_ready_o. It must come at least one clock before the first sample
of the pass. So at most two passes are open: one whose frames are entering or
whose results are being formed and taken, and the next one, which may already
be accumulating. A consumer that opens a pass only while fewer than two of its
passes are open (counting pass_valid_i pulses against pass_done_o pulses) never
sees pass_ready_o low.

Frames are assigned to passes in order. The frames of the oldest open pass
whose last-block frames have not all entered belong to that pass, and the pass
has entered when num_bins frames with last_block set have passed the input.
The next frame then belongs to the next open pass, in any clock after, with no
gap needed. A sample that arrives when no open pass is entering is ignored,
and outside the time after an abort an assertion reports it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - pass_i field
     - meaning
   * - num_bins
     - number of bins, 1 to 32
   * - cells_log2
     - log2 of W, 6 to 11, with num_bins x W <= 2,048
   * - window_start
     - first code cell of the window
   * - threshold_factor
     - Q8.8 factor for the threshold

Accumulation
============

For a sample with code cell c and bin slot k, the window offset is
v = (c - window_start) mod 2,048. The sample is kept when v < W and then goes
to cell a = k x W + v. Samples outside the window are not accumulated. They
count only in the pass sum of the floor (see Bin results) and through
frame_last. The datapath has already added the code-Doppler offset of the
frame to the code cell, so a peak that code Doppler carries along stays in one
cell of the window, also across the wrap from 2,047 to 0. Every frame carries
the offset of its own bin, from that bin's own Doppler, and the offset is
applied to the code cell before the window is taken. The offset is a rotation
of the frame's 2,048 code cells, so every frame of a bin keeps exactly W
samples and maps them one to one onto the bin's W cells k x W to k x W + W - 1.
A bin's cells therefore never move into another bin, and every cell that a
later frame reads was written by the bin's first-block frame.

A kept sample with first_block set writes its power to cell a. A kept sample
without first_block writes min(old + power, 2\ :sup:`24` - 1). The saturated
flag of the pass is set when a kept sample arrives with clipped set (its power
was already limited in the datapath) or when the sum of a kept sample exceeds
2\ :sup:`24` - 1. The flag is cleared at pass_valid_i and is sticky for the
pass. Samples outside the window never set it.

Cell a lives in bank a[10] at word a[9:0], each bank a bul_sram_1p of
1,024 x 32 with 24 bits used. The FFT gives its output in bit-reversed index
order, so frame positions 2p and 2p + 1 carry code cells exactly 1,024 apart.
With W = 2,048 the two samples of such a pair therefore always fall into
different banks, and with W <= 1,024 at most one of them is kept. The unit
works on these pairs:

* The sample at an even frame position is held for one clock and both cells
  of the pair are read in the same clock, one from each bank. First-block
  samples read nothing.
* The registered read data is added two clocks after the read, and the new
  values go to a two-entry write queue per bank.
* A queue writes its head in any clock in which its bank is not read. Reads
  happen at most every other clock, so a value waits at most three clocks.
* A value that is still queued, or was written after the read was issued, is
  taken from the values computed in the last six clocks instead of the
  memory, the newest one first. The same cell can therefore be hit by
  consecutive frames without error.

Every sample is read, computed and queued in arrival order, at fixed stages,
and each bank's queue writes in arrival order. The first-block frame of the
next pass can write a cell a few clocks after the final read of that cell by
the current pass, because the two passes' code-Doppler offsets and windows
differ. The rule is read before write: the final read of the old pass comes
first, the old pass's final value is written to the bank before the new pass's
first value, and the final value goes to the results from the pipeline and not
from the memory. An assertion checks that no value forwarded to a read comes
from a sample that arrived after it, and another that each bank's writes leave
in arrival order.

The pair phase restarts after every frame_last sample and follows the frame,
so frames may be separated by gaps of any length. Every frame must contain exactly 2,048
consecutive samples in bit-reversed order, as the FFT delivers them.
Assertions check that the two cells read in one clock are in different banks
and that no write queue overflows.

Bin results
===========

The unit adds the power of every sample of a pass into the pass sum S of the
pass's set as the sample passes. The frames with last_block set are the last
block of the pass. While such a frame passes, the unit keeps the bin's four
largest final values. When the frame's frame_last sample has been processed,
the bin's peaks and slot go into a result store of 32 entries, which is shared
by the two sets and kept in arrival order. When the last-block frame of the
last bin of the pass (the num_bins-th) has been processed, the unit forms the
noise floor and the threshold of the pass in its set and offers the pass's
stored results, one per clock while result_ready_i is high, in the order of
the last-block frames. Results of the next pass follow those of the current
one, and each waits until its own pass's floor is formed. Every result of a
pass carries the same floor, threshold, saturated flag, power scale and
generation.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - result_o field
     - value
   * - bin_slot
     - bin slot of the last-block frame
   * - floor
     - F = min(floor(S / (num_bins x 2,048)), 2\ :sup:`24` - 1), where S is the
       sum of the powers of every sample of every frame of the pass, in the
       code window or not
   * - threshold
     - (F x threshold_factor) >> 8, exact in 32 bits
   * - peaks[0..3]
     - the four largest final values of the bin with their code cells,
       peaks[0] the largest
   * - saturated
     - saturated flag of the pass, the same in every result of the pass
   * - power_scale
     - power_scale of the pass's last frame (the last-block frame of its last
       bin)
   * - generation
     - generation of the pass's last frame

The power scale and generation come with the frames (nca_sample_t), so a
result always shows the values that its own frames were scaled and issued
with, whatever the consumer has changed since.

S is the sum of the sample powers as they arrive, before the accumulation,
so a cell that saturates in the accumulator still counts with its full powers.
Each set's S is cleared by reset, by abort_i and when pass_valid_i opens a
pass in the set, so a pass that is aborted leaves nothing in a later pass's
floor. Because the two passes in flight use different sets, the first samples
of the next pass never reach the current pass's S, even at N = 1.
The saturated flag covers the cells that the accumulator keeps. A power that
is clipped outside the code window enters S at its clipped value and sets no
flag, so F can then read low. This needs a 2-bit input held at the
resampler's limit for a whole block of K = 128 ms, and no test has it.
S is held in 48 bits, which is enough for 8,192 frames of 2,048 samples of
2\ :sup:`24` - 1, twice the 128 blocks of 32 bins that the scheduler can give.

The divisor num_bins x 2,048 is not a power of two when num_bins is not, so F
is computed without a divider. The unit first forms the limited mean per bin
M = min(S >> 11, n x 2\ :sup:`24` - 1) with n = num_bins and then

   F = (M x R(n)) >> 34,   R(n) = ceil(2\ :sup:`34` / n)

from a table of 32 reciprocals and one multiply. This equals the exact
quotient, limited to 2\ :sup:`24` - 1, for every pass: M is below
n x 2\ :sup:`24`, and with R(n) = (2\ :sup:`34` + r) / n, r < n, the error term
M x r / 2\ :sup:`34` is below 32 x 31 / 1,024 < 1, so it never carries the
quotient over an integer. The limit is reached only when the mean power of a
cell, summed over the pass's blocks, exceeds the 24-bit range.
The table is generated by ``dv/scripts/gen_nca_reciprocal.py``.

The floor is the mean over all 2,048 cells of every bin of the pass, whatever
the window width W, so a strong signal is diluted over num_bins x 2,048 cells.
A signal whose powers exceed the noise mean by a total of E over the frames of
the pass raises F by at most E / (num_bins x 2,048), rounded up. For a
correlation peak of power P, a matched frame holds about 2.8 to 3.0 P in all,
about 1.5 P in the main lobe at two cells per chip and the rest in the code's
sidelobes spread over every lag, and a frame 1 kHz away holds about 1.4 to
1.6 P. A pass of one bin therefore raises F by about P / 700, also with a
window of 64 cells, and a pass of 12 bins, as in the benchmark search, by
about P / 2,300. With the lower threshold that this gives a strong signal,
its sidelobes inside the window and its bins 1 kHz away can exceed the
threshold, so a strong satellite's records can show detections in those
bins and sidelobe candidates. The verification of the strongest candidate
is not affected, because the true peak ranks first.

The floor is taken over the whole frame, and not over the window alone,
because a peak inside a window of 64 cells would raise a window floor by about
P / 43. At N = 4 and a false-alarm rate of 10\ :sup:`-4` per cell, where the
threshold is 3.98 times the floor, a peak at the threshold would lift a
window floor and with it the threshold by about 9 %, or 0.4 dB.

The peak list starts empty, with every entry at power 0 and code cell 0. A
final value enters the list only when it is strictly larger than the fourth
entry, and it is placed below every entry of equal power, so among equal
values the one that arrived first ranks higher. The code cell of an entry is
window_start + v (mod 2,048), the cell of the window. Neighbours of a peak are
not excluded, so the main lobe of a strong signal can fill more than one entry,
and a user of the list must pick distinct candidates itself.

result_valid_o stays high until result_ready_i. pass_done_o pulses in the
clock after the last result of a pass has been taken, and the pass's set is
free from that clock. The consumer must not wait for a result before it lets
the remaining last-block frames of the pass through, because no result of a
pass is offered before its last frame. The store holds 32 bin results, so the
consumer must keep at most 32 last-block frames between their entry and the
take of their result (the scheduler counts them from the issue of the frame).
An assertion checks that the store never overflows.

Headroom
========

The datapath scales every frame of a pass so that the mean power of a noise
cell is 32 units at the design input level (*bul_search_datapath*, Power
scale), and a pass of N blocks therefore has a floor of about 32 N units on
noise alone. The 24-bit cells leave 2\ :sup:`19` / N of headroom above that
floor.

A correlation peak in one frame is at most 2,048 K times the mean noise of
that frame's cells, which is reached when one signal dominates the capture
and every sample adds coherently. Its accumulated power is at most
2\ :sup:`16` K N (σ\ :sup:`2` / 3.5) units, with σ\ :sup:`2` the mean
square of a capture component. Because K N is at most 128 ms, this is at most
2\ :sup:`23` (σ\ :sup:`2` / 3.5). For the resampler's range of
σ\ :sup:`2` (3.0 to 4.0) the largest peak is therefore 0.57 x 2\ :sup:`24`
or less, 2.4 dB below the limit, at every K and N. The same bound holds for the
power of a single frame from the datapath. A capture in which nearly every
component is at magnitude 3 (σ\ :sup:`2` up to 9) is produced only while the
resampler's threshold is held at a limit. It can clip when K N exceeds about
99 ms, and the pass then reports saturated.

The floor F is an integer, so at N = 1 it is resolved to about 3 % of its
value, which moves the threshold by the same fraction. Choose the threshold
factor with that resolution in mind when N is small.

Timing
======

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - event
     - clocks
   * - odd-position input sample to the memory read of its pair
     - 1
   * - odd-position input sample to the computed values of its pair
     - 3
   * - frame_last sample of the pass's last last-block frame on the input
       to its pass's first result_valid_o, with no earlier result waiting
     - 15
   * - last result of a pass taken to pass_done_o, and to pass_ready_o for
       its set
     - 1

Abort
=====

abort_i clears both sets within one clock: the accumulation stops, samples
are ignored until the next pass_valid_i, the result store is emptied, no
pass_done_o is given and the next pass opens in set 0. The write queues finish their writes, which are
harmless, and idle_o rises when they are empty, at most 3 clocks later. The
memory is not cleared because the next pass starts with first-block writes.

Reset
=====

rst_ni clears all control state. result_valid_o and pass_done_o are low in
reset, pass_ready_o and idle_o are high after it. The memory is not cleared. A pass can start
in the first clock after reset.
