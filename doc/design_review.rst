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
     - ``corr_lane`` (reassignment, superseded dump, folded first dump),
       ``loop_processor`` (stale dumps write nothing back). The top-level
       reassignment test against the reference model is not written yet.
   * - 2
     - A cold search reports PRN 26's cross-correlation peak of PRN 1 at
       0 Hz and 109.05 chips, which passes a verification dwell because
       the leakage repeats on any span.
     - high
     - Search, check and verification phases with a check against tracked
       channels and stronger candidates of the same command.
     - Not built. The check and verification phases are listed in the
       known issues.
   * - 3
     - A benchmark command with no disjoint verification span waits
       forever on a capture it blocks, or leaves the FFT idle.
     - high
     - The verification span is part of the command. A command without
       one is refused at its start.
     - ``search_scheduler`` (refusal with status 3, nothing owned). The
       FFT-busy measurement over the whole benchmark command is not run
       yet.
   * - 4
     - A loop bandwidth commit in the middle of a 20 ms dump applies 16
       epochs late and a second commit erases the first.
     - high
     - Commits apply at the next code epoch and close the running
       interval as a partial dump. Loops scale updates by dump length.
     - ``corr_lane`` (partial dump at a commit epoch), ``loop_processor``
       (update scaled by dump length). The random-commit test of the
       requirements is not written yet.
   * - 5
     - A handoff stamped with an old generation sends a channel back a
       generation, or erases a pending host commit.
     - high
     - A handoff goes through the pending bank stamped with the newest
       committed generation. Pool channels refuse host commits while a
       handing-off command runs.
     - ``host_if`` (handoff stamping, refused commit on a busy pool
       channel).
   * - 6
     - A commit lands one clock after the lane read the pending bank at
       the epoch and is cleared by the lane's write-back, or leaves with
       the old generation's label.
     - high
     - The lane samples the pending bank and signals the apply in the
       same clock. The host interface clears the pending bank only when
       no new commit lands in that clock.
     - ``corr_lane`` (commit swept over a 12-clock window around the
       epoch on a latch sample), ``host_if`` (commit in the apply clock).
       The formal proof that a committed generation is applied or
       replaced is not written yet.
   * - 7
     - Two lanes close dumps on one clock and a single dump queue with
       one RAM port cannot take them. 512 clocks per dump leave no margin
       for the fixed update delay.
     - high
     - A dump register per slot and a queue of slot numbers. The loop
       processor budget is 400 clocks per dump.
     - ``loop_processor`` (24 dumps on one sample, repeatedly, every
       update before its apply sample), ``corr_lane`` (12 slots closing
       on one sample).
   * - 8
     - With exactly 8 samples per chip a hard replica makes the code
       discriminator a 1/8-chip staircase, about 0.036 chip rms at
       50 dB-Hz against 0.0008 chip thermal.
     - high
     - The replica is soft on the sample that straddles a chip edge,
       weighted by at least 6 bits of the code NCO fraction.
     - ``corr_lane`` (sums continuous in code phase). The code-jitter
       target at 0 Hz and 1 kHz is not measured yet.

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
     - ``host_if`` (shadow copy on handoff)
   * - R2
     - A coherent-length commit waits for a bit edge that a channel
       without bit sync never has, and a stopped channel has no code
       epoch at all, so the new assignment never applies.
     - high
     - Without bit sync a coherent-length change applies at the next code
       epoch. A stopped or disabled channel applies any commit at its
       next DFE sample.
     - ``corr_lane`` (length change and commit to a stopped channel)
   * - R3
     - A search commit in the middle of a multi-PRN command applies at the
       next job, so one command's candidates and results mix two
       generations.
     - high
     - The command takes the search bank at its start and keeps it. Later
       search commits apply at the next command start.
     - ``search_scheduler`` (take at command start only)
   * - R4
     - During a long search phase the verification region is only valid,
       so the host can recapture it and verification then fails.
     - high
     - A command owns its search and verification regions from its start
       until its last result or abort.
     - ``search_scheduler`` (both regions acquired at the start and held),
       ``capture_buffer`` (capture on an owned region refused)
   * - R5
     - After a long cold search with 500 Hz bins the Doppler error of up
       to 250 Hz, propagated over seconds, moves the handoff code phase by
       almost a chip.
     - medium
     - Verification searches a fine Doppler grid around each candidate and
       interpolates the peak to within 25 Hz. Handoff propagates from the
       refined values.
     - Not built. The verification phase is listed in the known issues.
   * - R6
     - A ring region's time tag is its oldest sample, but the channels were
       latched at the capture start, so the leakage replica of a tracked
       satellite is misplaced by many chips.
     - medium
     - For a ring, the channels are latched at the freeze and their code
       phase is propagated back to the time tag with each channel's
       Doppler before the leakage pass.
     - Not built. The check phase is listed in the known issues.
