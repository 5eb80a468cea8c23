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
   * - C/N0 estimator, bit-edge histogram, bit sync, data-bit records,
       weak-signal mode
     - Not built. ``cn0`` reads zero and a channel never enters weak-signal
       mode. Without bit sync, dump intervals of N ms end every N code
       epochs counted from the assignment, not on bit edges, and
       coherent-length commits apply at the next code epoch.
   * - Pulse blanker, AGC histograms and gain, two adaptive notch filters
     - Their place in the DFE pipeline and their register fields exist, and
       the stages pass samples through unchanged. ``fe_gain_o`` is the
       manual gain. They are the next front-end work.
   * - Check and verification phases of a search command, high-sensitivity
       search
     - Not built. Detections are search-phase detections, so the
       cross-correlation case of the requirements is not handled and the
       handoff uses the search grid's Doppler resolution.
   * - High-sensitivity search
     - Not built. Every sum carries zero data signs, so data-bit wipe-off
       and K beyond 20 ms with host data bits are not available.
   * - Coverage target
     - ``make coverage`` (90% of lines and branches, with the test plan's
       cover points) is not built. The formal proofs and the mutants run in
       CI.
   * - Placement and routing
     - ``make pnr`` is not built and no layout has been run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Failure and reason
   * - ``top_search``, ``top_false_alarm``
     - A search command now writes check and verification records after its
       search records, and the block's reference model in ``dv/models``
       does not predict them yet. Every search record matches the model bit
       for bit, but the model expects the last search record to end the
       command and the record count to stop there. ``top_acq`` passes.
   * - ``top_dfe_exact``
     - 2-bit input 3 dB above the reference level with a 20 dB J/N jammer,
       the blanker at 6 in 8 and the AGC started from manual gain 32. Every
       record and status read is bit-exact, but nearly every sample is
       largest, the blanker fires continuously (169,471 samples blanked in
       10 ms), no AGC window completes because blanked samples do not count,
       and the gain never falls. The DFE output stays zero and the block
       never leaves this state, as the unit document specifies it. Started
       from gain 0 instead, the AGC came up from below and settled at 8.
       ``top_dfe_exact3`` covers the bit-exactness with every stage active.
   * - ``top_dfe_jammers``
     - A fixed jammer 180 kHz below the carrier and one 90 kHz above it
       that sweeps ±4 kHz, both 15 dB J/N, with both notches adapting at
       b = 6. Every record, gain change and status read is bit-exact and
       notch 1 follows the moving jammer within 290 Hz, but notch 0
       settles 1.4 to 1.9 kHz above the fixed jammer at every read against a
       tolerance of 1 kHz, where it removes only about 22 dB of it. With one
       jammer (``top_dfe_notch``) notch 0 settled 62 to 75 Hz from it, so the
       specified gradient appears to be biased by the second tone. The
       channel still locked.
   * - ``top_code_jitter``
     - Four satellites at 50 dB-Hz and 0 Hz, through the front-end model's
       2 MHz band-limiting filter, with their chip edges at 1/64, 3/64, 5/64
       and 7/64 chip before a DFE sample, 1/8-chip spacing, code loop held
       open at three offsets. With the noise shared with a floating-point
       correlator removed, the DLL resting points spread by 0.0023 chip
       against a bound of 0.00075 chip (half the thermal figure of the
       3.6 Hz loop). The stimulus adds nothing: a replica matched to the
       filter rests at one point. Of the lane's share, 0.0022 chip comes from
       its fixed-point arithmetic, mostly the 6-bit replica weight with its
       1/512-chip steps, and 0.0006 chip from the mean-over-sample replica
       itself. The closed loops pass (0.0033, 0.0018 and 0.0008 chip rms at
       0 Hz, 1 kHz and 4.3 kHz).
   * - ``top_search_cold3``, ``top_search_wrap``, ``top_false_alarm``
     - Not yet run against the block with the check and verification phases.
       The reference model follows the scheduler document and predicts the
       check and verification records after the search records.
       ``top_search`` passes with every record equal.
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
       correlator removed, the DLL resting points spread by 0.0026 chip with
       the 8-bit replica weight (0.0023 chip with the 6-bit weight) against
       a bound of 0.00075 chip (half the thermal figure of the 3.6 Hz loop).
       The stimulus adds nothing: a replica matched to the filter rests at
       one point. The mean-over-sample replica itself accounts for
       0.0006 chip. The rest is the difference between the lane's
       fixed-point arithmetic and the float correlator at the 7/64 position
       (-0.0021 chip, against 0.0006 chip or less at the other three), which
       the wider weight did not change. Whether it is noise that the two
       correlators do not share (4-bit DFE requantization, 3-level carrier
       wipe-off) or a systematic offset has not been found; more seeds or a
       longer run would tell. The closed loops pass (0.0033, 0.0018 and
       0.0008 chip rms at 0 Hz, 1 kHz and 4.3 kHz).

Weaknesses and limits
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State and reason
   * - Blanker window
     - The blanker counts large samples over at most 64 front-end samples
       (3.9 us), because the window is a 63-bit shift register. Longer
       settings act as 64. The first ``BLANKER_THRESHOLD`` - 1 large samples
       of a pulse pass unblanked, because the blanker adds no delay to the
       signal path.
   * - Blanked samples in the AGC
     - Blanked samples are left out of the AGC histograms, so a window spans
       more than ``AGC_WINDOW`` front-end samples while pulses are blanked.
   * - AGC coarse step
     - With a front end of 1 dB per gain code, a step above 2 codes makes the
       loop hunt between two coarse steps for a 3-bit input (the share of the
       largest code changes by about 40% per dB). The unit test uses a step
       of 2 for 3-bit and 4 for 2-bit input, and the unit document gives the
       rule. The loop has no hysteresis beyond its ±1/8 band.
   * - Notch search time
     - A notch that has not found an interferer sweeps upward at
       2^(26 - 2b) per DFE sample, which covers the band in 32 ms at
       ``bandwidth_log2`` = 6 and 0.5 s at 8. Narrow notches rely on an
       initial frequency near the interferer.
   * - Notch detector threshold
     - A notch engages only when the interferer holds more than 1/8 of the
       power at its input, so a continuous-wave interferer weaker than about
       -8.5 dB relative to the noise is left in the stream.
   * - Notch depth
     - The CORDIC places the zero within about 1.5 x 10^-5 rad of the
       tracked frequency, which limits the depth to about 60 dB at
       ``bandwidth_log2`` = 6 and 36 dB at 10 (calculated). The unit test
       measured 64 dB of suppression of one interferer at 5.
   * - Notch engage and release
     - Engaging or releasing a notch switches its output between the input
       and the filtered stream in one sample. For a tone 930 kHz from a notch
       at ``bandwidth_log2`` = 6 the gain changes by about 0.2 dB and the
       phase by 1.3 degrees (calculated). A retune that keeps the notch
       engaged was measured in the unit test at 0.49 degrees and 0.026 dB
       between 256-sample blocks, most of it from narrowing the notch.
   * - Notch loss figures
     - The loss of an engaged notch on a C/A signal (about 0.3 dB at
       ``bandwidth_log2`` = 6 on the carrier) is calculated, not measured.
   * - Rewriting a notch frequency
     - A commit that leaves ``NOTCH_FREQ`` unchanged does not move an
       adapting notch, so the host cannot re-centre a notch on the frequency
       it already holds in the register without writing a different value
       first.
   * - DFE unit reference model
     - The reference model in the DFE unit testbench was written from the
       unit document by the unit's designer, like the other unit
       testbenches. Its front-end model assumes 1 dB per gain code.
   * - Mean Doppler limit of ``top_dfe_notch``
     - The test takes the mean carrier Doppler error over the 8 records
       after PLL lock against the 1.5 Hz limit of ``top_track``. The last run
       gave -1.17 Hz and passes. A run before the last DFE and host merges,
       with the same stimulus but slightly different write timing, gave
       -1.86 Hz and failed, so the limit sits within the noise of an
       8-record mean of a 46 Hz PLL at the reduced C/N0 of a 3-bit converter
       under the jammer. Whether the notch adds a bias has not been analysed.
   * - Blanker threshold against the AGC target
     - The blanker counts samples of the largest magnitude, and the AGC
       keeps about a third of the samples there (target 0x5555). A window
       of 8 with a threshold of 6 then fires on noise and on a CW jammer. In
       ``top_dfe_exact`` (20 dB J/N jammer, 2-bit input) it blanked 32,653
       samples in 10 ms where the pulses held about 200. The threshold must
       sit far above the target share times the window (``top_dfe_pulses``
       uses 14 in 16). The unit document gives no guidance.
   * - Front-end test run times
     - In the combined build, on a machine shared with other runs, the last
       runs of the front-end tests took 98 s (``top_dfe_exact``), 184 s
       (``top_dfe_exact3``), 185 s (``top_dfe_jammers``), 310 s
       (``top_dfe_agc``), 219 s (``top_dfe_pulses``), 358 s
       (``top_dfe_retune``) and 335 s (``top_dfe_notch``).
       Built on its own, ``top_dfe_notch`` took 132 s and ``top_dfe_retune``
       138 s. The tracking tests need tens of milliseconds of signal for PLL
       lock with the loops set wide, so ``top_dfe_notch`` (40 ms) and
       ``top_dfe_retune`` (34 ms) are beyond a few minutes on a loaded
       machine.
   * - DFE output observed through the dumps
     - The DFE output has no port, and the top-level tests see it only
       through the correlator dumps of the running channels and through the
       capture buffer. Samples outside every channel's span and the
       resampler's input are not compared one by one.
   * - Status read timing
     - The unit document gives the clock of each status update inside the
       DFE but not the delay from ``status_o`` to a register read, so the
       front-end tests accept a status read that equals any value the model
       held in the 30 clocks before the read.
   * - Correlator dump registers in flops
     - Each lane holds 4,332 bits of dump registers in flops, split into
       per-field arrays of at most 4,096 bits, and a 366-bit read register.
       A two-port macro would need a read request one clock earlier from
       the loop processor.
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
   * - Capture-out abort
     - The host interface stops a capture-out stream on ``capout_abort_i``
       and reports done once the bursts in flight are answered, so the bound
       holds for any length while the memory answers a write within about
       8,000 clocks. At the top level ``capout_abort_i`` is driven by the
       ABORT register pulse until the scheduler drives it from its own abort
       path, and the scheduler's result record for an aborted capture-out
       has not been checked at the top level.
     - The scheduler pulses ``capout_abort_o`` on an abort during a
       capture-out, but the block does not connect it yet, because the host
       interface's ``capout_abort_i`` is not on this branch. Until it is, an
       abort during a capture-out waits for the transfer and can exceed the
       8,192-clock bound for long transfers.
   * - Tracked channels in the check phase
     - A tracked channel's power is taken from its latched C/N0, which the
       loop processor reports as 0 until its estimator is built. A tracked
       channel then never qualifies as a stronger source, so only the
       stronger candidates of the same command are checked at the top level.
       The unit test drives C/N0 values directly.
   * - Leakage prediction
     - The leakage pass replays the source's direct path only. Echoes within
       a chip raise the real leakage by up to about 3 dB, so the scheduler
       document advises a ``leak_margin`` of 6 dB or more.
   * - Verification interpolation inputs
     - The Doppler interpolation uses the strongest peak of each neighbour
       bin, which need not be at the peak's cell, and the code interpolation
       finds a neighbour cell only when it is among the bin's other three
       peaks (else it counts as power 0). Both are exact to the specification
       but can be biased on weak signals.
   * - Check and verification tables
     - The candidate table and the channel latch each use one 1024x64 SRAM
       macro of which 384 and 288 words are used, and the latch stages one
       epoch of 24 entries in about 3,300 flops before it writes them. The
       latch epoch is an ordinary measurement epoch, so it also writes
       measurement records.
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
   * - Ring counters near 2^32
     - ``top_host_rings`` takes CONSUMER of the result ring across 2^32,
       which the host may write while the ring is disabled. PRODUCER of the
       output rings, CONSUMER of the command ring and SEQUENCE are read-only
       and count from reset, so no route through the ports brings them near
       2^32 in a simulation, and their wrap is not tested.
   * - Capture-out address above 4 GB
     - The interface specification does not say what happens to bits
       [63:32] of ``capture_address`` on the 32-bit bus. In
       ``top_host_rings`` a capture-out to 0x1_0020_0000 ended with status 0
       and wrote 0x0020_0000 to 0x0020_1FFF, so the upper word is dropped and
       the stream overwrites low host memory. The test prints the outcome
       and checks only the result record until the specification states a
       rule.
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
     - -0.08 ns
     - Missed by 4 paths, total -0.20 ns, about 146,000 cells (1.45 mm2):
       a CORDIC stage of two micro-rotations (-0.08 ns) and the notch
       products of the pole feedback and the CORDIC output (-0.07 ns), each
       with an operand flop that drives dozens of multiplier or adder inputs
       unbuffered. Between successive runs, small RTL changes moved these
       paths by up to about 0.5 ns. The area has not been broken down by
       module. Each notch has its own CORDIC unrolled in nine stages, and
       one CORDIC shared by both notches would remove one of them.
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
     - +0.11 ns
     - The C/N0 unit's shared multiply into its product register. Reached
       in the fifth attempt (from -14.4 ns) by copying the record FIFO's
       read pointer per output word, registering the C/N0 product, splitting
       the loop filter's rounding, the CORDIC shift and the status compare
       of the apply sample over two clocks.
   * - ``bul_time_base``
     - +1.11 ns
     - Configuration to the epoch flag of the sample time
   * - ``bul_corr_lane``
     - +0.33 ns
     - Pending inputs to ``apply_o`` through the one-hot take and the
       coherent-length compare. The dump read port is registered, and the
       accumulators are selected through one-hot slot copies per tap, which
       took the accumulate stage from -20.8 ns (one slot register driving
       878 loads) to positive slack.
   * - ``bul_search_scheduler``
     - -36.44 ns
     - ``make synth DESIGN_NAME=bul_search_scheduler`` with the check and
       verification phases, second of two attempts. The worst paths start at
       the planner's PRN register, which selects the assistance and
       verification entries and drives 774 loads unbuffered. The worst path
       whose nets all have a fanout of 64 or less is -3.61 ns, the sum
       stream's code-drift partial products (a 32 x 9 slice product), then
       the inverse stream's (-2.31 ns) and the planner's group-step sums
       (-2.22 ns). The first attempt had a worst slack of -2,009.6 ns on the
       channel latch's staging enable (fanout 5,733), which the second
       removed by shifting the entries through two lane registers, and its
       worst path of fanout 64 or less was -2.91 ns. The issue unit's
       accumulator result ready, sum word and descriptor Doppler adds no
       longer fail. The 98.208 MHz target is not met: the drift products
       need 16 x 16 slices and the PRN selects a registered copy.
   * - ``bul_search_datapath``
     - +0.76 ns
     - Partial products of the frame feed multiply
   * - ``bul_host_if``
     - -86.5 ns
     - Not met after two attempts, best figure from the second. Before
       them the unit had -236.7 ns, its worst path from the register read
       address flop with 7,267 loads into a one-clock read multiplexer. The
       first attempt pipelined the read and qualified the wide selects with
       the read so that they come out of logic, but synthesis did not
       buffer that logic either and left a two-input gate driving 13,162
       loads (-2,947 ns). The second attempt reads the banks through
       registered one-hot selects and one registered enable per register
       word, so no read select drives more than about 72 loads, and its
       worst paths no longer start in the read path. They start at the
       measurement packer's walk index (1,924 loads, then a gate with 852)
       and end in the measurement ring writer. The write data and the
       commit, apply and take enables also fan out unbuffered to every bank
       bit. These need the same registered one-hot treatment.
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
       the truth, and the closed loops of ``top_code_jitter`` cover about 0.4
       of the loop time constant.
   * - Jitter targets
     - ``make jitter`` measures carrier and code jitter against the
       thermal-noise expressions, but a figure with a 95% interval of ±10%
       needs about 3 channel-seconds for the 15 Hz PLL and 24 for the 2 Hz
       DLL, which is hours to days of simulation at 50 dB-Hz, where only two
       satellites can be used. Neither level has been measured to that
       confidence. At 50 dB-Hz the 2-bit quantizer (0.55 dB) and the second
       satellite (0.27 dB) already account for about 10% of the 20% margin.
   * - C/N0 at 45 dB-Hz
     - In ``top_bitsync`` the estimate of the 45 dB-Hz channel read 1.55 dB
       below the expected 44.33 dB-Hz after about 70 dumps, inside the bound
       of ±2.20 dB but about two standard deviations low, while the 35 and
       40 dB-Hz channels read within one. One seed was run. A longer run
       would show whether about 1 dB is lost at high C/N0 (carrier wipe-off
       table, phase jitter, prompt position).
   * - ``top_bitsync`` and ``top_weak`` run time
     - They simulate 92 ms and 135 ms of signal, because bit sync, a first
       C/N0 estimate (64 dumps) and 20 ms dumps each need tens of
       milliseconds. Built alone they took about 250 s and 490 s of
       processor time, above the few minutes of the other tracking tests. In
       the combined build ``top_bitsync`` took 800 s and ``top_track`` 325 s
       for 40 ms, about three times the processor time per millisecond of a
       test built alone.
   * - Status after a reassignment
     - A channel's mode, lock flags and C/N0 follow the NCO words, so after a
       reassignment the old assignment's status is shown until 2,048
       front-end samples after its stale dump closed. A measurement of the
       new assignment inside that window reports the old flags.
   * - C/N0 below 25 dB-Hz with 1 ms dumps
     - The in-phase and quadrature power estimator averages about 255 dumps,
       which gives 1.35 dB standard deviation at 25 dB-Hz and 3.2 dB at
       20 dB-Hz with 1 ms dumps. Weak-signal mode's 20 ms dumps bring it to
       0.56 dB at 20 dB-Hz, but the decision to enter that mode is made on
       1 ms dumps. The estimate reads 0 in FLL pull-in, and a carrier phase
       error biases it low (-10 log10(1 + 2 rho E[sin^2 phi])).
   * - C/N0 after a change of dump length
     - A change of dump length (a coherent-length commit, or weak-signal mode
       entry and exit) restarts the averaging, so the next C/N0 decision
       waits 64 dumps of the new length, 1.28 s in weak-signal mode.
   * - Bit sync only from 1 ms dumps
     - The histogram counts sign changes between consecutive 1 ms dumps only,
       so a channel configured with N above 1 before bit sync never gets it.
       Bit sync is kept until the next reassignment, also through a fall back
       to FLL pull-in, and is never checked again.
   * - Soft replica edge width
     - The soft replica averages the code over exactly one DFE sample (1/8
       chip). A floating-point computation of that replica shape behind a
       2 MHz front-end filter puts the DLL resting points of different
       chip-edge positions within about 0.0007 chip of each other, close to
       half the thermal jitter at 50 dB-Hz. A wider front end leaves sharper
       code edges, for which a replica tied to one sample's width gives a
       larger dependence (0.003 chip at 4 MHz).
   * - Area
     - Before placement each correlator lane is about 133,000 cells
       (2.2 mm2) and the host interface about 374,000 cells (5.3 mm2), most
       of it flop banks and their multiplexers. Moving the shadow banks and
       the slot state to two-port macros would reduce both.
   * - Carrier Doppler mean limit of 1.5 Hz
     - ``top_track`` and ``top_handoff`` before its commit check the mean of
       8 carrier words against 1.5 Hz. For the 46 Hz PLL with a 20 Hz FLL
       assistance at 48 dB-Hz, ``loop_transient.py`` predicts a standard
       deviation of about 0.88 Hz for that mean, so the limit fails about 9%
       of runs on noise alone and a change of seed can fail it. After the
       commit in ``top_handoff`` the limit is the derived 2.4 Hz.
       (2.2 mm2). The host interface was 421,636 cells (5.93 mm2) before
       the bit-sync, weak-signal, DFE and notch registers were added, and
       471,187 cells (6.29 mm2) with them, the one-hot read pipeline and
       four bursts in flight per ring (``make synth
       DESIGN_NAME=bul_host_if``), most of it flop banks and their
       multiplexers. The growth includes 121 more bits per channel in each of
       the three channel banks, 8,712 flops with their multiplexers. The channel banks stay in flops for the reason
       given under Channel banks in flops, so no bank was moved to a macro.
       The measurement packer stores the epoch number and sample count once
       per epoch instead of in every entry.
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
