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
   * - ``top_false_alarm``
     - 26 of 96 bins alarm in the block and in the reference model (window
       10 to 32), and 101 of the 102 records are equal. In the first check
       record both qualifying sources give a negative predicted leakage. The
       scheduler document makes the largest of them, -276 from PRN 12, the
       record's largest leakage, and the block writes 0 and names PRN 11.
   * - ``top_xcorr``
     - The requirements' cross-correlation case. The NumPy search of the
       capture reports PRN 26 at 2,000 Hz, away from its truth, with a peak
       that PRN 1's leakage alone explains, so the check is needed. Following
       the scheduler document, the check rejects that candidate, passes the
       next one (-1,000 Hz, cell 873, 8.8 dB above its predicted leakage),
       and the verification confirms the strongest cell of its 64-cell
       window, cell 866, another leakage lobe of PRN 1 that the check never
       tested. The block writes the same records as the reference model, so
       the rule of the specification reports a false peak.
   * - ``top_search_abort``
     - An abort in a leakage pass of the check phase releases the region in
       741 clocks with the records before it equal to the reference model.
       An abort of a capture-out transfer releases the region 9,927 clocks
       after the ABORT write, against the 8,192 of the interface
       specification. An abort written while a Sum reads the buffer (search
       phase) makes the capture buffer's RequestStable assertion fire two
       clocks later, which stops the run, so the verification-phase abort has
       not been seen.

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
     - The capture-out DMA has no abort input, so an abort during a
       capture-out waits for the transfer and can exceed the 8,192-clock
       bound for long transfers.
   * - Handoff Doppler range
     - The handoff arithmetic is exact for Doppler magnitudes below
       65,536 Hz, far above the GPS range.
   * - Channel banks in flops
     - The shadow, pending and active channel banks are flop arrays of
       7,560 bits each. The pending and active banks are full-width ports to
       the lanes and the loop processor, which the architecture allows in
       flops. The shadow bank could move to a two-port macro with a
       sequential commit copy.
   * - Host register read path and capture-out handshake
     - The register read multiplexer and the capture-out path, where the
       DMA valid and the AXI write ready pass straight through, have not been
       timed on their own. A skid buffer may be needed after synthesis.
   * - Ring write throughput
     - Each output ring keeps one burst in flight, so it writes about one
       record per memory round trip. No throughput figure has been measured.
   * - Responses after reset with a reused ID
     - A response left over from before a reset that carries an ID the
       manager has reused since can be taken as the new transaction's
       response. The interconnect should be reset with the block.
   * - Host interface cases not tested
     - Ring size clamping, disabling a ring in mid-burst, all rings loaded
       at once, a full measurement ring, counter wrap and capture addresses
       above 4 GB are not covered by a test.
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
   * - Leakage prediction from the direct path
     - The check phase predicts a source's leakage from one replica at the
       source's code phase. Echoes of the source within a chip change the
       real leakage. In ``top_xcorr`` PRN 1's echoes (+0.25 chip at -9 dB,
       +0.9 chip at -12 dB) raise its leakage into PRN 26 at 2,000 Hz,
       cell 461, from -21.2 dB to -18.2 dB below PRN 1's own peak (NumPy,
       noiseless), so a ``leak_margin`` of 3 dB lets that false peak pass.
       The tests use 6 dB.
   * - Tracked sources, channel latch and ring regions not tested
     - A tracked channel's strength in the check phase comes from its C/N0,
       which reads zero until the estimator is built, so no tracked channel
       can qualify as a source. The cross-correlation case with PRN 1
       tracked and the ring case of the second design reading (a tracked
       channel near 3 kHz, channels latched at the freeze and carried back to
       the time tag) are not built. The reference model implements the latch
       arithmetic, but no test exercises it.
   * - Cross-correlation lobes of equal height
     - The C/A codes of PRN 1 and PRN 26 have about 250 lags with a
       cross-correlation of -65 or +63 out of 1,023, so the false peak at
       0 Hz and 109.05 chips of the requirements is one of many lobes of the
       same height. Which lobe is strongest in a capture depends on the noise
       and on PRN 1's echoes. In ``top_xcorr`` the NumPy search gives a
       peak-to-mean ratio of 4.18 within 1.5 cells of 109.05 chips at 0 Hz
       (threshold 3.98), and its best PRN 26 peak lies at 2,000 Hz. The test
       therefore requires that PRN 26 is never reported away from its truth.
   * - Open points of the check record
     - The scheduler document does not say which source is named in the
       check record when two sources give the same largest leakage, nor how
       a negative largest leakage is written in its 13 bits. The reference
       model names the first such source in the order of the document and
       writes the low 13 bits of the two's complement value. A negative
       largest leakage occurs in ``top_false_alarm``.
   * - FFT busy over the benchmark command
     - ``make fft-busy`` has not run to its end, so the 90% target of the
       requirements is not measured on the benchmark command. The smoke run
       in ``make test`` (two PRNs, 24 ms search, 8 ms verification) measures
       99.0% over the whole command.
   * - Long cold search of the second design reading
     - ``top_verify_handoff`` checks the refined Doppler and code phase on a
       small cold search with 500 Hz bins (one PRN, 8 ms), where the handoff
       follows the capture by a few ms. The cold search of 32 PRNs with
       seconds between capture and handoff is not run.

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
     - A dump record dropped by the loop processor's record FIFO never
       reaches the ring writer, so it leaves no gap in the dump ring's
       sequence numbers.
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
     - One run of ``.ci/run`` took 39 minutes on an 8-core machine and
       118 minutes of processor time, so it is expected to take about an
       hour on a 2-core machine, above the half hour that the CI aims at.
       Each top-level test builds the whole design on its own, and each
       mutant builds its unit test again.
