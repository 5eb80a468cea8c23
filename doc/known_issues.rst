Known issues
============

Every feature not yet built, every test that fails, every target not met and
every weakness found so far is listed here with its reason. Tests that fail
are also listed in ``dv/known_failures.txt``, so they run in ``make test``
without failing it.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State and reason
   * - Pulse blanker, AGC histograms and gain, two adaptive notch filters
     - Their place in the DFE pipeline and their register fields exist, and
       the stages pass samples through unchanged. ``fe_gain_o`` is the
       manual gain. They are the next front-end work.
   * - C/N0 estimator, bit-edge histogram, bit sync, data-bit records,
       weak-signal mode
     - Not built. ``cn0`` reads zero and a channel never enters weak-signal
       mode. Without bit sync, dump intervals of N ms end every N code
       epochs counted from the assignment, not on bit edges, and
       coherent-length commits apply at the next code epoch.
   * - Check and verification phases of a search command, high-sensitivity
       search
     - Not built. Detections are search-phase detections, so the
       cross-correlation case of the requirements is not handled and the
       handoff uses the search grid's Doppler resolution.
   * - Coverage target
     - ``make coverage`` (90% of lines and branches, with the test plan's
       cover points) is not built. The formal proofs and the mutants run in
       CI.
   * - Placement and routing
     - ``make pnr`` is not built and no layout has been run.
   * - Loop processor record drop count
     - The loop processor counts dump records it drops when the dump ring
       stalls, but the count has no register.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Failure and reason
   * - ``top_code_jitter``
     - Four satellites at 50 dB-Hz and 0 Hz with their chip edges at 1/64,
       3/64, 5/64 and 7/64 chip before a DFE sample, 1/8-chip spacing, code
       loop held open at three offsets. The DLL resting points are -0.0109,
       -0.0118, +0.0114 and +0.0069 chip, a spread of 0.023 chip against a
       bound of 0.0045 chip (three times the thermal figure of the 3.6 Hz
       loop). The closed loops pass (0.0025 chip rms at 0 Hz, 0.0009 chip rms
       at 1 kHz). The front-end model has no RF filter, so the test smooths
       the code edges with 16 paths 1/128 chip apart. Without smoothing the
       resting point followed the edge almost fully. How much of the
       remaining spread comes from the stimulus and how much from the soft
       replica is not yet separated.
   * - ``top_handoff``
     - An assisted search hands PRN 7 (48 dB-Hz, 1,537 Hz, 3 Hz/s) to a
       pool channel, which pulls in and locks. After a commit that narrows
       the loops (PLL 30 Hz, FLL 10 Hz), the mean carrier Doppler error over
       the next 8 ms is +2.06 Hz against a limit of 1.5 Hz, taken from the
       wider loop of ``top_track``. Before the commit it was -0.57 Hz. Every
       search, handoff, bank, refusal and lock check passes. Whether the
       limit suits the narrower loop or the commit causes a step has not
       been analysed.

Weaknesses and limits
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State and reason
   * - Correlator dump registers in flops
     - Each lane holds 4,272 bits of dump registers in flops, split into
       per-field arrays of at most 4,096 bits, because the loop processor
       reads a dump register through a combinational multiplexer.
   * - Dump closed by a stop
     - A dump closed because the loop processor stopped the channel can be
       shorter than one code period.
   * - Commit on an assignment's first epoch
     - A running channel does not take a commit on its assignment's first
       code epoch and waits for the second, so that a partial dump never
       holds less than one code period. The commit therefore applies one
       epoch later than the next epoch in that case.
   * - Resampler three-sample intervals
     - Eight of the 2,048 output intervals of each millisecond sum three DFE
       samples instead of four and get no gain correction, about 2.5 dB
       less for those samples.
   * - Search-region size taken from the register
     - The scheduler reads a region's size from the region configuration
       register. If the host rewrites it after the capture, the scheduler
       and the buffer disagree about the region's length.
   * - Capture-out abort
     - The host interface stops a capture-out stream on ``capout_abort_i``
       and reports done once the bursts in flight are answered, so the bound
       holds for any length while the memory answers a write within about
       8,000 clocks. At the top level ``capout_abort_i`` is driven by the
       ABORT register pulse until the scheduler drives it from its own abort
       path, and the scheduler's result record for an aborted capture-out
       has not been checked at the top level.
   * - Handoff Doppler range
     - The handoff arithmetic is exact for Doppler magnitudes below
       65,536 Hz, far above the GPS range.
   * - Channel banks in flops
     - The shadow, pending and active channel banks are flop arrays of
       10,464 bits each (436 bits a channel). The pending and active banks
       are full-width ports to the lanes and the loop processor. The shadow
       bank stays in flops because a commit copies every dirty shadow bank
       to its pending bank in the clock of the COMMIT write, also when it
       replaces a pending bank that a lane may take in the next clock. From
       a two-port macro the copy would take up to 24 x 18 word reads, which
       moves each channel's commit by up to about 450 clocks and changes the
       commit timing that the interface specifies and ``top_commits``
       checks. The search and notch banks and the assistance tables are each
       below 4,096 bits and stay in flops.
   * - Responses after reset with a reused ID
     - A response left over from before a reset that carries an ID the
       manager has reused since can be taken as the new transaction's
       response. The interconnect should be reset with the block.
   * - Ring counters near 2^32
     - ``top_host_rings`` takes CONSUMER of the result ring across 2^32,
       which the host may write while the ring is disabled. PRODUCER of the
       output rings, CONSUMER of the command ring and SEQUENCE are read-only
       and count from reset, so no route through the ports brings them near
       2^32 in a simulation, and their wrap is not tested.
   * - Host interface cases not tested
     - A restart while discarded bursts are still in flight and a notch
       apply whose generation differs from the pending one are not covered
       by a test.
   * - Notch apply with a stale generation
     - The notch bank takes an apply only when its generation equals the
       pending generation, and an assertion requires the DFE to report the
       apply in the clock in which it takes the pending outputs. If a DFE
       took the bank in an earlier clock and a newer commit landed before
       its apply, the newer bank would stay pending and the active copy at
       0x180 would not show the bank the DFE applied.
   * - Accumulator noise floor per bin
     - The architecture forms the noise floor over all cells of a pass. The
       accumulator forms it per bin, because a pass such as 12 bins of 128
       cells is not a power of two in size and the floor is taken by a
       shift. A strong signal raises its own bin's floor (about three times
       with 512-cell windows in the unit test), which lowers the detection
       margin in narrow assisted windows.
   * - Accumulator result timing
     - Bin results leave as each bin's last frame passes, not after the
       pass, because holding 32 results needs more than 4,096 bits of
       flops. The scheduler must take each result within about 4,096
       clocks.
   * - Leakage operation
     - ``DpOpLeak`` is not built. It completes at once with no frame and an
       assertion reports it. It belongs to the check phase.
   * - Inverse-frame input bound
     - For inverse frames the FFT input magnitude bound comes from the
       stored maxima of the operands and can overstate the true maximum by
       a few bits, which costs FFT input precision.
   * - Sum memory width
     - The sum memories hold 16-bit components, two samples per 64-bit
       word, instead of the 22 bits of the architecture's RAM table, and
       saturate at ±32,767. Long coherent sums of strong signals clip.
   * - Forward-frame normalization
     - The datapath sends a sum block to the FFT unshifted and lets the FFT
       normalize it from the magnitude bound.
   * - Read requests near the region end
     - A Sum's read requests assume that the span does not wrap past the
       end of its region. The buffer asserts the offset, and the scheduler
       refuses spans outside the region.
   * - Independence of unit reference models
     - The reference models inside the unit testbenches of the lane, the
       loop processor, the datapath, the accumulator and the scheduler were
       written from the same unit documents by the unit's designer. The
       block's own reference model under ``dv/models/`` was written from the
       documents alone.
   * - Inverse-frame precision
     - The magnitude bound used for inverse frames sits about 6 bits above
       the actual products, so noise leaves the inverse FFT at about 4 LSB
       and cell powers come in steps of 4. The false-alarm rate on noise
       measured by ``make test-top_false_alarm`` was inside the required
       window but on its high side.
   * - Detection probability test
     - The comparison of the RTL's detection rate over 200 trials with a
       NumPy float search at the C/N0 of P_D 0.95 is not built, because it
       needs hours of simulation at the top level.

Timing
------

Each unit was synthesized with the OpenROAD flow for IHP SG13G2 and timed at
the slow corner (1.08 V, 125 C) before placement, data pins only, with
``make synth DESIGN_NAME=<unit>``. Slack before placement has no wire delay,
and high-fanout nets are not yet buffered, so a path dominated by one net
with a fanout of hundreds is a placement-stage item and not logic depth.

The whole design was synthesized once with ``make synth``: about 1,012,000
cells and 20.8 mm2 before placement, worst data slack -258 ns. All of its ten
worst paths start at the host interface's register read address, which drives
7,660 loads unbuffered into the register read multiplexer, so the paths
between units are still judged from the unit port budgets. No placement or
routing has been run.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Unit
     - Worst slack
     - Worst paths and cause
   * - ``bul_dfe``
     - +2.08 ns
     - Requantization shift, rounding and saturation
   * - ``bul_acq_resampler``
     - +3.79 ns
     - Interval sum
   * - ``bul_capture_buffer``
     - +0.64 ns
     - Acquire request to grant, same clock
   * - ``bul_fft``
     - +0.49 ns
     - Twiddle multiply, split into two 16x8 halves
   * - ``bul_nca``
     - +2.10 ns
     - Forward and add
   * - ``bul_loop_processor``
     - +2.75 ns
     - Shared 17x17 multiply
   * - ``bul_time_base``
     - +1.11 ns
     - Configuration to the epoch flag of the sample time
   * - ``bul_corr_lane``
     - -0.25 ns
     - Input-to-output paths only (pending valid to apply, the 12-way dump
       read multiplexer), which sit between flops of two units in the
       chip. The worst register-to-register path has +1.59 ns.
   * - ``bul_search_scheduler``
     - -2.36 ns
     - Two attempts took it from -5.81 ns. The code-drift products (sum and
       inverse Doppler times the drift constant in one clock, -2.36 and
       -1.30 ns), the accumulator result ready (-1.29 ns), the sum word and
       the descriptor Doppler adds still fail and need the same partial
       product pipelining as the planner and the handoff now have.
   * - ``bul_search_datapath``
     - +0.76 ns
     - Partial products of the frame feed multiply
   * - ``bul_host_if``
     - -262 ns
     - Dominated by unbuffered nets with fanouts up to 7,301 (the register
       read address into a multiplexer over about 7,000 register bits, the
       measurement packer index, the ring FIFO pointers). Even buffered, the
       register read multiplexer is too deep for one clock and needs a
       pipelined read.
   * - Short tracking runs
     - The full design simulates about 4 s of wall clock per millisecond of
       signal, so the tracking tests set the loops wide and start close to
       the truth, and the jitter runs cover about 0.4 of the loop time
       constant. The jitter targets of the requirements at 25 dB-Hz are not
       measured.
   * - Lock flags in measurement records
     - The mode and lock flags in a measurement record come from the loop
       processor's state when the record is written, which may be before or
       after the processing of a dump that closed up to 420 DFE samples
       earlier.
   * - Dropped dump records leave no sequence gap
     - The dump ring numbers and counts a record for every pulse on
       ``dump_record_dropped_i``, but the loop processor does not pulse
       ``dump_record_dropped_o`` yet, so a record it drops leaves no gap.
   * - Area
     - Before placement each correlator lane is about 133,000 cells
       (2.2 mm2) and the host interface about 374,000 cells (5.3 mm2), most
       of it flop banks and their multiplexers. Moving the shadow banks and
       the slot state to two-port macros would reduce both.
   * - Handoff code phase offset
     - In ``top_handoff`` the handed-off code phase was 0.24 chip from the
       truth, inside the half-cell tolerance. About 0.06 chip of it may be a
       systematic offset between the search cell and the tracking replica
       centre that the handoff arithmetic does not include.
   * - CI run time
     - One run of ``.ci/run`` from a fresh clone, on an 8-core machine
       shared with other work (load average 19 to 23 throughout), took:
       lint 9 s (it fails on the new ports that no unit uses yet), elab 40 s,
       test 3,429 s, formal 61 s and mutants 561 s, 4,101 s (68 minutes) in
       all. The mutants ran four at a time against their own tests only,
       reused the ``make test`` passes as baselines and hit the compiler
       cache for 58% of their C++ files; 25 of 28 rows were killed or proved
       equivalent and three were line gone (see above). In the test stage the combined
       top-level build took 993 s and the 15 top-level tests between 262 s
       (``top_search``) and 1,186 s (``top_handoff``), 8,635 s in all, four
       at a time. On this load the targets (lint, elab and test within
       10 minutes, ``.ci/run`` within 30 minutes) are missed. A processor
       budget on an idle machine has not been measured. The earlier figure
       of 39 minutes for the whole run was taken on a lighter load. That run
       failed ``top_host``, which still expected 0x114 to be unmapped; the
       register map now places BLANKED_COUNT there and the test on this
       branch uses 0x128.
   * - Processor time of a test in the combined build
     - All top-level tests share one Verilator build with one device. In
       paired runs of the first 10 ms of ``top_track`` with the same options
       the combined build took 53.9 s of processor time and the test's own
       build 35.0 s. Starting the models of the 12 unchosen tests had cost
       2.3 times, which the wait for selection removed. A profile of the
       first 300,000 clocks puts most of the remaining 1.5 times in
       Verilator's trigger evaluation, which tests every event control of
       every test at every step (24% of the time against 3% in the test's
       own build). The combined build still saves about ten Verilator runs
       and C++ compiles of the whole design per suite.
   * - Mutant rows whose lines are gone
     - After the host interface changes the drawn text of M08
       (``bul_host_banks.sv``) and M10 (``bul_host_capture_out.sv``) is no
       longer in its file, and the text of M09 (``bul_loop_processor.sv``)
       is no longer at its line but appears twice, so the line cannot be
       followed. ``make mutants`` reports the three as line gone and fails
       until they are replaced by a new draw.
   * - One build for all top-level tests
     - A compile error in any top-level test or in the combined file list
       fails every top-level test of the suite.
