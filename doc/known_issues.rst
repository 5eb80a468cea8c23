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
   * - Host interface cases not tested
     - Ring size clamping, disabling a ring in mid-burst, all rings loaded
       at once, a full measurement ring, counter wrap, capture addresses
       above 4 GB, a restart while discarded bursts are still in flight and
       a notch apply whose generation differs from the pending one are not
       covered by a test.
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
     - CI_TIME_TEXT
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
