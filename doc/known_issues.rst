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

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Failure and reason
   * - ``top_code_jitter``
     - Four satellites at 50 dB-Hz and 0 Hz, through the front-end model's
       2 MHz band-limiting filter, with their chip edges at 1/64, 3/64, 5/64
       and 7/64 chip before a DFE sample, 1/8-chip spacing, code loop held
       open at three offsets. With the noise shared with a floating-point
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
     - +0.33 ns
     - Pending inputs to ``apply_o`` through the one-hot take and the
       coherent-length compare. The dump read port is registered, and the
       accumulators are selected through one-hot slot copies per tap, which
       took the accumulate stage from -20.8 ns (one slot register driving
       878 loads) to positive slack.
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
