Capture buffer (bul_capture_buffer)
===================================

The capture buffer records the acquisition sample stream in 16 single-port
SRAMs of 1,024 x 64 bits, one per segment of 8 ms, 262,144 samples in all.
Up to four regions, each a run of whole segments, are captured as a snapshot
or as a ring. A captured region is owned by search jobs while they read it
through two search read ports at one sample per clock each, and a DMA port
streams regions out as 64-bit words.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bul_capture_buffer``
     - Word packing, the 16 RAMs with their output registers, RAM arbitration
   * - ``bul_capture_buffer_regions``
     - Region table, commands, ownership and write positions
   * - ``bul_capture_buffer_read_port``
     - One search read port (two instances)
   * - ``bul_capture_buffer_dma_port``
     - DMA read port
   * - ``bul_capture_buffer_fetch``
     - Request setup and word address generation for a port
   * - ``bul_capture_buffer_queue``
     - Four-entry prefetch queue in flops

Storage layout
--------------

A word holds 16 consecutive samples. Sample j of a word (j = 0 first in time)
sits in bits [4j+3:4j] as an ``acq_sample_t`` (bit 3 I sign, bit 2 I
magnitude, bit 1 Q sign, bit 0 Q magnitude). A block of one millisecond is
2,048 samples, or 128 words, and always starts on a word that is a multiple
of 128, so a segment holds exactly 8 blocks.

A region covers the segments (first_segment + m) mod 16 for m = 0 to
num_segments - 1, so a region may wrap from segment 15 to segment 0. Its
length is L = 16,384 * num_segments samples. Region position p (0 to L - 1)
is word p / 16, sample p mod 16, and region word w lies in segment
(first_segment + w / 1024) mod 16 at macro address w mod 1024. Two regions
share a segment when their segment sets intersect.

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
   * - ``acq_valid_i``, ``acq_sample_i``
     - in
     - logic, ``acq_sample_t``
     - Acquisition sample stream
   * - ``acq_block_start_i``, ``acq_ms_i``
     - in
     - logic, logic [31:0]
     - First sample of a block and the block's receiver ms
   * - ``region_cfg_i``
     - in
     - ``region_cfg_t`` [3:0]
     - First segment, number of segments, snapshot start ms per region
   * - ``region_cmd_valid_i``, ``region_cmd_region_i``, ``region_cmd_i``
     - in
     - logic, logic [1:0], ``region_cmd_e``
     - Region command, one clock
   * - ``region_status_o``
     - out
     - ``region_status_t`` [3:0]
     - State, owner count, time tag, wrap point, refusal flag
   * - ``capture_done_o``, ``capture_refused_o``
     - out
     - logic [3:0]
     - One-clock pulses per region
   * - ``acquire_valid_i``, ``acquire_region_i``, ``acquire_ok_o``
     - in, in, out
     - logic, logic [1:0], logic
     - Ownership request, answered in the same clock
   * - ``release_valid_i``, ``release_region_i``
     - in
     - logic, logic [1:0]
     - Ownership release
   * - ``read_req_valid_i``, ``read_req_ready_o``
     - in, out
     - logic [1:0]
     - Search read request handshake per port
   * - ``read_req_region_i``, ``read_req_offset_i``, ``read_req_length_i``
     - in
     - [1:0] of logic [1:0], [17:0], [18:0]
     - Region, sample offset from the oldest sample, length in samples
   * - ``read_valid_o``, ``read_ready_i``, ``read_sample_o``, ``read_last_o``
     - out, in, out, out
     - logic [1:0], ``acq_sample_t`` [1:0]
     - Search sample streams
   * - ``dma_req_valid_i``, ``dma_req_ready_o``
     - in, out
     - logic
     - DMA request handshake
   * - ``dma_req_region_i``, ``dma_req_word_offset_i``, ``dma_req_words_i``
     - in
     - logic [1:0], [13:0], [14:0]
     - Region, word offset from the oldest sample, number of words
   * - ``dma_valid_o``, ``dma_ready_i``, ``dma_data_o``, ``dma_last_o``
     - out, in, out, out
     - logic, logic, logic [63:0], logic
     - DMA word stream

All request and stream handshakes follow the usual valid/ready rule. A
transfer happens in a clock where both are high, and valid with its data
must then stay unchanged until it is taken.

Region status
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``state``
     - Idle, Capturing, Valid or Owned
   * - ``owners``
     - Number of owners, 0 to 7
   * - ``time_tag_ms``
     - Receiver ms of the oldest sample (the block at ``wrap_offset``)
   * - ``wrap_offset``
     - Region position of the oldest sample, a multiple of 2,048
   * - ``refused``
     - A capture command on this region was refused, cleared by the next
       accepted command on it
   * - ``num_segments``
     - Size of the region in segments, taken from ``region_cfg_i`` when a
       Snapshot or Ring command is accepted, 0 after reset

``time_tag_ms`` and ``wrap_offset`` are meaningful in Valid and Owned and keep
their last values otherwise.

Writing
-------

The writer packs the incoming samples into a word. The sample with
``acq_block_start_i`` high is sample 0 of word 0 of a block, and the sample
count inside the block selects the word and the place in it. A completed word
is written in the clock after its 16th sample arrives, to every region that
is capturing and has started, at that region's write position. Samples that
arrive before the first block start after reset are not written. The
resampler always delivers whole blocks of 2,048 samples. Samples past 2,047
in a longer block would be dropped, and a block cut short would be followed
directly by the next one at the region's write position.

A region command is taken at the clock edge. In the clocks that follow,
a capture starts on the first sample with ``acq_block_start_i`` high that
arrives at least one clock after the command.

Snapshot
  The region is Capturing from the command on. It starts at the first block
  start whose ``acq_ms_i`` satisfies ``acq_ms_i - start_ms >= 0`` as a signed
  32-bit difference, so a ``start_ms`` that has passed starts at the next
  block. The region is filled once from position 0 with 8 * num_segments
  blocks. The region then becomes Valid with ``time_tag_ms`` equal to the
  first block's ms and ``wrap_offset`` equal to 0, and ``capture_done_o``
  pulses.

Ring
  The region is Capturing from the command on, starts at the next block start
  at position 0, and writes round and round until it is frozen.

Freeze
  A freeze on a region that is capturing as a ring is accepted. The ring stops
  after the next block-final sample (sample 2,047 of a block) that it writes
  and that arrives in the clock of the freeze or later. If the ring has not
  started yet, it writes one block and stops. The region then becomes Valid
  and ``capture_done_o`` pulses. If the ring has filled the region at least
  once, the oldest sample is the one after the last written sample, so
  ``wrap_offset`` is that position and ``time_tag_ms`` is the ms of the last
  block minus (8 * num_segments - 1). Otherwise ``wrap_offset`` is 0 and
  ``time_tag_ms`` is the ms of the first block written. A freeze on any other
  region is ignored. It is neither accepted nor refused.

The state becomes Valid, the status fields are updated and ``capture_done_o``
pulses two clocks after the final sample of the capture arrives. A capture
command accepted in the clock of the final sample or in the clock after it
takes precedence if it restarts the region or drops it for overlap. The region
then does not become Valid and ``capture_done_o`` does not pulse. The time tag
of a ring assumes that consecutive blocks carry consecutive ms counts, which
the time base guarantees.

A Snapshot or Ring command also restarts a region that is already Capturing
or Valid. The first segment and number of segments are taken from
``region_cfg_i`` when the command is accepted, and ``start_ms`` as well.
Later changes of ``region_cfg_i`` do not affect the region until its next
capture command.

Overlap and refusal
-------------------

A Snapshot or Ring command on region r is refused when any of the following
holds in the clock of the command:

* region r is Owned
* another region that is Owned shares a segment with the new segment set of r
* an acquire of region r, or of a region that shares a segment with the new
  segment set of r, is granted in the same clock
* ``num_segments`` is 0 or larger than 16

A refused command changes nothing except that ``capture_refused_o`` pulses
for region r in the next clock and ``refused`` is set. A release in the same
clock does not prevent a refusal.

When a command is accepted, every other region that shares a segment with the
new segment set of r and is Capturing or Valid becomes Idle, because its
contents are about to be overwritten. So two capturing regions never share
a segment, and a region that shares a segment with a capturing region is
never Valid or Owned.

Ownership
---------

The search scheduler acquires a region before a job reads it and releases it
after.

* ``acquire_ok_o`` is high in the clock of ``acquire_valid_i`` when the region
  is Valid or Owned, has fewer than 7 owners, and no Capturing region shares
  a segment with it. It depends only on the state at the start of the clock
  and the acquire inputs.
* A granted acquire increments ``owners`` and makes the region Owned.
* ``release_valid_i`` decrements ``owners``, and at zero the region returns to
  Valid. A release of a region with no owners is ignored (an assertion
  reports it).
* An acquire and a release in the same clock on one region cancel.

Because a capture command on an owned region is refused and an acquire is
refused while a capturing region shares a segment, the writer never writes a
segment of an owned region. An assertion checks this on every write.

Search read ports
-----------------

Each of the two ports takes a request of a region, a sample offset and a
length, and then streams ``length`` samples. The first sample is at region
position p0 = (``wrap_offset`` + offset) mod L, and sample n of the stream is
at position (p0 + n) mod L, so a read wraps within the region. The offset
must be less than L and the length at least 1 (assertions check both). The
region parameters are taken when the request is accepted, and the region
must stay Owned until the stream ends (an assertion checks every RAM read).
``read_last_o`` is high with the final sample.

``read_req_ready_o`` is high when the port has issued every word of its
previous request, which happens up to 64 samples before that stream ends. The
next stream then follows the previous one in order, normally without a gap.
The first sample of a stream is valid 5 clocks after its request is
accepted when the port is otherwise empty and no other port takes the same
RAM in those clocks.

Each port reads a word into a four-word prefetch queue and takes the samples
from it one per clock while ``read_ready_i`` is high. RAM access is granted
per macro in the fixed order writer, read port 0, read port 1, DMA port.
The writer needs one clock per 767 clocks and each read port one clock per
16 samples, so both read ports sustain one sample per clock with the writer
and the other port active, even on the same segment.

DMA read port
-------------

A DMA request names a region, a word offset from the oldest sample and a
number of words (1 to 16,384). Word k of the stream is region word
(``wrap_offset`` / 16 + word offset + k) mod (1,024 * num_segments). The word
offset must be less than 1,024 * num_segments. ``dma_last_o`` is high with the
final word. The DMA port has its own four-word queue and the lowest priority
for the RAMs. It may read a Valid or Owned region. Data read from a region
that is Capturing, Idle, or not written since reset is unknown.

Unwritten data
--------------

Reads return whatever the RAM holds. Parts of a region that were never
written since power-up, and the positions after a ring that was frozen before
it filled the region, return unknown data (random or X in simulation).

Reset
-----

Reset makes every region Idle with no owners, clears the status fields and
the pulses, sets every region to segment 0 alone (which only matters to a DMA
read of an Idle region), drops every request and stream, and empties the queues.
``read_req_ready_o``, ``dma_req_ready_o``, ``read_valid_o``, ``dma_valid_o``
and ``acquire_ok_o`` are low during reset, and the ready outputs also stay low
in the first clock after reset. The RAM contents are kept but no longer
belong to any region.
