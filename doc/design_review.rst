Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each fault below was shown with a concrete
failing case and the plan was changed. A second reading of the plan added
cases R1 to R6. The last column names the test or run that covers the fix
and whether it passes today. A fix whose test does not exist yet says so.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A reassigned channel receives the loop result of its previous
       satellite 1,024 samples later and is driven 3.45 kHz off. The old
       loop state overwrites the new one and a second dump is in flight.
     - high
     - Assignment count in every dump and NCO update. The lane drops stale
       updates, the loop processor writes nothing back from a superseded
       dump, and the samples before the first new epoch fold into the
       first dump.
     - ``top_reassign`` (new assignment's records bit-exact with the
       reference model, stale dumps, no dump lost), ``corr_lane``
       (superseded dump, folded first dump), ``loop_processor`` (stale
       dumps write nothing back). Passing. A channel in weak-signal mode
       is reassigned only at unit level: ``corr_lane`` drops an old
       assignment's update that carries weak mode and falls due after the
       restart, and runs the new assignment on 1 ms dumps, and
       ``loop_processor`` restarts it in FLL pull-in without bit sync.
       ``top_weak_commits`` reassigns a channel in weak-signal mode at the
       top level in the middle of a bit, with every record compared with
       the reference model, one stale dump and the new assignment in FLL
       pull-in on 1 ms dumps. Its first run matched every dump record; it
       is listed in the known issues until a rerun after the model's C/N0
       offset fix.
   * - 2
     - A cold search reports PRN 26's cross-correlation peak of PRN 1 at
       0 Hz and 109.05 chips, which passes a verification dwell because
       the leakage repeats on any span.
     - high
     - Search, check and verification phases with a check against tracked
       channels and stronger candidates of the same command.
     - ``search_scheduler`` at unit level with scripted accumulator
       results: candidates checked against latched tracked channels and the
       best candidates of other PRNs, leakage passes issued and judged,
       rejected candidates followed by the next rank. Passing.
       ``search_datapath``: leakage power of a replica against its own and
       another PRN's code, bit-exact with the unit model. Passing.
       At the top level the requirements' case runs cold and assisted, in
       both PRN orders, with the strong PRN in the command (``top_xcorr``,
       ``top_xcorr_swap``) and tracked (``top_xcorr_tracked``,
       ``top_xcorr_tracked_swap``), and no leakage lobe of the strong PRN is
       reported with the recommended 9 dB leak margin. ``top_xcorr_clear``
       confirms a weak satellite 10 dB below a strong one that is not a
       leakage lobe. Passing.
   * - 3
     - A benchmark command with no disjoint verification span waits
       forever on a capture it blocks, or leaves the FFT idle.
     - high
     - The verification span is part of the command. A command without
       one is refused at its start.
     - ``top_acq`` and ``search_scheduler`` (refusal with status 3,
       nothing owned). Passing. ``search_scheduler`` measures FFT busy over
       a whole command of the benchmark shape with 2 PRNs and N = 12,
       including the check and verification phases: 98.70%, and with
       ``+full_benchmark`` the 8-PRN, N = 24 command: 99.29%. Passing. The
       8-PRN benchmark at the top level is a top-level test.
   * - 4
     - A loop bandwidth commit in the middle of a 20 ms dump applies 16
       epochs late and a second commit erases the first.
     - high
     - Commits apply at the next code epoch and close the running
       interval as a partial dump. Loops scale updates by dump length.
     - ``top_commits`` (1,000 random commits under traffic, each change at
       its epoch, no epoch or dump lost, untouched channels equal to a run
       without commits), ``corr_lane`` (partial dump at a commit epoch),
       ``loop_processor`` (update scaled by dump length). Passing.
       ``top_weak_commits`` puts 20 random commits on three weak-signal
       channels (20 ms dumps after bit sync), splitting dumps and bits, and
       checks every record against the reference model, the epoch counts of
       every assignment, and that every measurement inside a dump carries
       the dump's generation. Its first run split 29 dumps and 34 soft
       bits with every dump record equal to the model; it is listed in the
       known issues until a rerun after the model's C/N0 offset fix.
   * - 5
     - A handoff stamped with an old generation sends a channel back a
       generation, or erases a pending host commit.
     - high
     - A handoff goes through the pending bank stamped with the newest
       committed generation. Pool channels refuse host commits while a
       handing-off command runs.
     - ``host_if`` (commit to all channels while a handoff runs, handoff
       stamping, refusal status). Passing.
   * - 6
     - A commit lands one clock after the lane read the pending bank at
       the epoch and is cleared by the lane's write-back, or leaves with
       the old generation's label.
     - high
     - The lane samples the pending bank and signals the apply in the
       same clock. The host interface clears the pending bank only when
       no new commit lands in that clock.
     - ``corr_lane`` (commit swept over a 12-clock window around the
       epoch on a latch sample), ``host_if`` (commit in the apply clock),
       ``top_commits`` (commits landing from 4 clocks before to 16 after
       the latch strobe). Passing.
   * - 7
     - Two lanes close dumps on one clock and a single dump queue with
       one RAM port cannot take them. 512 clocks per dump leave no margin
       for the fixed update delay.
     - high
     - A dump register per slot and a queue of slot numbers. The loop
       processor budget is 400 clocks per dump.
     - ``top_epoch24`` (24 dumps on one sample, repeatedly, none lost,
       every update on its sample), ``loop_processor`` (budget measured at
       157 clocks per dump at most), ``corr_lane``. Passing.
   * - 8
     - With exactly 8 samples per chip a hard replica makes the code
       discriminator a 1/8-chip staircase, about 0.036 chip rms at
       50 dB-Hz against 0.0008 chip thermal.
     - high
     - The replica is soft on the sample that straddles a chip edge,
       weighted by at least 6 bits of the code NCO fraction.
     - ``corr_lane`` (prompt sum falls at every 1/64-chip step). Passing.
       ``top_code_jitter`` closed loops at 0 Hz, 1 kHz and 4.3 kHz pass.
       With a 2 MHz front-end filter its open-loop resting points spread by
       0.0026 chip with the 8-bit weight against half the thermal figure,
       0.00075 chip, mostly from one edge position whose cause is open.
       Failing and listed in the known issues.

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A handoff writes only the pending bank. The host's next bandwidth
       commit to that channel copies the stale PRN from the shadow bank,
       restarts the NCOs and drops the handed-off satellite.
     - high
     - A handoff also copies its PRN and start fields into the channel's
       shadow bank without marking it written.
     - ``host_if`` (shadow copy on handoff). Passing.
   * - R2
     - A coherent-length commit waits for a bit edge that a channel
       without bit sync never has, and a stopped channel has no code
       epoch at all, so the new assignment never applies.
     - high
     - Without bit sync a coherent-length change applies at the next code
       epoch. A stopped or disabled channel applies any commit at its
       next DFE sample.
     - ``corr_lane`` (dump length changes in commits, a commit to a
       disabled channel taken at the next sample). Passing.
   * - R3
     - A search commit in the middle of a multi-PRN command applies at the
       next job, so one command's candidates and results mix two
       generations.
     - high
     - The command takes the search bank at its start and keeps it. Later
       search commits apply at the next command start.
     - ``search_scheduler`` (a bank committed during a command takes
       effect at the next command). Passing.
   * - R4
     - During a long search phase the verification region is only valid,
       so the host can recapture it and verification then fails.
     - high
     - A command owns its search and verification regions from its start
       until its last result or abort.
     - ``search_scheduler`` (both regions acquired at the start and held),
       ``top_acq`` (capture on an owned region refused, samples intact).
       Passing.
   * - R5
     - After a long cold search with 500 Hz bins the Doppler error of up
       to 250 Hz, propagated over seconds, moves the handoff code phase by
       almost a chip.
     - medium
     - Verification searches a fine Doppler grid around each candidate and
       interpolates the peak to within 25 Hz under the stated conditions
       (scheduler document, Handoff). Handoff propagates from the refined
       values.
     - ``search_scheduler``: verification grid around each candidate,
       Doppler and code interpolation, confirmation, and handoff fields
       computed from the refined Doppler and code fraction. Passing, with
       scripted accumulator results. ``top_verify_handoff`` (cold search
       with 500 Hz bins, satellite 240 Hz from the nearest bin, handoff
       Doppler 14 Hz and code phase 0.075 chip from the truth, PLL lock).
       ``top_handoff_cold`` (two satellites midway between 500 Hz bins of a
       cold search, 250 Hz from the best bins: handoff Doppler 0 and 15 Hz
       and code phase 0.075 and 0.051 chip from the truth, still within
       0.1 chip when the handoff is carried 2 s further by the model's
       rule, against 0.25 and 0.38 chip from the bins alone, PLL lock).
       Passing. The 2 s are computed, not simulated, and the cold search
       of 32 PRNs is not run.
   * - R6
     - A ring region's time tag is its oldest sample, but the channels were
       latched at the capture start, so the leakage replica of a tracked
       satellite is misplaced by many chips.
     - medium
     - For a ring, the channels are latched at the freeze and their code
       phase is propagated back to the time tag with each channel's
       Doppler before the leakage pass.
     - ``search_scheduler``: two channels latched 20 and 25 ms after the
       span start, their replica phases carried back to the span start with
       their code rates and compared with the reference. Passing. At the
       top level ``top_ring_latch`` runs a ring frozen at ms 80 with the
       strong satellite tracked at 3,080 Hz (result in the known issues).

Review of the check, power scale and banks changes
--------------------------------------------------

Three later changes to the plan were reviewed the same way: a tracked
source's power is measured in the capture instead of taken from its C/N0, the
search power gets a scale per pass, and the configuration banks may move to
SRAM. Each finding below was shown with a failing case, and the plan now
carries its fix.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The capture latches channel 7 on PRN 1 (50 dB-Hz, 0 Hz). During the
       search the host reassigns channel 7 to PRN 12. A check that reads the
       channel's current PRN measures PRN 12 at PRN 1's code phase, finds
       noise, and reports PRN 26's leakage peak at 0 Hz, 109.05 chips.
     - high
     - The capture latch stores each channel's PRN and assignment count, and
       the check uses only latched values.
     - ``top_xcorr_reassign``: the strong channel is reassigned to PRN 12
       after the capture, the check still measures and tests PRN 1 from the
       latch and rejects every leakage candidate, and the reference model
       with PRN 12 in the latch confirms the leakage peak. Passing.
   * - C2
     - PRN 26 is searched with host bits at K = 40 ms beside a tracked PRN 1
       whose bit edges fall 5 ms later. A measurement of PRN 1 without PRN
       26's wipe-off sums its bits to zero, so PRN 1 does not qualify, while
       its leakage through PRN 26's wipe-off keeps half its amplitude and is
       detected.
     - medium
     - The source is measured with the blocks, N and wipe-off of the
       candidate's PRN.
     - ``top_xcorr_bits``: one 40 ms block with host bits for PRN 26 only,
       PRN 1 tracked with its bits set to cancel over the block without the
       wipe-off (measured 715 without it, 32,179 with it, against a
       candidate at 779). Every leakage candidate is rejected. Passing.
   * - C3
     - With one power scale for every K and N and 2^5 units of noise per
       frame at N = 128, the cells have at most 36 dB of headroom over the
       floor, while a dominant 2-bit signal peaks at about 2,048 K times the
       noise, 46 dB at K = 20 ms. An 80 dB-Hz input clips, and the check
       uses the clipped power.
     - high
     - The scheduler sets the scale of each pass from its K alone, so that
       a noise cell of one frame is 2^5 units. The sum of N frames then has
       2^19 / N of headroom, at least 2^12 K because K N is at most 128 ms.
       Every record carries the scale and a pass-wide saturated flag.
     - ``top_search_range``: the strongest 2-bit input (80 dB-Hz) at
       K = 1, 20 and 127 ms with host bits, each at N = 1 and the largest
       N of the 128 ms buffer (127, 6 and 1), every record equal to the
       reference model, none saturated, the peak over the floor within
       0.06 dB of the NumPy search. K = 128 ms leaves no room for the
       verification span in the buffer. Also ``top_search_strong`` and
       ``top_search_long``. Passing.
   * - C4
     - COMMIT of generation 5 at clock 0 and of generation 6 to the same
       channel at clock 140, with the channel's epoch at 600 and a setup
       window S of 512 clocks. A rule that applies whatever is pending at the
       epoch applies generation 6 before its window, and a window rule
       without a restart applies generation 5, whose data is gone.
     - medium
     - Each pending bank carries a due clock (COMMIT plus S, a handoff at its
       write), only a due bank applies, and a replacing commit restarts the
       window.
     - ``top_commit_window``: six cases that commit all 24 channels and
       replace 8 or all 24 of them with a second commit before, inside and
       after the epoch, two of them with the replacing ``COMMIT`` performed
       in the take point of slot 0 and of slot 11, each generation checked
       against the take epoch that the specification's rule gives from the
       clocks of the writes, or against never appearing. ``top_commits`` replaces pending banks at
       random about 1,000 times. Both pass on the channel banks in SRAM with
       S = 512, where the case of the finding ran as written (due 88 clocks
       before the strobe, replaced by a commit due 52 after it), and passed
       before on the banks in flops with S = 0. A copy of the tests with the
       model's window at 512 fails against the banks in flops, with 240 of
       1,872 records of ``top_commit_window`` under another generation than
       the rule gives, so the tests tell the two rules apart.
   * - C5
     - Channels 3 and 15 have epochs on one sample after a commit to all 24
       channels. One single-port bank must serve 24 reads and 24 active
       writes, and the last channels get their fields after their slot
       deadline.
     - high
     - One macro set per lane, with pending and active as a pair of copies
       chosen by a pointer that the epoch flips, and the lane's reads first
       on the port.
     - ``top_commit_window``: 24 channels with open loops and their code
       epochs and measurement latches on one DFE sample every millisecond.
       Four cases commit all 24 channels due 300 and 60 clocks before the
       strobe, on it and in the last clock of slot 0, and each of the seven
       sweep cases commits all 24 as well. Every channel's first dump under
       each new generation must follow the dump closed at its epoch and be
       bit-exact with the model, so a field read late shows as a difference.
       The cases change spacing and early and late offsets, which the lane
       reads back from the new active row after each take. Passing on the
       channel banks in SRAM with the lanes' slot fields read back from the
       macros after every take (24 reads on one DFE sample in every case),
       and before that on the banks in flops.

Review of the product stage and the measurement frames
------------------------------------------------------

The product stage of Inverse and Leak frames and the measurement passes of
the check phase were reviewed from the specification alone. The review worked
out its timing figures from the specification's latencies with an event model
of the issue rules, so the FFT-load figures below are estimates and no make
target measured them. It reported five faults (F1 to F5) and six points on
which the specification gives no rule (U1 to U6). A finding that is not fixed
is listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - The first Inverse of a pass is issued only after the previous pass is
       done, and it reaches the FFT 2,070 clocks after its issue, so the FFT
       idles about 2,160 clocks at every pass boundary. One-bin passes (cold
       search, ``code_half_width`` above 512, verification and measurement
       passes) also lose about 44 clocks a hypothesis. An assisted search
       with C = 1, F = 4, W = 2,048, K = 2 and N = 4 keeps the FFT 87 % busy
       against the 90 % required, and 64 % with N = 1.
     - high
     - Fixed. The accumulator keeps two result sets used in turn, every
       inverse frame carries its pass's tag (power scale and generation)
       into the accumulator, and the scheduler opens the next pass while a
       set is free, so its first Inverse follows the previous pass's last
       one without waiting for results. A command's first pass still waits
       for the previous command's last result (accumulator document, Pass;
       scheduler document, Operation order).
     - ``nca``: cases with passes back to back at N = 1 and N = 2 (a tag per
       pass), the next pass's first write one clock after the old pass's
       final read of the same cell, and an abort with both sets open.
       ``search_scheduler``: case "one-bin passes" (8 PRNs, one bin of
       2,048 cells, K = 2, N = 4 and N = 1, scripted accumulator results),
       records checked against the testbench's reference, FFT busy
       93.43 % (N = 4) and 86.70 % (N = 1) of the whole command with the
       check's later rules, and 93.86 % and 88.46 % of the search phase
       alone. The N = 1 figure misses the 90 % and is listed in the known
       issues.
   * - F2
     - Code banks alternate, the candidate's code frame is issued once and
       each measurement took the next code bank. With channels 2, 5 and 9
       measured for one candidate, the measurement of channel 9 refilled the
       candidate's code bank, so its leakage frames measured channel 9's
       autocorrelation, up to 36 dB below the true leakage.
     - high
     - A measurement after the candidate's code frame takes the other code
       bank and does not advance the alternation (scheduler document,
       Leakage pass). An assertion in the check checks the bank.
     - ``search_scheduler``, case "measurements after the candidate's code
       frame" (channels 2, 5 and 8 measured for one candidate), with a
       testbench check that every leakage frame reads a code bank holding its
       candidate's code. On the RTL before the fix the leakage frames of the
       third channel read the bank holding its code and the op stream
       differs from the reference. Passes after the fix, and
       ``top_xcorr_tracked``, ``top_xcorr_reassign`` and ``top_xcorr_bits``
       pass with it.
   * - F3
     - Measurements run one at a time and read-bound. A benchmark-sized
       command with K = 20, N = 4 and 24 selected channels keeps the FFT
       59 % to 69 % busy, and with host bits on every PRN the check phase
       alone can take 1.34 s.
     - high
     - Not fixed. The proposed fix plans every measurement of a wipe-off set
       before the walk, runs them back to back with look-ahead and puts two
       channels in one Sum. It is a rework of the check phase.
     - None. No test counts FFT busy with tracked channels.
   * - F4
     - A candidate source is judged by its own power without the
       candidate's wipe-off. A strong untracked PRN without host bits whose
       bits change mid-block loses 14 dB of Ps while its leakage into a PRN
       with host bits keeps full strength, so the leakage lobe passes the
       9 dB margin.
     - medium
     - A candidate source whose wipe-off set differs from the candidate's
       is measured like a tracked source, on sub-bins 1/(2K) apart across
       its own search bin, and its largest power counts (scheduler
       document, Candidate-source measurement).
     - ``search_scheduler``, case "candidate source measured on fine bins"
       (host bits on both PRNs, a 25 Hz bin at K = 100 ms, four sub-bins
       per measurement, operations and records against the reference), and
       "measured sources with data bits", whose candidate sources are now
       measured.
   * - F5
     - The time base can drop the latch epoch, and the specification did not
       say what the check then uses.
     - medium
     - The time base holds a latch request in its own register until a
       strobe serves it, the latch takes the lanes' entries directly (the
       measurement ring's drop does not reach it), and every latch goes
       before a read. While the DFE strobes, the entries are stored within
       128 clocks of the request (an assertion checks that the serving
       epoch's first entry follows its strobe within 4 clocks). With the
       front end stopped the latch is given up after 1,024 clocks and the
       check records flag it (scheduler document, Channel latch).
     - ``time_base`` (latch requests at every clock of the strobe period
       between 5 ms periodic epochs, and random ones, each served by the
       next strobe, at most 12 clocks after the request).
       ``search_scheduler``, cases "latch of another region during a latch
       read" (the read waits for the other latch and returns its own
       region's entries) and "latch given up without DFE samples", with
       every latch of the run stored at most 95 clocks after its
       request.
   * - U1
     - The product store's banks and its two-frames-back condition after an
       abort or a reset are not specified.
     - undecided
     - Decided. After a reset or an abort the next Inverse or Leak frame
       takes bank 0 with both banks free (search datapath document, Product
       stage). This is what the RTL did, so no behaviour changed.
     - No new case, because no behaviour changed.
   * - U2
     - The 32 last-block limit counts frames to the acceptance of their
       result record, but verification and measurement passes write no
       record.
     - undecided
     - Decided. The limit counts from the issue of a frame to the take of
       its bin result from the accumulator, for search and verification
       passes alike (scheduler document, Operation order).
     - ``search_scheduler``, case "last-block limit with the result port
       stalled": two passes of 32 bins at N = 1 with the port stalled reach
       exactly 32 last-block frames between issue and take, one more than
       the earlier rule allowed while a record waits.
   * - U3
     - Which code bank the leakage frames read after one or more
       measurements.
     - undecided
     - Decided with F2 (scheduler document, Leakage pass).
     - As F2.
   * - U4
     - Whether stopped channels, or disabled channels with a pending
       handoff, are active in the latch.
     - decided
     - A channel is active in the latch only when it runs on the epoch
       sample. Disabled, stopped and waiting channels and a pending handoff
       are inactive (scheduler document, Channel latch). The RTL already
       behaved so.
     - None beyond the existing latch cases, which latch inactive entries.
   * - U5
     - The abort waits for a handoff in flight to be taken, with no bound on
       ``handoff_ready_i``, so the 8,192-clock bound depends on it.
     - decided
     - The engine clear of an abort withdraws a handoff that the port has
       not taken, and clears a latch read that waits or runs in the latch
       store (scheduler document, Abort).
     - ``search_scheduler``, cases "abort with a handoff on the port"
       (``handoff_ready_i`` held low, the handoff withdrawn two clocks after
       the abort, no handoff made) and "abort during a latch read" (no read
       answered after the abort, the next command's records against the
       reference).
   * - U6
     - No rule ties ``doppler_tolerance_hz`` to half the fine step, although
       a lobe's strongest bin can lie up to half a fine step (62.5 Hz for the
       benchmark) from Ds - 1,000 kq.
     - decided
     - The Doppler test uses the larger of ``doppler_tolerance_hz`` and half
       the bin width for a tracked source, or the whole bin width for a
       candidate source, with 1 kHz bins when F is 1 (scheduler document,
       Stronger sources).
     - ``search_scheduler``, case "grid tolerance of the Doppler test" (a
       channel 200 Hz from the bins of a 500 Hz grid with a tolerance of 0
       qualifies).

Review of the whole-pass floor
------------------------------

The floor of a search pass was changed from the mean of the cells that the
accumulator keeps to the mean of all 2,048 cells of every bin of the pass, so
that a peak in a narrow code window no longer raises its own threshold. The
change was reviewed from the requirements, the interface specification and
the accumulator, datapath and scheduler documents alone. The review worked
the cases through by hand and with a small simulation of the C/A codes, so
its figures are calculations and no make target measured them. It confirmed
the 48-bit sum, the reciprocal division for every bin count, the 32-bit
threshold and the false-alarm rate of a one-bin pass (1.02 to 1.15 times
10\ :sup:`-4`), and reported four findings (W1 to W4).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - The documents did not say when the pass sum S is cleared. An abort
       after block 12 of 24 in a 12-bin pass would leave about
       9.4 x 10\ :sup:`6` in S, and if S were cleared only when a floor is
       formed, the next pass's floor would read 50% high.
     - medium
     - The accumulator document now states that S is cleared by reset, by
       ``clear_i`` and after the floor of each pass, and that the scheduler
       starts the next pass only after ``nca_pass_done_o``. Since passes run
       without gaps (F1 of the product-stage review), each of the two result
       sets has its own S, cleared by reset, by an abort and when a pass
       opens in the set.
     - ``nca`` (an abort in mid-pass, then a pass whose floor the
       testbench checks) and ``top_search_abort`` (aborts in each phase,
       then a whole command whose records equal the model).
   * - W2
     - The dilution figures counted only the main lobe. A matched frame
       holds 2.8 to 3.0 P with its sidelobes, so one bin raises the floor by
       about P / 700, not P / 1,370. A strong signal's lower threshold then
       lets its sidelobes and its bins 1 kHz away exceed the threshold.
     - low
     - The figures and the effect on a strong signal's records are
       corrected in the accumulator document. The verification of the
       strongest candidate is not affected.
     - None beyond the search tests, whose records equal the model.
   * - W3
     - A power clipped outside the code window enters S at its clipped
       value without setting ``saturated``, so the floor can read low.
     - low
     - Documented: the flag covers the kept cells. It needs a 2-bit input
       held at the resampler's limit for a whole 128 ms block.
     - None.
   * - W4
     - The interface specification said that a narrow-window peak does not
       raise the floor, against the accumulator document's figure, and it
       omitted the floor's 24-bit limit.
     - low
     - Reworded, with the limit and the rule that S sums powers before the
       accumulator limits them.
     - None.

Review of the configuration banks in SRAM
-----------------------------------------

The specification of the banks in SRAM (setup window, background copy, the
pointer-selected pair, the lanes' slot fields read back after a take, the
search tables in SRAM with the command start waiting for the copy) was
reviewed from the requirements and the specification alone, before the RTL
was finished. It reported eight findings (S1 to S8).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - After reset the channel rows are written with the reset bank over 64
       clocks while the slave accepts accesses from clock 2. A shadow write
       to channel 11 in clock 3 is overwritten by the initialisation, and a
       read in the first 64 clocks returns RAM contents that are never
       assumed. The search tables had no initialisation at all.
     - high
     - Every bank access (shadow and bank-register reads and writes,
       ``COMMIT``) waits until every bank macro has been initialised: 64
       clocks for the channel banks, 33 for the search tables; a command
       start waits too (interface, Clock and reset).
     - ``top_bank_reset`` (bank accesses from the first clock after a
       reset); ``host_if`` unit test (bank accesses right after reset).
   * - S2
     - The host interface document still had the search tables in flops,
       copied in one clock, while the interface specified SRAM with a
       waiting command start.
     - high
     - The unit document describes the search macros, the copy, the take as
       a select flip and the scheduler's read ports.
     - Documentation; the behaviour by the search tests below.
   * - S3
     - With the scheduler's reads first on one search RAM port, nothing
       bounds the copy, the writes held behind it or an ``ABORT`` written
       after a held bank write.
     - high
     - Each copy of the search tables has its own macro set, so the copy (35
       clocks) and shadow writes never share a port with the scheduler; only
       a register read of an active table can wait behind a data-bit run of
       at most 32 reads.
     - ``top_search_abort`` (a held shadow write behind a search bank copy,
       bounded by the specification, while the command reads its tables at
       its own rate, not the highest the scheduler allows); the ``host_if``
       unit test (scheduler reads in runs of up to 32); assertions
       ``CopyEndsInTime`` and ``PortNeverMeetsCopy`` in every top-level run.
   * - S4
     - (a) A handoff in the clock of an apply could build on the bank that
       the apply had just made inactive and lose the applied commit. (b) A
       replacing commit in the take-point clock could let the lane take the
       old row under the new generation.
     - medium
     - The handoff's base row is chosen as a physical copy in its handshake
       clock; the pending valid bit, the take fields and the generation are
       registers of the state after the clock's writes. Both clocks are in
       the interface's table of requests that meet.
     - ``host_if`` unit test (a handoff at a take); ``top_commit_window``
       (replacing commits in a take point).
   * - S5
     - Back-to-back handoffs could hold bank reads and held writes past
       their stated bounds.
     - medium
     - While a channel shadow write or ``COMMIT`` waits in the slave,
       ``handoff_ready_o`` is low, so such writes and handoffs alternate;
       the hold bounds are given as one composed figure.
     - ``host_if`` unit test (handoffs back to back behind a copy).
   * - S6
     - The host cannot know the clock in which its ``COMMIT`` is performed,
       so a commit written a few hundred clocks before an epoch may apply
       there or one code period later, where the requirements say "next
       code epoch".
     - medium
     - Accepted as a departure: the epoch of a change follows from the
       clock of its write alone, and every record's generation shows which
       epoch took it. For the search bank the host rule is given: write
       ``COMMIT``, wait for its write response, then advance the command
       ring's producer index. A register with the due clock's sample count
       was proposed and not built.
     - ``top_commits`` and ``top_commit_window`` check every take against
       the rule.
   * - S7
     - The clock in which a bank-register read samples the select bit, the
       flop words and the row was not stated.
     - low
     - Stated in the host interface document. A read of a valid pending
       channel bank requested in the clock of a ``COMMIT`` returns the new
       commit's contents (listed).
     - None.
   * - S8
     - Stale statements: same-clock handoff and commit rules, a
       ``handoff_ready_o`` that is always high, the stopped-channel rule
       without the due clock, bound arguments for 48 clocks per DFE sample,
       and the handoff write clock.
     - low
     - Corrected in the interface, the register map and the unit
       documents.
     - Documentation.

Review of passes without gaps, the latch and candidate sources
--------------------------------------------------------------

The change that lets passes follow each other without gaps, never drops the
channel latch, aborts latch reads and offered handoffs, sets the Doppler
tolerance from the grid and measures candidate sources on sub-bins was
reviewed from the requirements and the specification alone. The review
worked its cases by hand, so its figures are calculations and no make
target measured them. It reported seven findings (Q1 to Q7). The plan's own
review of the change had reported four (P1 to P4) before the design, and
their fixes are those of the architecture. A finding that is not fixed is listed in
the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - An assisted search at K = 1 ms and N = 1 gives one pass of 6 bins per
       PRN. PRN 5's first inverse frame arrives a few clocks after PRN 4's
       last, its cells are final at once, and they enter the floor sum and
       top four before PRN 4's threshold is applied, so PRN 4's record
       mixes two passes. A search commit that changes K between the two
       reaches PRN 4's last frame, still in the FFT, with the wrong scale
       and generation.
     - high
     - Every frame carries its pass's tag (scale, generation, first and last
       frame) through the FFT and the accumulator, and the accumulator
       keeps two result sets used in turn.
     - ``top_search_passes`` (one-bin and many-bin passes at N = 1, a
       search commit during a command); ``nca`` and ``search_datapath``
       unit cases with a tag per pass.
   * - P2
     - Command A's last verification pass is followed without a gap by
       command B's first pass, and A is aborted with frames of both in
       flight. Dropping B's first frame, which only writes, makes B's second
       frame add onto A's partial sums, so PRN 12's peak is reported as
       PRN 1, or the drain drops A's last frame and A's result is lost.
     - high
     - Passes overlap only within a command. A command's first pass waits
       for the previous command's last result, so an abort discards only
       its own command's frames.
     - ``top_abort_queued`` (abort during the last pass with the next
       command queued); ``search_scheduler`` case "abort" (a command queued
       behind an abort in mid-search).
   * - P3
     - PRN 26 with host bits at K = 100 ms beside PRN 1, found at 50 dB-Hz
       in a 25 Hz bin 10 Hz from its true Doppler. Measured at that one
       Doppler over blocks of 100 ms, PRN 1's sum cancels over a full
       cycle, so PRN 1 does not qualify and the false 0 Hz, 109.05-chip
       peak passes the check.
     - high
     - A candidate source measured like a tracked source is measured on
       fine Doppler bins 1/(2K) apart across its own search bin, and the
       largest power is taken.
     - ``top_xcorr_offbin``.
   * - P4
     - Two sources at +4.5 and -4.5 kHz paired on the two summing lanes
       become two bins of one pass with one code-Doppler offset. Their code
       drifts differ by 0.56 chip over 96 ms, so one reads 1.3 to 2.6 dB
       low, and with W below 2,048 a bin's edge cell moves into the next bin
       or into cells that no first frame wrote.
     - medium
     - Each bin has its own code-Doppler offset from its own Doppler,
       applied modulo W within the bin.
     - ``top_search_coarse`` (one pass of 16 coarse shifts over a 96 ms
       dwell).
   * - Q1
     - With F x s below 1 kHz the fine bins leave gaps that the Doppler test
       ignored. Assisted search of PRN 26 alone, c = 4,000 Hz, half-width
       4,500 Hz (C = 9), a code window of 2,048 cells, F = 2, s = 200 Hz
       and ``doppler_tolerance_hz`` 0 gives bins at -400 + 1,000 k + {0,
       200} Hz. The 0 Hz lobe of the tracked PRN 1 lands in the bin at
       -200 Hz, so Δ = 200 against T = 100, no source qualifies and the
       requirements' false peak at 0 Hz and 109.05 chips is confirmed.
     - high
     - Fixed. The bin width b is the largest spacing of adjacent bin
       centres, max(s, 1,000 - (F - 1) x s) for F above 1 and 1,000 Hz for
       F = 1, in the tolerance T and in the sub-bin count M (scheduler
       document, Stronger sources).
     - ``search_scheduler``, case "gap tolerance of the Doppler test"
       (F = 2, s = 200 Hz, a channel at 0 Hz against a PRN searched at
       -400 and -200 Hz). It fails on the RTL before the fix and passes
       with it. ``top_xcorr_tracked`` passes with the fix.
   * - Q2
     - The specification did not say that the abort clears the counts of
       open passes, outstanding frames and outstanding last-block frames.
       These count pulses against pulses, and no pass done follows an
       abort, so by the text a queued command waited for ever.
     - medium
     - The RTL already zeroes them in the engine clear. The scheduler
       document, Abort, now says so.
     - ``search_scheduler`` case "abort" (a command queued behind an abort
       in mid-search runs to its end).
   * - Q3
     - ``nca_result_ready_o`` had no stated condition in the verification
       phase.
     - medium
     - The rule the RTL implements is stated in the scheduler document,
       Result records: high when the bin register feeding the verification
       is free, which the verification empties only while it collects a
       job's bins.
     - None. The verification cases compare records, not the clocks of the
       ready.
   * - Q4
     - A channel that waits for its start sample is inactive in the latch,
       so a strong satellite handed off just before a freeze is not a
       source of a later command on that region.
     - medium
     - Not changed in the RTL. The scheduler document, Channel latch,
       requires the host to keep such a PRN in the command's mask, so that
       it is checked as a candidate source (listed).
     - None.
   * - Q5
     - Candidate-source sub-bins at (2i - M + 1) x 250 / K Hz with M of 4 at
       most span 2,000 / K Hz, so the loss bound of 0.9 dB is false when
       b is above 2,000 / K, as in the gaps of Q1's grid.
     - medium
     - Not fixed, because the tests compare the sub-bin records. The bound
       is limited to b of at most 2,000 / K Hz (scheduler document,
       Candidate-source measurement), and the weakness is listed.
     - None.
   * - Q6
     - A command of one-bin passes at N = 1 with no candidate verified is
       about 88 % busy against the 90 % required.
     - low
     - Not fixed. Listed with the FFT busy figures.
     - ``search_scheduler`` case "one-bin passes" measures 88.46 % for the
       search phase alone and 86.70 % for the whole command at N = 1, and
       fails its check of 90 %.
   * - Q7
     - The unit document made a handoff taken in the clock after
       ``abort_i``, while the interface said that no handoff follows the
       abort.
     - low
     - Both now state what the RTL does: a handoff taken up to the clock
       of the engine clear, the second clock after the ``ABORT`` write, is
       made, and none is offered after it.
     - ``search_scheduler`` case "abort with a handoff on the port" (the
       withdrawn handoff). No test takes a handoff in the clock of the
       clear.
