Known issues
============

This is the list of what the release does not yet do. Each item gives its
state, the figure with the make target that measured it, and the reason. A
test listed under Failing tests is also in ``dv/known_failures.txt``, so it
runs in ``make test`` without failing it. A figure called an estimate was
not measured.

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State and reason
   * - Placement and routing
     - ``make pnr`` lays out the units in ``PNR_UNITS`` one at a time with
       the OpenROAD flow, from ``syn/config.mk`` and ``syn/constraint.sdc``,
       and ``syn/pnr_report.py`` checks each against the targets. In the
       whole design ``rst_ni`` enters the reset synchronizer, and only that
       path is cut. Each unit takes its ``rst_ni`` from the synchronizer's
       output register, so a unit layout gives ``rst_ni`` the port budgets
       of a data input, and recovery and removal are checked at every reset
       pin and counted in the worst slack. Hold repair may add buffers up
       to 50% of the instances (``syn/hold_repair.tcl``), because the
       resizer's default limit of 20% stops the flow in a small unit before
       the hold margin is reached. Three units have been laid out this way,
       each by ``PNR_UNITS=<unit> make pnr`` on the shared machine
       (``NUM_CORES=3`` for ``bul_nca``, 2 for the others). In all three
       every net is routed and no DRC violation is left. Two close, and
       ``bul_nca`` misses hold. Slack is in ns, slow corner first, and the
       area is that of the standard cells.

       .. list-table::
          :header-rows: 1

          * - Unit
            - Cells
            - Cell area
            - Setup
            - Hold
            - Recovery
            - Removal
            - Run time
          * - ``bul_time_base``
            - 3,987
            - 0.055 mm2
            - +0.337, +1.211
            - +0.663, +0.184
            - +3.412, +4.908
            - +0.749, +0.199
            - 32 min
          * - ``bul_acq_resampler``
            - 1,207
            - 0.022 mm2
            - +1.468, +4.133
            - +0.689, +0.181
            - +3.323, +4.849
            - +0.895, +0.276
            - 5 min
          * - ``bul_nca``
            - 52,194
            - 0.954 mm2, 2 RAMs of 0.140 mm2
            - +0.374, +3.802
            - -0.228, -0.191
            - +2.895, +4.678
            - +1.446, +0.447
            - 95 min

       ``bul_time_base`` has 220 hold buffers added after clock-tree
       synthesis. Its worst recovery path runs from ``rst_ni`` through six
       buffers of the reset tree, 2.15 ns at the slow corner. Its run was
       made before the hold buffer limit was raised, and it stays below the
       old limit. ``bul_acq_resampler`` needs 340 hold buffers after
       clock-tree synthesis and none after global routing, and its worst
       setup path runs from ``sample_time_i`` to ``dump_ms_q``.

       ``bul_nca`` places its two bank RAMs by ``syn/nca_macros.tcl`` side
       by side at the bottom of a 1.51 mm square die (50% core utilization),
       with their pin edges facing the logic and no ports on the bottom
       edge. Hold repair adds 608 buffers after clock-tree synthesis and 36
       after global routing, and the resizer's estimate then leaves
       +0.200 ns at every endpoint. After detailed routing the final report
       counts 47 endpoints that fail hold. The final database was also read
       into OpenSTA by hand, outside ``make pnr``. Every failing endpoint
       there (47 at the fast corner, 25 at the slow corner) is a data or
       address pin of the two RAMs, whose hold time at a data pin is
       0.784 ns at the slow corner. The flow repairs no hold after detailed
       routing, and the cause of the drop from the estimate has not been
       analysed. The unit has had one attempt.

       ``bul_capture_buffer`` (16 macros of 1024 x 64, 16,304 cells after
       synthesis) was laid out before the reset was timed, when ``rst_ni`` was
       cut in every unit, and does not close after two attempts. The first,
       with the macros placed by the flow in a 2.79 mm square die at 60% core
       utilization, stopped in global routing with 7,370 overflowed routing
       edges at the macros' pin edges and over the macros, where Metal5 is the
       only free layer. The second places the macros by
       ``syn/capture_buffer_macros.tcl`` in four rows of four in a
       3.70 x 2.23 mm die (57% core utilization) with every pin edge facing a
       channel: a central channel of 394 um for the logic and the ports, two
       outer channels of 200 um and 157 um between the columns. The macro
       straps are 1 um wide, 2 um apart, every 30 um. Global routing then has
       no overflow (13.6% average use, 4.78 m of wire against 6.07 m). Timing
       got worse (the first attempt met setup after clock-tree synthesis by
       +0.004 ns), because the wider die puts the logic farther from the ports
       and the clock insertion delay reaches 2.2 ns. Setup slack after global
       routing is -1.180 ns at 29,377 cells (0.505 mm2), with 782 failing
       endpoints, and hold slack +0.140 ns, the worst of both corners. The
       worst paths run from ``region_cmd_region_i`` to the region pointers and
       from ``acquire_region_i`` to ``acquire_ok_o``. The port placement puts
       the inputs on the left edge and the outputs on the right, so the second
       path crosses the die. Detailed routing was stopped when the time ran
       out, 80% into its fifth iteration with 749 violations left (25,818,
       12,583, 11,848 and 2,713 after the first four), nearly all of them
       Metal2 and Metal3 spacing and shorts. Where they sit was not recorded,
       because the router writes its first DRC report after five iterations.
       So the unit has neither a DRC-clean layout nor routed timing
       (``PNR_UNITS=bul_capture_buffer make pnr``).

       No ECO or metal-change script exists in the tree, so every
       layout figure comes from a full run of ``make pnr``. No other unit
       was run, because at about 30,000 cells an hour on the shared machine
       each needs two to five hours (``bul_fft`` 123,801 cells,
       ``bul_search_datapath`` 94,080). No routed netlist has been
       simulated in Icarus.
   * - Timing at 98.208 MHz before placement
     - Every unit meets the clock before placement in at least one of the
       two buffered timings of ``make synth DESIGN_NAME=<unit>``, but two
       units meet it in only one. ``bul_search_scheduler``, after three
       attempts, misses by 28.83 ns as synthesized and by 11.25 ns after
       ``repair_design``, from one select register of the check that drives
       732 inputs unbuffered, and meets by +0.548 ns after gain buffering.
       ``bul_corr_lane`` meets by +0.331 ns as synthesized and after
       ``repair_design`` and misses by 0.867 ns after gain buffering, from
       its stage 1 slot register. The whole design (``make synth``) misses by
       50.98 ns as synthesized, by 22.22 ns after ``repair_design`` and by
       1.511 ns after gain buffering, the last in correlator lane 0 (see
       Timing below).
   * - Code jitter at 50 dB-Hz
     - Fails below the target. ``make jitter`` (24 channels, seed 3, 1,450
       ms, 960 ms of settling, 11.7 channel-seconds, 2 MHz front-end filter)
       gave 0.00252 chip against the thermal 0.00402 chip at the effective
       45.08 dB-Hz, ratio 0.520 to 0.788 (95%, 46 degrees of freedom). The
       filter removed the wander of the earlier run without it. Channels 5
       (65 Hz) and 20 (-210 Hz) now have an rms error of 0.0027 and 0.0019
       chip over the run, against 0.0139 and 0.0053 chip before, and lie among
       the others (0.0012 to 0.0037 chip). The other channels of the run
       without the filter were already as low (about 0.0017 chip after the
       settling time), so the low figure does not come from the filter. Its
       cause is not analysed. Each channel holds only about two DLL
       correlation times (215 ms) after the settling time, so the figure
       rests on the loop model's correction for the removed channel mean, and
       a discriminator gain below the one the design rule assumes would
       narrow the DLL in the same way. The carrier jitter at 50 dB-Hz passes
       (0.00311 cycle against 0.00346 cycle, ratio 0.830 to 0.976).
   * - Code jitter at 25 dB-Hz
     - Not decided. ``make jitter`` (24 channels in weak-signal mode, seed 4,
       1,350 ms after the drop, 960 ms of settling, 9.3 channel-seconds, 2 MHz
       front-end filter) gave 0.03911 chip against the thermal 0.05326 chip
       at the effective 23.58 dB-Hz, ratio 0.596 to 0.957 (95%, 35 degrees of
       freedom). It is low like the 50 dB-Hz figure, with the same open
       cause. The carrier jitter at 25 dB-Hz now passes (0.02482 cycle
       against 0.02483 cycle, ratio 0.865 to 1.184). The test commits the
       loop processor document's weak-signal lock rule once its channels
       show ``TrackWeak``, and no channel lost lock after the drop. Before,
       with the pull-in lock settings kept in weak-signal mode, channel 10
       fell to FLL pull-in by its FLL detector and gave a ratio of 1.777 to
       2.200.
   * - CI run time
     - The requirements aim at ten minutes for ``make lint elab test`` and
       half an hour for the whole CI. The project's own aim for ``.ci/run``
       on two processors is 90 minutes. A ``.ci/run`` of this release in a
       fresh clone on the 8-core machine took 2,170 s (36.2 minutes):
       lint 6 s, elab 12 s, ``make test`` 1,603 s with 78 tests (so
       ``make lint elab test`` took 27.0 minutes, against 10), then
       ``make formal`` (414 s) and ``make mutants`` (549 s) side by
       side. A whole-design ``make synth`` on three processors and ``make
       fft-busy`` with four simulations shared the machine for about the
       first 25 minutes of the tests. Both aims are missed. The 2-core run
       was not measured on this release. By estimate it takes about 85
       minutes: ``make test`` about 3,100 s (the summed wall times of this
       run's tests, 10,436 s, divided by the contention factor below and by
       two processors), plus about 1,300 s of mutants and 610 s of proofs,
       one after the other. That is inside the project's aim, but the
       estimate is rough, and the shared machine makes this run's test
       times high.
       Eight simulations at once run each about 1.7 times slower than two,
       so the 8-core figures gain less from the processors than their count
       suggests. Most of the time is the design's own simulation (84% in a
       perf profile of ``top_weak``), so only fewer simulated clocks or a
       cheaper design shorten the suite.
   * - Scheduler mutants and the time limit
     - Each mutant of the scheduler builds the scheduler testbench again
       (285 to 400 s on a loaded 8-core machine) and runs it for up to about
       200 s, against the 600 s limit of ``make mutants``. The testbench
       stops after 20 errors or when no record comes for 6,000,000 clocks, so
       a failing or hung run ends early, but a mutant caught only by the
       last checks of the run ends about 550 s after its start under that
       load.
   * - Coverage, 90% of lines and branches and the cover points
     - Lines and branches not measured over the whole of ``make test``, and
       the cover points not counted over the whole suite with the present
       monitor rules. ``make coverage`` over 18 tests (the 13 unit tests and
       ``top_search_drift``, ``top_search_bits``, ``top_search_abort``,
       ``top_acq`` and ``top_commit_window``) gave 96.6% of the lines (8,882
       of 9,197) and 92.1% of the branches (3,383 of 3,672) of the RTL, with
       no exclusion, so the whole suite gives at least that. The lowest units
       were ``bul_nca`` (84.2% of branches, the reciprocal table) and
       ``bul_search_scheduler`` (85.5%, much of it the power-scale table,
       entries for K and N that no test uses). Tables of this kind are
       reachable and need tests, not exclusions. That run counted 20 of the
       35 cover points with earlier rules for a full ring, a replacing commit
       and the check phase, which did not follow the specifications. The
       rules now follow the register map and the interface specification
       (see the test plan, Cover points). Six tests were run with them one
       at a time, each with ``COVERAGE=1 dv/scripts/run_test.sh <name>`` in
       the combined build and its coverage file given to
       ``dv/scripts/coverage_report.py``. ``top_commit_window`` counts 6
       replacing commits, one for each of its replacing cases.
       ``top_search_abort`` counts one abort in each of the search, check,
       verification and capture-out phases, and ``top_abort_queued`` its
       abort in the verification phase with the next command queued.
       ``top_host_rings`` counts the result ring full 11 times and the
       measurement ring 7 times. Each rule also stays at zero where its case
       is absent: ``top_bank_reset`` commits without replacing, and
       ``top_search_abort`` fills no ring. Three cover points are listed in
       ``dv/coverage/known_misses.txt``. Result status 8 (data bits missing)
       is listed because ``top_verify_bits``, the one test whose command
       ends with such a record, has not been run with counters, and the command ring
       full because neither ring test writes ``PRODUCER`` a whole ring ahead
       of ``CONSUMER``. The dump ring full is missed because the monitor sees
       an output ring's ``PRODUCER`` only when the host reads it, and
       ``top_ring_rate`` holds its dump and result rings full without such a
       read, so that test counts no full ring. A refused capture-out command
       advances the command ring's ``CONSUMER`` without a command on
       ``cmd_o``, and the monitor corrects its count only at the host's next
       read of ``CONSUMER``, so until then it can count that ring full one
       record early. The other points not hit belong to tests that were not
       run with counters. Measured, every test build runs
       slower with its counters: ``top_search_drift`` 38.5 s of processor
       time against 21.6 s without (1.78 times), ``capture_buffer`` 20.7 s
       against 19.6 s (1.05 times), each pair side by side. The instrumented
       combined build took 58 minutes of processor time and 88 minutes on the
       loaded shared machine, most of it one compiler process. With the
       counters in every build, ``.ci/run`` on two processors would run far
       beyond its 90 minutes, so ``make test`` builds without them and
       ``make coverage`` runs the suite again with them, outside CI. Neither
       the whole-suite coverage nor its run time was measured.
   * - Lock hold at 30 and 35 dB-Hz over 2 s
     - Fails at 30 dB-Hz, first attempt. ``make lock-hold`` on the RTL at
       the start of this release (the loop RTL of the release differs only
       in weak-signal mode, which the run does not use) held both 35 dB-Hz
       channels for the 2,000 ms, but both 30 dB-Hz channels lost lock
       (``LOCK_LOST`` 000003, 1,351 records without PLL lock), the first
       about 360 ms into the hold. After the signals of one channel of each
       level vanished, the 35 dB-Hz channel lost lock 371 dumps later, within
       the rule's 1,000. The 30 dB-Hz channel had lost lock before its
       signal vanished, so its loss time means nothing. The test tracks with
       an FLL assistance of ``fll_k1`` = 1,400, which the loop processor
       document now tells the host not to use below 40 dB-Hz (see FLL
       assistance in ``TrackPll`` below 40 dB-Hz), and the floating-point
       loop gives 4.4 times the thermal jitter at 30 dB-Hz with it, so the
       folds are the likely cause. It was not rerun with the rule.
   * - FFT busy outside the four shapes of the requirement
     - The four shapes of the requirement meet it at the top level
       (``make fft-busy``, regions filled by backdoor, every record equal to
       the reference model), judged on the clocks in which the FFT takes an
       input sample, with PERF_FFT_BUSY (a frame inside the FFT) in
       parentheses: the benchmark 98.94% (99.92%), the benchmark with eight
       tracked channels as sources 96.85% (99.60%), and 8 PRNs in one-bin
       passes at K = 2 ms 96.64% (99.61%) at N = 4 and 92.16% (98.64%) at
       N = 1. Other shapes miss. The search phase alone of the N = 1 command
       takes samples in 87.49% of its clocks, because it holds only 24 frames
       against the wait for the first sum and the last frame's latency, and
       ``top_search_onebin`` (4 PRNs at N = 1) gives 87.10%. The scheduler's
       unit bench, with scripted accumulator results and tracked channels that
       qualify as sources, gives 93.43% (N = 4) and 86.70% (N = 1) of the
       whole command on the same count (``make test-search_scheduler``). With
       passes without gaps alone it gave 95.72% and 91.38%; the bounded latch
       and the measurement of candidate sources added two check records and
       about 42,000 clocks to its N = 1 command, and why is not analysed. The
       bench fails below 90% at N = 4 and prints its N = 1 miss as a known
       miss without failing. Check phases with many tracked channels at
       K = 20 ms fall to 59 to 69% by the design review's event model (F3),
       because a measurement runs alone, and candidate sources measured with
       another data-bit wipe-off (up to four one-bin passes each) run alone in
       the same way. Neither is measured in RTL.

Failing tests
-------------

No test is listed in ``dv/known_failures.txt`` in this release.

Weaknesses and limits
---------------------

Front end
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - State and reason
   * - Pulses in the AGC histograms
     - The histograms count blanked samples so that the blanker can never
       hold the gain. Pulses therefore count as large samples. At 5% duty the
       settled gain of a 2-bit input is 0.7 dB low (calculated, not measured).
   * - Blanker threshold against the AGC target
     - The AGC keeps about a third of the samples at the largest magnitude,
       so a threshold of 6 in a window of 8 fires on noise and on a CW jammer.
       The threshold must sit well above that share (``top_dfe_pulses`` uses
       14 in 16). The unit document gives no rule.
   * - Blanker window
     - The window is at most 64 front-end samples (3.9 us), and longer
       settings act as 64. The first ``BLANKER_THRESHOLD`` - 1 large samples
       of a pulse pass, because the blanker adds no delay.
   * - AGC step
     - With 1 dB per gain code, a step above 2 codes makes the loop hunt on
       a 3-bit input, because the loop has no hysteresis beyond its ±1/8
       band.
   * - Notch with two interferers
     - Notch 0 feels the full pull of a second tone until notch 1 has found
       it (1.56 kHz for two equal tones 270 kHz apart at ``bandwidth_log2`` =
       6, calculated). Once both are engaged the unit test measures a mean
       offset of 12 Hz (``make test-dfe``).
   * - Notch search time and engage level
     - An idle notch sweeps the band in 32 ms at ``bandwidth_log2`` = 6 and
       in 0.5 s at 8. It engages only when the interferer holds more than 1/8
       of the power at its input, so a CW tone below about -8.5 dB relative
       to the noise stays in the stream.
   * - Notch depth and switching
     - The CORDIC limits the depth to about 60 dB at ``bandwidth_log2`` = 6
       and 36 dB at 10. Engaging or releasing switches the output in one
       sample (about 0.2 dB and 1.3 degrees for a tone 930 kHz away). The
       loss on a C/A signal, about 0.3 dB, is calculated. None of these is
       measured.
   * - Rewriting a notch frequency
     - A commit that leaves ``NOTCH_FREQ`` unchanged does not move an
       adapting notch.
   * - Mean Doppler limit of ``top_dfe_notch``
     - The test compares an 8-record mean with 1.5 Hz. Runs gave -1.17 and
       -1.86 Hz, so the limit lies within the noise of the mean.
   * - DFE output seen only through dumps
     - The DFE output has no port, so the top-level tests observe it through
       the dumps and the capture buffer. A status read is accepted when it
       equals any value the model held in the 30 clocks before the read,
       because the unit document does not give that delay.
   * - Resampler three-sample intervals
     - Eight of the 2,048 output intervals of a millisecond sum three DFE
       samples instead of four and get no gain correction.

Tracking
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - State and reason
   * - C/N0 without bit sync
     - The pair estimator is not biased by a carrier phase error (the
       50 dB-Hz channel of ``top_xcorr_tracked`` latches 49.86 dB-Hz). Without
       bit sync on 1 ms dumps it decides each data transition from the pair
       itself and reads high at low C/N0: +1.62 dB at 30 dB-Hz, +5.3 dB at 25
       and +10 dB at 20 (``dv/scripts/cn0_accuracy.py``, calculated). The
       document tells the host to give weak channels bit sync first.
   * - FLL assistance in ``TrackPll`` below 40 dB-Hz
     - The FLL discriminator folds when noise turns the prompt by more than
       a quarter cycle between two dumps, and each fold leaves a step of
       ``fll_k1 / 2`` carrier NCO units in the frequency integrator.
       ``dv/scripts/loop_assist.py`` (a floating-point carrier loop, not the
       RTL) gives the 15 Hz PLL on 1 ms dumps with ``fll_k1`` = 1,400 a carrier
       jitter of 2.0 times the thermal figure at 35 dB-Hz and 4.4 times at
       30 dB-Hz, against 1.04 and 1.10 without assistance. Weak-signal mode
       no longer uses the assistance, and the loop processor document tells
       the host to commit ``fll_k1`` and ``fll_k2`` of 0 in ``TrackPll``
       below 40 dB-Hz. ``top_lock_hold`` (30 and 35 dB-Hz) and ``top_bitsync``
       (35 dB-Hz with a 10 Hz FLL) still track there with the assistance, so
       their lock figures include the folds. They were not rerun with the
       rule.
   * - Lock at 25 dB-Hz on 1 ms dumps
     - The PLL metric of 1 ms dumps in lock averages 41 degrees against 45
       for noise, so no lock setting tells lock from noise there. A channel
       reaches 25 dB-Hz only in weak-signal mode, by fading from a stronger
       signal.
   * - Entry to PLL tracking on noise
     - A channel that enters ``TrackPll`` on a false frequency lock and never
       sets ``pll_lock`` is not returned to ``TrackFll`` while its FLL metric
       stays under the threshold, which noise does above 8,192. The document
       tells the host to pull in with a threshold below 8,192.
   * - First C/N0 estimates below the float C/N0
     - In ``top_cn0`` the first estimates of the four channels at 40 and
       50 dB-Hz read 0.34 to 0.78 dB below the float correlation of the DFE
       output over the same code periods, and in ``top_bitsync`` the 40 and
       45 dB-Hz channels read 0.57 and 0.56 dB below it. The estimator is not
       biased on the lane's own sums. On the traced prompt sums of the
       50 dB-Hz ``make jitter`` run (last 128 pairs of each of 24 channels)
       the RTL's estimate, the document's pair estimator in floating point and
       a moment estimate (mean of ``|I|`` against the spread of Q) agree
       within 0.03 dB on average, 0.52 to 0.55 dB below the float correlation
       over the whole run. At 400 ms the three read 0.04 to 0.35 dB below it,
       and the first estimates (64 pairs) 0.28 dB below the float
       correlation of the first 100 ms (standard error 0.13 dB). The offset is between the lane's sums and a float
       correlation with an exact replica at the truth code phase, which
       leaves out the carrier table (0.11 dB by calculation) and the DLL's
       resting point off the peak, so it is not fixed in the estimator. Its
       exact share of each is not measured.
   * - Bit sync at 30 dB-Hz on 1 ms dumps
     - With ``bit_sync_min_count`` 2 and ``bit_sync_threshold`` 255, as the
       top-level tests set them, about one dump in six changes sign on noise
       at 30 dB-Hz (calculated), and a change outside the edge bin clears
       the histogram, so bit sync comes late or on a noise bin. ``top_cn0``
       therefore takes bit sync at 40 dB-Hz before its satellites drop to
       30 dB-Hz. The unit document gives no bit-sync setting for weak
       signals, and no test takes bit sync below 35 dB-Hz.
   * - C/N0 after a loss of lock
     - A fall back to ``TrackFll`` clears the C/N0 average, so ``cn0`` reads
       0 until ``64 >> cn0_average`` pairs after the channel is back in
       ``TrackPll``.
   * - Bit sync
     - The histogram counts sign changes between consecutive 1 ms dumps, so a
       channel set to N above 1 before bit sync never gets it. Bit sync is
       kept until the next reassignment and never checked again.
   * - Status after a reassignment
     - Mode, lock flags and C/N0 follow the NCO words, so the old
       assignment's status shows until 2,048 front-end samples after its
       stale dump closed.
   * - Commit on an assignment's first epoch
     - A running channel never takes a pending bank on its assignment's
       first code epoch, and the bank applies at the second. A dump closed
       there could hold less than one code period, and not closing one would
       mix two generations (interface specification, Commits and
       generations).
   * - Held bank writes
     - The tracking monitor accepts a held shadow-bank or ``COMMIT`` write
       at any later clock and does not check how long the slave held it.
   * - Late aimed commits in ``top_commits``
     - Every aimed commit due after its epoch was replaced by a random commit
       before the next epoch, so this test shows only that it was not taken
       early. ``top_commit_window`` shows such commits taken one epoch later.
   * - Soft replica edge width
     - The soft replica averages the code over one DFE sample. Behind a
       2 MHz front end the resting points of four chip-edge positions lie
       within 0.00054 chip of each other (``make test-top_code_jitter``),
       0.0007 chip over 16 positions by calculation, against the bound of
       0.00075 chip. A wider front-end filter moves them further apart
       (0.0032 chip at 4 MHz, calculated).
   * - Carrier table against a float correlator
     - The lane weights each sample with one of 16 carrier table values,
       and neighbouring sectors differ by up to 37 degrees. A carrier that
       changes sector inside a dump therefore leaves the lane's noise
       different from that of a float correlator of the same samples.
       ``top_code_jitter`` holds the carrier of its held channels in the
       middle of a sector for this reason, so the comparison is not made
       with a tracking carrier.
   * - Long jitter runs without the tracking model
     - The long runs of ``make jitter`` leave the tracking model off, so
       their records are not compared. The smoke run ``top_jitter`` in
       ``make test`` compares every record.
   * - Carrier Doppler mean limit of ``top_track``
     - The test checks the mean of 8 carrier words against 1.5 Hz, whose
       standard deviation is about 0.88 Hz, so it fails about 9% of runs on
       noise alone (calculated).
   * - Dump records under a slow dump ring
     - The loop processor's record FIFO holds four records. A dump without an
       NCO update waits up to 384 clocks for room and is then dropped, and a
       live dump's record is dropped at once when the FIFO is full. DROPPED
       and the sequence gap show the loss.
   * - Correlator dump registers in flops
     - Each lane holds 4,332 bits of dump registers in flops, because a
       two-port macro would need the loop processor's read one clock earlier.
   * - Handoff code phase offset
     - The handoff places the prompt phase on the received code, and a locked
       prompt sits 1/16 chip behind it, so a channel starts 0.063 chip ahead
       of its lock point on average. This is the offset of about 0.06 chip
       in the code errors that the top-level tests measure from the locked
       prompt (0.075 and -0.051 chip in ``top_handoff_cold``, 0.075 chip in
       ``top_verify_handoff``). The peak interpolation adds an error that
       depends on the sub-cell position, up to ±0.11 chip without noise and
       with a mean near 0, and with the noise it accounts for the spread of
       those values. At the verification limits 95 % of the handoffs are
       within 0.109 to 0.125 chip of the received code at the span and within
       0.16 to 0.17 chip of the lock point, so the scheduler document's aim
       of 0.1 chip is missed, and a 25 Hz Doppler error adds 0.016 chip per
       second. For the top-level tests' settings at an ideal 44 dB-Hz the
       calculation gives 5 % to 95 % of -0.043 to +0.168 chip from the locked
       prompt. These figures are calculated by ``make handoff-accuracy``,
       not measured.

Search
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - State and reason
   * - Sources seen through echoes of similar strength
     - The recommended ``leak_margin`` of 36 (9 dB) covers echoes up to 2.77 dB above
       the one-path prediction, as for the requirements' strong satellite.
       A source with echoes of 0.4 chip at -4 dB and 1.1 chips at -9 dB leaks
       up to 7.3 dB above it (``leakage_echoes.py``), so its lobes can pass.
       No top-level test has such a source.
   * - Cross-correlation lobes of equal height
     - PRN 1 and PRN 26 have about 250 lags of the same cross-correlation
       height, so the tests require that the weak PRN is never reported away
       from its truth rather than checking one lobe.
   * - Long cold search of the design review
     - ``top_handoff_cold`` runs the smallest search with the same Doppler
       error and hands off at once. The handoff seconds after the capture is
       checked by carrying the block's handoff 2 s further with the model's
       rule, not by simulating 2 s, and a 32-PRN cold search is not run.
   * - Bit edge in a verification block without host bits
     - A verification block of up to 20 ms that a data-bit edge splits and
       that no data-bit entry covers is summed without wipe-off. Its Doppler
       response then has two lobes either side of the satellite, and the
       interpolation refines toward one of them. In ``make
       test-top_verify_bits`` (Kv = 4 ms, Nv = 1, edges near the middle of
       the block) PRN 17 without bits is refined 175 Hz from the truth and
       not confirmed, and the reference model confirms PRN 9 without its
       bits 147 Hz from the truth. Such a verification lies outside the
       handoff conditions of the scheduler document (Handoff), which ask for
       ``verify_n`` of at least 2, no transition inside a block or a covering
       entry, and for which ``make handoff-accuracy`` gives 93 % of the
       handoffs within 25 Hz at 4 ms and 87 % at 8 ms. The same test covers
       the wipe-off of a covered block in the verification phase (PRN 9
       refined 12 Hz from the truth) and status 8 in the verification phase
       at Kv = 21 ms for an entry with too few bits, which the scheduler
       unit test also has (``make test-search_scheduler``).
   * - Saturated flag at the top level
     - No top-level test clips a power. Clipping needs nearly every
       component at magnitude 3 and K N above about 99 ms, which the
       resampler does not produce. The flag is tested in the accumulator and
       datapath unit tests.
   * - Longest coherent block at the top level
     - A command needs a verification span apart from its search span in the
       128 ms buffer, so the top-level tests run K = 127 ms, whose scale
       differs from that of K = 128 by 1.2%.
   * - Verification interpolation inputs
     - The Doppler interpolation uses the strongest peak of each neighbour
       bin, and the code interpolation finds a neighbour cell only among the
       bin's other three peaks.
   * - Floor of a pass and a strong signal
     - The floor is the mean of all 2,048 cells of every bin of the pass.
       A strong signal raises it by about P / 700 per bin, so its sidelobes
       inside the window and its bins 1 kHz away can exceed the threshold
       and show as detected records or candidates. The strongest candidate
       is verified first, so the command's result stands. A power clipped
       outside the code window enters the floor at its clipped value and
       sets no saturated flag. No test has that case.
   * - Ranking of nearly equal bins
     - Bins whose float powers differ by less than the fixed-point error, a
       few percent, can be ranked differently from a float search.
   * - Sum memory width
     - The sum memories hold 16-bit components instead of the
       architecture's 22 bits. The fine NCO amplitude of 60 keeps a sum of
       128 blocks within 32,256, so they never saturate.
   * - Accumulator result store in flops
     - The results of a pass wait in 4,672 bits of flops, above the 4,096 bits
       of the architecture, because the RAM wrapper has no macro of that
       shape.
   * - Check and verification tables
     - The candidate table and the channel latch each use one 1024x64 macro,
       of which 384 and 288 words are used. The latch epoch is an ordinary
       measurement epoch and also writes measurement records.
   * - Candidate-source sub-bins on wide bins
     - A candidate source is measured on at most four sub-bins 500 / K Hz
       apart, which span 2,000 / K Hz around its bin's Doppler. The stated
       loss of 0.9 dB at most holds only for a bin width b of at most
       2,000 / K Hz. A grid with F x s below 1 kHz has gap bins with b up to
       1,000 - (F - 1) x s Hz (800 Hz for F = 2, s = 200 Hz, against 500 Hz
       at K = 4), and a source in such a gap can be measured low and not
       qualify. The sub-bin layout is kept, because the tests compare its
       records. No test has such a source.
   * - Handed-off satellite not yet started
     - The channel latch reads a channel that waits for its start sample as
       inactive, so a satellite handed off just before a capture is not a
       tracked source of a later command on that region. It is checked only
       when the host keeps its PRN in the command's mask, which the
       scheduler document requires. No test has that case.
   * - Read requests near the region end, handoff Doppler range
     - A Sum's reads assume that the span does not wrap past its region's
       end, and the scheduler refuses such spans. The handoff arithmetic is
       exact below 65,536 Hz.

Host interface
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - State and reason
   * - Capture-out abort bound
     - The 8,192-clock bound holds while the memory answers a write within
       about 8,000 clocks, because the abort waits for the bursts in flight.
   * - Ring counters near 2^32
     - ``top_host_rings`` takes CONSUMER of the result ring across 2^32.
       PRODUCER, the command ring's CONSUMER and SEQUENCE are read-only and
       count from reset, so their wrap is not tested.
   * - Responses after reset with a reused ID
     - A response left over from before a reset that carries an ID the
       manager has reused can be taken for the new transaction. The
       interconnect should be reset with the block.
   * - Ring rate over short runs
     - ``top_ring_rate`` measures the dump and result rings over 4 records,
       at the memory model's default worst latency of 40 clocks.
   * - Bank area and the state left in flops
     - ``make synth DESIGN_NAME=bul_host_if`` gives 170,118 cells and
       2.30 mm2 of standard cells before placement, against the target of
       3 mm2, with 23 ``RM_IHPSG13_1P_64x64`` macros apart (1.16 mm2: seven
       per lane for the channel banks, three per copy for the search bank,
       the assistance table and the data-bit table). The banks in flops
       were 495,925 cells and 7.14 mm2. Of the 18,343 flops left, the
       measurement packer holds 5,475 and the ring FIFOs 5,407; the channel
       banks keep 58 bits a channel (take fields, two generations, the
       setup counter and flags) and two 448-bit job write rows, which give
       the handoff its fixed due clock. The search side keeps about 650
       bits, most of them the registered macro rows. About a third of the
       flat figure (0.78 mm2) is buffers that ABC inserts; the same RTL
       synthesized with its hierarchy kept (``SYNTH_HIERARCHICAL=1``) gives
       1.75 mm2 (83,381 cells, 12,808 of them buffers), and the cause
       inside ABC was not found.
   * - Commit clock seen by the host
     - A channel commit applies at the first allowed epoch at or after the
       clock of its performed ``COMMIT`` write plus 512 clocks, and the slave
       may hold that write behind a copy, a bank job or a handoff. The host
       cannot read the clock of its commit or its due clock, so a commit
       written a few hundred clocks before an epoch applies there or one
       code period later, and only the records' generation tells which. A
       register holding the due clock's sample count was proposed in the
       design review (S6) and not built.
   * - Bank register read in the clock of a ``COMMIT``
     - A read of a valid pending channel bank requested in the clock in
       which a ``COMMIT`` is performed returns the new commit's contents,
       because that copy runs before the read's job (design review S7).
   * - Handoff due clock
     - A handoff is due 16 clocks after its handshake, by the argument in
       the host interface document that its pending row is written by then
       whatever the lane reads do. A random bench of the channel banks
       (not kept) took the earliest handoff 16 clocks after its handshake and
       fired the row assertion only with the due clock cut to 5, so random
       stimulus does not reach the worst case, and the proof
       ``host_banks`` assumes handoffs only while the banks are idle.
   * - Loop processor bank port
     - ``active_ready_o`` is shared by both lanes, so a take on either lane
       holds the loop processor's read in the clock after it.
   * - Checks of the bank bounds in ``host_if``
     - The unit test lets the slave hold any write from 0x0800 to 0x7FFF,
       where the specification names the shadow banks only; it accepts any
       bank state between the read's sampling clock and RVALID for a delayed
       bank read (the sampling clock is stated for the channel banks but
       not checked); and it checks the 40-clock bound on search-table writes
       only for its scheduler read pattern (runs of at most 32 reads at
       least 4 clocks apart).
   * - Assumptions of the proof ``host_banks``
     - The proof of ``bul_host_chan_banks`` assumes writes, ``COMMIT`` and
       handoffs only while the banks are idle, at most 16 loop-processor
       reads per copy and none in the 4 clocks after the reset walk, and
       models the macros only for the watched slot's rows. It checks the
       bank word layout against the package functions that the RTL uses, so
       a layout fault there is left to the unit test.
   * - Copies kept apart in the banks
     - ``bul_host_banks`` marks its write-data copies ``keep``. In a small
       Yosys test that attribute did not stop two equal registers from
       merging, so the copies may merge in synthesis. Not checked in the
       unit's netlist.

Verification environment
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - State and reason
   * - Timing and banks of the search records
     - The search model predicts each record, not its clock or the banks of
       the datapath operations, so the scheduler document's rules on those
       are checked in the scheduler unit test only. The top-level tests take
       a region's channel latch from the first measurement record of the
       tracked channel, which is the latch epoch only because they request
       no other epoch.
   * - Backdoor capture
     - Search tests that fill their regions by backdoor (listed in the test
       plan) need the front-end gain law off. ``top_backdoor`` compares the
       backdoor with RTL captures of a snapshot and a ring word for word.
   * - One build for all top-level tests
     - A compile error in any top-level test fails every top-level test.
   * - Independence of the models
     - The unit testbenches' models were written by each unit's designer
       from the unit documents. The block's reference model under
       ``dv/models/`` was written from the documents by engineers who did
       not read the RTL, and the same engineers wrote its tests.
   * - Handoffs at the top level
     - The tracking model has no handoff input, because the handoff
       handshake is inside the block, so the handoff's due clock (16 clocks
       after its handshake) is not checked at the top level. A handoff in the
       clock of an apply and handoffs back to back with bank reads (design
       review S4 and S5) are tested in the ``host_if`` unit test only, and
       ``top_search_abort`` holds a search-table write behind a copy while
       the command reads its tables at its own rate, not at the highest rate
       the scheduler allows (S3).
   * - Clock of a DFE status read in the testbench
     - The DFE tests' model takes a status register read as performed in the
       fourth clock after its address handshake, while the host interface
       performs it in the third. Their check therefore also accepts a value
       that the model reached one clock after the read. The host interface
       unit test checks the read clock of every register exactly.
   * - Handoff accuracy conditions
     - The verification settings under which the scheduler document puts the
       refined Doppler within 25 Hz, and its code-phase figures, come from
       ``make handoff-accuracy``, a Monte Carlo calculation of the documented
       integer interpolation and confirmation rule. Its correlation model
       covers the front-end filter, the DFE half-band filter, the resampler
       intervals, code straddle, correlated noise and 50 bit/s data bits. It
       leaves out the 2-bit quantization of the capture, the DFE
       requantization, the NCO tables, the FFT rounding and code Doppler,
       takes the noise of the window cells away from the peak as independent
       over the slots, and uses the code of PRN 1 only. The conditions are calculated, not
       tested at the top level: the top-level handoff tests use
       ``verify_k_ms`` = 4 and do not run the conditions at their limits or
       with data bits.
   * - Long tests
     - ``top_false_alarm_bench``, ``top_weak``, ``top_bitsync``,
       ``top_weak_commits`` and ``top_lock_hold`` take 240 to 640 s each
       (wall seconds of the 8-core run, one simulation per processor),
       because they simulate 60 to 120 ms of the design at about 4 to 6 s of
       processor time per millisecond. A perf profile of ``top_weak`` puts
       84% of the time in the design and harness, 9% in the testbench
       classes and 7% in the simulator's runtime.

Timing
------

Each unit is synthesized with the OpenROAD flow for IHP SG13G2 and timed at
the slow corner (1.08 V, 125 C) before placement, data pins only, by ``make
synth DESIGN_NAME=<unit>``, against the port budgets of ``syn/``. Three
figures are given. The first times the Yosys netlist as it is. The second
times it after OpenROAD ``repair_design`` and the third after ``repair_design
-pre_placement``, which buffers by gain. Nothing is placed, so neither
buffered figure has wire delay. The two buffering runs disagree where a net
has several hundred loads. Plain ``repair_design`` leaves some such nets
unbuffered, and the gain buffering puts buffers on paths that had no fanout
problem, so each one closes paths that the other leaves. Only a layout shows
which of the two a unit will get. Reset pins are left out because the reset
net is not buffered before placement. A unit's ``rst_ni`` port has no driver
there, and in the whole design one synchronizer register drives every reset
pin, so a recovery or removal figure would mean nothing. ``make pnr`` checks
recovery and removal.

The whole design is synthesized hierarchically. Under ``BUL_SYNTH`` every
unit instance of ``bul_baseband`` carries ``keep_hierarchy``, so registers
that a unit duplicates for fanout cannot merge with those of another unit. A
``keep`` attribute did not stop such a merge in a small Yosys test.
``make synth`` of the whole design on this release's RTL took 39 minutes on
the shared machine and gave 1,259,316 cells and 27.10 mm2 with the SRAM
macros (the host interface 169,497 cells and 3.44 mm2 with its 23 bank
macros, the scheduler 256,828 and 4.01 mm2, each lane about 138,000 and
2.05 mm2). The worst slack is -50.98 ns as synthesized and -22.22 ns after
``repair_design``, both on bit 0 of the read pointer of the accumulator's
bin-result store, which drives 1,187 inputs that ``repair_design`` leaves
unbuffered. After gain buffering the worst slack is -1.511 ns (TNS
-289 ns), from the slot register of stage 1 of correlator lane 0 into its
stage 2 epoch counts, the path that also misses in the lane's own synthesis
after gain buffering. The accumulator has 67,733 cells in the whole design
against 44,221 in its own synthesis, and its own synthesis shows no such
read-pointer path. The cause of the difference has not been found. The
report lists the ten worst paths only, so paths of other units that fail by
less are not named.
The cell kinds per submodule come from a synthesis with the submodules kept
(``SYNTH_HIERARCHICAL=1``), counted by ``syn/synth_breakdown.py``. Mapped
cells do not show which gates form an adder, so arithmetic is given as the
cells of the submodule that holds it.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Unit
     - Worst slack: as synthesized, after ``repair_design``, after gain
       buffering
     - Worst path and note
   * - ``bul_dfe``
     - +0.092, +0.564, +1.681 ns
     - As synthesized, the notch 1 gradient product, whose operand flops
       drive about 49 inputs each. After gain buffering, the configuration
       register into the AGC target product. 138,067 cells, 1.60 mm2.
   * - ``bul_acq_resampler``
     - +3.793, +3.793, +3.720 ns
     - Interval sum. 720 cells.
   * - ``bul_capture_buffer``
     - +0.671, +0.671, +0.637 ns
     - Acquire request to grant. 16,304 cells, 4.55 mm2 with the 16 macros.
   * - ``bul_fft``
     - +0.491, +0.491, +0.601 ns
     - Twiddle multiply in two 16 x 8 halves. 123,801 cells, 2.32 mm2.
   * - ``bul_nca``
     - +1.330, +1.330, +1.331 ns
     - Input sample to the pair register through the window offset, with
       the two result sets. 44,221 cells, 1.08 mm2 with the bank macros.
   * - ``bul_search_datapath``
     - +0.822, +0.822, +0.822 ns
     - ``op_i`` to ``op_ready_o`` against the port budgets. 95,711 cells,
       4.01 mm2 with the macros.
   * - ``bul_search_scheduler``
     - -28.833, -11.254, +0.548 ns
     - Third attempt, 254,642 cells (3.99 mm2). It registers the data-bit
       entry, the bin result's peaks, the span lengths and the state decodes
       that select records and operations, and splits the check, planner,
       sub-bin, handoff, sum and issue arithmetic over more clocks. As
       synthesized and after ``repair_design`` the worst paths start at
       bit 0 of the check's registered PRN select of the stored source
       powers (``store_prn_q``), which drives 732 inputs and which
       ``repair_design`` leaves unbuffered (15 ns on that net alone). After
       gain buffering the worst path runs from ``time_status_i`` to the
       handoff's start millisecond. Met after gain buffering only.
   * - ``bul_loop_processor``
     - +0.443, +0.443, +0.443 ns
     - ``active_ready_i`` to ``active_read_o`` against the port budgets.
       112,828 cells, 1.74 mm2. Worst dump 355 clocks against the budget of
       400.
   * - ``bul_corr_lane``
     - +0.331, +0.331, -0.867 ns
     - As synthesized, pending inputs to ``apply_o`` through the one-hot
       take. After gain buffering the slot register of stage 1 into the
       boundary flag of stage 2, which misses. 136,945 cells, 2.08 mm2.
       An earlier synthesis with the submodules kept gave 83,682 cells
       (1.58 mm2): 16,525 flops, 10,184 multiplexers, and 55,359 cells in
       the accumulators.
   * - ``bul_time_base``
     - +1.335, +1.335, +1.335 ns
     - Configuration to the sample time. 3,114 cells.
   * - ``bul_host_if``
     - +2.325, +2.325, +2.377 ns
     - 170,118 cells, 2.30 mm2 of standard cells and 23 macros of 64 x 64
       (1.16 mm2). The worst paths run from ``handoff_valid_i``, which holds
       a register write during a handoff, into the written registers. The
       counters fed from input ports (``PERF_FFT_BUSY``,
       ``PERF_SEARCH_ACTIVE``, ``EPOCHS_DROPPED``, the ring sequence numbers
       and the command ring's CONSUMER) register their step and add it back
       where they are read, so an input only reaches a flop. The ring
       writers select a record's beat by one-hot flops, one per record and
       beat.
