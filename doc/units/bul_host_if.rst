===========
bul_host_if
===========

bul_host_if connects the baseband to the host. An AXI4-Lite slave gives the
host the registers of the register map, including the shadow, pending and
active configuration banks of the 24 channels and of the search engine. An
AXI4 manager reads search commands from a command ring in host memory, writes
acquisition results, measurements and correlator dumps into three record rings,
and streams capture-buffer regions to host memory for the scheduler. Interrupt
status is collected into one level interrupt.

The unit is built from these modules:

.. csv-table::
   :header: "module", "job"
   :widths: 26, 74

   "bul_host_if", "top of the unit, register read pipeline and interrupt events"
   "bul_host_axil_slave", "AXI4-Lite protocol, one read and one write at a time"
   "bul_host_regs", "global, DFE, time base, region and ring registers, read multiplexer"
   "bul_host_banks", "commit, global bank registers, write holds, read multiplexer"
   "bul_host_search_banks", "search bank, assistance and data-bit tables in SRAM, copy, take, scheduler reads"
   "bul_host_chan_banks", "channel banks in SRAM, copy, setup window, apply, handoff, loop processor read"
   "bul_host_bank_decode", "bank write selects and data copies, bank read decode"
   "bul_host_bank_pkg", "bank layout constants and word classes"
   "bul_host_notch_bank", "notch shadow, pending and active banks, DFE status words"
   "bul_host_manager", "AXI4 manager side, its rings and the capture-out refusal record"
   "bul_host_meas_packer", "measurement epoch buffer and measurement records"
   "bul_host_record_fifo", "four-record FIFO of one output ring"
   "bul_host_ring_writer", "sequence numbers, drops and bursts of one output ring"
   "bul_host_cmd_reader", "command ring reads"
   "bul_host_capture_out", "capture-out stream from the buffer DMA port"
   "bul_host_axi_arbiter", "write burst arbitration and response routing"

Ports
=====

Every port type is from ``bul_pkg``. The ``s_axil_*`` and ``m_axi_*`` ports are
the AXI4-Lite and AXI4 signals of the same names at the top level.

.. csv-table::
   :header: "port", "dir", "type", "meaning"
   :widths: 26, 5, 24, 45

   "clk_i, rst_ni", "in", "logic", "clock, asynchronous active-low reset"
   "s_axil_*", "", "", "AXI4-Lite slave, 16-bit address, 32-bit data"
   "m_axi_*", "", "", "AXI4 manager, 32-bit address, 64-bit data, 4-bit ID"
   "irq_o", "out", "logic", "level interrupt"
   "dfe_cfg_o", "out", "dfe_cfg_t", "DFE registers"
   "dfe_status_i", "in", "dfe_status_t", "AGC, blanker and notch status for the DFE registers"
   "notch_pending_o, notch_pending_valid_o, notch_pending_generation_o", "out", "notch_cfg_t [2], logic, [15:0]", "pending notch bank"
   "notch_apply_i, notch_apply_generation_i", "in", "logic, [15:0]", "the DFE takes the pending notch bank"
   "time_cfg_o", "out", "time_cfg_t", "time base registers"
   "meas_request_o", "out", "logic", "one-clock pulse per MEAS_REQUEST write"
   "time_status_i", "in", "time_status_t", "counters for the time base registers"
   "epoch_event_i, time_mark_event_i, pps_event_i", "in", "logic", "interrupt events"
   "region_cfg_o", "out", "region_cfg_t [4]", "region registers"
   "region_cmd_valid_o, region_cmd_region_o, region_cmd_o", "out", "logic, [1:0], region_cmd_e", "one-clock pulse per REGION_COMMAND write"
   "region_status_i", "in", "region_status_t [4]", "region state"
   "capture_done_i, capture_refused_i", "in", "logic [4]", "interrupt events, one bit per region"
   "chan_take_o, chan_pending_generation_o, chan_pending_valid_o", "out", "chan_take_t [24], [24][15:0], [24]", "take fields, generation and due bit of the pending channel banks"
   "bank_apply_i", "in", "bank_apply_t [2]", "a lane takes a pending bank"
   "slot_return_o", "out", "slot_return_t [2]", "slot fields of the taken bank, three clocks after the take"
   "active_read_i, active_channel_i", "in", "logic, [4:0]", "the loop processor reads one channel's active bank"
   "active_ready_o", "out", "logic", "the loop processor may read in this clock"
   "active_cfg_o", "out", "chan_cfg_t", "the bank read, two clocks after the read"
   "chan_status_i", "in", "chan_status_t [24]", "tracking state"
   "lock_lost_i", "in", "logic [24]", "one-clock loss-of-lock events"
   "meas_valid_i, meas_entry_i", "in", "logic [2], meas_entry_t [2]", "measurement entries, 12 per lane and epoch"
   "dump_record_valid_i, dump_record_ready_o, dump_record_i", "", "dump_record_t", "dump and soft-bit records"
   "dump_record_dropped_i", "in", "logic", "one-clock pulse per record the loop processor dropped"
   "search_take_i", "in", "logic", "a command asks to start"
   "search_ready_o", "out", "logic", "the command start may take the search bank (no copy runs)"
   "search_cfg_o", "out", "search_cfg_t", "active search fields, two clocks after the take"
   "assist_enable_o, search_generation_o", "out", "logic [32], [15:0]", "active enable bits and generation"
   "assist_read_i, assist_prn_i", "in", "logic, [4:0]", "read the active assistance entry of PRN ``assist_prn_i`` + 1"
   "assist_entry_o", "out", "assist_entry_t", "the entry read, two clocks after the read"
   "databit_read_i, databit_prn_i", "in", "logic, [4:0]", "read the active data-bit entry of PRN ``databit_prn_i`` + 1"
   "databit_entry_o", "out", "databit_entry_t", "the entry read, two clocks after the read"
   "cmd_valid_o, cmd_ready_i, cmd_o", "", "command_t", "commands to the scheduler"
   "abort_o", "out", "logic", "one-clock pulse per ABORT write"
   "abort_done_i, cmd_done_i", "in", "logic", "interrupt events"
   "search_active_i, fft_busy_i", "in", "logic", "performance counter inputs"
   "result_valid_i, result_ready_o, result_i", "", "result_record_t", "result records"
   "handoff_valid_i, handoff_ready_o, handoff_i", "", "handoff_t", "handoffs to channels"
   "pool_busy_i", "in", "logic [24]", "channels that belong to the scheduler"
   "capout_valid_i, capout_ready_o, capout_region_i, capout_word_offset_i, capout_words_i, capout_address_i", "", "", "capture-out requests"
   "capout_abort_i", "in", "logic", "one-clock pulse, stop the running capture-out stream"
   "capout_done_o, capout_error_o", "out", "logic", "capture-out completion"
   "dma_req_valid_o, dma_req_ready_i, dma_req_region_o, dma_req_word_offset_o, dma_req_words_o", "", "", "buffer DMA request"
   "dma_valid_i, dma_ready_o, dma_data_i, dma_last_i", "", "", "buffer DMA data"

AXI4-Lite slave
===============

The slave holds one write and one read. The write address and the write data are
accepted in either order, or in one clock, and are held until both are
present. The write is then performed in the next clock, and BVALID rises at the
end of that clock. The slave takes no new write address or data until the
response has been accepted.

Reads pass through a pipeline. In the first clock after the address handshake
the address is held and decoded, and the part of the unit that owns the
register registers its decode. The channel, search and assistance banks
register the kind of read, the bank copy, the channel or entry and the word,
and the other parts register a copy of the address. In the second clock the
banks move their decode one register on and the other parts copy the address
again. In the third clock the read is performed, that is, every part selects
its register and registers the value at the end of the clock. The banks index
the addressed word once, and a part that is not addressed registers zero. In
the fourth clock the slave registers the data and the response, and RVALID is
high from the end of that clock. ARREADY stays low from the address
handshake until RDATA has been accepted, so one read is in the pipeline at a
time. A read and a write performed in the same clock are independent, and the
read returns the value from before the write.

AWREADY, WREADY and ARREADY are low while ``rst_ni`` is low and in the first
clock after it rises. BVALID and RVALID are low in reset.

Banks
=====

Each of the 24 channels has a shadow bank and a pair of bank copies, one of
which is the active bank and the other the pending bank, chosen by a select
bit per channel in flops. The search bank (``search_cfg_t``, 32
``assist_entry_t`` and 32 ``databit_entry_t``) has a shadow copy and a pair
chosen the same way by one select bit. The host writes the
shadow banks, and a COMMIT write marks the dirty ones pending and copies
them to their pending copies in the background, as the interface
specification gives under Setup window.

The channel banks of a lane are held in one macro set of seven 64 x 64
single-port macros (``RM_IHPSG13_1P_64x64_c2_bm_bist`` behind
``bul_sram_1p``) side by side, so that a row of 448 bits holds one whole
``chan_cfg_t`` (436 bits). Row ``4 s + k`` holds copy k of slot s, where copy
0 is the shadow bank and copies 1 and 2 are the pair. Every macro output is
registered before any logic, and each lane runs one job at a time on its port:
a row read, a clock of macro access, a clock in which the registered row is
merged, and a row write. The jobs, in priority order, are a handoff (its
pending row, then its shadow row), the copy of one committed channel, a
register read and a shadow write. The lane's read of a taken bank has the port
first and the loop processor's read second, so both return their data a fixed
number of clocks after the read, and a job whose read or write meets one of
them waits a clock.

.. csv-table::
   :header: "job", "row read", "row written"
   :widths: 20, 40, 40

   "copy", "shadow", "the copy that is not active, ``handoff`` cleared"
   "shadow write", "shadow", "shadow, with the addressed word merged by its strobes"
   "handoff, pending", "pending copy if valid, else the active copy", "the pending copy after the handshake clock"
   "handoff, shadow", "shadow", "shadow, with the handoff fields"
   "register read", "the addressed copy", "none"

A commit sets the pending valid bit, the generation and a setup counter of
``S`` = 512 in the clock of the write and leaves the copy to the job. The
fields that decide a take (``chan_take_t``: ``enable``, ``reload``,
``handoff``, ``prn`` and ``dump_len`` of each channel's newest bank) are kept
in flops as part of the pending bank's state and loaded when the copy writes
the pending row, so the lane decides the take without a macro read.
``chan_pending_valid_o`` is a register that rises in the clock after the due
clock, so a lane's take point sees the bank only when it is due. The apply
flips the select bit, copies the generation and clears the valid bit, and
writes no RAM. The rest of the lane's slot fields are read from the new
active row after the take (see Channel apply).

The channel state in flops is, per channel, the take fields (11 bits), the
pending and active generations (2 x 16 bits), the setup counter (10 bits)
and the dirty, pending valid, due, select and copy bits (5 bits), 58 bits in
all and 1,392 bits for the 24 channels.

While a job or a copy runs, the unit holds a shadow write or COMMIT in the
slave and keeps ``handoff_ready_o`` low. While a channel shadow write or
COMMIT waits in the slave, ``handoff_ready_o`` is also low, so such a write is
performed as soon as the running job or copy ends and back-to-back handoffs
alternate with these writes. A queued bank read keeps the banks busy in the
same way, so it runs before the next handoff. A write to the search tables is
held while a handoff is offered.
A read of a channel-bank word chooses the copy in the clock in which its
request reaches the channel banks (the shadow copy, the pending copy if the
pending valid bit is set, and otherwise the active copy) and reads that row
in its job. Commits and handoffs performed after the request clock wait for
the read job, so the row does not change in between, and the read returns the
bank as it stood in the request clock even if the channel takes a bank before
the row is read. A COMMIT performed in the request clock itself is not held,
and its copy runs before the read job, so a read of a valid pending bank in that
clock returns the new commit's contents.

A copy of 12 channels per lane takes 60 clocks (five per channel) and one
clock more for each lane or loop-processor read that meets it. While a copy
runs, commits are held and handoffs are not taken, so each channel takes a
bank at most once during it, and its lane makes at most 12 reads. A copy
therefore ends within about 100 clocks, inside the bound of 200 clocks that
an assertion checks.

A channel takes a bank at most once in 24 clocks. A bank that a commit
writes is due 512 clocks later, and one that a handoff writes in the clock of
a take or later is due 16 clocks after it, so the channel's next take is at
least two passes (24 clocks) after the last. A lane therefore makes at most
12 reads in any 24 clocks.

A handoff is due 16 clocks after its handshake h. The job is chosen in clock
h + 1 and reads its base row from h + 2, and its write comes at least three
clocks after the read. While the job is queued or runs, ``active_ready_o`` is
low, so only lane reads can delay its read and its write, by one clock each.
There are at most 12 of them in the 16 clocks from h + 2, so the write is
performed by h + 17. A take at the take point h + 16 is seen by the lane in
h + 17, and the lane's row read comes in h + 18, one clock after the latest
write. An assertion checks that a lane never reads the row of a handoff whose
pending row is still to be written.

Channel apply
-------------

In the clock after a channel's take point its lane samples
``chan_pending_valid_o`` and the pending lane fields and, if the valid bit was
set, asserts ``bank_apply_i[lane]`` in the same clock with ``valid``, the channel number
(lane 0 applies channels 0 to 11 and lane 1 channels 12 to 23) and the
generation it read. At the end of that clock the select bit flips and the
pending generation becomes the active generation. A commit or handoff that
lands on the same channel in the same clock becomes the new pending bank in
the other copy of the pair. A lane must apply only a channel of its own whose
valid bit it read as set, with the generation it read, and the unit checks
this with assertions.

In the clock after an apply the unit reads the new active row of that channel
on the lane's port, ahead of every other access, and in the clock after that
it registers the macro output. ``slot_return_o[lane]`` carries ``valid``, the
slot and the ``slot_fields_t`` of the row (``spacing``, the two offsets and
the start fields) three clocks after the apply, and the lane writes its slot
registers then. A lane applies at most one channel per clock and at most 12
per DFE sample, so its reads never queue. For slot s of a sample strobed in
clock T the take is in T + 3 + s, the row read in T + 4 + s and the return
in T + 6 + s, and the slot's next pass starts in T + 13 + s, six clocks after
the lane has written the fields.

``chan_pending_valid_o``, ``chan_pending_generation_o`` and ``chan_take_o``
are registers that hold the state after the writes of the previous clock. A
commit or handoff that replaces a due bank in clock P therefore clears
``chan_pending_valid_o`` in P + 1, and a lane whose take point is P does not
take the replaced bank.

Loop processor read
-------------------

When ``active_read_i`` is high in clock t, ``active_cfg_o`` gives the active
bank of channel ``active_channel_i`` in clock t + 2, from the registered
macro output. The loop processor may read only in a clock where
``active_ready_o`` is high, which an assertion checks. It is low in the clock
after an apply on either lane, while that lane reads the taken bank, and while
a handoff's pending row is queued or being written. The read takes its lane's
port in clock t whatever job runs, and reads can come in every clock in which
``active_ready_o`` is high. After reset the unit writes every row with
the reset bank in its first 64 clocks, and the port must not be read before
then, which an assertion checks. The loop processor has no dump to process
that early.

Handoff
-------

``handoff_ready_o`` is high outside reset while no job, copy or queued request
is in the banks and no channel shadow write or COMMIT waits in the slave, and
a handoff is taken in a clock where both it and
``handoff_valid_i`` are high. For channel c = ``handoff_i.channel`` the unit
writes the pending bank of c with:

* all fields of the pending bank of c if its valid bit is set, and otherwise of
  the active bank of c,
* ``prn``, ``start_sample``, ``carrier_freq``, ``code_rate``, ``code_chip`` and
  ``code_frac`` from the handoff,
* ``enable`` = 1 and ``handoff`` = 1,
* the newest committed generation, which is the last value written to COMMIT
  before the clock of the handoff, and the valid bit set.

Taking the fields of a pending bank keeps a committed change that has not yet
reached the channel. The unit chooses the two rows in the clock of the
handshake, so a handoff in the clock of an apply of channel c is built on the
bank that the apply makes active and written into the other copy. The
pending row is written first and the shadow row of c then takes ``prn``,
``start_sample``, ``carrier_freq``, ``code_rate``, ``code_chip`` and
``code_frac`` from the handoff and ``enable`` = 1, so the host's next commit
keeps the channel on its new satellite. The dirty bit of c is not changed. A
shadow write or COMMIT never meets a handoff, because it is held while the
handoff's jobs run and a handoff is not taken while it waits.

Pool refusal
------------

While ``pool_busy_i[c]`` is high, a commit that finds channel c dirty refuses it.
COMMIT_REFUSED[c] and IRQ_STATUS bit 12 are set, and the shadow bank of c keeps
its contents and stays dirty, so the next commit after the pool is released
carries it. The other channels of the same commit are not affected.

Notch apply
-----------

The notch bank follows the channel rule with one taker. The pending notch bank,
its generation and its valid bit are driven on ``notch_pending_o``,
``notch_pending_generation_o`` and ``notch_pending_valid_o`` from registers.
At its apply sample the DFE takes the pending outputs in one clock and asserts
``notch_apply_i`` in the next with the generation it took on
``notch_apply_generation_i``. If that generation equals the pending generation,
the pending bank is copied to the active notch bank (0x180) at the end of the
clock and the valid bit is cleared. A commit of the notch bank in the clock in
which the DFE takes the outputs makes the pending generation differ from the
applied one, so the new bank stays pending. A commit in the clock of the apply
writes the new bank into the pending bank and leaves the valid bit set. Either
way the new bank applies at the following apply sample. The DFE must assert
``notch_apply_i`` only while the valid bit is set, and the unit checks this
with an assertion, together with a generation that differs from the pending one
only after a commit in the previous clock.

Search bank
-----------

Each copy of the search bank is held in its own set of three 64 x 64
single-port macros (``RM_IHPSG13_1P_64x64_c2_bm_bist`` behind
``bul_sram_1p``) side by side, so that a row of 192 bits is read at once.
Copy 0 is the shadow bank and copies 1 and 2 are the pair. Row p of a copy
holds PRN p + 1, its ``databit_entry_t`` in bits [80:0] and its
``assist_entry_t`` in bits [135:81], and row 32 holds the ``search_cfg_t``
(155 bits). The other rows are not used. After reset the unit writes the 33
rows in use of every copy with the reset bank in its first 33 clocks.
``search_ready_o`` is low and every register access to the tables is held or
waits until then.

Each copy's macro outputs are registered on the 155 bits of the row in use,
and the register holds a row in exactly the second clock after its read, so
each reader takes it then. Because every copy has its own port, the readers
of different copies never meet:

.. csv-table::
   :header: "copy", "read by", "written by"
   :widths: 20, 40, 40

   "shadow", "the copy, shadow register reads, shadow writes", "shadow writes (the addressed word merged by its strobes into the row read two clocks before)"
   "active", "the scheduler's reads and take, active register reads", "none"
   "pending", "none", "the copy"

A commit that finds the bank dirty sets the pending valid bit and the
generation in the clock of the write and starts the copy. The copy reads one
shadow row every clock and writes it into the pending copy two clocks later,
so it ends 35 clocks after the write whatever the scheduler does, well inside
the bound of 200 clocks that an assertion checks. A register job (a read
first, then a shadow write) runs when no copy runs and takes three clocks. A
read of the active copy also waits while the scheduler reads it, which is at
most one run of 32 clocks per phase (the data-bit entries of the phase's
PRNs) or one clock per search job (its assistance entry).

The state that stays in flops is the select bit, the dirty and pending valid
bits, the pending and active generations (32 bits) and three copies of the
32 assistance enable bits (96 bits): the shadow bits, which a write to word 2
of an entry sets together with its row, and the pair, which a commit loads
from the shadow bits in the clock of the write. A command start needs the
enable bits of every PRN at once to form its PRN set, which a macro cannot
give in one read.

A register read of the active bank reads the copy that the select bit names
in the clock of its row read, so a take between the read's address and its
row read gives the contents after the take. A read and a shadow write queued
together, for instance behind a copy, run read first.

Search take
~~~~~~~~~~~

``search_ready_o`` is low while a copy runs and during the reset walk. The
scheduler holds ``search_take_i`` high from its command start until it sees
``search_ready_o``, and the take is the clock in which both are high. If the
pending bank is valid, at the end of that clock the select bit flips, the
pending generation becomes the active generation and the pending valid bit
is cleared. A commit of the search bank in the same clock stays pending for
the next command, and its copy runs into the copy that has just become
pending. The take reads the search row of the copy that is active after it,
and ``search_cfg_o`` gives it in the second clock after the take. The
scheduler copies it in that clock. ``assist_enable_o`` and
``search_generation_o`` are registers and change only at a take.

Scheduler reads
~~~~~~~~~~~~~~~

When ``assist_read_i`` or ``databit_read_i`` is high in clock t,
``assist_entry_o`` or ``databit_entry_o`` gives the active entry of the PRN
read in clock t + 2, and is not held after that clock. Reads can come in
every clock, the two ports are never used in one clock, and neither is used in
the clock of a take, which assertions check. A read in the clock of a take
would see the copy that was active before it. The scheduler reads only while
a command runs, so a read never meets a take.

AXI4 manager
============

Every transaction uses INCR bursts of 64-bit beats (AxSIZE = 3), AxCACHE =
0b0011, AxPROT = 0 and, for writes, all eight strobes. Each source has its own
ID.

.. csv-table::
   :header: "ID", "source", "transactions", "outstanding"
   :widths: 6, 30, 40, 24

   "0", "command ring reader", "8-beat read per command", "1"
   "1", "result ring writer", "8-beat write per record", "4"
   "2", "measurement ring writer", "8-beat write per record", "4"
   "3", "dump ring writer", "8-beat write per record", "4"
   "4", "capture-out", "writes of 1 to 16 beats", "4"

The write sources are granted in round-robin order. The order among sources that are ready together is free, and software must not rely on it. A granted source sends its
write address and then every beat of its burst before the next source is
granted, so write data always follows write address order. Every beat of the
granted source enters a write buffer of two beats in the manager, which drives
WVALID, WDATA and WLAST from registers. The buffer takes a beat whenever it
has room, so WREADY reaches no source in the same clock, and a burst runs at
one beat per clock while WREADY stays high. The grant ends when the address
has been accepted and the last beat has entered the buffer. A beat reaches
the port one clock after it enters the buffer at the earliest, so the first
beat can be presented before the address when AWREADY is low, as AXI4 allows.
The capture-out stream holds up to two DMA words in a buffer of its own, and
``dma_ready_o`` is high while that buffer has room, so no handshake passes
straight from the buffer DMA port to the AXI4 port. Other sources can be granted while earlier
bursts wait for their responses. Responses are routed by ID from a register,
so a B response reaches its source one clock after the handshake. BREADY and
RREADY are high from the second clock after the logic leaves reset, because
every source can always take its responses.

Responses left over from before a reset
---------------------------------------

A reset can cut transactions that the interconnect completes afterwards. After
reset the manager accepts every B response and R beat, and it discards one
whose ID has no transaction outstanding. An ID that starts a new transaction
after reset can still meet such a leftover response and take it as its own, so
the host should only reset the block when the interconnect is idle or is reset
with it.

Rings
=====

Record k of a ring is at BASE_LO + (k mod 2^SIZE_LOG2) x 64, word 0 (the least
significant 64 bits of the record type) at the lowest address. A ring is full
when PRODUCER - CONSUMER is 2^SIZE_LOG2 or more.

Output rings
------------

The result, measurement and dump rings each have a FIFO of four records and a
sequence counter (SEQUENCE). Each record offered to an enabled ring receives the
next sequence number in ``header.seq_number``, whether it is kept or dropped, so
a dropped record leaves a gap. A record offered while the FIFO has room enters
the FIFO. When the FIFO is full, the record is held (``result_ready_o`` or
``dump_record_ready_o`` low) while the ring drains, which is while the ring is
enabled, not stopped and not full. When the FIFO is full and the ring does not
drain, the record is taken and dropped, and DROPPED counts it two clocks
later. The FIFO decides between waiting and dropping on the ring's fill level
of the previous clock. A disabled ring
takes and discards every record without giving it a number.

The writer writes the FIFO records in order, each with one 8-beat burst at
the next ring index, while the ring is enabled and not stopped and the index
is not a full ring ahead of CONSUMER. Every FIFO record can be in flight at
once, so up to four bursts of one ring wait for their responses, and they are
answered in order because they share the ring's ID. On an OKAY response the
oldest record leaves the FIFO, PRODUCER advances by one and the ring's
progress interrupt bit is set. On any other response the ring stops. STATUS
shows ``stopped`` and the response code, IRQ_STATUS bit 5 is set, PRODUCER does
not move, and the record stays in the FIFO. The bursts already started behind
it still get their responses, which are discarded, and their records stay in
the FIFO too, because they were written past the failed index. A stopped ring
starts no burst. Writing ``restart`` to CONTROL clears STATUS and removes every
record from the FIFO that is not in flight, and DROPPED counts the removed
records. SEQUENCE is not cleared, so the removed records leave a gap. A discarded burst that is still in flight at the restart is removed
when its response arrives and counted then, and the next record is written at
PRODUCER. Clearing ``enable`` lets the bursts in flight finish and keeps the
FIFO contents.

A beat leaves the FIFO in the clock in which the writer offers it. The writer
decodes the record and beat of its next W beat one clock ahead into one select
flop for each of the 32 beats of the FIFO, and the FIFO combines the beats
with an AND-OR multiplexer. Each select flop therefore drives the 64 gates of
one beat, and the path into the manager's write buffer starts from flops of
low fanout.

Result records (``result_record_t``) and dump records (``dump_record_t``) arrive
complete, and only ``header.seq_number`` is filled in. The dump ring also
carries soft-bit records (``softbit_record_t``, record type 4), which the loop
processor passes in a ``dump_record_t`` with its own header, and they are
written unchanged apart from the sequence number.

A pulse on ``dump_record_dropped_i`` is a record that the loop processor
offered and dropped itself. While the dump ring is enabled it takes the next
sequence number and DROPPED counts it, so it leaves a gap like a record
dropped here. When a record is taken in the same clock, the taken record gets
the lower number. A disabled ring ignores the pulse.

Record rate
-----------

A ring writes a record in 8 W beats and keeps up to four records in flight, so
its sustained rate is set either by the W channel or by the write response
latency L of the memory, counted in clocks from the last W beat of a burst to
its B response. With the W channel always ready, one ring alone sustains at
least

.. math::

   R(L) = \min\left(\frac{1}{10}, \frac{4}{L + 16}\right) \text{ records per clock}

which is 9.8 million records per second up to L = 24 and 1.8 million records
per second at L = 200. The rings and the capture-out stream share the W
channel, so their records together never exceed one per 10 clocks. The unit
test measures the rate of the result ring with the memory model at a fixed
response latency (``make test-host_if``):

.. csv-table::
   :header: "memory latency L", "W ready", "stated R(L)", "measured"
   :widths: 20, 15, 25, 25

   "1", "100%", "0.100", "0.100"
   "12", "100%", "0.100", "0.100"
   "40", "100%", "0.071", "0.0741"
   "200", "100%", "0.0185", "0.0187"
   "200", "70%", "0.0130 (70% of R)", "0.0182"

The rings share the write channels, so one ring never waits for another ring's
response.

Measurement records
-------------------

At an epoch each lane gives 12 ``meas_entry_t`` on ``meas_valid_i[lane]``, one
per clock, and there is no backpressure. The epoch begins in the first clock in
which either lane gives an entry and ends when both lanes have given 12. The
unit stores the epoch with the ``chan_status_i`` value of each entry's channel
in the clock the entry arrives. One epoch is buffered. Every entry of an epoch
carries the same ``epoch_number`` and ``sample_count``, because all channels
latch on one DFE sample, so the unit stores them once from the first entry
and checks the other entries against them with an assertion.

After the epoch ends, the unit walks the buffer, lane 0 entries first, each
lane in arrival order. It loads one entry into a record register in one clock
and offers it from that register from the next, so the walk takes two clocks per
entry and 48 clocks for an epoch whose records are all taken at once. It forms
one ``meas_record_t`` for each entry whose ``active`` bit is set and offers it
to the measurement ring as above. An entry whose ``active`` bit is clear is
skipped in its offer clock. While the FIFO is full and the ring drains, the
record waits in the record register and the rest of the epoch in the buffer.
The epoch counts as buffered up to and including the clock in which its last
entry is taken or skipped.

.. csv-table::
   :header: "record field", "value"
   :widths: 30, 70

   "header.seq_number", "from the ring"
   "header.generation", "``generation``"
   "header.record_type", "0x02 (measurement)"
   "header.flags", "0"
   "epoch_number, assignment, sample_count, code_epochs, carrier_freq, code_rate", "the entry fields"
   "channel, prn", "the entry fields, zero-extended (``prn`` is PRN minus one)"
   "mode, pll_lock, fll_lock, cn0", "``chan_status_i`` of the entry's channel"
   "code_phase_1024", "``code_chip`` x 1024 + ``code_frac_1024``"
   "carrier_phase_1024", "``carrier_phase_1024`` sign-extended to 64 bits"
   "reserved fields", "0"

If an epoch begins while the previous epoch is buffered, the whole new epoch is
dropped. EPOCHS_DROPPED counts it, no sequence number is used, and the gap
shows in the ``epoch_number`` of the records. An epoch whose entries are all
inactive is walked like any other, so an epoch that begins during that walk is
also dropped and counted. Epochs closer together than the time taken to walk
the previous epoch are therefore not all reported.

Command ring
------------

The reader reads the record at the CONSUMER index when the ring is enabled, not
stopped, PRODUCER differs from CONSUMER, and the previous command has been
taken. It gives the eight beats as ``command_t`` on ``cmd_o`` with ``cmd_valid_o``
held until ``cmd_ready_i``. At that handshake CONSUMER advances by one and
IRQ_STATUS bit 3 is set. If any beat of the read has an error response, the
command is discarded, the ring stops and reports it as an output ring does, and
CONSUMER does not move. ``restart`` clears the stop.

A capture-out command (opcode 3) whose ``capture_address`` has any of bits
[63:32] set is never given on ``cmd_o``. The reader counts the commands given
on ``cmd_o`` whose last result has not been taken (``cmd_done_i``), and holds
the refused command until that count is zero. It then offers a status 1
result with the command's ``command_id``, ``last_of_command`` set and the
active search generation, which takes the result ring's input in place of the
scheduler's port, and advances CONSUMER when the ring takes it. The scheduler
has no command in that clock, so its result port is idle and
``result_ready_o`` is held low. IRQ_STATUS bits 3 and 4 are set one clock
later. The count holds at zero on a ``cmd_done_i`` with no command given.

Capture-out
===========

``capout_ready_o`` is high while no capture-out stream runs. A request is taken
with the region, the first word offset, the number of 64-bit words and the host
address (bits [2:0] are ignored, and bits [63:32] are zero because the
command reader refuses any other capture-out). The unit cuts the stream into
bursts of at
most 16 beats that never cross a 4 KB address boundary. For each burst it
passes the region, the burst's first word offset and its number of words to
the buffer on ``dma_req_*``, and writes the words it receives to the burst's
host address. Up to four bursts wait for their responses at a time. When the
last response has arrived, ``capout_done_o`` pulses for one clock, with
``capout_error_o`` high in the same clock if any response was not OKAY. A
request of 0 words completes at once without a DMA request.

A pulse on ``capout_abort_i`` while a stream runs, or in the clock its request
is taken, stops the stream. No burst and no DMA request starts after the clock
of the pulse. The burst whose data is being sent is completed with the words it
has requested, every burst in flight waits for its response, and then
``capout_done_o`` pulses as at the end of a stream. Words after the last
completed burst are not written. The time from the pulse to done is at most the
time to send the remaining beats of one burst plus the write response latency
of the memory for the last burst, and it does not depend on the length of the
stream. The unit test measures it with the memory model at a response latency of
up to 200 clocks and 30% ready (``make test-host_if``): the worst case seen was
209 clocks. A pulse while no stream runs has no effect.

Interrupts and counters
=======================

The event inputs (``epoch_event_i``, ``time_mark_event_i``, ``pps_event_i``,
``capture_done_i``, ``capture_refused_i``, ``cmd_done_i``, ``abort_done_i`` and
``lock_lost_i``) are one-clock pulses, and each sets its IRQ_STATUS bit at the
end of the clock. ``lock_lost_i[c]`` also sets LOCK_LOST[c]. ``irq_o`` is a
register, so it rises one clock after the status bit.

Reset
=====

``rst_ni`` clears every register to its reset value, empties every FIFO and the
measurement buffer, and ends every transfer. During reset the AXI4-Lite ready
signals, every AXI4 manager valid signal, ``cmd_valid_o``, ``result_ready_o``,
``dump_record_ready_o``, ``handoff_ready_o``, ``capout_ready_o`` and
``dma_req_valid_o`` are low, and all pulses are low. After reset the rings are
disabled and every bank is at its reset value. The channel-bank macros are
written with the reset bank in the first 64 clocks after reset, and until
then the slave holds every channel shadow write and COMMIT, a bank read
waits for its job, and ``handoff_ready_o`` stays low, so every access sees
the reset values.
