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
   * - High-sensitivity search at the top level
     - The search scheduler reads each PRN's entry of the active data-bit
       table, refuses PRNs whose long blocks are not covered and fills the
       wipe-off fields of every sum (scheduler document, Data bits). This is
       tested in ``make test-search_scheduler`` against its reference, with
       K up to 128 ms, and the host data-bit table (0x1800 shadow, 0x1C00
       active) and its read port in ``make test-host_if``. The datapath applies
       the data signs of a Sum with the first edge at any sample
       (``search_datapath`` unit test). The search
       reference model follows the same rules,
       and the top-level tests ``top_search_bits``, ``top_search_strong``,
       ``top_search_long`` and ``top_false_alarm_hs`` cover a bit transition
       inside a block with and without host bits, the strongest input at
       K = 20 and at 120 ms with bits, and the false-alarm rate at K = 20.
       On the merged branches ``top_search_bits`` and
       ``top_false_alarm_hs`` pass, ``top_search_strong`` fails on the
       datapath's power limit and ``top_search_long`` on a capture buffer
       assertion (see Failing tests). No top-level test refuses a PRN of the
       verification phase with status 8, and the refusal in the search phase
       is part of ``top_search_long``, which stops before it.
   * - Pass floor and NCO amplitude at the top level
     - The accumulator forms one noise floor over every cell of a pass and
       offers a pass's bin results only after its last frame, the summing
       lanes' fine NCO table has an amplitude of 60, the scheduler allows 32
       last-block frames in flight, and the search reference model follows
       all three. On that state ``top_search``, ``top_search_cold3``,
       ``top_false_alarm``, ``top_xcorr`` and ``top_detection`` pass.
       ``top_search_wrap``, ``top_search_abort``, ``top_verify_handoff`` and
       ``top_xcorr_swap`` have not been run on it.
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
     - ``bul_host_if`` (-10.25 ns, -4.47 ns after buffering) and
       ``bul_search_scheduler`` (-21.57 ns, -7.58 ns after buffering) miss
       the clock at the slow corner after two or more attempts each,
       and ``bul_loop_processor`` (-0.63 ns) misses it since the record wait
       was added. See Timing below.
   * - Carrier and code jitter at 50 and 25 dB-Hz
     - ``make jitter`` measures carrier and code jitter against the
       thermal-noise expressions, but a figure with a 95% interval of ±10%
       needs about 3 channel-seconds for the 15 Hz PLL and 24 for the 2 Hz
       DLL, which is hours to days of simulation at 50 dB-Hz, where only two
       satellites can be used. Neither level has been measured to that
       confidence. At 50 dB-Hz the 2-bit quantizer (0.55 dB) and the second
       satellite (0.27 dB) already account for about 10% of the 20% margin.
       ``top_jitter`` in ``make test`` is a smoke run.
   * - FFT busy over the benchmark command
     - ``make fft-busy`` has not run to its end, so the 90% target is not
       measured on the benchmark command at the top level. Run on the RTL of
       main before the pass floor (commit eb8172f), it captured the 128 ms
       region and started the command, and then the capture buffer's
       ``RequestStart`` assertion on read port 0 stopped it at 129,978,347
       ns, after 2,433 s of run time, with no record written. The region is
       all 16 segments, the only one of that size in the top-level tests.
       The cause has not been found. The smoke run
       ``top_fft_busy`` (two PRNs, 16 ms search, 8 ms verification) measured
       98.6% over the whole command, and
       the scheduler testbench measured 99.92% over the 8-PRN, N = 24 command
       with scripted accumulator results.
   * - Detection probability over 200 trials
     - ``make detection`` (float P_D sweep, then 200 RTL trials at the C/N0
       of P_D 0.95, compared with the non-central chi-square prediction) is
       built but has not been run. Its smoke run ``top_detection`` passes.
   * - Bank area
     - The host interface grew from 421,636 cells (5.93 mm2) to 471,187
       cells (6.29 mm2) before placement (``make synth
       DESIGN_NAME=bul_host_if``) with the new bit-sync, weak-signal, DFE and
       notch registers (121 more bits per channel in each of three channel
       banks), the one-hot read pipeline and four bursts in flight per ring.
       No bank moved to a macro, for the reason given under Features not
       built. The measurement packer now stores the epoch number and sample
       count once per epoch instead of in every entry. The banks are still
       in flops. The host reads the shadow banks one word at a time, but a
       COMMIT copies every dirty shadow bank whole in the clock of the
       write, and the scheduler reads the active assistance table as 32
       parallel entries on ``assist_o``. A macro would need the copy spread
       over many clocks or a read port between the units, which changes the
       commit timing at the ports or the ports themselves. The one-hot walk
       and write selects of this release add several hundred flops, and the
       unit now has 438,946 cells (6.24 mm2, ``make synth
       DESIGN_NAME=bul_host_if``), down from 471,187. The drop has not
       been broken down by module.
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
     - The aims are lint, elab and test within 10 minutes and ``.ci/run``
       within 30 minutes, with 120 minutes as the limit on a 2-core machine.
       Neither aim is met. A clean ``.ci/run`` with an empty ``HOME`` on the
       8-core developer machine, eight simulations at a time, took 10 s for
       lint, 80 s for elab, 1,793 s for ``make test`` and 1,043 s for ``make
       mutants``, 3,061 s in all. Its ``make formal`` failed after 134 s,
       because the host bank proof left the banks' new write ports undriven
       and timed out at the former 120 s limit. With the ports driven the
       proof passes by k-induction in 157 s, and each proof may now take
       600 s. The
       top-level tests took 9,347 s of wall time together (each measured
       while eight ran at once), the combined build 321 s and the unit tests
       2,305 s, mostly their builds. The longest tests are ``top_weak``
       (948 s), ``top_xcorr_tracked`` and ``top_xcorr_tracked_swap`` (840 s
       each) and ``top_bitsync`` (643 s). On a 2-core machine the test stage
       alone is estimated at about 110 minutes from these figures, so a
       whole run would exceed the 120-minute limit. This is an estimate, not
       a run on a 2-core machine.

       Before this release ``make test`` took 2,938 s and its top-level
       tests about 17,000 s. The gains came from the combined build and the
       tests. The unchosen harnesses share one idle interface set (25% less
       processor time on ``top_track`` over 600,000 clocks, 78.0 s to
       58.4 s, run side by side), every harness follows the device clock and
       every test waits for its selection on one shared count, which leaves
       3 trigger schedulers instead of 54 (``top_track`` 31.8 s, 27.9 s and
       34.4 s against 42.4 s, 50.4 s and 40.8 s in three pairs), and
       Verilator's runtime is compiled with ``-O2`` (1% to 5%). Several
       tests were shortened with their checks kept (see the test plan, Run
       length). The suite starts the longest tests first by the seconds in
       ``dv/test_seconds.txt``.

       Compiling the model with ``-O3`` instead of ``-O2`` is not used. The
       combined build took 703 s of processor time against 559 s with
       ``-O2``, two build jobs each, and over six pairs of ``top_track`` runs
       of 600,000 clocks side by side ``-O3`` averaged 31.4 s and ``-O2``
       30.6 s, so no run-time gain was seen that would repay the longer
       build.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Failure and reason
   * - ``top_search_long``
     - The whole 128 ms buffer as region 0 (16 segments) and a one-PRN search
       of six 20 ms blocks. Right after the capture, at 129,975,028 ns and
       before any record, the capture buffer's ``RequestStart`` assertion on
       read port 0 stops the run, as in ``make fft-busy`` (see FFT busy over
       the benchmark command). The cause has not been found. The 120 ms
       block with host bits, which follows in the same test, has not run.
   * - ``top_bitsync``
     - The 35 dB-Hz channel 13 publishes no C/N0 within the run. Every
       record equals the reference model. The channel enters PLL mode at
       16 ms, loses lock at 44 ms, falls back to FLL pull-in, which clears
       the C/N0 average, and is back in PLL mode only at 59 ms, so fewer
       than the 64 dumps of a first estimate remain. The lock thresholds
       (FLL 8,000, PLL 6,000, lock count 4) suit the 45 dB-Hz main channel.
       At 35 dB-Hz the FLL metric of 1 ms dumps lies within about three of
       its standard deviations of the threshold (estimated, the log does not
       show which detector fell), so noise alone can end the lock. The test
       needs lock settings for the lower levels or room for one loss of
       lock, which has not been run.
   * - ``top_code_jitter``
     - Four satellites at 50 dB-Hz and 0 Hz behind the front-end model's
       2 MHz band-limiting filter, with their chip edges at 1/64, 3/64, 5/64
       and 7/64 chip before a DFE sample, 1/8-chip spacing, code loop held
       open at three offsets. With the noise shared with a floating-point
       correlator removed, the DLL resting points spread by 0.0026 chip with
       the 8-bit replica weight against half the thermal figure of the
       3.6 Hz loop, 0.00075 chip. The stimulus adds nothing (a replica
       matched to the filter rests at one point), and the mean-over-sample
       replica shape accounts for 0.0006 chip. The rest is the difference
       between the lane's fixed-point arithmetic and the float correlator at
       the 7/64 position (-0.0021 chip, against 0.0006 chip or less at the
       other three). Whether it is noise the two correlators do not share or
       a systematic offset has not been found. The replica arithmetic is not
       the cause: without noise, ``dv/scripts/code_resting_points.py
       --positions 4`` puts the resting point of the lane's 8-bit soft
       replica within 0.0002 to 0.0003 chip of the exact mean-over-sample
       replica at all four positions, with the same sign at each. The test
       forms the early-minus-late discriminator from the dump records with
       the reference CORDIC and divider, so the loop's arithmetic does not
       enter the comparison either. What remains differs between the lane's
       sums and the float correlator's: the 4-bit requantized samples, the
       16-sector carrier table, the lane's code phase (carrier-aided while
       the code loop is held open) and the lane's first, folded dump. A run
       with the front-end noise switched off would separate a systematic
       offset from noise. The closed loops pass (0.0033,
       0.0018 and 0.0008 chip rms at 0 Hz, 1 kHz and 4.3 kHz).
   * - ``top_xcorr_tracked``, ``top_xcorr_tracked_swap``
     - The requirements' cross-correlation case with PRN 1 tracked. The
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
     - The in-phase and quadrature power estimator averages about 255
       dumps: 1.35 dB standard deviation at 25 dB-Hz and 3.2 dB at 20 dB-Hz
       with 1 ms dumps, 0.56 dB at 20 dB-Hz with 20 ms dumps. The decision to
       enter weak-signal mode is made on 1 ms dumps. The estimate reads 0 in
       FLL pull-in, a carrier phase error biases it low, and a change of dump
       length restarts the average (1.28 s in weak-signal mode). In
       ``top_bitsync`` the 45 dB-Hz channel read 1.55 dB low, about two
       standard deviations, on one seed.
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
     - Reassignment of a channel in weak-signal mode and random commits on
       weak-signal channels (design review findings 1 and 4) are tested in
       the unit tests only.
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
     - A tracked channel's power in the check comes from its latched C/N0.
       The estimate reads low while the channel's carrier phase error is
       large, and the predicted leakage is low by the same amount. In
       ``top_xcorr_tracked`` the channel latched 43.89 dB-Hz for PRN 1 at
       50 dB-Hz, 6.1 dB low, which lets a leakage peak of PRN 1 pass the
       check (see Failing tests). The scheduler document advises to include
       such a PRN in the command, so that its measured power is used as
       well. The check does not measure a tracked channel's power itself.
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
   * - Long cold search of the second design reading
     - ``top_verify_handoff`` checks the refined Doppler and code phase on a
       small cold search. The cold search of 32 PRNs with seconds between
       capture and handoff is not run.
   * - Inverse frame products
     - The FFT input bound of an Inverse or Leak frame now comes from the
       rounded products of the frame, which the product stage forms one
       frame ahead of the feed into a product store of four 1024x32 macros
       (0.56 mm2 by the macros' LEF size). In the ``search_datapath`` unit
       test the frames enter the FFT with mag_bits 11 or 12, where the bound
       from the stored maxima gave 13 with the data a few bits lower. An
       Inverse or Leak frame reaches the FFT 2,060 clocks later than before
       when it has to wait for its products, which happens after every
       Forward or Replica whose result it needs (unit test: FFT busy 97.8%
       against 99.9% on the benchmark-shaped sequence, the leakage sequence
       16,384 of 29,036 clocks busy against 22,856). The scheduler
       testbench's datapath stub still has the old inverse latency, so its
       FFT-busy figures do not include this cost. The sum memories hold
       16-bit components instead of the architecture's 22 bits. The fine NCO
       amplitude of 60 keeps a sum of 128 blocks within 32,256, so they never
       saturate.
   * - Accumulator result store in flops
     - The results of a pass wait in a store of 32 entries of 146 bits
       (4,672 bits) in flops, above the 4,096 bits up to which the
       architecture keeps arrays in flops, because the RAM wrapper has no
       macro of that shape. The consumer must take every result of a pass
       before the next pass's first last-block frame ends.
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
   * - Capture-out refusal through an unknown opcode
     - A capture-out whose address has bits [63:32] set reaches the
       scheduler with opcode 0xFF and is refused there as an unknown opcode.
       The refusal therefore relies on the scheduler's opcode check, and the
       scheduler and the block's reference model do not check the address
       themselves. The unit testbench checks the command given to the
       scheduler, no top-level test checks the status 1 record yet.
   * - Ring counters near 2^32
     - ``top_host_rings`` takes CONSUMER of the result ring across 2^32.
       PRODUCER of the output rings, CONSUMER of the command ring and
       SEQUENCE count from reset and are read-only, so their wrap is not
       tested.
   * - Host cases not tested
     - A restart while discarded bursts are still in flight and a notch apply
       whose generation differs from the pending one are not covered.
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

The whole design was last synthesized with ``make synth`` before the
front-end, tracking, search and host changes of this release: about 1,012,000
cells and 20.8 mm2 before placement, worst data slack -258 ns, all of its ten
worst paths starting at the host interface's old register read address. It has
not been synthesized since, so the paths between units are judged from the
unit port budgets. A run of ``make synth`` on this release's RTL was started
and had not finished when the release was cut. No placement or routing has
been run.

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
     - Twiddle multiply, split into two 16x8 halves
   * - ``bul_nca``
     - +1.59 ns
     - Input sample to the window offset and the kept flag of the pairing
       register. 44,148 cells and 1.06 mm2 with the two bank macros,
       including the pass result store of 4,672 bits in flops and the
       reciprocal multiply of the floor, which is split into six 16 x 16
       slice products and two adds.
   * - ``bul_loop_processor``
     - -0.63 ns, buffered -0.63 ns
     - Buffering does not change it. Missed by 6 paths, total -2.34 ns, after the stale-dump record wait
       was added: the loop filter's shared multiply from its operand
       register ``mul_b_q`` into the product registers (``scaled_q``,
       ``low_q`` and ``high_q``). The filter's RTL did not change. The move
       comes from the change: the earlier RTL synthesized again gives
       +0.106 ns. A version that registered the wait's budget compare gave
       -1.215 ns, with its worst paths in the C/N0 unit's multiply, and was
       not kept. Not yet worked on further. The earlier fifth attempt
       reached +0.11 ns from -14.4 ns by copying the record FIFO's read
       pointer per output word, registering the C/N0 product, splitting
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
     - -21.57 ns, buffered -7.58 ns
     - ``make synth DESIGN_NAME=bul_search_scheduler`` on the released RTL
       gives -21.57 ns for the synthesized netlist and -7.58 ns after
       ``repair_design`` inserted 1,163 buffers in 959 nets, worst path from
       the engine clear register into the verification unit's held record
       (``u_verify.record_o``). The figures below are from the second of two
       attempts, before the buffering step existed, with 2,004 failing
       endpoints. Every failing endpoint's worst path
       runs through a net with a fanout above 64 that synthesis leaves
       unbuffered: the command state decodes that select the record source
       and load the 512-bit held record (320, 408 and 258 loads, -21.74 ns),
       the engine clear (295 loads, -8.66 ns), the command queue's read
       index (256 loads, -3.69 ns), ``acquire_ok_i`` (106 loads, -2.24 ns)
       and the check unit's state (88 loads, -0.35 ns). No failing endpoint
       has a worst path whose nets all have a fanout of 64 or less. The
       first attempt selected the picked PRN's assistance and verification
       entries through a registered one-hot pick and formed the code drift
       from 16-bit slices of the Doppler over one more clock. It
       measured -13.01 ns, the best figure, on the same output-stage paths
       (163 loads on the third net), and -0.62 ns for the worst path of
       fanout 64 or less (the check's kHz remainder), then the cell offset
       product (-0.24 ns) and the planner's pass descriptor (-0.11 ns). The
       second attempt removed those paths and the verification divider's
       variable shift (-1.87 ns, 73 loads) and PRN-indexed checked cell
       (-1.12 ns, 90 loads), but left the output stage alone, whose mapping
       then moved the worst slack to -21.74 ns. Before these attempts the
       unit had -36.44 ns on the planner's PRN register (774 loads) and
       -3.61 ns of fanout 64 or less in the sum stream's 32 x 9 drift
       products. The output stage needs its load enable and record selects
       buffered at placement. Registered copies do not split such a net
       before then, because synthesis merges flip-flops with the same input
       (seen on a two-flop example with the flow's Yosys).
   * - ``bul_search_datapath``
     - +0.28 ns
     - Partial products of the frame feed multiply, 86,426 cells and
       3.28 mm2 with the macros. The path is unchanged since the previous
       run, which gave +0.76 ns, and only the summing lane's table changed.
   * - ``bul_host_if``
     - -10.25 ns, buffered -4.47 ns
     - ``make synth DESIGN_NAME=bul_host_if``, third attempt: 438,946 cells
       (6.24 mm2) before placement, total negative slack -2,805 ns, and
       1,607 buffers inserted by ``repair_design``. The worst paths run from
       the dump ring writer's beat counter (392 loads before buffering)
       through the FIFO beat select and the write arbiter to
       ``m_axi_wdata_o``, against the 40% output budget of the unit ports.
       Before the three attempts the unit had -236.7 ns, its worst path from
       the register read address flop with 7,267 loads. The second attempt
       (-86.5 ns) read the banks through registered one-hot selects and one
       registered enable per register word. The third walks the measurement
       buffer with a registered one-hot select and offers each record from
       a register, and decodes bank writes into one-hot selects and
       per-group data copies when the slave accepts the address and data,
       so the write is still performed in the same clock. The search take
       enable still drives the whole active search bank and assistance
       table, and the per-channel commit and apply enables each drive a
       436-bit bank, because they come from ports or from the bank state in
       the clock they act.
