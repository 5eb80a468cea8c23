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
   * - Channel banks and lane slot state in macros
     - The shadow, pending and active channel banks stay in flops (10,464
       bits each, 436 bits a channel). A commit copies every dirty shadow
       bank to its pending bank in the clock of the COMMIT write, also when
       it replaces a pending bank that a lane may take in the next clock.
       From a two-port macro the copy would take up to 24 x 18 word reads
       and move each channel's commit by up to about 450 clocks, which
       changes the commit timing that the interface specifies and
       ``top_commits`` checks. Moving the pending and active banks needs the
       lanes to read the pending bank by slot one clock ahead and the loop
       processor to read coefficients by channel with one clock of latency.
   * - Coverage target
     - ``make coverage`` (90% of lines and branches, with the test plan's
       cover points) is not built. The formal proofs and the mutants run in
       CI.
   * - Placement and routing
     - ``make pnr`` is not built and no layout has been run.

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State and reason
   * - Timing at 98.208 MHz before placement
     - ``bul_host_if`` (-4.06 ns, -4.21 ns after buffering, on the RTL before
       this release's ring writer changes, not measured since) and
       ``bul_search_scheduler`` (-62.93 ns, -7.89 ns after buffering) miss
     - ``bul_host_if`` (-4.06 ns, -4.21 ns after buffering) and
       ``bul_search_scheduler`` (-5.15 ns, -5.05 ns after buffering) miss
       the clock at the slow corner after two or more attempts each.
       ``bul_loop_processor`` meets it before and after buffering (+0.40 ns
       with the pair C/N0 estimator and the split units). The whole
       design, synthesized on the RTL before this release's tracking, search
       and host changes, gives -252.78 ns, -25.29 ns after buffering. Its
       hierarchical synthesis on this release's RTL had not finished. See
       Timing below.
   * - Carrier and code jitter at 50 and 25 dB-Hz
     - ``make jitter`` ran one 50 dB-Hz and one 25 dB-Hz run of 24 channels
       (``JITTER_JOBS=2 JITTER_RUNS="50:24:480 25:24:400"``) with the loops
       of the design rule (PLL 15 Hz and DLL 2 Hz on 1 ms dumps, weak PLL
       5 Hz and weak DLL 2 Hz on 20 ms dumps, each the noise bandwidth of the
       discrete loop) and the effective C/N0 measured by a float correlation
       of the DFE output (45.76 and 24.42 dB-Hz). On the loaded shared
       machine each run got 10 to 40% of a core, and both were stopped after
       about 297 ms of signal, so ``jitter_stats.py`` pooled their error files
       up to that point (4.7 and 4.3 channel-seconds after settling). The
       carrier jitter at 25 dB-Hz fails, 1.25 to 1.93 times the thermal figure
       (95% interval), now that the weak PLL's configured bandwidth is that of
       the discrete loop, so the excess is not a bandwidth error. The carrier
       jitter at 50 dB-Hz (1.16 to 1.51) and both code jitters (0.76 to 1.35
       and 0.76 to 1.30) are not decided. A ±10% interval needs about
       7 channel-seconds for the 15 Hz PLL and 55 for the 2 Hz DLL. See the
       README for the figures. ``top_jitter`` in ``make test`` is a smoke run.
   * - FFT busy over the benchmark command
     - ``make fft-busy`` has not run to its end, so the 90% target is not
       measured on the benchmark command at the top level. A first run was
       stopped under load. A second, on the RTL before this release's search
       changes, captured the 128 ms region and started the command, and then
       the capture buffer's ``RequestStart`` assertion stopped it after
       2,433 s of run time, with no record written. The assertion's bound
       wrapped to zero for a region of all 16 segments and is fixed (the
       capture buffer unit test now reads such a region). A third run on this
       release's RTL was stopped by hand after about 40 minutes, before the
       end of its capture, so that it would not load the last CI run. The
       smoke run
       ``top_fft_busy`` (two PRNs, 16 ms search, 8 ms verification) measured
       98.53% over the whole command, and
       the scheduler testbench measured 99.29% over the 8-PRN, N = 24 command
       with scripted accumulator results and a model of the datapath's
       product stage.
     - ``make jitter`` ran one run at 50 dB-Hz and two at 25 dB-Hz, 24
       channels each (``JITTER_RUNS="50:24:300 25:24:200 25:24:200"``, smoke
       pass skipped, it had passed on the same build just before). On the
       shared machine each run got about a quarter of a core, and the runs
       were stopped after 250 ms of signal (1,640 s of processor time each),
       so ``jitter_stats.py`` pooled their error files up to that point
       (3.5 channel-seconds at 50 dB-Hz, 6.2 at 25 dB-Hz after settling). No
       figure is decided against the 20% bound (see the README for the
       figures). The carrier jitter lies above the thermal figure at both
       levels, at 25 dB-Hz by 21% to 57% (95% interval) against the
       configured 5.39 Hz and by 2% to 33% against the 7.57 Hz that the
       same coefficients give with 20 ms dumps (see Weak-signal PLL
       coefficients below). The code intervals are ±30%, far too wide. The
       effective C/N0 counts the 2-bit quantizer and the other satellites
       but not the DFE, and the C/N0 estimates of ``top_bitsync`` read 0.7
       and 1.6 dB below those computed levels, which may explain part of the
       excess. A ±10% interval needs about 7 channel-seconds for the PLL and
       55 for the 2 Hz DLL at 50 dB-Hz, and 14 and 50 at 25 dB-Hz, which is
       several hours of three parallel runs on an idle machine.
       ``top_jitter`` in ``make test`` is a smoke run.
   * - FFT busy over the benchmark command on this release's RTL
     - ``make fft-busy`` ran to its end on the RTL before this release's
       per-pass power scale and measurement of tracked sources and measured
       99.90% (see the README). It has not been run again on this release's
       RTL. The benchmark command has no tracked channel, so the check phase
       runs no measurement in it.
   * - Detection probability over 200 trials
     - ``make detection`` (float P_D sweep, then 200 RTL trials at the C/N0
       of P_D 0.95, compared with the non-central chi-square prediction) has
       not been run to its end. Its smoke run
       ``top_detection`` passes on the RTL with the power scale, at about
       50 s of processor time per trial when the trial captures through the
       block.
   * - Bank area
     - The host interface grew from 421,636 cells (5.93 mm2) to 471,187
       cells (6.29 mm2) before placement with the bit-sync, weak-signal, DFE
       and notch registers, the one-hot read pipeline and four bursts in
       flight per ring, and came down to 438,946 cells with the one-hot walk
       and write selects. On this release's RTL before the data-bit table,
       ``make synth DESIGN_NAME=bul_host_if`` gives 438,420 cells and
       6.20 mm2 of cell area (6.21 mm2 after ``repair_design``). The
       data-bit table adds three copies of 2,592 bits in flops and the
       manager's write buffer 130 flops. With both the same target gives
       496,179 cells and 7.08 mm2 (7.09 mm2 after ``repair_design``), so the
       unit grew by 57,759 cells and 0.88 mm2, and its flip-flops from
       53,719 to 62,101. The growth has not been broken down further
       between the table's flops, its write merge and its two read
       multiplexers. No bank moved to a macro and no bank was made
       smaller. The search for state kept twice and for copies that a RAM
       wrapper could hold found the following. The lanes keep 174 bits of
       each channel's active bank a second time (first proposal below).
       Every channel, search and notch bank copy is written or read whole in
       one clock (a COMMIT copies every dirty shadow bank, an apply or a
       take copies a pending bank, a handoff rewrites a pending bank) or is
       read in parallel at the ports (``chan_pending_o``, ``chan_active_o``,
       ``assist_o``), so none can sit behind the RAM wrapper without a port
       change or a change of the commit timing. The measurement packer's
       epoch buffer (24 entries of about 220 bits) is above the 4,096 bits
       at which an array moves to a macro, but each lane writes a whole
       entry in every clock of an epoch and the wrapper maps only 32-bit
       two-port macros, so it would need seven macros per lane and more
       area than the flops. The record FIFOs (2,048 bits each) are under
       the limit.
   * - Bank area, lane fields kept twice (proposal)
     - At every apply the lane copies ``prn``, ``dump_len``, ``spacing``,
       ``very_early_offset``, ``very_late_offset``, ``start_sample``,
       ``carrier_freq``, ``code_rate``, ``code_chip``, ``code_frac`` and the
       generation of the pending bank into its slot arrays (174 bits a
       channel), in the clock in which the host interface copies the same
       pending bank into the active bank. The host interface keeps these
       fields only for register reads of the active bank at 0x6000, and the
       loop processor reads ``spacing``, ``carrier_freq`` and ``code_rate``
       from ``chan_active_o``. The proposal removes the host copy, 4,176
       flops. Each lane adds a read port for its slot fields,
       ``cfg_read_slot_i`` (4 bits) and ``cfg_read_o`` (the 174 bits as a
       packed struct in ``bul_pkg``), with a registered one-hot slot select
       in the first clock and the registered fields in the second, as its
       dump read port does. The host bank read pipeline already has those
       two clocks between its decode and its data, so register reads keep
       their timing and values. The lane must reset ``start_code_rate`` to
       0x2000_0000, the register map's reset value, and keep the arrays
       unchanged outside an apply. The loop processor must take
       ``spacing``, ``carrier_freq`` and ``code_rate`` from the dump, which
       adds them (66 bits) to ``dump_t`` and to the lane's dump registers,
       so the lane gains 1,584 flops and the design saves 2,592 in all.
       Handoffs, commits and the apply rule do not change.
   * - Bank area, loop processor reads of the active bank (proposal)
     - The loop processor reads the coefficient fields of one channel from
       the parallel ``chan_active_o`` (24 x 436 bits) in its fetch state,
       two clocks after it chooses the channel, through a 24-way
       multiplexer of its own. The proposal replaces the parallel bank by a
       read port: the loop processor drives ``cfg_read_channel_o`` (5 bits)
       with its channel register, and the host interface returns the 341
       bits that the loop processor uses of that channel's active bank on ``cfg_read_o`` one clock
       later from a register (a registered one-hot channel select, then an
       AND-OR). The loop processor's select and fetch states already leave
       that clock, so its timing and results do not change. This removes
       the 10,464-bit bus between the units and moves the multiplexer into
       the host interface, which saves routing rather than flops. It is
       also the condition for an active bank in a macro, which in addition
       needs a write of a whole bank (436 bits) in the apply clock for each
       lane. The RAM wrapper maps only 32-bit two-port macros, so a 436-bit
       write needs 14 macros per lane and costs more area than the flops.
       Spreading the write over 14 clocks would move the apply of the next
       channel of the same lane, which can come in the next clock, and so
       change the commit timing at the ports.
   * - Bank area, assistance table read port (proposal)
     - The scheduler reads the active assistance table as 32 parallel
       entries on ``assist_o`` and selects the picked PRN itself. The
       proposal gives it the same port as the data-bit table:
       ``assist_read_o`` and ``assist_prn_o`` from the scheduler, and the
       entry on ``assist_entry_i`` two clocks later from a register in the
       host interface. The scheduler must issue the read two clocks before
       its planner uses the entry, and its ``prn_set`` check of the assisted
       command, which ANDs the PRN mask with all 32 enable bits at once,
       needs the 32 enable bits kept as a separate 32-bit output. The host
       copy stays in flops (1,760 bits), so the gain is the 1,760-bit bus
       and the scheduler's multiplexer.
   * - CI run time
     - The aims are ``make lint elab test`` within 10 minutes (15 at most)
       and ``.ci/run`` within 30 minutes on the 8-core machine, and
       ``.ci/run`` within 90 minutes on two processors, against the limit of
       120 minutes. None of the three has been measured on this release,
       because the shared development machine was fully loaded throughout.
       The figures below are measured unless they are called estimates.

       The last clean ``.ci/run`` on the 8-core machine, before this
       release, took 9 s for lint, 58 s for elab, 1,615 s for ``make test``,
       134 s for ``make formal`` and 603 s for ``make mutants``, 2,420 s in
       all. By the processor times that Verilator prints, the 34 top-level
       runs of the ``make test`` before it took 8,824 s and the 13 unit runs
       252 s. The five longest top-level runs took 3,501 s of it
       (``top_weak`` 837 s, ``top_xcorr_tracked`` 828 s,
       ``top_xcorr_tracked_swap`` 806 s, ``top_bitsync`` 573 s and
       ``top_ring_latch`` 457 s).

       A perf profile of ``top_handoff`` in the combined build (the first
       150 s of its run, 67,000 samples) puts 76% of the processor time in
       the design, 9% in the harness, port checks and interface code that
       Verilator generates beside it, 6% in the host and memory models, 4%
       in Verilator's scheduler and coroutines and 1.4% in the front-end
       model with its random source. The reference models took less than
       0.1%. Faster testbench models therefore cannot shorten the suite
       much, and the front-end model was left as it was. The suite gets
       shorter only by simulating fewer clocks, at about 4 to 6 s of
       processor time per millisecond of signal.

       The search tests listed in the test plan fill their regions by
       backdoor instead of capturing them. Their runs took, in processor
       seconds in the combined build with two simulations at a time on the
       loaded machine (the earlier figure is the wall time of the last clean
       ``make test``, one simulation per processor): ``top_search_wrap``
       4.1 s (301 s), ``top_fft_busy`` 24.6 s (205 s), ``top_search_abort``
       45.3 s (167 s), ``top_detection`` 3.6 s (144 s), ``top_false_alarm``
       52.9 s (129 s), ``top_search_cold3`` 16.2 s (78 s) and
       ``top_search_bits`` 15.0 s (not listed before). That is about 880 s
       less for the six that were listed. The new ``top_backdoor`` took
       54.1 s and ``top_search``, which still captures through the RTL,
       54.7 s. Runs of the same tests an hour earlier took up to a third
       longer (71 s for both ``top_backdoor`` and ``top_false_alarm``), so
       these figures vary with the load.

       The combined top-level build took 476 s of user and 11 s of system
       time at two build jobs before this release's changes, and 512 s and
       9 s after them. Its largest generated file compiles in 24 s, so at
       eight jobs the build is bounded by the total rather than by one file
       (about 80 s, an estimate). Run side by side,
       ``top_backdoor`` took 42.4 s in its own build and 41.1 s in the
       combined build, so the combined build no longer costs more per test.

       Estimates from these figures: ``make test`` needs about 9,700 s of
       processor time (about 8,000 s of top-level runs, about 520 s for the
       combined build, about 1,200 s for the unit tests), so on two
       processors the whole ``.ci/run`` needs about 12,300 s of processor
       time with about 2,200 s for ``make mutants`` and up to 300 s for
       ``make formal``, that is about 100 minutes. This misses the
       90-minute aim and is within the 120-minute limit. On the 8-core
       machine ``make test`` is bounded by the combined build and then
       ``top_weak``, about 1,050 s, so ``make lint elab test`` is estimated
       at about 19 minutes against 15, and ``.ci/run`` at about 30 minutes
       against 30. The four longest runs (``top_weak``,
       ``top_xcorr_tracked``, ``top_xcorr_tracked_swap``, ``top_bitsync``,
       about 3,000 s together) are not shortened in this release.
       ``.ci/run`` now runs ``make formal`` beside ``make mutants``
       on machines with four or more processors.

       The ``search_scheduler`` unit test keeps ``-Os``. Built without the
       cache at one job, it took 448 s of processor time with ``-Os`` (58 s
       of them its run), and with ``-O0`` its run alone had taken 415 s when
       it was stopped, so the shorter ``-O0`` build does not pay.

       Running the longest top-level tests in their own builds is not used.
       An own build of ``top_weak`` took 486 s of processor time at two
       jobs, and an earlier finding of runs a quarter shorter in own builds
       (``top_xcorr_tracked`` 607 s against 828 s) came from runs at
       different times, which the side-by-side runs above do not bear out. Compiling the top-level model with ``-O3`` is not used
       either. The combined build took 703 s of processor time against
       559 s with ``-O2``, and six pairs of ``top_track`` runs showed no
       run-time gain.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Failure and reason
   * - ``top_xcorr_swap``
     - The requirements' cross-correlation case with the PRN numbers
       swapped (PRN 26 strong, PRN 1 weak), without a tracked channel. All 68
       records equal the reference model, but the assisted command confirms
       PRN 1 at 3,050 Hz, cell 438, a leakage lobe of PRN 26: its check
       passes by 2 log units over the 510 margin (log power 3,544 against a
       predicted leakage of 3,032). The prediction from the direct path of
       the candidate source misses the echoes (scheduler document, Leakage
       pass), here by about the whole 6 dB margin. The test passed before
       this release's changes to the check (five leakage cells) and to the
       inverse-frame bound, which changed the powers slightly.
   * - ``top_search_long``
     - The whole 128 ms buffer as region 0 (16 segments), PRN 21 at 80 dB-Hz,
       a search of six 20 ms blocks, one 120 ms block with host bits and a
       PRN refused with status 8. All 7 records equal the reference model,
       and the peak follows the code drift from cell 0 to cell 1 over the six
       blocks. The peak power is held at the datapath's power limit of
       2^24 - 1, as in ``top_search_strong``, so it lies 21.22 dB over the
       floor against 27.11 dB for the NumPy search, and 12.48 dB against
       27.13 dB for the 120 ms block, whose floor the held peak also raises.
       The capture buffer assertion that stopped this test before is fixed.
       The test's 80 dB-Hz input is far stronger than a 128 ms dwell needs,
       and the same dwell at a weaker level has not been run.
   * - ``top_bitsync``
     - With the first threshold rule the 35 dB-Hz channel 13 fell back to
       FLL pull-in at 71 ms by its PLL detector (PLL metric above 6,116 for
       16 dumps, mean ``|e_p|`` 5,454 with a mean ``e_p`` of +3,437, FLL
       metric below its threshold, RTL metrics on one seed). The test now
       commits the weak-signal rule of the loop processor document below
       40 dB-Hz (``lock_average`` 5, PLL 7,400, lock count 16, FLL 65,535
       once in ``TrackPll``) to the 35 and 40 dB-Hz channels and checks each
       channel's C/N0 against a float correlation of the DFE output over its
       PLL dumps. On seed 1 channel 13 then held PLL lock to the end, and the
       C/N0 estimates were 34.99, 37.48 and 43.52 dB-Hz against float values
       of 34.94, 38.05 and 44.08 dB-Hz, within their bounds. All 320 dumps
       and the soft bits equalled the reference model, and 39 measurement
       records differed only in ``cn0``, by exactly 3.01 dB, because the
       model still used the old offset of 2,699 where the document gives
       3,000. The model is fixed and the test has not been rerun, so it stays
       listed. The run took 2,430 s on the loaded machine.
   * - ``top_cn0``, ``top_weak_commits``, ``top_lock_hold``
     - New tests (see the test plan), built in the combined build.
       ``top_cn0`` fails on seed 1 before any comparison: it holds the six
       channels in FLL pull-in until all show bit sync, and within 140 ms
       not all of them did (``bit_sync_min_count`` 2 and
       ``bit_sync_threshold`` 255, which one noise-driven sign change in
       another bin resets, most likely at 30 dB-Hz), so no estimate was
       published. The release rule or the bit-sync settings of the test
       must change. ``top_weak_commits`` on seed 1: 20 commits split 29
       dumps and 34 soft bits of the three committed weak channels, all 268
       dump records equalled the model, every measurement inside a dump
       carried the dump's generation, the epoch counts added up, and the
       channel reassigned in weak-signal mode had one stale dump and
       restarted in FLL pull-in. It failed on 373 measurement records that
       differed only in ``cn0`` by the model's old C/N0 offset, and on its
       own check of a 20 ms dump per committed channel, which the commits
       had split on two channels. Both are fixed (the check now asks for a
       dump longer than 1 ms), and the test has not been rerun. The smoke
       run of ``top_lock_hold`` was not started. They are listed until a
       run shows their result. ``make lock-hold`` (2 s of lock hold and the loss of a
       vanished signal) has not been run.
   * - ``top_code_jitter``
     - Four satellites at 50 dB-Hz and 0 Hz behind the front-end model's
       2 MHz band-limiting filter, with their chip edges at 1/64, 3/64, 5/64
       and 7/64 chip before a DFE sample, 1/8-chip spacing, code loop held
       open at three offsets. The floating-point correlator now takes the
       reference DFE model's output, which is bit-exact with the samples the
       lane sees, and forms each dump's discriminator over exactly that
       dump's samples, the first dump with the partial period that the lane
       folds into it. The noise is therefore shared sample for sample. The
       lane's discriminator zero still differs from the float zero by
       +0.00087, -0.00223, +0.00016 and -0.00075 chip at the four positions
       (seed 1), and with the noise-free float zeros added the resting
       points spread by 0.0032 chip against half the thermal figure of the
       3.6 Hz loop, 0.00075 chip. The earlier explanation, noise that the
       two correlators did not share, does not hold, so the difference lies
       in the lane's replica or arithmetic against the float replica (the
       mean of the code over the 1/8 chip after the phase). The case is with
       the lane's designer. An earlier run with the front-end noise switched
       off (a copy of the test, not committed) put the lane within 0.0006
       chip of a float correlator without requantization. The closed loops
       pass (0.0033, 0.0018 and 0.0008 chip rms at 0 Hz, 1 kHz and 4.3 kHz).
   * - ``top_xcorr_tracked_swap``
     - ``top_xcorr_tracked`` passes since the C/N0 estimator takes pairs of
       consecutive prompts: the channel published 49.27 dB-Hz at ms 76 and
       latched 49.86 dB-Hz for the 50 dB-Hz PRN 1 (one seed), and no
       leakage peak of PRN 1 is confirmed. ``top_xcorr_tracked_swap`` has
       not been run on that estimator and stays listed. The history of both
       follows. The requirements' cross-correlation case with PRN 1 tracked. The
       tests now capture only after the channel has published its first
       C/N0 (64 counted dumps in PLL mode, at ms 75), so the channel
       qualifies as a stronger source. In ``top_xcorr_tracked`` all 20
       records equal the reference model and the false 0 Hz, 109.05-chip
       peak is never reported, but the cold command's PRN 26 candidate at
       -3,000 Hz, cell 501, passes the check (its log power 3,590 against a
       predicted leakage of 2,833, 8.9 dB apart) and is confirmed there,
       away from the truth. The assisted command's candidate at -1,000 Hz
       passes the check and is not confirmed. ``top_xcorr_tracked_swap``
       (20 records equal) likewise confirms PRN 1 at -5,000 Hz, cell 490.
       Both peaks are the strong PRN's leakage:
       ``dv/tb/search_scheduler/leakage_echoes.py`` puts cell 501 at
       -21.26 dB below PRN 1's own peak for the direct path (the largest of
       cells 499 to 503) and at -18.85 dB with the echoes, and cell 490 of
       the swap at -23.72 dB (-23.28 dB at cell 489) and -19.82 dB. Of the
       8.9 dB between the candidate and the prediction, the echoes explain
       2.4 dB, the noise in the candidate's power 0.4 dB, and the channel's
       latched C/N0 of 43.89 dB-Hz for the 50 dB-Hz signal the remaining
       6.1 dB. The five-cell prediction does not change cell 501, so both
       tests still fail with it. They would pass the 6 dB ``leak_margin``
       with a C/N0 within about 3 dB of the truth, or with PRN 1 in the
       command's PRN set, which the scheduler document now advises. Neither
       has been run.
       On main with the search, hs and host branches merged (five leakage
       frames per source, the product stage and the data-bit path),
       ``top_xcorr_tracked`` again has all 20 records equal to the reference
       model, but both commands now confirm PRN 26 at 2,000 Hz, cell 461:
       the check predicts PRN 1's leakage at 2,981 against the candidate's
       log power of 3,586, 605 apart against a margin of 510.
       ``top_xcorr_tracked_swap`` on that state (20 records equal) confirms
       PRN 1 at -3,000 Hz, cell 1,552, in the cold command and at 2,000 Hz,
       cell 234, in the assisted command.
       open at three offsets. With the noise shared with a floating-point
       correlator removed, the DLL resting points spread by 0.0026 chip
       against half the thermal figure of the 3.6 Hz loop, 0.00075 chip. The
       stimulus adds nothing (a replica matched to the filter rests at one
       point), and the mean-over-sample replica shape accounts for
       0.0006 chip. The rest is the difference between the lane's sums and
       the float correlator's, -0.0021 chip at the 7/64 position. It is not
       a systematic offset of the lane. A copy of the test with the
       front-end noise switched off (run from an own build under
       ``build/``, not committed) puts the lane within +0.0004, +0.0006,
       +0.0004 and -0.0005 chip of the float correlator at the four
       positions, and the same build with the noise on gives the failing
       figures again, every record of both runs equal to the reference
       model. Most of the difference is therefore noise that the two
       correlators do not share. The lane's first dump holds the folded
       samples before its first epoch, which the float correlator drops
       with its partial first period. Leaving that dump out moves the
       lane's zero by -0.0037 to +0.0010 chip at the four positions with
       noise and by 0.0002 to 0.0004 chip without, so the comparison's
       noise cancellation is off by about one dump. Without noise the
       2-bit input is hard-limited and the 4-bit requantization is not
       dithered, so the remaining 0.00115 chip spread of that run is not
       representative of a noisy input, and which of the requantization
       and the 16-sector carrier table causes it has not been separated.
       The test needs a float correlator over exactly the samples of each
       dump. The closed loops pass (0.0033, 0.0018 and 0.0008 chip rms at
       0 Hz, 1 kHz and 4.3 kHz).

Weaknesses and limits
---------------------

Front end
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State and reason
   * - Pulses in the AGC histograms
     - The AGC histograms count blanked samples, so that the blanker cannot
       hold the gain. Pulses therefore count as large samples, and a pulse
       duty cycle of 5 % lowers the settled gain by a calculated 0.7 dB for a
       2-bit input at the target 0x5555. This was not measured.
   * - Blanker threshold against the AGC target
     - The blanker counts samples of the largest magnitude, and the AGC
       keeps about a third of the samples there (target 0x5555). A window
       of 8 with a threshold of 6 then fires on noise and on a CW jammer. The
       threshold must sit far above the target share times the window
       (``top_dfe_pulses`` uses 14 in 16). The unit document gives no
       guidance.
   * - Blanker window
     - The blanker counts large samples over at most 64 front-end samples
       (3.9 us). Longer settings act as 64. The first ``BLANKER_THRESHOLD``
       - 1 large samples of a pulse pass unblanked, because the blanker adds
       no delay to the signal path.
   * - AGC coarse step
     - With a front end of 1 dB per gain code, a step above 2 codes makes the
       loop hunt for a 3-bit input. The loop has no hysteresis beyond its
       ±1/8 band.
   * - Notch with two interferers
     - Both notches steer on the cascade output, so the tone that notch 1
       holds does not pull notch 0. Notch 0 still sees the full pull of a
       second tone while notch 1 has not found it, about (J1 / J0) 2^-2b / d
       rad per sample at a distance of d rad per sample (a calculated
       1.56 kHz for two equal tones 270 kHz apart at ``bandwidth_log2`` = 6),
       and a fraction of it while notch 1 lags a moving tone (12 Hz at 1 kHz
       behind, calculated). With two equal jammers 270 kHz apart the unit
       testbench measured a mean offset of 12 Hz (``make test-dfe``).
   * - Notch search time and detector threshold
     - A notch that has not found an interferer sweeps upward through the
       band in 32 ms at ``bandwidth_log2`` = 6 and 0.5 s at 8. A notch
       engages only when the interferer holds more than 1/8 of the power at
       its input, so a CW interferer weaker than about -8.5 dB relative to
       the noise is left in the stream.
   * - Notch depth, engage step and loss
     - The CORDIC limits the depth to about 60 dB at ``bandwidth_log2`` = 6
       and 36 dB at 10 (calculated). Engaging or releasing a notch switches
       its output in one sample (about 0.2 dB and 1.3 degrees for a tone
       930 kHz away, calculated). The loss of an engaged notch on a C/A
       signal (about 0.3 dB at ``bandwidth_log2`` = 6) is calculated, not
       measured.
   * - Rewriting a notch frequency
     - A commit that leaves ``NOTCH_FREQ`` unchanged does not move an
       adapting notch.
   * - Mean Doppler limit of ``top_dfe_notch``
     - The test takes the mean carrier Doppler error over 8 records against
       1.5 Hz. Runs gave -1.17 Hz and, with slightly different write timing,
       -1.86 Hz, so the limit sits within the noise of an 8-record mean.
   * - DFE output observed through the dumps
     - The DFE output has no port. The top-level tests see it through the
       correlator dumps and the capture buffer only, and accept a status
       read that equals any value the model held in the 30 clocks before
       the read, because the unit document does not give that delay.

Tracking
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State and reason
   * - C/N0 accuracy
     - The pair estimator is not biased by a carrier phase error, but
       without bit sync on 1 ms dumps it reads high at low C/N0 (+1.62 dB at
       30 dB-Hz, +5.3 dB at 25 dB-Hz, +10 dB at 20 dB-Hz), because it then
       decides each data transition from the pair itself. With bit sync its
       standard deviation is 2.5 dB at 20 dB-Hz and 1.06 dB at 25 dB-Hz with
       1 ms dumps (``cn0_average`` 0, settled). The decision to enter
       weak-signal mode is made on 1 ms dumps. The estimate reads 0 in FLL
       pull-in, and a change of dump length restarts the average (1.28 s in
       weak-signal mode with ``cn0_average`` 0). The figures come from
       ``dv/scripts/cn0_accuracy.py``; the estimator has not yet been run
       against the floating-point C/N0 of the DFE output at the top level.
   * - Lock detectors on 1 ms dumps below about 32 dB-Hz
     - With ``lock_average`` 5 each metric averages about 511 dumps, and the
       weak-signal rule (PLL threshold 7,400, lock count 16, FLL detector
       off in ``TrackPll``) gave no loss to noise in 2,400 s at 28 dB-Hz and
       detects a lost signal within 1,000 dumps (calculated with
       ``dv/scripts/lock_metrics.py`` on a white-noise model, not simulated
       in RTL). The 2 s top-level hold at 30 and 35 dB-Hz has not been run,
       and real channels showed more phase error than the model, so the
       margin at 30 dB-Hz is about 2 dB. At 25 dB-Hz the PLL metric of 1 ms dumps in lock averages 41 degrees
       against 45 degrees for noise, so neither detector can tell lock from
       noise there, and a channel reaches such levels in weak-signal mode
       only by fading there from a stronger signal.
   * - Entry to PLL tracking on noise
     - A loss of lock is a fall of a lock flag. A channel that enters
       ``TrackPll`` on a false frequency lock and never sets ``pll_lock``
       is not returned to ``TrackFll`` while its FLL metric stays under the
       threshold, which noise does when the FLL threshold is above 8,192.
       The document tells the host to pull in with a threshold below 8,192.
   * - C/N0 after a loss of lock
     - A fall back to ``TrackFll`` clears the C/N0 average, so ``cn0`` reads
       0 until ``64 >> cn0_average`` counted pairs after the channel is back
       in ``TrackPll``. An estimate kept from before the loss would describe
       a signal that may have gone. Holding the average over the pull-in and resuming it
       would spare the wait after a loss caused by noise, and is not built.
   * - Bit sync
     - The histogram counts sign changes between consecutive 1 ms dumps
       only, so a channel configured with N above 1 before bit sync never
       gets it. Bit sync is kept until the next reassignment and never
       checked again.
   * - Status after a reassignment
     - A channel's mode, lock flags and C/N0 follow the NCO words, so after a
       reassignment the old assignment's status is shown until 2,048
       front-end samples after its stale dump closed.
   * - Soft replica edge width
     - The soft replica averages the code over exactly one DFE sample. Behind
       a 2 MHz front-end filter the DLL resting points of different chip-edge
       positions lie within about 0.0007 chip of each other for that shape,
       and a wider front end gives a larger dependence (0.003 chip at 4 MHz).
   * - Weak-signal reassignment and commits at the top level
     - ``top_weak_commits`` reassigns a channel in weak-signal mode and puts
       20 random commits on weak-signal channels at the top level. Its first
       run matched every dump record and failed on the model's old C/N0
       offset and one check of its own (see the tests above), and it has not
       been rerun since their fix.
   * - Long jitter runs without the tracking model
     - The long runs of ``make jitter`` run the reference DFE model, whose
       output feeds the float C/N0 measurement, but leave the tracking model
       off, so their records are not compared with the model. The smoke run
       of ``top_jitter`` in ``make test`` compares every record.
   * - Carrier Doppler mean limit of ``top_track``
     - ``top_track`` checks the mean of 8 carrier words against 1.5 Hz. For
       its loops the standard deviation of that mean is about 0.88 Hz, so the
       limit fails about 9% of runs on noise alone.
   * - Correlator dump registers in flops
     - Each lane holds 4,332 bits of dump registers in flops and a 366-bit
       read register. A two-port macro would need a read request one clock
       earlier from the loop processor.
   * - Dump closed by a stop, commit on the first epoch
     - A dump closed because the loop processor stopped the channel can be
       shorter than one code period. A running channel does not take a
       commit on its assignment's first code epoch and waits for the second.
   * - Dump records under a slow dump ring
     - The loop processor's record FIFO holds four records. A dump without
       an NCO update waits up to 384 clocks for room and is then dropped, and
       a live dump's record is dropped at once when the FIFO is full, because
       its update never waits. So a dump ring that takes no record for about
       400 clocks while live dumps arrive loses records, which the ring's
       DROPPED and sequence gap show.
   * - Handoff code phase offset
     - About 0.06 chip of the handed-off code phase may be a systematic
       offset between the search cell and the tracking replica centre.

Search
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State and reason
   * - Leakage prediction from one path
     - The check phase predicts a source's leakage from one replica at the
       source's code phase, as the largest over the candidate's cell and the
       two cells each side. The window follows lobes that an echo moves by up
       to a chip, but echoes nearly in phase with the direct path also raise
       the lobes. ``dv/tb/search_scheduler/leakage_echoes.py`` finds the
       real leakage up to 2.3 dB above the prediction when the source's
       power is measured in the search and up to 4.2 dB above it when the
       power is the direct path's (echoes of the requirements' case, 12 PRN
       pairs). In ``top_xcorr`` PRN 1's echoes raise its leakage into PRN 26
       at 2,000 Hz, cell 461, from -21.2 dB to -18.2 dB below PRN 1's own
       peak. The scheduler document advises a ``leak_margin`` of 6 dB or
       more.
   * - Power of a tracked source
     - A tracked channel's power in the check comes from its latched C/N0,
       so an estimate that reads low lets a leakage peak pass the check. The
       in-phase and quadrature estimator read 43.89 dB-Hz for PRN 1 at
       50 dB-Hz in ``top_xcorr_tracked`` while the carrier phase error was
       large. The pair estimator is not biased by the phase error and
       latched 49.86 dB-Hz there. The scheduler document advises to include
       such a PRN in the command, so that its measured power is used as
       well. The check does not measure a tracked channel's power itself.
   * - Sources seen through echoes of similar strength
     - The check predicts a source's leakage from one replica at its
       measured peak and allows for echoes in the default ``leak_margin`` of
       9 dB (scheduler document, Echoes and the leak margin). That covers
       echoes like those of the requirements' strong satellite, up to
       2.77 dB above the prediction. A source received through a first ray
       and echoes of 0.4 chip at -4 dB and 1.1 chips at -9 dB leaks up to
       7.3 dB above it, so a leakage lobe of such a source can pass the check
       with the default margin. No top-level test has a strong source of
       that kind.
   * - FFT load of the measurement of tracked sources
     - Not fixed. A measurement runs alone, after the leakage frames of the
       source before it are done, so the FFT waits for its first sum and the
       drain of its pass (about 2,048 K + 8,000 clocks), and for K above
       4 ms the sums set the pace of its blocks (scheduler document,
       Tracked-source measurement). The design review (finding F3) estimates
       59 % to 69 % FFT busy for a command with K = 20, N = 4 and 24 selected
       channels, and up to 1.34 s of check phase with host bits on every
       PRN. No make target measures this: the benchmark command has no
       tracked channel, and the tracked cross-correlation tests do not count
       FFT busy. Planning the measurements ahead and running them back to
       back is a rework of the check phase that was not started.
   * - FFT idle at pass boundaries and in one-bin passes
     - Not fixed. The first Inverse of a pass waits for the previous pass to
       be done and then for the product stage, so the FFT idles about 2,160
       clocks per pass, and one-bin passes lose about 44 clocks a
       hypothesis. The design review (finding F1) estimates 87 % FFT busy
       for an assisted search with C = 1, F = 4, W = 2,048, K = 2 and N = 4,
       against the 90 % required, and 64 % with N = 1. No make target
       measures it: ``make fft-busy`` runs the 12-bin benchmark shape, which
       the review estimates at 99.7 %. The fix changes the pass handshake
       with the accumulator and the interface.
   * - Candidate sources without the candidate's wipe-off
     - Not fixed. A candidate source is judged by the power of its own
       search, summed without the candidate's data-bit wipe-off. A strong
       untracked PRN without host bits whose bits change mid-block can read
       up to 14 dB low while its leakage into a PRN with host bits keeps
       full strength, so the leakage lobe can pass the check (design review,
       finding F4). No test has this case. The fix measures such a source
       like a tracked channel and was not started.
   * - Dropped latch epoch
     - Not fixed. The time base can drop the latch epoch, and the check then
       stalls until a later epoch or takes some channels from the region's
       previous latch (scheduler document, Channel latch). The check record
       does not show it, and with no later epoch the command ends only by an
       abort. The behavior was stated from reading the RTL and no test
       drops the epoch (design review, finding F5).
   * - Product store after an abort or a reset
     - Not decided. The specification does not say which product bank the
       next Inverse or Leak frame uses after an abort or a reset, or whether
       the condition on the frame two earlier is cleared (design review, U1).
       No test checks the product stage across an abort.
   * - Last-block limit of passes without records
     - Not decided. The limit of 32 last-block frames counts a frame until
       its result record is accepted, but verification and measurement
       passes write no record, so when their frames stop counting is not
       specified (design review, U2).
   * - Active channels in the latch
     - Not decided. The specification does not say whether stopped channels,
       or disabled channels with a pending handoff, are active in the latch
       (design review, U4).
   * - Abort bound and the handoff port
     - Not decided. The abort waits until a handoff in flight is taken, and
       nothing bounds ``handoff_ready_i``, so the 8,192-clock abort bound
       holds only when the tracker takes a handoff in time (design review,
       U5).
   * - Doppler tolerance against the fine step
     - Not decided. A leakage lobe's strongest bin can lie up to half a fine
       step (62.5 Hz for the benchmark) from Ds - 1,000 kq, and no rule or
       default ties ``doppler_tolerance_hz`` to it (design review, U6).
   * - Cross-correlation lobes of equal height
     - PRN 1 and PRN 26 have about 250 lags with a cross-correlation of -65
       or +63 out of 1,023, so the false peak of the requirements at 0 Hz and
       109.05 chips is one of many lobes of the same height. The tests
       therefore require that PRN 26 is never reported away from its truth.
   * - Verification interpolation inputs
     - The Doppler interpolation uses the strongest peak of each neighbour
       bin, and the code interpolation finds a neighbour cell only when it is
       among the bin's other three peaks.
   * - Check and verification tables
     - The candidate table and the channel latch each use one 1024x64 macro
       of which 384 and 288 words are used. The latch epoch is an ordinary
       measurement epoch, so it also writes measurement records.
   * - Run time of the tracked cross-correlation tests
     - ``top_xcorr_tracked``, ``top_xcorr_tracked_swap``,
       ``top_xcorr_reassign`` and ``top_xcorr_bits`` took 314 to 366 s of
       processor time each, above the 240 s aimed at for a test. They wait
       for PLL tracking (ms 11) and capture 48 or 64 ms through the RTL,
       because the channel latch must come from the tracking channel, so the
       backdoor fill does not shorten them.
   * - Long cold search of the second design reading
     - ``top_handoff_cold`` runs the smallest search with the same Doppler
       error (500 Hz bins, two satellites midway between bins) and hands off
       at once. The handoff seconds after the capture is evaluated by
       carrying the block's refined handoff 2 s further with the model's
       rule, not by simulating the 2 s, and the cold search of 32 PRNs is
       not run.
   * - Inverse frame products
     - The FFT input bound of an Inverse or Leak frame now comes from the
       rounded products of the frame, which the product stage forms one
       frame ahead of the feed into a product store of four 1024x32 macros
       (0.56 mm2 by the macros' LEF size). In the ``search_datapath`` unit
       test the frames enter the FFT with mag_bits 11 or 12, where the bound
       from the stored maxima gave 13 with the data a few bits lower. An
       Inverse or Leak frame reaches the FFT 2,060 clocks later than before
       when it waits for a Forward or Replica to finish, as the first Inverse
       after a Forward and a Leak after its Replica do (unit test: FFT busy
       97.8% against 99.9% on the benchmark-shaped sequence, the leakage
       sequence 16,384 of 29,036 clocks busy against 22,856). The scheduler
       testbench's datapath stub still has the old inverse latency, so its
       FFT-busy figures do not include this cost. At the top level the cell
       powers of ``top_search`` no longer come in steps of 16, and
       ``top_false_alarm`` alarms in 18 of 96 bins, where it alarmed in 26
       before the pass floor, the amplitude change and the product stage.
       The sum memories hold 16-bit components instead of the architecture's
       22 bits. The fine NCO amplitude of 60 keeps a sum of 128 blocks within
       32,256, so they never saturate.
   * - Review of the product stage
     - The product store and the one frame of look-ahead add a RAM to the
       architecture's table and change the frame latency. The review of the
       product stage and the measurement frames is recorded in the design
       review, and its open findings are listed above.
   * - Ranking of nearly equal bins
     - In ``top_search`` the float search finds the 1,375 Hz and 1,625 Hz
       bins of one pass within 10.7% of each other in peak power. With the
       inverse-frame bound from the stored maxima the correlation peak of a block left
       the inverse FFT at about 8 LSB, cell powers came in steps of 16, and
       the block ranked 1,625 Hz first (3,200 against 2,976), so its best
       bin differed from the float search once the pass floor gave both bins
       the same floor. Bin order, slot numbering, the record assembly and the
       NCO amplitude were ruled out: the records came in slot order with
       the Doppler of their slots, and a float computation with the 6-bit NCO
       table of amplitude 60 or 63 keeps the float ratio (1.100 and 1.103).
       With the product bound the block gives 3,412 against 3,073 (ratio
       1.110). Bins whose float powers differ by less than the remaining
       fixed-point error, a few percent, can still be ranked differently
       from a float search.
   * - Accumulator result store in flops
     - The results of a pass wait in a store of 32 entries of 146 bits
       (4,672 bits) in flops, above the 4,096 bits up to which the
       architecture keeps arrays in flops, because the RAM wrapper has no
       macro of that shape. The consumer must take every result of a pass
       before the next pass's first last-block frame ends.
   * - Status 8 in the verification phase
     - No top-level test refuses a PRN in the verification phase for
       missing data bits. The scheduler testbench has a case with
       verification blocks that no data-bit entry covers
       (``make test-search_scheduler``).
   * - Saturated flag at the top level
     - No top-level test is built to clip a power and see ``saturated``
       set. ``top_search_strong``, ``top_search_long`` and
       ``top_search_range`` check that the flag stays clear at the strongest
       input. The flag itself is tested in the accumulator and datapath unit
       testbenches. Clipping at the top level needs a capture
       with nearly every component at magnitude 3 and K N above about 99 ms
       (accumulator document, Headroom), which the resampler produces only
       with its threshold held at a limit.
   * - Longest coherent block at the top level
     - A search command needs a verification span disjoint from its search
       span, and the buffer holds 128 ms, so K = 128 ms cannot be searched
       at the top level. ``top_search_range`` and ``top_search_drift`` run
       K = 127 ms, whose power scale (169, shift 57) differs from that of
       K = 128 (167, shift 57) by 1.2%.
   * - Resampler three-sample intervals
     - Eight of the 2,048 output intervals of each millisecond sum three DFE
       samples instead of four and get no gain correction.
   * - Read requests near the region end
     - A Sum's read requests assume that the span does not wrap past the end
       of its region. The buffer asserts the offset, and the scheduler
       refuses spans outside the region.
   * - Handoff Doppler range
     - The handoff arithmetic is exact for Doppler magnitudes below
       65,536 Hz.

Host interface
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State and reason
   * - Capture-out abort bound
     - The host interface stops a capture-out on the scheduler's abort and
       reports done once the bursts in flight are answered, so the 8,192-clock
       bound holds for any length while the memory answers a write within
       about 8,000 clocks.
   * - Ring counters near 2^32
     - ``top_host_rings`` takes CONSUMER of the result ring across 2^32.
       PRODUCER of the output rings, CONSUMER of the command ring and
       SEQUENCE count from reset and are read-only, so their wrap is not
       tested.
   * - Responses after reset with a reused ID
     - A response left over from before a reset that carries an ID the
       manager has reused since can be taken as the new transaction's
       response. The interconnect should be reset with the block.
   * - Ring rate measured over short runs
     - ``top_ring_rate`` measures the dump and result rings over 4 records
       (the FIFO depth), at the memory model's default worst latency of
       40 clocks.

Verification environment
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State and reason
   * - Timing and banks of the search records
     - The block's search reference model predicts the records of a command,
       not the clock on which each leaves or the bank numbers of the
       datapath operations. The scheduler document's rules on those (banks
       restart at each phase, refusal and status records leave one clock
       after the checks) are not checked by the top-level tests. The
       top-level tests take a region's channel latch from the first
       measurement record of the tracked channel, which is the latch epoch
       only because they request no other epoch.
   * - One build for all top-level tests
     - A compile error in any top-level test fails every top-level test. A
       test in the combined build costs about 1.5 times the processor time
       of its own build, mostly in Verilator's evaluation of the event
       triggers of every test at every step.
   * - Independence of unit reference models
     - The reference models inside the unit testbenches were written from
       the unit documents by each unit's designer. The block's own reference
       model under ``dv/models/`` was written from the documents alone, by
       engineers who did not read the RTL, but its tests were written by the
       same engineers who wrote the model.
   * - Long test run times
     - ``top_bitsync`` (92 ms of signal) and ``top_weak`` (135 ms) wait for
       the 64 dumps of a first C/N0 estimate and take 1,000 to 1,600 s of
       processor time each in the combined build. ``top_dfe_notch`` and
       ``top_dfe_retune`` take several minutes each. Only
       ``top_dfe_retune`` was shortened (four retunes instead of seven,
       465 s before and 257 s after), see the test plan (Run length).

Timing
------

Each unit was synthesized with the OpenROAD flow for IHP SG13G2 and timed at
the slow corner (1.08 V, 125 C) before placement, data pins only, with
``make synth DESIGN_NAME=<unit>``. Slack before placement has no wire delay.
``make synth`` gives two figures. The synthesis slack times the Yosys netlist
as it is, so every high-fanout net is one gate driving all its loads. The
buffered slack times the same netlist after OpenROAD ``repair_design`` has
inserted buffers and resized drivers against the slew, capacitance and fanout
limits of the libraries, as the physical synthesis step before placement
would. Nothing is placed, so the buffered figure has no wire RC. It shows
what buffering the fanout recovers and is not a placed or routed result. The
rows below without a buffered figure were measured before the step existed,
and a path there that is dominated by one net with a fanout of hundreds is a
placement-stage item and not logic depth.

The whole design is synthesized hierarchically at the unit boundaries. Under
``BUL_SYNTH`` every unit instance in ``bul_baseband`` carries
``keep_hierarchy``, so each unit is flattened and optimized on its own as in
its own synthesis, and registers that a unit duplicates for fanout cannot
merge with registers of another unit. ``make synth`` in this form was started
on this release's RTL before the host interface changes and had not finished,
so the whole design has no figure on this release's RTL. The figures below are
from the last flat synthesis.

The whole design was synthesized with ``make synth`` on the RTL before this
release's tracking, search and host changes (about two hours of Yosys, most
of it in ABC on the flattened netlist of
752,254 gates, with a peak of 4.7 GB). It has 1,375,878 cells and
25.97 mm2 before placement, of which 36 SRAM macros take about 8.0 mm2 and
746,584 are buffers. The worst data slack of the
synthesized netlist is -252.78 ns (total -1,048,829 ns). All ten worst paths
start at ``u_loop_processor.channel_q[0]`` or ``[1]``, which drive 2,428 loads
each unbuffered in this netlist, and end at the loop processor's state RAM
macro address or its state registers. The loop processor's own synthesis
of that RTL reported its worst paths elsewhere (-0.63 ns), and the
difference has not been analysed. The whole design has not been
synthesized on this release's RTL. After ``repair_design`` (9,142 buffers
inserted in 8,009 nets, 108 cells resized, 26.04 mm2) the worst slack is
-25.29 ns (total -215,960 ns). All ten worst paths then start at
``u_corr_lane0.s1_slot_q[0]``, which still drives 1,034 loads, and end in
the lane's second stage (``s2_carrier_sum_q`` and ``s2_allow_length_q``).
The lane's own synthesis splits this select into one-hot copies per tap
(+0.33 ns, see below). In both units the whole-design netlist has one
register with the load of all copies, as if synthesis had merged the
copies once the design was flattened, but this has not been checked.
The paths between units are otherwise judged from the unit port budgets.
The last whole-design synthesis before this release gave about 1,012,000
cells, 20.8 mm2 and -258 ns. No placement or routing has been run.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Unit
     - Worst slack
     - Worst paths and cause
   * - ``bul_dfe``
     - +0.09 ns
     - Gradient product of notch 1 from the narrowband estimate g, whose
       flops drive about 49 multiplier inputs each, unbuffered. About 138,000
       cells (1.60 mm2). Reached in the first attempt (from -0.08 ns) by one
       CORDIC micro-rotation per stage after a first stage that selects one
       of four constant vectors, and by moving the pole-feedback products to
       clock 8 of the DFE sample. The cell area grew from 1.45 mm2 with the
       deeper CORDIC, and each notch still has its own CORDIC. The area has
       not been broken down by module.
   * - ``bul_acq_resampler``
     - +3.79 ns
     - Interval sum
   * - ``bul_capture_buffer``
     - +0.64 ns
     - Acquire request to grant, same clock
   * - ``bul_fft``
     - +0.49 ns
     - Twiddle multiply, split into two 16x8 halves. 123,801 cells and
       2.32 mm2, the same figures in a run on this branch.
   * - ``bul_nca``
     - +1.44 ns
     - Input sample to the window offset and the kept flag of the pairing
       register. 43,028 cells and 1.04 mm2 with the two bank macros,
       including the pass result store in flops and the reciprocal multiply
       of the floor, which is split into six 16 x 16 slice products and two
       adds. Measured with the pass-wide saturated flag and the clipped
       input.
   * - ``bul_loop_processor``
     - +0.40 ns
     - With the pair C/N0 estimator, bul_loop_sync and bul_loop_lock, the
       worst path runs from the C/N0 unit's product register into its
       cross-product sum. Its single-clock 17 x 18 multiply first gave
       -0.70 ns and an unsigned 16 x 16 multiply -0.28 ns, neither helped
       by buffering, so the multiply is now two registered 16 x 8 products
       and their sum. Buffering leaves +0.40 ns.
       Before these changes, the worst paths (total -15.7 ns) run from one copy
       of the record FIFO's read pointer (108 loads, 4.5 ns to the last)
       to the record output port, against the 40% output budget of the
       unit ports. Buffering removes them with 33 buffers, and the worst
       path is then the C/N0 unit's multiply. The loop filter's shared
       multiply, which missed by 0.63 ns, now sums four registered byte
       products and two registered partial sums, so a product is ready two
       clocks after its operands and a dump takes up to 346 clocks instead
       of 334. Synthesis moves paths of about 10 ns from run to run with
       unrelated RTL changes, and the intermediate runs show it. Registering
       the two byte-row products alone gave -0.60 ns in the bit-edge
       histogram (now staged over two clocks), then -0.97 ns in the
       byte-row multiply itself, with the C/N0 unit's forget add (now two
       half-word clocks) at -0.43 ns and the CORDIC add at -0.06 ns (its
       step signs are now picked in the shift clock). One read pointer copy
       per 32-bit word instead of 64 gave -33.8 ns before buffering, a
       410-load channel register into the state RAM, and +0.67 ns after,
       and was not kept. The earlier fifth attempt reached +0.11 ns from
       -14.4 ns by copying the record FIFO's read pointer per output word,
       registering the C/N0 product, splitting the loop filter's rounding,
       the CORDIC shift and the status compare of the apply sample over two
       clocks.
   * - ``bul_time_base``
     - +1.11 ns
     - Configuration to the epoch flag of the sample time
   * - ``bul_corr_lane``
     - +0.33 ns
     - The same figure with bul_corr_lane_updates split off, before and
       after buffering. Pending inputs to ``apply_o`` through the one-hot take and the
       coherent-length compare. The dump read port is registered, and the
       accumulators are selected through one-hot slot copies per tap, which
       took the accumulate stage from -20.8 ns (one slot register driving
       878 loads) to positive slack.
   * - ``bul_search_scheduler``
     - -5.15 ns, buffered -5.05 ns
     - ``make synth DESIGN_NAME=bul_search_scheduler``, second of two
       attempts on this change: 205,120 cells (3.28 mm2), -5.15 ns for the
       synthesized netlist (total -4,287 ns) and -5.05 ns after
       ``repair_design`` inserted 1,158 buffers in 1,064 nets (total
       -372 ns). The worst paths after buffering end in the data-bit
       reader's coverage flags and usable flag (``u_databits.covered_o``,
       ``u_databits.usable_q``), from ``databit_entry_i`` against the 40%
       input budget and from the command register. The first attempt
       registered the output stage (a select and a hold register and a
       two-entry queue behind a registered room count) and gave -8.58 ns
       and -7.32 ns after buffering (total -1,951 ns, 350 failing
       endpoints). Its worst paths after buffering were the verification
       unit's held record (237 endpoints, -7.32 ns, the engine clear into
       one gate that drives the load enable of 308 record bits, left
       unbuffered by ``repair_design``), the sum stream's data-bit fields
       (38, -5.21 ns), the data-bit reader (33, -2.90 ns), the check unit
       (4, -0.66 ns), the planner's pass descriptor (25, -0.64 ns), the
       handoff unit (10, -0.26 ns) and the refusal record (3, -0.21 ns,
       from ``acquire_ok_i``). The second attempt registers the sum
       stream's descriptor and forms its data-bit fields over two clocks,
       registers the planner's pass descriptor one clock before it is
       written, and forms the refusal record from the registered phase.
       Before this change the unit gave -62.93 ns and -7.89 ns after
       buffering, with its worst paths in the output stage's selects.
   * - ``bul_search_datapath``
     - +0.79 ns
     - ``op_i`` (the kind) to ``op_ready_o``, port to port against the unit
       port budgets. 94,080 cells and 3.99 mm2 with the macros, with the
       power scale's two 16 x 8 multiplier halves and the rounding shift
       in two more stages of the power pipeline. The product multiply of the
       product stage uses 4-bit slices over two adds.
   * - ``bul_host_if``
     - -4.06 ns, buffered -4.21 ns, on the RTL before the ring writer changes
     - ``make synth DESIGN_NAME=bul_host_if`` on the RTL before this
       release's ring writer changes gave -4.06 ns and -4.21 ns after
       ``repair_design``. Its worst paths ran from the dump ring writer's
       ``issued_q`` through the next ring index and the burst address sum
       into ``aw_addr_o``, and after buffering through the five-operand sum
       of the DROPPED counters. Two attempts followed. The first keeps the
       next burst index in a register, sums the drops of a clock into a
       narrow register that DROPPED adds one clock later, registers the fill
       level that decides between holding and dropping a record, and
       registers the write responses in the arbiter. The second registers
       the fill level that holds back a burst start. ``make synth
       DESIGN_NAME=bul_host_manager`` on the first attempt's RTL gives
       -1.557 ns before and after ``repair_design``, and every failing path
       starts at a ring register input (``ring_host_index_i``,
       ``ring_enable_i``, ``ring_size_log2_i``) with the 40% input budget of
       a port, which inside ``bul_host_if`` are flops of ``bul_host_regs``.
       The second attempt shortens that path. The synthesis of the whole
       unit on the second attempt's RTL had not finished, so the unit has no
       figure on this release's RTL.
