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
     - Four satellites at 50 dB-Hz and 0 Hz with their chip edges at 1/64,
       3/64, 5/64 and 7/64 chip before a DFE sample, 1/8-chip spacing, code
       loop held open at three offsets. Behind a 2 MHz front-end filter the
       DLL resting points spread by 0.0025 chip against a bound of
       0.00075 chip, half the thermal jitter. Most of the spread was the
       6-bit replica weight, which put the replica on 1/512-chip steps. The
       weight now has 8 bits (1/2,048-chip steps). The test has not been
       rerun with the 8-bit replica, because the tracking reference model of
       this branch still computes the 6-bit replica.
   * - ``top_track``, ``top_reassign``, ``top_epoch24``,
       ``top_track_reset``, ``top_commits``
     - They compare every dump and measurement record bit-exactly with the
       tracking reference model under ``dv/models``, which still computes the
       6-bit soft replica and the earlier status timing and has no C/N0
       estimator. Against the 8-bit replica the correlator sums differ by a
       few units (about 10 or less in the records inspected, in sums of a
       few thousand). ``top_epoch24`` still saw every sample close 24 dumps,
       and ``top_reassign`` every assignment's dumps and stale dump. They are not in
       ``dv/known_failures.txt``, because they must pass again once the model
       follows the specification.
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
