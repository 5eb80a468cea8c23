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
