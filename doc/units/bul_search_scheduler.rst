Search scheduler (bul_search_scheduler)
=======================================

The search scheduler runs the acquisition commands that the host places in the
command ring. It queues them, takes a copy of the search bank for each one,
owns the capture-buffer regions that a command reads, plans the Doppler and
code grid of every PRN, and issues the operations of the search datapath and
the passes of the accumulator in an order that keeps the FFT busy. It turns
every accumulator bin into a result record, hands detected satellites to
tracking channels when the command asks for it, and streams regions to host
memory for capture-out commands.

A search command runs in three phases, so that no weak candidate is judged
before every stronger one is known. The search phase searches every PRN of the
command and keeps each PRN's best peaks in a candidate table. The check phase
tests each candidate against the stronger sources it can see (tracked
channels, whose power it measures in the same capture, and the best
candidates of other PRNs) by predicting their cross-correlation leakage with
leakage passes through the FFT. The
verification phase searches each surviving candidate again on the command's
verification span over a fine Doppler grid, interpolates the peak in Doppler
and code phase, and only then reports it as detected and hands it off. The sums of the
search and verification phases wipe off the navigation data bits that the
host supplies for a PRN, which allows coherent blocks of up to 128 ms.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - Clock and asynchronous active-low reset
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in, out, in
     - logic, logic, ``command_t``
     - Commands from the command ring
   * - ``abort_i``
     - in
     - logic
     - One-clock abort request
   * - ``abort_done_o``
     - out
     - logic
     - One-clock pulse when an abort has released every region
   * - ``cmd_done_o``
     - out
     - logic
     - One-clock pulse when the last record of a command is accepted
   * - ``active_o``
     - out
     - logic
     - High while a command runs
   * - ``search_take_o``
     - out
     - logic
     - High from each command start until the clock with ``search_ready_i``
   * - ``search_ready_i``
     - in
     - logic
     - The host interface can take the search bank (no copy runs)
   * - ``search_cfg_i``
     - in
     - ``search_cfg_t``
     - Active search fields, valid in the second clock after the take
   * - ``assist_enable_i``, ``search_generation_i``
     - in
     - logic [31:0], logic [15:0]
     - Enable bits of the active assistance entries, active generation
   * - ``assist_read_o``, ``assist_prn_o``
     - out
     - logic, logic [4:0]
     - Read of the active assistance table, one clock, PRN - 1
   * - ``assist_entry_i``
     - in
     - ``assist_entry_t``
     - Entry read, valid in the second clock after the read
   * - ``databit_read_o``, ``databit_prn_o``
     - out
     - logic, logic [4:0]
     - Read of the active data-bit table, one clock, PRN - 1
   * - ``databit_entry_i``
     - in
     - ``databit_entry_t``
     - Data-bit entry, valid two clocks after the read
   * - ``time_status_i``
     - in
     - ``time_status_t``
     - Live time counters (``ms_count``, and the low 8 bits of
       ``sample_count`` that show the DFE strobes)
   * - ``region_status_i``
     - in
     - ``region_status_t`` [3:0]
     - Region time tags and sizes at capture
   * - ``capture_done_i``
     - in
     - logic [3:0]
     - One-clock pulse when a region becomes valid
   * - ``latch_request_o``
     - out
     - logic
     - Latch request to the time base, one clock, held there until an
       epoch serves it
   * - ``meas_valid_i``, ``meas_entry_i``
     - in
     - logic [1:0], ``meas_entry_t`` [1:0]
     - Measurement entries of the two correlator lanes
   * - ``chan_status_i``
     - in
     - ``chan_status_t`` [23:0]
     - Channel status (``cn0`` is used)
   * - ``acquire_valid_o``, ``acquire_region_o``, ``acquire_ok_i``
     - out, out, in
     - logic, logic [1:0], logic
     - Ownership request, answered in the same clock
   * - ``release_valid_o``, ``release_region_o``
     - out
     - logic, logic [1:0]
     - Ownership release
   * - ``dp_abort_o``
     - out
     - logic
     - One-clock abort to the datapath and the accumulator
   * - ``dp_op_valid_o``, ``dp_op_ready_i``, ``dp_op_o``
     - out, in, out
     - logic, logic, ``dp_op_t``
     - Datapath operations
   * - ``dp_done_valid_i``, ``dp_done_i``, ``dp_idle_i``
     - in
     - logic, ``dp_done_t``, logic
     - Operation completions and datapath idle
   * - ``dp_leak_power_i``
     - in
     - logic [23:0]
     - Leakage power, valid with the done pulse of a ``DpOpLeak``
   * - ``nca_pass_valid_o``, ``nca_pass_o``
     - out
     - logic, ``nca_pass_t``
     - Accumulator pass start, one clock
   * - ``nca_result_valid_i``, ``nca_result_ready_o``, ``nca_result_i``
     - in, out, in
     - logic, logic, ``nca_bin_result_t``
     - Bin results
   * - ``nca_pass_done_i``, ``nca_idle_i``
     - in
     - logic
     - End of a pass and accumulator idle
   * - ``result_valid_o``, ``result_ready_i``, ``result_o``
     - out, in, out
     - logic, logic, ``result_record_t``
     - Result records to the result ring
   * - ``capout_valid_o``, ``capout_ready_i``
     - out, in
     - logic
     - Capture-out request
   * - ``capout_region_o``, ``capout_word_offset_o``, ``capout_words_o``, ``capout_address_o``
     - out
     - logic [1:0], [13:0], [14:0], [63:0]
     - Region, word offset from the oldest sample, words, host address
   * - ``capout_done_i``, ``capout_error_i``
     - in
     - logic
     - End of the transfer, and a bus error in it (valid with done)
   * - ``capout_abort_o``
     - out
     - logic
     - One-clock request to end the running capture-out transfer
   * - ``handoff_valid_o``, ``handoff_ready_i``, ``handoff_o``
     - out, in, out
     - logic, logic, ``handoff_t``
     - Detections handed to tracking channels
   * - ``pool_busy_o``
     - out
     - logic [23:0]
     - Channels that belong to the scheduler

Every valid/ready pair follows the usual rule: a transfer happens in a clock
where both are high, and a valid output keeps its data until it is taken.
The one exception is a handoff that an abort withdraws (see Abort).

Commands
--------

The queue holds four commands. ``cmd_ready_o`` is high while it has room, and
is low during reset and in the first clock after it. Commands run one at a
time in queue order. A command starts when the scheduler is idle and the queue
is not empty. The start raises ``search_take_o`` and holds it until
``search_ready_i`` is high, which the host interface keeps low while it copies
a committed search bank. The take is the clock in which both are high, and in
it the host interface makes its pending search bank active. In the second
clock after the take the scheduler copies ``search_cfg_i`` into a register
and reads ``assist_enable_i`` and ``search_generation_i``, and it uses them
for the whole command, so a search commit made while a command runs applies
from the next command. Every command takes
the bank, including one that is then refused, and every record of a command
carries the ``search_generation_i`` of its own take.

.. list-table:: Command fields used
   :header-rows: 1

   * - Field
     - Use
   * - ``opcode``
     - ``CmdSearchCold``, ``CmdSearchAssisted`` or ``CmdCaptureOut``
   * - ``command_id``
     - Copied into every record of the command
   * - ``flags`` bit 0
     - Hand off detections (search commands)
   * - ``prn_mask``
     - Bit p searches PRN p + 1 (search commands)
   * - ``search_region``, ``search_start_ms``, ``search_length_ms``
     - The search span, in ms from the region's oldest sample. Capture-out
       uses ``search_region`` and ``search_start_ms`` only.
   * - ``k_ms``, ``n``
     - K, ms per coherent block, and N, blocks per pass
   * - ``verify_enable``, ``verify_region``, ``verify_start_ms``, ``verify_length_ms``, ``verify_k_ms``, ``verify_n``
     - The verification span, searched in the verification phase
   * - ``capture_words``, ``capture_address``
     - Capture-out length in 64-bit words and host byte address

Checks and refusals
-------------------

After the take the command is checked in this order. The first failing check
gives the command a single result record with that status, and the command
owns nothing. M is the size of a region in ms, 8 x ``num_segments`` of its
``region_status_i`` entry, which the capture buffer takes from the region
configuration when the capture starts. A later change of the configuration
register does not change the size of a captured region.

A span is compared with M only when its region's ``state`` is not Idle. An
Idle region holds no samples (and M is 0 before its first capture), and it
cannot become valid before the acquire a clock or two later, so such a
command passes these comparisons and gets ``ResultRegionNotValid`` from the
refused acquire. A Capturing region already carries the size of the capture
under way, which is the size it has if it becomes valid before the acquire.

#. Opcode not one of the three above: ``ResultMalformed``.
#. Capture-out: ``capture_words`` is 0 or above 16,384, or
   ``search_start_ms`` x 128 + ``capture_words`` is above 128 x M:
   ``ResultMalformed``.
#. Search: ``k_ms`` or ``n`` is 0, ``search_length_ms`` is 0,
   ``search_start_ms`` + ``search_length_ms`` is above M, or ``k_ms`` x ``n``
   is above ``search_length_ms``: ``ResultMalformed``.
#. Search: the PRN set is empty. The set is ``prn_mask`` for a cold search and
   ``prn_mask`` with every PRN whose assistance entry has ``enable`` low
   removed for an assisted search: ``ResultMalformed``.
#. Search: ``verify_enable`` is 0: ``ResultNoVerifySpan``.
#. Search: ``verify_k_ms``, ``verify_n`` or ``verify_length_ms`` is 0,
   ``verify_start_ms`` + ``verify_length_ms`` is above the size of the
   verification region, ``verify_k_ms`` x ``verify_n`` is above
   ``verify_length_ms``, or the verification region is the search region and
   the two spans overlap: ``ResultMalformed``.
#. The search region is acquired (``acquire_valid_o`` for one clock). If
   ``acquire_ok_i`` is low: ``ResultRegionNotValid``.
#. Search with a verification region other than the search region: that region
   is acquired in the next clock. If it is refused, the search region is
   released and the result is ``ResultRegionNotValid``.

A verification region equal to the search region is acquired once. Ownership
lasts until the command's final record is ready to leave: the regions are
released one per clock (search region first) and only then is the final
record presented, so no region is owned when ``cmd_done_o`` pulses.

Grid planning
-------------

A search command runs one job per PRN of its set, in increasing PRN order. A
job searches a grid of Doppler bins by code cells, split into accumulator
passes. All arithmetic below is on integers. ``>>>`` is an arithmetic shift
(floor), and Hz values are 32-bit two's complement.

The planner starts a search job by picking the lowest PRN left in the set.
In the clock of the pick it raises ``assist_read_o`` with ``assist_prn_o`` =
PRN - 1, and two clocks later it takes the PRN's entry from
``assist_entry_i``. Verification jobs read no entry. Per job the scheduler
computes:

* F = ``fine_steps``, or 1 if it is 0. s = ``fine_step_hz``.
* Cold search: c = 0, cells_log2 = 11, window_start = 0, and
  C = 2 x min(16, ceil(``cold_range_hz`` / 1000)), or 1 if that is 0.
* Assisted search, from the PRN's assistance entry: c =
  ``doppler_center_hz``, C = min(32, ceil(2 x ``doppler_half_width_hz`` /
  1000)), or 1 if that is 0. W = 2^cells_log2 is the smallest power of two
  from 64 to 2,048 that is at least 2 x ``code_half_width`` (2,048 if none
  is). window_start = (``code_center`` - W / 2) mod 2,048.
* B = min(32, 2,048 / W), the bins a pass can hold.
* If C <= B: Cp = C, and Fp = min(F, floor(B / C)). If Fp is then less than F
  and at least 2, it is rounded down to an even number. If C > B: Cp = B and
  Fp = 1.
* D0 = c - 500 x (C - 1) - (((F - 1) x s) >> 1), and h0 = floor((C - 1) / 2).

Bin (k, j), with coarse index k from 0 to C - 1 and fine index j from 0 to
F - 1, has the Doppler D(k, j) = D0 + 1000 x k + s x j Hz. It is searched with
``rotate_bins`` = r(k) = h0 - k (from -16 to 15) and the fine frequency
f(j) = D0 + 1000 x h0 + s x j, so that f(j) - 1000 x r(k) = D(k, j), which is
the Doppler that the datapath finds in that frame. The fine NCO word of fine
index j is

* Sf = (s x 137,438,953 + 2^15) >>> 16
* Bf = ((D0 + 1000 x h0) x 137,438,953 + 2^15) >>> 16
* fine word(j) = Bf + j x Sf, modulo 2^32

which is f(j) x 2^32 / 2.048 MHz rounded.

The grid is centred on c, which is 0 Hz for a cold search. Coarse index k is
centred on c + 1000 x k - 500 x (C - 1), and the F fine bins of every coarse
index are centred on it, s apart. When (F - 1) x s is odd, the shift rounds
the offset down and every bin lies 0.5 Hz above these centres. A cold search
with ``cold_range_hz`` = 2,000 has C = 4 and coarse centres at -1,500, -500,
500 and 1,500 Hz, so its bins cover ±2,000 Hz. For the benchmark search
(assisted, F = 8, s = 125, C = 3, W = 128) B is 16, Cp is 3 and Fp is 4, and
each job makes two passes of 12 bins with h0 = 1. With c = 0, D0 is
-1,437 Hz and the 24 bins run from -1,437 to 1,438 Hz, 125 Hz apart.

The passes of a job are taken in the order fine group outer, coarse group
inner. Fine group g holds the fine indices from j = g x Fp up to but not
including min(F, (g + 1) x Fp), and coarse group q holds the coarse indices
from k = q x Cp up to but not including min(C, (q + 1) x Cp). In a
pass with Fn fine and Cn coarse indices, fine index number h of the pass (the
h-th hypothesis) and coarse index number m take the accumulator slot
h x Cn + m, and the pass has Fn x Cn bins.

Operation order
---------------

Each pass runs N blocks. Block b (0 to N - 1) of every pass reads the K ms
from ``search_start_ms`` + b x K. The hypotheses of a block pair up for the
two summing lanes: sum number u of the block carries hypothesis 2u in lane 0
and 2u + 1 in lane 1. Per block the pass needs ceil(Fn / 2) sums, Fn forward
frames and Fn x Cn inverse frames, and each job one code frame.

The scheduler keeps two issue streams that share ``dp_op_o``. When both have an
operation ready the frame stream goes first.

* The sum stream issues the sums of every pass in the order pass, block, sum.
* The frame stream walks the hypotheses of the command in the order pass,
  block, hypothesis. It issues the forward frame of each hypothesis before the
  inverse frames of the one before it, so the order inside a pass is F0, F1,
  I0 x Cn, F2, I1 x Cn and so on. The look-ahead crosses block, pass and job
  boundaries, so the first forward frame of the next pass comes before the
  inverse frames of the last hypothesis of the current one. The code frame of
  a job is issued just before the forward frame of its first hypothesis, which
  for every job but the first is while the previous job's last pass runs.

An operation is issued only when its operands are complete and the limits
below allow it:

* A sum goes to a sum bank whose previous forward frames have all been
  issued (the datapath holds the sum until they have been fed).
* A forward frame reads a sum bank whose sum is done.
* An inverse frame reads a spectrum bank whose forward frame is done and a code
  bank whose code frame is done, and its pass must have started in the
  accumulator.
* At most four frame operations are outstanding (issued and not done), so
  the datapath's frame queue always has room for the operation presented.
* At most 32 inverse frames with ``last_block`` set are outstanding, counted
  from their issue to the take of their bin result from the accumulator
  (``nca_result_valid_i`` and ``nca_result_ready_o``). The count is the same
  for search and verification passes, whether or not the bin result becomes a
  record. The accumulator offers no result of a pass before the pass's last
  frame, so the limit must admit every bin of a pass (32 at most), and its
  result store of 32 entries, shared by the two passes it can hold, never
  overflows when the result ring stalls.

Sum banks alternate with every sum, spectrum banks with every forward frame and
code banks with every code frame, each starting from bank 0 at every command
start. A sum reads through the read port of its bank number, so two sums can
run at once.

Passes of one phase follow each other without waiting for results. The
accumulator holds two passes (bul_nca, Pass), so the first inverse frame of a
pass waits only until fewer than two of the phase's passes are open, counting
``nca_pass_valid_o`` pulses against ``nca_pass_done_i`` pulses. It can
therefore be issued right behind the previous pass's last inverse frame, and
the forward frames of the next pass are issued during the current pass's last
inverse frames as the look-ahead above gives. The first pass of a phase (the
first search pass of a command and the first verification pass) waits instead
until no pass is open and ``nca_idle_i`` is high, so a command's first pass
waits for the previous command's last result and the passes of two commands
never overlap. When the pass may open, ``nca_pass_valid_o`` pulses for one
clock with the pass, and the inverse frame follows at the earliest in the next
clock.

.. list-table:: Operation fields (fields not listed are 0)
   :header-rows: 1

   * - Operation
     - Fields
   * - ``DpOpSum``
     - ``read_port`` = ``sum_bank``, ``region`` = ``search_region``, ``start_offset`` =
       (``search_start_ms`` + b x K) x 2,048, ``k_ms`` = K, ``sum_bank``,
       ``fine_freq0`` = fine word(j), ``fine_freq1`` = fine word(j) + Sf
       (also when the pass has no hypothesis 2u + 1), ``code_drift`` =
       -e(Ds), ``prn``, ``data_signs``, ``bit_edge_ms`` and
       ``bit_edge_sample`` of block b (see Data bits)
   * - ``DpOpCode``
     - ``prn``, ``code_bank``
   * - ``DpOpForward``
     - ``sum_lane`` = h mod 2, ``sum_bank`` of its sum, ``spectrum_bank``,
       ``prn``
   * - ``DpOpInverse``
     - ``spectrum_bank`` of its hypothesis, ``code_bank`` of the job, ``prn``,
       ``rotate_bins`` = r(k), ``bin_slot``, ``cell_offset``, ``first_block``
       = (b = 0), ``last_block`` = (b = N - 1), ``power_scale`` of K (see
       Power scale), ``generation`` = the command's search generation
   * - ``DpOpReplica``
     - ``prn`` of the source, ``replica_phase`` = R, ``spectrum_bank``
   * - ``DpOpLeak``
     - ``spectrum_bank`` of its replica frame, ``code_bank`` of the
       candidate, ``prn`` of the candidate, ``rotate_bins`` = kq,
       ``cell_offset`` = (2,048 - c - d) mod 2,048

Here j is the fine index of lane 0, and Ds is the Doppler of that fine index at
the middle coarse index of the pass, k = q x Cp + floor((Cn - 1) / 2). The code
Doppler terms are

* e(D) = (D x 178,667 + 2^15) >>> 16, which is 2^32 x D / 1,575.42 MHz
* ``code_drift`` = -e(Ds) modulo 2^32, because the datapath counts the drift
  as a growing code delay, which a positive Doppler makes negative
* ``cell_offset`` = ((b x K x e(D(k, j)) + 2^20) >>> 21) mod 2,048, with
  the Doppler D(k, j) of the inverse frame's own bin, so every bin of a pass
  has its own offset. The accumulator applies it to the code cell before it
  takes the window, which keeps each bin's cells inside the bin (bul_nca,
  Accumulation).

A signal with positive Doppler has its correlation peak move to lower output
indices by b x K x 2,048 x D / 1,575.42 MHz samples at block b, so adding this
offset keeps the peak in the code cell it had in block 0, across the wrap at
2,048 as well.

.. list-table:: Accumulator pass
   :header-rows: 1

   * - Field
     - Value
   * - ``num_bins``
     - Fn x Cn
   * - ``cells_log2``
     - 11 for cold, log2 W for assisted
   * - ``window_start``
     - 0 for cold, window_start for assisted
   * - ``threshold_factor``
     - ``search_cfg_i.threshold_factor``

Power scale
-----------

Every inverse frame of a pass carries the power scale of the pass's K in
``power_scale``: ``mult`` and ``shift`` from the table of the search datapath
(bul_search_datapath, Power scale), which is the constant table module
bul_search_power_scale. The search phase takes K = ``k_ms`` and the
verification phase K = ``verify_k_ms``. Frames that the check phase sends
through the accumulator to measure a tracked source use the candidate's
``k_ms`` and so share the candidate's scale, which keeps the log-domain
comparisons of the check free of any scale term. The leakage frames need no
scale because the datapath gives their power on its fixed leakage scale.

The scheduler looks both scales up when a command starts and holds them for
the command, so the table is off every timing path of the issue logic.

The scale and the generation are the pass tag of every inverse frame. They
travel with the frame through the datapath into the accumulator, which
returns them with each bin result, and the record takes them from the bin
result. A search commit that lands while a command runs can therefore never
reach a frame already issued. Because the scale and generation are held for
the command and passes of two commands never overlap, the values in the
records are those given under Result records, which an assertion checks.

Data bits
---------

Each phase that sums samples reads the data-bit entry of every PRN it will
search. The search phase reads them after the regions are acquired, for the
PRN set of the command. The verification phase reads them when it starts,
for the PRNs whose candidate passed the check. The scheduler walks the set in
increasing PRN order and reads one entry per clock: ``databit_read_o`` is high
for one clock with ``databit_prn_o`` = PRN - 1, and the entry is taken from
``databit_entry_i`` two clocks later. The host interface takes the table with
the search bank at the take, so every entry stays the same for the whole
command. The check phase reads no entries. Its measurement sums use the
search phase's entries, which stay in place until the verification phase reads
its own.

For a phase whose span starts at receiver ms T (T0 in the search phase, Tv in
the verification phase, as in the records) and a PRN entry with ``edge_ms``,
``edge_sample``, ``bit_count`` (above 32 taken as 32) and ``signs``:

* D = 2,048 x (``edge_ms`` - T) + ``edge_sample`` is the span sample at which
  bit 0 starts, with ``edge_ms`` - T taken as a 32-bit two's complement
  difference.
* Span sample s lies in bit j(s) = floor((s - D) / 40,960), at position
  u(s) = s - D - 40,960 x j(s), from 0 to 40,959, inside that bit.
* Block b of the phase (K = ``k_ms`` in the search phase, ``verify_k_ms`` in
  the verification phase) covers span samples s\ :sub:`b` = 2,048 x K x b
  to s\ :sub:`b` + 2,048 x K - 1. It is covered when j(s\ :sub:`b`) >= 0 and
  j(s\ :sub:`b` + 2,048 x K - 1) <= ``bit_count`` - 1, so an entry with
  ``bit_count`` 0 covers nothing.

The arithmetic needs no divider. T - ``edge_ms`` is split into 20 q + r with
a reciprocal multiply, which gives j and u of the span's first sample, and
each block moves u by 2,048 K and carries whole bits into j. An entry whose
``edge_ms`` is more than 4,095 ms from T covers no block, which is also what
the definition gives, because 32 bits last 640 ms.

When K is above 20 and a block of the phase is not covered, the PRN is not
searched in that phase. Because the blocks of a phase follow each other, this
is the case when j(0) < 0 or j(2,048 x K x N - 1) > ``bit_count`` - 1, with N
the phase's blocks. The PRN gets one record with status
``ResultDataBitsMissing`` (8), described under Result records. A PRN refused
in the search phase has no candidates, and a candidate refused in the
verification phase is not verified and not handed off. When K is 20 or less
no PRN is refused, and each block is summed with wipe-off when it is covered
and without it otherwise.

The Sum operations of block b carry the bits that cover it. With j = j(s\
:sub:`b`) and u = u(s\ :sub:`b`) of a covered block:

.. list-table:: Data-bit fields of a Sum
   :header-rows: 1

   * - Field
     - Value
   * - ``bit_edge_ms``, ``bit_edge_sample``
     - floor(E / 2,048) and E mod 2,048, with E = 0 when u = 0 and
       E = 40,960 - u otherwise, the first bit edge after the block's
       first sample
   * - ``data_signs`` bit p (p = 0 to 7)
     - ``signs`` bit n of the entry, with n = j + p when u > 0 and
       n = j + p - 1 when u = 0, and 0 when n is outside 0 to
       ``bit_count`` - 1 or when u = 0 and p = 0

A block that is not covered has the three fields 0, so the datapath sums it
without wipe-off. Every sum of a block carries the same fields, in every pass
of the job. Inverted signs give the same detection, but the powers of a
command can differ in their low bits from those with the original signs,
because the FFT's rounding is not symmetric about zero.

Result records
--------------

A search command writes its records in three groups, in this order: the
search records of every bin (``phase`` 0), the check records (``phase`` 1) and
the verification records (``phase`` 2). ``last_of_command`` is 1 on the last
record of the command, whichever group it belongs to, and 0 on every other
record. Every record has ``header.record_type`` = ``RecordResult``,
``header.generation`` = the command's search generation (a bin record takes
it from the bin result's pass tag, which carries that value),
``header.seq_number`` = 0 (filled by the ring writer) and ``command_id`` from
the command. Fields not listed below are 0.

A PRN that a phase refuses for missing data bits (see Data bits) gets one
record in that phase, and these records come first in the phase, in
increasing PRN order: in the search phase before the first search record, in
the verification phase after the last check record and before the first
verification record. When every PRN of the search phase is refused, the
command has no check and no verification phase, and when every candidate is
refused, it has no verification records. The last refusal record then ends
the command.

Output stage
~~~~~~~~~~~~

Every record source presents its record from its own register: the bin
records of the results unit, the check records, the verification records, the
refusal records (formed from the next set of pending refusals, so the
register always shows the lowest pending PRN) and the status record, whose
fields are registers of the command. The scheduler takes one record at a time
from the source of its phase and only while the output stage has room, which
is a count of the records taken and not yet accepted by the port. It never
depends on ``result_ready_i`` in the same clock.

A taken record passes through a select register and then a hold register,
which keeps it until its ``last_of_command`` is known: 0 when the next record
of the command reaches the select register, 1 when the command has reached
its final state with no record left. The marked record then enters a
two-entry queue whose head drives ``result_valid_o`` and ``result_o``. Every
wide register of the stage is loaded from registered controls, so neither
``result_ready_i`` nor a source's valid reaches a 512-bit load enable in one
clock. Up to three records of a command can be in the stage, and a record
reaches the port three clocks after it is taken at the earliest.

.. list-table:: Refusal record for missing data bits
   :header-rows: 1

   * - Field
     - Value
   * - ``header.flags``
     - ``ResultDataBitsMissing`` (8)
   * - ``prn``
     - PRN - 1
   * - ``phase``
     - 0 in the search phase, 2 in the verification phase
   * - ``time_tag_ms``
     - T0 in the search phase, Tv in the verification phase

The scheduler takes the accumulator's bin results in slot order and writes one
search record per bin, in the order jobs, passes, slots.
``nca_result_ready_o`` is high when the record register is free, the
candidate table has finished the previous bin and the scheduler is in the
search phase. In the check phase it is high while a measurement waits for its
bin result, which is taken without a record. In the verification phase it is
high when the bin register that feeds the verification is free. The
verification takes a bin from that register only while it collects the bins
of a job, so the results of the next job wait while it interpolates, forms
the record of the previous one and requests its handoff. It is low in every
other state of the command and in the clock of the engine clear.

.. list-table:: Search record (phase 0)
   :header-rows: 1

   * - Field
     - Value
   * - ``header.flags``
     - ``ResultOk``
   * - ``prn``
     - PRN - 1 of the job
   * - ``bin_slot``
     - Accumulator slot of the bin in its pass
   * - ``phase``
     - 0
   * - ``detected``
     - ``peaks[0].power`` > ``threshold`` (24-bit power zero-extended)
   * - ``saturated``
     - The bin result's ``saturated``, the flag of the whole pass
   * - ``power_scale_mult``, ``power_scale_shift``
     - The power scale of K = ``k_ms`` (see Power scale), taken from the bin
       result's pass tag
   * - ``time_tag_ms``
     - T0 = ``time_tag_ms`` of the search region + ``search_start_ms``, read
       when the region is acquired
   * - ``doppler_hz``
     - D(k, j) of the bin
   * - ``floor``, ``threshold``
     - From the bin result
   * - ``peaks``
     - The four peaks of the bin result, reserved bits 0

A command that ends without search records (a refusal, an abort, a
capture-out) writes one record with ``header.flags`` the status,
``last_of_command`` 1, and every other field 0.

Candidate table
---------------

The candidate table keeps, for every PRN of the command, up to four distinct
peaks of that PRN's search phase, strongest first. It is filled while the
search records are formed and is read by the check and verification phases.
A candidate entry holds the peak's ``power`` and ``code_cell``, and the
``doppler_hz``, ``bin_slot``, ``floor`` and ``threshold`` of its bin.

Each job starts with an empty list. The peaks of every bin result are offered
to the list in record order and, within a bin, in the order ``peaks[0]`` to
``peaks[3]``. A peak is offered only if its power, zero-extended, is above the
bin's ``threshold``. Two peaks are near when the cyclic distance of their code
cells, min(\|a - b\|, 2,048 - \|a - b\|), is 2 or less. An offered peak p is
handled as follows:

#. If an entry near p has a power equal to or above p's power, p is dropped.
#. Otherwise every entry near p is removed, and p is inserted below every
   entry of greater or equal power. If the list then holds five entries, the
   last is removed.

At the end of the job the first Q entries of the list become the PRN's
candidates, ranked 0 (strongest) to Q - 1, with Q = ``max_candidates``
limited to 1 to 4 (0 acts as 1, 5 to 7 act as 4). A PRN without an entry has
no candidate. The table lasts until the command ends.

Check phase
-----------

The check phase starts when the last search record has been formed and the
candidate table holds the last job. It walks the PRNs that have candidates in
increasing PRN order. For a PRN it checks candidate rank 0. If the candidate
passes, the PRN's remaining candidates are not checked and the candidate goes
on to the verification phase. If it is rejected, rank 1 is checked, and so on.

A PRN whose candidates are rejected at every rank is not verified and not
handed off. It gets no verification record, and the check record of its last
candidate has ``exhausted`` set (word 5 bit 30), so you can tell from the
records alone that the PRN was searched, had candidates and was not detected.
The search records of the PRN still show its peaks.

Log-domain measures
~~~~~~~~~~~~~~~~~~~

Powers are compared in units of 1/256 octave, with an integer logarithm and
no divider. For an unsigned x below 2^32:

* λ(x) = 0 for x <= 1. Otherwise, with e = floor(log2 x) (the position of the
  leading one), λ(x) = 256 x e + floor((x - 2^e) x 256 / 2^e), that is e and
  the eight bits that follow the leading one.
* A margin m in dB/4 becomes μ(m) = (m x 5,443 + 128) >> 8.
* A C/N0 value n in 0.01 dB-Hz becomes γ(n) = (n x 3,483 + 2,048) >> 12.

Every power that the check compares (a candidate's, a candidate source's and
a measured one) comes from a pass of the same command with the same K and the
same blocks, so the passes share one power scale and no conversion is made.

Stronger sources
~~~~~~~~~~~~~~~~

The candidate under check has PRN p, power Pc, code cell c, Doppler Dc (its
``doppler_hz``) and floor Fc. Its sources are taken in this order, and each
is tested on its own:

#. Tracked channels 0 to 23, from the channel latch of the search region
   (see Channel latch). Only latched values are used, so a channel that was
   reassigned after the capture is still checked as the satellite it tracked
   then. A channel is a possible source when its latched entry is active and
   its latched PRN s is not p. Its Doppler is
   Ds = (``carrier_freq`` x 8,184,000 + 2^31) >>> 32, with the 32-bit signed
   word and a 64-bit product, and its replica phase is R as given under
   Channel latch. Its power is measured in the capture (see Tracked-source
   measurement), and its log power is Λs = λ(Pm), where Pm is the measured
   power for the candidate's wipe-off set.
#. The rank-0 candidates of the other PRNs of the command, in increasing PRN
   order, whatever their own check outcome. Such a candidate of PRN s with
   power Ps, cell cs and Doppler Ds has the replica phase
   R = 1,023 x ((2,048 - cs) mod 2,048). Its log power is Λs = λ(Ps) when
   its wipe-off set equals the candidate's, which is the case exactly when
   both sets are empty (see Tracked-source measurement). Otherwise its power
   is measured in the capture with the candidate's wipe-off (see
   Candidate-source measurement) and Λs = λ(Pm).

With Δ = Ds - Dc and kq = floor((Δ + 500) / 1,000), the Doppler test passes
when kq lies in -16 to 15 and \|Δ - 1,000 x kq\| <= T, signed. The
tolerance T is the larger of ``doppler_tolerance_hz`` and the error that the
search grid alone allows. The candidate's Doppler is a bin centre, and the
lobe it found can lie up to half the spacing to the next bin centre away. A
candidate source's Doppler is another bin centre. The bin width b is
therefore the largest spacing between adjacent bin centres of the grid, with
s = ``fine_step_hz``:

* b = max(s, 1,000 - (F - 1) x s) when F is above 1. When F x s is below
  1 kHz, the F fine bins of one coarse index are followed by a gap of
  1,000 - (F - 1) x s Hz before the first bin of the next one, and a lobe in
  that gap is up to half of it from the nearest bin centre.
* b = 1,000 Hz when F is 1.

The tolerances are then:

* T = max(``doppler_tolerance_hz``, (b + 1) >> 1) for a tracked source, and
* T = max(``doppler_tolerance_hz``, b) for a candidate source.

For the benchmark grid (s = 125 Hz, F = 8) b is 125 Hz, so T is at least
63 Hz for a tracked source and 125 Hz for a candidate source. For F = 2 and
s = 200 Hz, b is 800 Hz and T is at least 400 Hz for a tracked source, so a
channel at 0 Hz passes against a candidate in the bin at -200 Hz. With F = 1 every source passes the
Doppler test, because a 1 kHz bin cannot tell a lobe's fine Doppler. A
source qualifies when the Doppler test passes and
Λs - λ(Pc) >= μ(``check_margin``), signed.

The latched C/N0 of a channel only decides whether the channel is measured
for the candidate. With Λe = λ(Fc) + γ(cn0) + λ(K) - 2,548, where cn0 is the
latched C/N0, K is ``k_ms`` and 2,548 is λ(1,000), the channel is selected
when the Doppler test passes and either cn0 is 0 or
Λe + 510 - λ(Pc) >= μ(``check_margin``), signed. The 510 is μ(24), an
allowance of 6 dB for an estimate that reads low, as it does while the
carrier phase error of a channel that has just reached PLL is still large. A
cn0 of 0 means that the channel had no estimate at the latch (FLL pull-in, or
PLL before its first estimate), and such a channel is always selected. A
channel that is not selected is not a source of the candidate and costs no
frames. A selected channel is measured unless it already has a measurement
for the candidate's wipe-off set, and it then qualifies or not by its
measured power like any other source.

Tracked-source measurement
~~~~~~~~~~~~~~~~~~~~~~~~~~

A measurement searches the latched PRN s over the search span at the
channel's Doppler and code phase carried to T0, with the blocks, N and
data-bit wipe-off of the candidate's PRN p, and takes the largest power
within two cells of the carried code phase. The leakage into p carries the
product of the source's data bits and p's wipe-off, so the measurement must
carry the same product, or a source whose bits cancel in a long block would
not qualify while its leakage does.

The wipe-off set of PRN p is empty when p's data-bit entry has a
``bit_count`` of 0 or an ``edge_ms`` more than 4,095 ms from T0 (see Data
bits), which is always the case when the command has no host bits, and is p's
own otherwise. An own set whose bits happen to cover no block gives the same
sums as the empty set, so only the number of measurements differs. A channel is measured at most once
per command for the empty set, and at most once per PRN for a PRN's own set.
Measurements for the empty set are kept until the end of the check phase, and
those for p's own set until the check moves on to the next PRN, so a PRN's own
set is never needed again.

The measurement runs where the selected channel is reached in the walk of
sources. The leakage frames of the previous source are issued first and the
scheduler waits until every frame of the check phase is done and the
accumulator has no open pass. The measurement is then one accumulator pass of
one bin over the search span:

* cm = (2,048 - floor((R + 511) / 1,023)) mod 2,048, the cell of the carried
  code phase, with R from the channel latch.
* Wm = (``carrier_freq`` x 1,023 + 2^7) >>> 8 modulo 2^32, the fine NCO word of
  the channel's Doppler (exact, because 8.184 / 2.048 = 1,023 / 256).
* The pass has ``num_bins`` 1, ``cells_log2`` 6, ``window_start``
  (cm - 32) mod 2,048 and ``threshold_factor`` as in the search phase.

.. list-table:: Operations of a measurement (fields not listed are 0)
   :header-rows: 1

   * - Operation
     - Fields
   * - ``DpOpCode``
     - ``prn`` = s, ``code_bank`` as given under Leakage pass
   * - ``DpOpSum`` of block b
     - ``read_port`` = ``sum_bank`` = b mod 2, ``region`` =
       ``search_region``, ``start_offset`` = (``search_start_ms`` + b x K) x
       2,048, ``k_ms`` = K, ``fine_freq0`` = ``fine_freq1`` = Wm,
       ``code_drift`` = -e(Ds), ``prn`` = p, and ``data_signs``,
       ``bit_edge_ms`` and ``bit_edge_sample`` of p's block b as in the
       search phase when the set is p's own (0 for the empty set)
   * - ``DpOpForward`` of block b
     - ``sum_lane`` 0, ``sum_bank`` = b mod 2, ``spectrum_bank`` = the next
       spectrum bank of the check phase, ``prn`` = s
   * - ``DpOpInverse`` of block b
     - ``spectrum_bank`` of block b's forward frame, ``code_bank`` of the
       measurement, ``prn`` = s, ``rotate_bins`` 0, ``bin_slot`` 0,
       ``cell_offset`` = ((b x K x e(Ds) + 2^20) >>> 21) mod 2,048,
       ``first_block`` = (b = 0), ``last_block`` = (b = N - 1),
       ``power_scale`` of ``k_ms`` as in the search phase

The operations follow the rules of the search streams (see Operation order)
with one hypothesis per block: the code frame first, a sum into a sum bank
whose previous forward frame has been issued, a forward frame when its sum
is done, and an inverse frame when its forward frame and the code frame are
done and the pass has started. ``nca_pass_valid_o`` pulses once, before the
first inverse frame, and at most four frames are outstanding. The frames
are issued in the order C, F0, F1, I0, F2, I1 and so on to F(N - 1), I(N - 2)
and I(N - 1), each waiting for its operands, and the sums in the order S0 to
S(N - 1), each as soon as its bank is free. When a sum and a frame are both
ready the frame goes first. Spectrum banks continue the check phase's
alternation, and the code bank follows the rule under Leakage pass.

The bin result of the pass is not written as a record. The measured power Pm
is the largest ``power`` of its four peaks whose ``code_cell`` is within
cyclic distance 2 of cm, or 0 when none is, in which case the channel cannot
qualify. The check goes on when the result has been taken and
``nca_pass_done_i`` has been seen.

A measurement has 2N + 1 frames and N sums of K ms. The two sum banks read
through their own ports, so two sums run at once, and the FFT is fed during
the blocks when a sum of K ms takes no longer than two blocks' frames, that
is for K of 4 ms or less. For a larger K the reads set the pace and a block
takes about 1,024 K clocks against 4,096 clocks of frames. Each measurement
also costs the first sum (about 2,048 K clocks) and the drain of its pass
(about 6,000 clocks) with the FFT idle, so a measurement takes about
max(4,096, 1,024 K) x N + 2,048 K + 8,000 clocks. The leakage frames of the
candidate follow at once, with the usual look-ahead. A command measures at
most 24 channels for the empty set, and only channels that the C/N0 selects,
so a command with no tracked channel near its candidates has no measurement
and no extra cost (the benchmark command of Phase order and FFT load is such
a command).

Candidate-source measurement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A candidate source's own search power was summed with its own wipe-off set.
When that set differs from the candidate's, the leakage into the candidate
carries the product of the source's bits and the candidate's wipe-off, which
the search power does not show: a strong PRN without host bits whose bits
change inside the blocks can read 14 dB low in its own search while its
leakage into a PRN with host bits stays whole. Such a source is therefore
measured like a tracked source, with the candidate's blocks, N and wipe-off.
Its Doppler is known only to its search bin, so it is measured on fine
Doppler bins 1/(2K) apart across that bin, and its power is the largest. The
span is limited to the main lobe of the source's own coherent block, 1/K
either side of the bin's frequency, because a source further from the bin's
frequency would not have been detected there.

The source is measured when its Doppler test passes and its wipe-off set
differs from the candidate's. Its own power selects nothing, because the
cancellation of its bits has no bound. Each PRN is measured at most once per
command for the empty set and at most once per candidate PRN for that PRN's
own set, and the measurements are kept like those of the tracked channels.
With K = ``k_ms`` and the bin width b of Stronger sources, the measurement
has M sub-bins:

* M = min(4, max(1, ceil(b x K / 500))), so that M sub-bins 500 / K Hz
  apart span the bin, or its middle 2,000 / K Hz when the bin is wider.
  When b is at most 2,000 / K Hz, the true Doppler of a source detected in
  the bin is within 250 / K Hz of one of them (0.9 dB of loss at most). A
  wider bin, such as the gap of a grid with F x s below 1 kHz, can hold a
  source up to b / 2 from Ds and more than 1,000 / K Hz from every sub-bin,
  and its measured power then reads low by more than that bound.
* H = floor(2^19 / K), half the fine NCO step of 500 / K Hz.
* Wc(i) = (((Ds x 137,438,953 + 2^15) >>> 16) + (2i - M + 1) x H) mod 2^32
  for i = 0 to M - 1, the fine word of sub-bin i around the source's
  Doppler Ds.

For the benchmark (b = 125 Hz, K = 4) M is 1, and for a 25 Hz bin at
K = 100 ms M is 4, at -7.5, -2.5, 2.5 and 7.5 Hz from Ds. A source found
10 Hz from the centre of that bin is then measured 2.5 Hz from its Doppler.

It runs where the source is reached in the walk of sources, after the
leakage frames of the previous source are done, as a tracked-source
measurement does. The measurement is M passes of one bin, run back to back
in the order i = 0 to M - 1, each a tracked-source measurement pass as given in the table of
Tracked-source measurement with these values: the source PRN s, the cell
cm = cs, ``fine_freq0`` = ``fine_freq1`` = Wc(i), ``code_drift`` = -e(Ds)
and the inverse ``cell_offset`` from e(Ds) for every sub-bin. The code frame
is issued once, before the first pass, into the code bank given under
Leakage pass, and every pass reads it. Spectrum banks continue the check
phase's alternation with every forward frame. Each pass starts when the
previous pass's result has been taken and its ``nca_pass_done_i`` seen. The
measured power Pm is the largest over the passes of the largest peak power
within cyclic distance 2 of cs, and the measurement is saturated when any of
its passes is. A measurement costs M times the frames and sums of a
tracked-source measurement plus one code frame. With F = 1 every source
passes the Doppler test, so in a command whose PRNs all have host bits each
candidate measures the best candidate of every other PRN, up to 31
measurements of up to four passes. A fine grid keeps this to the few sources
whose Doppler matches.

Leakage pass
~~~~~~~~~~~~

Before the first leakage pass of a candidate the scheduler issues a
``DpOpCode`` of PRN p into the next code bank. Each qualifying source then
gets six frames: a ``DpOpReplica`` of the source's PRN at its replica phase R
into the next spectrum bank, and five ``DpOpLeak`` that read that spectrum
bank and the candidate's code bank with ``rotate_bins`` = kq and
``cell_offset`` = (2,048 - c - d) mod 2,048, for d = -2, -1, 0, 1 and 2 in
that order. Leakage frame d returns the leakage power X(d), the power of the
inverse output at cell (c + d) mod 2,048 on the leakage scale, on which the
replica's own correlation peak is about 2^22. The leakage power of the source
is the largest of the five, X = max X(d), and its predicted leakage into the
candidate is

   Λleak = Λs + λ(X) - 5,632

where 5,632 is λ(2^22). The five cells cover echoes of the source delayed by
up to about a chip: such an echo moves every leakage lobe of the source by
its delay, so a lobe that the direct path places up to two cells beside c
reaches c through the echo. Λleak is a signed value and is not limited, so a
source whose leakage power would be below one unit gives a negative Λleak.
When every leakage pass of the candidate is done, Λmax is the largest Λleak
of its sources, compared as signed values. When several sources give the
same largest Λleak, the one tested first (in the source order above) is the
source of Λmax. The candidate is rejected when a source qualified and
λ(Pc) - Λmax < μ(``leak_margin``), with this exact, signed Λmax. A rejected
candidate gets status ``ResultCrossRejected``, and a candidate that passes
gets ``ResultOk``.

The check record carries Λmax limited to 0 to 8,191 in an unsigned 13-bit
field, so a negative Λmax is written as 0 while the record still names the
source that gave it. The limit applies to the record only, never to the
comparisons.

Frames of the check phase are issued like those of the search phase: the
replica frame of the next source comes before the leakage frames of the
current one, so the FFT stays fed while a candidate has sources. The order is
therefore C, R0, R1, L0 x 5, R2, L1 x 5 and so on, ending with the last
source's five leakage frames. A measurement breaks this chain: the leakage
frames of the source before it are issued and done before the measurement's
code frame. Code banks alternate with every code frame and spectrum banks
with every replica frame and every forward frame of a measurement, both
starting from bank 0 at the start of the check phase, and the verification
phase starts its banks from 0 again like a command start.

The candidate's code frame is issued once, and its leakage frames read that
bank until the candidate is decided, so a measurement must not refill it. A
measurement that comes before the candidate's code frame takes the next code
bank, and the candidate's code frame then takes the one after. A measurement
that comes after the candidate's code frame takes the bank that does not hold
the candidate's code spectrum and does not advance the alternation, so every
later measurement of the candidate takes that same bank. For a candidate with
selected channels 2, 5 and 9, each measured and qualifying, the code banks
are 0 (channel 2), 1 (candidate), 0 (channel 5) and 0 (channel 9), and every
leakage frame reads bank 1. The next candidate's first code frame then takes
bank 0.

Echoes and the leak margin
~~~~~~~~~~~~~~~~~~~~~~~~~~

Λleak predicts the leakage of one path from the source's measured peak, the
largest power within two cells of its code phase (a tracked channel's
measurement, a candidate source's measurement or its own peak). Echoes within about a chip of
the direct path add to the leakage at some lobes more than they add to the
peak, and an echo that arrives out of phase lowers the peak, so the real
leakage can exceed Λleak by a few dB. The check does not predict from each
resolved peak, because echoes closer than a chip are not resolved at two
cells a chip. It allows for them in the margin instead.

The recommended ``leak_margin`` is 36 (9 dB), which the cross-correlation
tests use. The field has no default and resets to 0 with the rest of the
search bank. The 9 dB are 6 dB for the noise in the candidate's power plus
3 dB for echoes. The 3 dB is the worst excess of the real leakage over
Λleak, rounded up to a whole dB, that
``dv/tb/search_scheduler/leakage_echoes.py`` finds for the strong satellite
of the requirements' cross-correlation case, which is the worst echo case
among the channel studies' cases that the tests use for a strong source:
2.77 dB, with echoes of 0.25 chip at -9 dB and 0.9 chip at -12 dB in every
echo phase from 0 to 0.9 cycle in steps of 0.1 cycle, over six PRN pairs, two
code delays and Doppler offsets of -5 to 5 kHz, at every leakage lobe within
3 dB of the largest of its search. A weak satellite that is not a leakage
lobe of a stronger one lies 10 dB or more below it and at an unrelated code
phase. Its headroom over the largest C/A cross-correlation at whole-kHz
offsets (about -21 dB) is then about 11 dB, which the recommended margin
leaves room for.

A source seen only through echoes of similar strength is not covered. For a
first ray followed by echoes of 0.4 chip at -4 dB and 1.1 chips at -9 dB the
script finds up to 7.3 dB of excess, and a leakage lobe of such a source can
pass the check with the recommended margin. A larger ``leak_margin`` covers it
at the cost of rejecting weak satellites within that margin of a leakage lobe.

.. list-table:: Check record (phase 1), one per checked candidate
   :header-rows: 1

   * - Field
     - Value
   * - ``header.flags``
     - ``ResultOk`` or ``ResultCrossRejected``
   * - ``prn``
     - PRN - 1 of the candidate
   * - ``bin_slot``
     - The candidate's ``bin_slot``
   * - ``phase``
     - 1
   * - ``detected``
     - 1 when the candidate passes
   * - ``saturated``
     - The ``saturated`` of the candidate's search pass, or of the
       measurement of any channel or candidate source measured for the
       candidate
   * - ``time_tag_ms``
     - T0, as in the search records
   * - ``doppler_hz``, ``floor``, ``threshold``
     - The candidate's Doppler, floor and threshold
   * - ``peaks[0]``
     - The candidate's ``code_cell`` and ``power``. Bits 36:35 hold its rank.
   * - ``peaks[1]`` (word 5)
     - Bits 12:0 Λmax limited to 0 to 8,191 (0 when no source qualified),
       bits 21:16 the number of qualifying sources, bits 29:24 the source of
       Λmax (channel number 0 to 23, or 32 + PRN - 1 for a candidate source,
       0 when none), bit 30 ``exhausted`` (the candidate is rejected and is
       the PRN's last, so every rank of the PRN was rejected), bit 31 set
       when a source qualified, bit 32 ``latch_missing`` (the search region's
       latch was given up, so no tracked channel was checked)
   * - ``peaks[2]`` (word 6)
     - Bits 23:0 the power of the source of Λmax (Pm of a channel or of a
       measured candidate source, Ps of a candidate source with the
       candidate's wipe-off set), bits 31:24 the latched assignment count of that
       channel (0 for a candidate source), both 0 when no source qualified
   * - ``peaks[3]``
     - 0

Channel latch
-------------

When a region becomes valid (``capture_done_i``, at the end of a snapshot or
at a ring freeze) the scheduler latches all 24 channels for that region. It
pulses ``latch_request_o``, which the time base holds until it can serve it
(see the time base document, Latch requests), and stores the 24 entries of the
first epoch whose channel 0 entry reaches ``meas_valid_i`` in the clock after
the request or later. Every entry is stored with
the region: ``active``, ``prn``, ``assignment``, the low 32 bits of
``sample_count`` (S), ``code_chip``, ``code_frac_1024``, ``carrier_freq``,
``code_rate``, and the ``cn0`` of the channel's ``chan_status_i`` in the clock
the entry arrives. The check phase reads nothing else about a channel, so a
reassignment, a commit or a loss of lock after the capture does not change
the check. Requests of several regions are served one at a time in region
order, each with its own request and epoch. Because the latch epoch is an
ordinary measurement epoch, its records also enter the measurement ring. The
latch takes the lanes' entries directly, so a latch epoch that the
measurement ring drops for lack of room is still latched. A region's latch
stays until the region becomes valid again, which cannot happen while a
command owns it. Before its first latch a region's entries are all inactive.

An entry is active when its channel runs on the epoch sample: the channel
tracks, or it starts its assignment on that sample. A disabled or stopped
channel, a channel whose assignment waits for its start sample, and a
disabled channel whose handoff is still pending are inactive, because their
NCOs follow no satellite at the epoch. Such a channel is not a tracked source
of the check. A satellite that an earlier command handed off to a channel
that has not started yet is still checked as a candidate source when its PRN
is searched by the command. The latch does not read such a channel's start
values, so the host must keep the PRN of every handoff whose channel has not
started by the capture in the mask of each later command on that region, or
that satellite is not checked as a source of the command's candidates.

The latch is never dropped and its time is bounded. The time base serves a
request on the first DFE sample strobed at least one clock after it, whether
or not a periodic epoch is due. The scheduler sees each strobe in the low
bits of ``time_status_i.sample_count``, and the channel 0 entry of the
serving epoch arrives within 4 clocks of that, which an assertion checks. The
12 entries of each lane then arrive in 12 clocks and are written to the store
in 72 clocks. With the DFE strobing a sample every 12 clocks the region's
entries are therefore stored within 128 clocks of its ``latch_request_o``. A
region whose ``capture_done_i`` arrives while other regions wait is served
after them, so every region is latched within 520 clocks of its
``capture_done_i`` (four latches and one read that had started).

When the front end has stopped (``fe_valid_i`` low, as after a capture in a
short wake window) no epoch can come. A latch that has seen no DFE strobe
1,024 clocks after its request is given up: the region's entries read as
inactive, so the check runs with the candidate sources alone, and every
check record of a command on that region has ``latch_missing`` set (word 5
bit 32). The request stays in the time base and gives an ordinary epoch when
samples return, which the latch does not take.

The latch store does one thing at a time. A latch goes first: a read by the
check phase waits while the latch of any region is pending or running, and is
served in about five clocks once none is. The check therefore reads a
region's entries only after that region's own latch has been stored or given
up, because the region became valid, and its latch was pending, before the
command acquired it. While the DFE strobes, a read waits at most 520 clocks
plus its own five, and with the front end stopped at most four given-up
latches of 1,024 clocks. An abort or the end of the command clears a read
that waits or runs (see Abort), so no read is left in the store for a later
command.

The check phase carries each tracked channel's code phase from the latched
sample back, or forward, to the first DFE sample of receiver ms T0 with the
channel's own code rate. This is what places the replica of a ring region,
whose time tag is its oldest sample and not the latch, at the right chip.

* Φ = 1,024 x ``code_chip`` + ``code_frac_1024``, the code phase in 1/1,024
  chip at S
* ΔD = ((T0 x 16,368 - S) mod 2^32, as a signed 32-bit value) >>> 1, the DFE
  samples from S to T0
* Q = 2Φ + ((ΔD x ``code_rate`` + 2^20) >>> 21), with a 64-bit signed
  product, the code phase at T0 in 1/2,048 chip
* R = (Q + 511) mod (1,023 x 2,048), from 0 to 2,095,103

The offset of 511 places replica sample n, which represents the DFE stream
(1,023 n + 511) / 256 DFE samples after the millisecond's first DFE sample,
at the chip that the channel has there.

Verification phase
------------------

The verification phase starts when the last check record has been formed.
It runs one job for every PRN whose candidate passed the check, in increasing
PRN order. The job searches the verification span around the candidate,
with cell c and Doppler Dc, in a single accumulator pass:

* V = ``verify_steps``, sv = ``verify_step_hz``, Kv = ``verify_k_ms`` and
  Nv = ``verify_n``.
* The pass has Fv = 2V + 1 hypotheses h = 0 to 2V with the Doppler
  Dv(h) = Dc + sv x (h - V), one coarse index with ``rotate_bins`` 0, and
  Fv bins, hypothesis h in slot h.
* ``cells_log2`` = 6 and ``window_start`` = (c - 32) mod 2,048.
* Block b reads Kv ms of ``verify_region`` from ``verify_start_ms`` + b x Kv.
* Fine words: Sv = (sv x 137,438,953 + 2^15) >>> 16,
  Bv = ((Dc - V x sv) x 137,438,953 + 2^15) >>> 16, and
  word(h) = Bv + h x Sv modulo 2^32.

The operations are those of a search pass with these values: the sum of pair
u carries ``fine_freq0`` = word(2u), ``fine_freq1`` = word(2u) + Sv and
``code_drift`` = -e(Dv(2u)), the inverse frame of hypothesis h has
``cell_offset`` = ((b x Kv x e(Dv(h)) + 2^20) >>> 21) mod 2,048, and the
pass has ``threshold_factor`` as in the search phase. The verification jobs
follow each other through the same issue streams as search passes, with the
same look-ahead across jobs.

Peak and interpolation
~~~~~~~~~~~~~~~~~~~~~~

The bin results of a job are not written as records. From them the scheduler
takes Pv(h), the ``peaks[0].power`` of slot h, and picks h*, the slot with the
largest Pv (the lowest slot on a tie). The bin h* gives P0 = Pv(h*), its floor
F*, its threshold and its four peaks, with c* = ``peaks[0].code_cell``.

Both interpolations use the same quotient of non-negative integers a and d:
q(a, d) = min(8, floor(16 a / d)), and 0 when d is 0. It is computed by
restoring division, one quotient bit per step.

* Doppler: when 0 < h* < 2V, with Pm = Pv(h* - 1) and Pp = Pv(h* + 1),
  n = Pp - Pm and d = 2 x (2 P0 - Pm - Pp), the offset is
  δf = sign(n) x q(\|n\|, d) in 1/16 step. At the edges of the grid δf = 0.
  The refined Doppler is Dr = Dv(h*) + ((δf x sv) >>> 4).
* Code: Lm is the power of the first of ``peaks[1..3]`` of bin h* whose cell
  is (c* - 1) mod 2,048, or 0 when there is none, and Lp likewise for
  (c* + 1) mod 2,048. With n = Lp - Lm and d = 2 x (2 P0 - Lm - Lp), the code
  fraction is δc = sign(n) x q(\|n\|, d) in 1/16 cell, so the refined code
  position is c* + δc / 16 cells.

The candidate is confirmed when λ(P0) - λ(F*) >= μ(``verify_margin``),
signed, and c* is near the checked cell c (cyclic distance 2 or less). A peak
elsewhere in the window belongs to another signal, often a leakage lobe of a
stronger source that the check did not test, so it does not confirm the
candidate.

.. list-table:: Verification record (phase 2), one per verified candidate
   :header-rows: 1

   * - Field
     - Value
   * - ``header.flags``
     - ``ResultOk`` when confirmed, else ``ResultNotConfirmed``
   * - ``prn``
     - PRN - 1 of the candidate
   * - ``bin_slot``
     - h*
   * - ``phase``
     - 2
   * - ``detected``
     - 1 when confirmed
   * - ``saturated``
     - The ``saturated`` of bin h*
   * - ``time_tag_ms``
     - Tv = ``time_tag_ms`` of the verification region + ``verify_start_ms``,
       read when the region is acquired
   * - ``doppler_hz``
     - Dv(h*)
   * - ``floor``, ``threshold``
     - F* and the threshold of bin h*
   * - ``peaks``
     - The four peaks of bin h*. Word 4 bits 39:35 hold δc (5-bit two's
       complement) and word 5 bits 63:35 hold Dr (29-bit two's complement).

Handoff
-------

When ``flags`` bit 0 is set, ``pool_busy_o`` equals
``search_cfg_i.handoff_pool`` from the clock after the checks pass to the clock
of ``cmd_done_o``, and 0 otherwise. Only confirmed candidates are handed off,
in the order of their verification records. Each goes to the lowest-numbered
channel of the pool that this command has not used yet. When every pool
channel has been used, the detection is only reported. The handoff request
is made in the clock after the candidate's verification record is formed,
and the handoff of the last one is completed before the command's last record
is presented.

A handoff is meant to place the channel within 25 Hz and 0.1 chip of the
satellite at ``start_sample``. The refined Doppler is within 25 Hz in a
calculated 95 % or more of the handoffs of confirmed candidates when the
verification meets all of these conditions:

* ``verify_steps`` x ``verify_step_hz`` is at least b / 2 +
  ``verify_step_hz``, with b the bin width of the search grid (see Stronger
  sources), so that the satellite lies inside the verification grid. A peak
  in the first or last slot is not interpolated and is handed off at the
  Doppler of that slot.
* ``verify_k_ms`` is at least 4, and ``verify_step_hz`` x ``verify_k_ms`` is
  at most 400 (100 Hz steps at 4 ms, 50 Hz at 8 ms). With shorter blocks the
  noise sets the error, and with coarser steps the slots beside the peak lie
  too far down the main lobe for the interpolation.
* The verification peak is at least 20 dB over the floor when ``verify_n``
  is 1, 17 dB when it is 2 or 3, and 14 dB when it is 4 or more. A
  ``verify_margin`` of 80, 68 or 56 enforces this to within the 0.26 dB
  error of λ.
* ``verify_n`` is at least 2, or no data-bit transition of the satellite
  falls inside a verification block, or every block of the verification
  span is covered by the PRN's data-bit entry (*Bulrush-GPS interface
  specification*, Data bits for high-sensitivity search).

At the limits of the first three conditions, without data bits, 97.4 to
97.8 % of the handoffs are within 25 Hz at ``verify_k_ms`` 4 and 100 % at
8 ms. The last condition is needed because a sign change inside a block
splits the block's Doppler response into two lobes either side of the
satellite (140 to 190 Hz away at 4 ms), each 3 to 4 dB below the peak it
would have had. With one block the largest slot then lies on a lobe and the
interpolation refines toward it. For a satellite that sends 50 bit/s data
and has no covering entry, 93 % of the confirmed handoffs are within 25 Hz
at ``verify_k_ms`` 4 and ``verify_n`` 1, and 87 % at ``verify_k_ms`` 8, when
the peak is 10 dB or more above the limit. With two or more blocks the
other blocks keep the largest slot at the satellite, because the split
response is symmetric about it, and at least 97 % are within 25 Hz. At the
limit itself most of the blocks with a sign change fail the confirmation
instead.

The code phase at the verification span comes from c* + δc / 16 through P0
below, which places it on the received code. The interpolation fits a
parabola to the powers of a peak that falls off over two cells on each
side, so it pulls the estimate toward the centre of cell c*. Without noise
the error depends on where the code epoch lies within the cell and ranges
from -0.11 to +0.11 chip (0.059 chip rms) with no front-end filter and from
-0.074 to +0.078 chip (0.048 chip rms) behind a 2 MHz filter, with a mean of
0.002 chip. At the limits above, 95 % of the handoffs are within 0.121 to
0.125 chip of the received code at the span with no front-end filter and
within 0.109 to 0.113 chip behind a 2 MHz filter, and only 86 to 92 % are
within 0.1 chip. The 0.1 chip is therefore not reached in 95 % of the
handoffs, even at the span.

The code phase is carried from the verification span to ``start_sample``
with the refined Doppler, so a Doppler error of 25 Hz moves it by 0.016 chip
per second. The bound that 95 % of the handoffs meet grows to 0.13 to
0.14 chip 2 s after the span and to 0.175 to 0.19 chip 5 s after it.

A locked prompt sits 1/16 chip behind the received code, because the soft
replica of the correlator lane covers the 1/8 chip after the prompt phase.
A handed-off channel therefore starts with its prompt 0.063 chip ahead of
the phase at which it will lock, on average, and 95 % of the handoffs at the
limits are within 0.16 to 0.17 chip of that phase.

``make handoff-accuracy`` computes these figures by Monte Carlo, 20,000
trials per setting. It applies the interpolation and the confirmation rule
of Peak and interpolation, in their integer form, to a correlation model.
The code of PRN 1 passes through the band-limiting filter of the test front
end (none, or 2 MHz), the mixer and half-band filter of the DFE and the
intervals of the acquisition resampler, and is correlated with the search
replica. Each block adds complex Gaussian noise, correlated over the slots
as the block's frequency response gives and over neighbouring cells as the
replica and the interval sums give, and the floor adds the signal energy of
every frame to the mean noise. The satellite's Doppler is uniform over a
1 kHz search bin, its code epoch uniform within a cell, and data-bit edges
uniform relative to the blocks with a sign change at each edge with
probability 1/2. The signal is set so that the mean peak over the floor is
at the limit, and only confirmed candidates are counted. The 2-bit
quantization of the capture, the NCO tables and the FFT rounding are not
modelled. The script fails when the share within 25 Hz is below 95 % at any
limit without data bits.

The fields are computed from the refined Doppler D = Dr (Hz), the cell c = c*
with the fraction δc, the verification span's time tag T0 = Tv, and Tn, the
``time_status_i.ms_count`` sampled when the handoff unit takes the request.
That is the clock after the request is made, unless an earlier handoff is
still waiting for ``handoff_ready_i``. All products are exact and the results
are taken modulo 2^32 unless stated. The handoff unit carries D in 17 bits,
so the fields are as below only for a D below 65,536 Hz in magnitude.

.. list-table:: Handoff fields
   :header-rows: 1

   * - Field
     - Value
   * - ``channel``
     - Lowest unused channel of the pool
   * - ``prn``
     - PRN - 1 of the candidate
   * - ``start_sample``
     - Ts x 16,368, with Ts = Tn + 4 (the start of a receiver ms 3 to 4 ms
       ahead)
   * - ``carrier_freq``
     - (D x 34,393,326 + 2^15) >>> 16, that is 2^32 x D / 8.184 MHz
   * - ``code_rate``
     - 2^29 + dr, with dr = (D x 5,717,332 + 2^23) >>> 24, that is
       2^29 x D / 1,575.42 MHz
   * - ``code_chip``, ``code_frac``
     - P >> 32 and P mod 2^32, where P is defined below

The code phase is carried in units of 2^-32 chip. Acquisition sample c of a
millisecond represents the DFE stream at (1,023 x c + 511) / 256 DFE samples
after the millisecond's first DFE sample, because each sample is the sum of
an interval of about four DFE samples whose mean centroid is 511/256 DFE
samples late. A code epoch at the refined position c + δc / 16 therefore puts
the code phase at the first DFE sample of receiver ms T0 at

* P0 = (-(1,023 x (16 c + δc) + 8,176) x 2^17) mod (1,023 x 2^32)

From there the phase is carried to ``start_sample`` with the rate that the
tracking channel will use. Over Ts - T0 whole milliseconds (taken as an
unsigned 32-bit difference) the code advances 1,023 chips plus
(Ts - T0) x 8,184 x dr, so

* P = (P0 + (Ts - T0) x 8,184 x dr) mod (1,023 x 2^32)

with the product signed and at least 64 bits wide and the modulo giving a value
from 0 to 1,023 x 2^32 - 1. The mapping of receiver ms to sample count,
``start_sample`` = Ts x 16,368, holds while ``ms_count`` has not wrapped since
reset.

Phase order and FFT load
------------------------

The phases follow each other without overlap in their records, and the FFT
work of each phase is issued back to back. The search phase issues its frames
as described under Operation order. The check phase starts as soon as the last
search record is formed, which is a few hundred clocks after the last inverse
frame, and issues its code, replica and leakage frames with one frame of
look-ahead. The verification phase plans its passes from the table and
issues them through the search streams, so its first sum starts within a few
tens of clocks of the last check record (the data-bit reads take one clock
per PRN and about ten more), and its frames follow each other like those of
a search pass.

For the benchmark command (8 PRNs, 96 ms search span and 32 ms verification
span of the same region, ±1.5 kHz, ±32 chips, K = 4, N = 24) the search phase
feeds 8 x (2 x 24 x 16 + 1) = 6,152 frames, and a verification with Kv = 4,
Nv = 8 and V = 2 feeds 8 x (8 x 10 + 1) = 648 frames. The gaps are the first
sum of each phase (about 8,200 clocks each), the drain of the search phase and
of the last verification pass (about 6,000 clocks each) and the decisions of
the check phase (about 500 clocks per PRN without a qualifying source), so
the FFT is busy for about 99% of the command. Each qualifying source adds six
frames and each checked candidate with sources adds one code frame and about
6,000 clocks of drain. Each measurement of a tracked channel adds the cost
given under Tracked-source measurement. The benchmark command has no tracked
channel, so it has no measurement.

``make test-search_scheduler`` runs a command of the benchmark shape with 2
PRNs and N = 12 against a datapath model that feeds frames back to back,
except that an inverse or leakage frame waits for its products (2,059 clocks
in a product stage that forms one frame at a time, starting when the frame
two before has been fed for 1,024 clocks), and measures the FFT input busy
for 98.94% of the clocks from the command's start to its last record, check
and verification phases included.
The testbench also runs the one-bin-pass shape: an assisted search of 8 PRNs
with one Doppler bin each (``doppler_half_width_hz`` 0, ``fine_steps`` 1) and
a code window of all 2,048 cells (``code_half_width`` above 512), K = 2 and
N = 4 in one case and N = 1 in another, with scripted accumulator results. A
job is then one pass of one bin, and each block of it takes one sum, one
forward and one inverse frame, so the FFT runs three frames (N = 1) or nine
(N = 4) per PRN while the two read ports sum 4,096 clocks per block. The
passes of consecutive PRNs follow each other without waiting for results.
Both cases must keep the FFT input busy for at least 90% of the clocks of the
whole command, from its start to its last record, as for the benchmark shape.
``make test-search_scheduler`` measured 93.43% of 265,238 clocks at N = 4 and
86.70% of 205,517 clocks at N = 1, so the N = 1 case misses the figure (see
the known issues). The search phase alone, from its first
frame to its end, is busy for 93.86% and 88.46%. At N = 1 it holds only 24
frames, so the wait for the first sum (4,096 clocks, of which the code frame
fills 2,048) and the last frame's FFT latency weigh most, and every inverse
frame waits about 100 clocks for its products, because only the next job's
code and forward frames lie between it and its own forward frame.

The same testbench run with the plusarg ``+full_benchmark`` searches the 8
PRNs with N = 24, Kv = 1, Nv = 32 and V = 3 and measured 99.29% of 20,098,359
clocks. Both runs use scripted accumulator results, so the number of
candidates and leakage passes follows the script rather than real signals.

Command timing
--------------

.. list-table::
   :header-rows: 1

   * - Step
     - Clock
   * - Command leaves the queue
     - t, the first clock with the scheduler idle and the queue not empty
   * - ``search_take_o``
     - t + 1
   * - Checks, on the bank taken at t + 1
     - t + 3
   * - ``acquire_valid_o`` for the search region
     - t + 4, when the checks pass
   * - ``acquire_valid_o`` for a separate verification region
     - t + 5
   * - ``databit_read_o`` for the first PRN of the search phase
     - the clock after the last acquire, then one PRN per clock
   * - Status record on ``result_valid_o``
     - t + 7 for a failed check, t + 8 or t + 10 for a refused acquire
   * - Release of each owned region
     - one per clock, starting in the clock after the last record of a
       search command (of whichever phase) is formed and the last handoff
       has left
   * - Final record on ``result_valid_o``
     - two clocks after the last release, or four when it is a status
       record (abort, capture-out)
   * - ``cmd_done_o``
     - the clock in which ``result_ready_i`` takes the final record

Capture-out
-----------

A capture-out command acquires ``search_region``, then presents
``capout_valid_o`` with ``capout_region_o`` = ``search_region``,
``capout_word_offset_o`` = ``search_start_ms`` x 128, ``capout_words_o`` =
``capture_words`` and ``capout_address_o`` = ``capture_address`` until
``capout_ready_i``. It waits for ``capout_done_i``, releases the region and
writes one record with ``ResultOk``, or ``ResultBusError`` when
``capout_error_i`` is high with ``capout_done_i``.

Abort
-----

An ``abort_i`` pulse stops the running command. The scheduler stops issuing at
once (no ``dp_op_valid_o`` and no ``nca_pass_valid_o`` from the clock after the
pulse), pulses ``dp_abort_o`` in the clock after the pulse, and stops taking bin
results. The abort works the same way in every phase of a search command: while the
data bits are read or refusal records written, in the search phase, during a
leakage pass, a measurement or a wait for a latch read of the check phase,
and in the verification phase. It waits until ``dp_idle_i`` and
``nca_idle_i`` are both high and no handoff is on the port. It then releases
every region the command owns, one per clock, and pulses ``abort_done_o`` in
the clock after the last release.

The engine clear, in the clock after ``abort_i`` (with ``dp_abort_o``), zeroes
the count of open passes, the count of outstanding frames and the count of
outstanding last-block frames of Operation order, and the next phase opens
its first pass under the first-pass rule. This is needed because the datapath
gives no done for an operation that it drops and the accumulator gives no
``nca_pass_done_i`` for a pass that its abort clears, so the counts would
otherwise never return to 0 and the next command would never issue.

For a search command the regions are released and ``abort_done_o`` pulses
within 8,192 clocks of ``abort_i``, which an assertion checks. The
datapath's own drain (at most one frame being fed and the read requests
already accepted) takes about 4,200 clocks of that bound. Two rules keep the
bound whatever the rest of the block does:

* The engine clear, in the clock after ``abort_i`` (with ``dp_abort_o``),
  also clears a latch read that the check phase has asked for and that waits
  or runs in the latch store. The store drops it without a result, and it
  never answers a later read. A latch of a region that waits or runs goes
  on, because the latch belongs to the region and not to the command.
* A handoff on the port that ``handoff_ready_i`` has not taken by the clock
  of the engine clear is withdrawn: ``handoff_valid_o`` is low from the
  second clock after ``abort_i``, and the handoff is not made. A handoff
  taken in the clock of ``abort_i`` or in the clock of the engine clear is
  made. This includes a handoff first presented in the clock of the engine
  clear, whose computation ended in the clock of ``abort_i``. No handoff is
  presented after the engine clear. The
  abort therefore does not wait on ``handoff_ready_i``, and a handoff being
  computed is dropped by the same clear. This is the one case in which
  ``handoff_valid_o`` falls without a transfer.

For a capture-out command that has presented ``capout_valid_o`` or whose
transfer was accepted, ``capout_abort_o`` pulses in the clock after
``abort_i``, and the scheduler then waits for ``capout_done_i`` as in a normal
transfer before it releases the region. The host interface ends the transfer
at the abort request. In the block, ``capout_abort_o`` drives the host
interface's ``capout_abort_i``, and the 8,192-clock bound holds when the
host interface ends a transfer within about 8,000 clocks of the request.

After the release the command writes its final record with ``ResultAborted``
(when a record is still waiting in the record register, that record leaves
first). Records the accumulator had not delivered are dropped, and so are the
refusal records not yet written, the rest of the grid, the rest of the check and verification phases and a handoff
that had not been taken.
``cmd_done_o`` pulses when the aborted record is accepted. The queue is not
affected, and the next command starts after that. Because a command's first
pass waits for the previous command's last result (see Operation order),
every frame in flight at an abort belongs to the aborted command, and the
accumulator's abort clears both of its result sets. The next command's records
are therefore exactly those it gives without the abort.

The other cases are:

* No command runs: ``abort_done_o`` pulses in the next clock and nothing else
  changes.
* The command is releasing its regions at its normal end, or its final record
  is waiting to leave: ``abort_done_o`` pulses in the next clock and the
  command ends with its own final record.
* The command is between its take and its checks, so nothing is owned: the
  command still reaches its checks, so that the record carries the generation
  of its take, and then ends with the aborted record at once instead.
  ``abort_done_o`` pulses in the clock after the checks.
* An acquire is refused in the clock of the abort: the command ends with
  ``ResultRegionNotValid`` as it would without the abort, and ``abort_done_o``
  pulses in the next clock.

Activity and reset
------------------

``active_o`` is high from the clock of the take pulse to the clock in which
``cmd_done_o`` pulses.

Reset empties the queue, drops the running command and every plan, forgets
every owned region (the capture buffer is reset with it) and holds every
valid output and pulse low. ``cmd_ready_o`` is low in reset and in the first
clock after it.
