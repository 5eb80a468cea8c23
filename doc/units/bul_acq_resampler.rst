Acquisition resampler (bul_acq_resampler)
=========================================

The resampler turns the 8.184 MS/s DFE stream into blocks of exactly 2,048
complex 2-bit samples per receiver millisecond for the capture buffer. Each
acquisition sample is the sum of the DFE samples of its interval
(integrate-and-dump), requantized to sign and magnitude against a threshold
that adapts once per millisecond.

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
     - DFE sample strobe
   * - ``dfe_sample_i``
     - in
     - ``dfe_sample_t``
     - 4-bit signed I and Q
   * - ``sample_time_i``
     - in
     - ``sample_time_t``
     - Time of the DFE sample, valid with ``dfe_valid_i`` (only
       ``ms_start`` and ``ms_count`` are used)
   * - ``acq_valid_o``
     - out
     - logic
     - Acquisition sample strobe
   * - ``acq_sample_o``
     - out
     - ``acq_sample_t``
     - Sign and magnitude per component
   * - ``acq_block_start_o``
     - out
     - logic
     - High with the first sample of a block
   * - ``acq_ms_o``
     - out
     - logic [31:0]
     - Receiver ms count of the block, valid with every sample

Intervals
---------

The DFE samples of a receiver millisecond are numbered i = 0 to 8,183, where
i = 0 is the sample with ``ms_start`` high. Acquisition sample j (j = 0 to
2,047) of that millisecond is the sum of the DFE samples

* i0(j) = ceil(1023 * j / 256) to i1(j) = ceil(1023 * (j + 1) / 256) - 1

so each interval holds four DFE samples, except j = 255, 511, 767, 1023, 1279,
1535, 1791 and 2047, which hold three. The block of the millisecond is
acquisition samples 0 to 2,047, and it carries the ``ms_count`` of DFE sample
i = 0.

The hardware finds the intervals with a modulo counter c of 10 bits. On a DFE
sample with ``ms_start`` high the counter restarts at c = 0 and any partial sum
is dropped. Every DFE sample is added to the running sums, and if c + 256 is
1,023 or more the sample closes the interval (the sums are dumped) and the
counter becomes c + 256 - 1,023. Otherwise it becomes c + 256. With 8,184 DFE
samples per millisecond the last sample of the millisecond always closes
interval 2,047.

After reset nothing is output until the first DFE sample with ``ms_start``
high, so the first block is always whole. If a millisecond were shorter or
longer than 8,184 DFE samples the block would simply be cut short or run on
past 2,047 samples until the next ``ms_start``.

Integrate and dump
------------------

The sums SI and SQ of an interval are 6-bit signed values from -28 to +28.

Adaptive 2-bit requantizer
--------------------------

Each component is quantized against an unsigned threshold T (0 to 27):

* sign = (S < 0)
* mag = (abs(S) > T)

so a zero sum has sign 0 (value +1). The component value is
(mag ? 3 : 1) * (sign ? -1 : +1).

A 13-bit counter N counts the components (I and Q separately) with mag = 1.
It saturates at 8,191. T is updated on every DFE sample with ``ms_start``
high, except the first one after reset:

* if N >= 1,536 and T < 27, then T = T + 1
* else if N < 1,024 and T > 0, then T = T - 1
* else T is kept

and N is cleared in the same step. A full block has 4,096 components, so T
stays put when between 25% and 37.5% of them are large. That window holds
the fraction 0.317 of an ideal 2-bit quantizer (threshold at one standard
deviation). Where one step of T moves the fraction across the whole window
(a sum standard deviation below about 3.5), T alternates between two values
from block to block.

The reset value of T is 4. T changes in the clock after the DFE sample with
``ms_start`` high, after the last sample of the old block has left and 37
clocks before the first sample of the new block leaves, so every sample of a
block is quantized with the same T.

Timing
------

The strobe ``acq_valid_o`` of acquisition sample j is high exactly 2 clocks
after the clock in which ``dfe_valid_i`` carried DFE sample i1(j), the sample
that closes the interval. The first sample of a block appears 38 clocks after
the DFE sample with ``ms_start`` high. ``acq_block_start_o`` is high with
sample j = 0, and ``acq_ms_o`` keeps the block's ms count for every sample of
the block. The outputs hold their values between strobes.

Delay for the handoff
---------------------

A search finds code phase in acquisition samples. Sample j is best read as
taken at 1023 * j / 256 DFE samples after the millisecond's sample i = 0.
The centroid of its interval, (i0(j) + i1(j)) / 2, lies later than that by
1.5 to 2.4921875 DFE samples, and by exactly 511/256 = 1.99609375 DFE samples
(3.9921875 front-end samples) on average over a block. To convert a code phase
found in the buffer to the time of the DFE stream, you should add this mean
delay of 511/256 DFE samples. The DFE delay itself is common to both paths
and needs no correction.

Reset
-----

Reset clears the counter, the sums, N and the outputs, sets T to 4, and makes
the resampler wait for the next ``ms_start``.
