# Bulrush-GPS

Bulrush-GPS is a GPS L1 C/A acquisition and tracking baseband written in
SystemVerilog for IHP SG13G2. It runs on one 98.208 MHz clock, six times the
16.368 MS/s front-end sample rate, so front-end samples arrive as an enable
and nothing crosses a clock boundary.

```
 fe_sample_i ──► bul_dfe ──┬──► bul_acq_resampler ──► bul_capture_buffer ◄── regions, ownership
 (2/3-bit, 16.368 MS/s)    │        2.048 MS/s, 2-bit     16 x 1024x64 SRAM
                           │                                    │ 2 read ports, DMA port
                           │                                    ▼
                           │        bul_search_scheduler ──► bul_search_datapath ◄──► bul_fft
                           │        (commands, passes,          (sums, spectra,        (2,048-point
                           │         results, handoff)           products, power)       radix-2^2 SDF)
                           │              │                           │
                           │              │                           ▼
                           │              │                        bul_nca (floor, threshold, peaks)
                           │              ▼ handoff
                           └──► bul_corr_lane x2 (24 channels) ◄──► bul_loop_processor
                                     ▲ measurement latch              (FLL, PLL, DLL, lock,
                                                                       C/N0, bit sync, soft bits)
                           bul_time_base (sample counter, epochs, time mark, PPS)

 bul_host_if: AXI4-Lite registers with shadow, pending and active banks in SRAM,
 generation commits, AXI4 manager for the command, result, measurement and dump
 rings and capture-out, interrupts
```

## Features

- Front end: 2- or 3-bit sign and magnitude input, a pulse blanker, AGC
  histograms and a gain loop on `fe_gain_o`, 32-bit IF NCO mix, half-band
  decimation to 8.184 MS/s complex, two adaptive notch filters retuned
  through the generation commit, 4-bit requantization.
- Acquisition: resampling to exactly 2,048 two-bit samples per millisecond,
  a 1 Mbit capture buffer with snapshot and ring regions and ownership, a
  2,048-point FFT with block floating point, coherent summing before
  FFT-IFFT with two fine-frequency lanes, coherent blocks of up to 20 ms,
  or up to 128 ms with the host's navigation data bits wiped off, Doppler by
  spectrum rotation, a non-coherent accumulator with code-Doppler
  compensation, a power scale per pass from K so that no 2-bit input
  clips the 24-bit cells, a saturated flag and the scale in every result,
  one noise floor over every cell of a pass, threshold and top-four peaks
  per bin, and a command-driven scheduler that runs each command in search,
  check and verification phases: candidates are checked against stronger
  candidates and tracked channels by leakage passes through the FFT, a
  tracked channel's power is measured in the same capture with the
  candidate's blocks and data-bit wipe-off, survivors are searched again on
  a disjoint span, and handoffs use the interpolated Doppler and code
  phase.
- Tracking: 24 channels on two time-shared correlator lanes with carrier and
  code NCOs, five complex correlators with a soft replica at chip edges,
  FLL, PLL and DLL loops with lock detection over a host-set metric
  average, C/N0 estimation from pairs of prompts with a host-set averaging
  length, bit sync from
  a 20-bin bit-edge histogram, soft-bit records, weak-signal tracking with
  20 ms coherent dumps, and simultaneous measurement of all channels.
- Safe reconfiguration: every channel and search field is written to a
  shadow bank and committed by one generation write. The banks are held in
  single-port SRAM: a commit copies the written shadow banks in the
  background, and pending and active form a pair that a pointer selects.
  Channel changes apply at the channel's first code epoch at least 512
  clocks (the setup window) after the commit, search changes at the next
  command start, and every record carries its generation.

The specification is in `doc/interface.rst` and `doc/registers.rst`, with one
document per unit in `doc/units/`. The C register header is
`sw/include/bul_regs.h`.

## Building and testing

The project needs Verilator 5.052, slang, Yosys with read_slang, Python 3 with
NumPy and SciPy, and for `make synth` the OpenROAD flow with the IHP SG13G2
platform (`FLOW_HOME`, `PDK_ROOT`).

| Command | What it does |
| --- | --- |
| `make lint elab test formal mutants` | The CI checks. `.ci/run` installs what they need and runs them, with `make formal` beside `make mutants` on machines with four or more processors. Its run time is given below. |
| `make lint` | Verilator `-Wall` and slang on the simulation build, slang on the synthesis build. Waivers are in `syn/lint_waivers.vlt` with their reasons. |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net. |
| `make test` | Every testbench under `dv/tb/` (units) and `dv/tests/` (top level), each from random initial state with assertions on. Tests listed in `dv/known_failures.txt` run but do not fail the suite. The longest tests start first, by the seconds in `dv/test_seconds.txt`, and the summary gives each test's wall time. `make test TESTS="fft top_search"` runs a few. Builds compile through ccache in `build/ccache`. |
| `make coverage` | The whole suite again with coverage counters in every build (`COVERAGE=1`), then the line and branch coverage of the RTL and the testbench's cover points merged over the passing tests, each unit's share of lines and branches and each cover point's count printed, and every line and branch not hit written to `build/coverage/report.txt`. It fails on a listed cover point never hit or a missed 90% target, unless `dv/coverage/known_misses.txt` lists it. Exclusions and their reasons are in `dv/coverage/exclusions.txt` (none today). It is not in CI, because the counters make a top-level run 1.78 times slower. |
| `make test-NAME` | One test, for example `make test-fft`. The top-level tests share one build and choose the test at run time; `TEST_BUILD=own make test-NAME` builds one alone. |
| `make formal` | SymbiYosys proofs (`dv/formal/`) of buffer ownership, the dump queue, the commit protocol, the correlator lane's dump intervals and accumulators, the time base's latch requests and the accumulator's read-modify-write order; an undecided proof fails. The lane, time-base and accumulator properties also run as bound concurrent assertions (`dv/sva/`) in their unit tests. |
| `make mutants` | Deliberate one-line test bugs from `dv/mutants/mutants.tsv`, each applied to a copy and run against the fastest test that kills it, for the units listed in `dv/mutants/units_in_ci.txt`. The copies reuse the compiled files of `make test` through ccache. |
| `make pnr` | Layout of the units in `PNR_UNITS` (default `bul_capture_buffer bul_fft bul_search_datapath`) with the stock OpenROAD flow for IHP SG13G2, one config (`syn/config.mk`) and one SDC with port budgets, then `syn/pnr_report.py` prints per unit the cells, the area, the setup, hold, recovery and removal slack at the slow and fast corners and the DRC count, and fails on a missing report, an unparsed line, a missing check, negative slack, a DRC violation or an unrouted net. A unit's `rst_ni` carries the port budgets of a data input, because the reset synchronizer drives it from a register. Hours, outside CI. |
| `make synth` | Synthesis with the OpenROAD flow for IHP SG13G2 and timing at the slow corner, data pins only, of the synthesized netlist as it is, after OpenROAD `repair_design` and after `repair_design -pre_placement` (gain buffering). Nothing is placed, so the buffered figures have no wire RC and show only what buffering the fanout recovers. |
| `make gate` | Gate-level runs outside CI, for the units listed in `dv/gate/units.txt` (`GATE_UNITS` picks some): each unit's netlist from `make synth` (synthesized again when the RTL is newer) is started from X in Icarus with the PDK's cell models and every output not exempted in the list must be known once reset is released, and then runs the unit's named top-level test in Verilator in place of its RTL, with the cell functions read from the PDK's Liberty file. |
| `make jitter` | Long carrier and code jitter runs of `top_jitter` at 50 and 25 dB-Hz on 24 channels each, in parallel runs with their own seeds (`JITTER_RUNS`, `JITTER_MS`, `JITTER_JOBS`, `JITTER_FIRST_SEED`, `JITTER_OUT`, and `JITTER_POOL` for the error files of earlier runs on other seeds), pooled by `dv/scripts/jitter_stats.py` into figures with 95% intervals against the thermal-noise expressions at each channel's effective C/N0, outside CI, hours of simulation. |
| `make lock-hold` | 2 s of PLL lock at 30 and 35 dB-Hz on 1 ms dumps under the weak-signal lock rule, then a vanished signal timed to its loss, outside CI (`top_lock_hold` in `make test` is a 60 ms smoke run). |
| `make fft-busy` | FFT busy at the top level over a whole command on the four shapes of the architecture's budget (the benchmark, the benchmark with eight tracked channels as sources, and 8 PRNs in one-bin passes at K = 2, N = 4 and N = 1), one simulation each in parallel, regions filled by backdoor; each shape is judged on the clocks in which the FFT takes an input sample and also prints PERF_FFT_BUSY, outside CI (`top_fft_busy` in `make test` is a two-PRN smoke run). |
| `make detection` | NumPy P_D sweep to find the C/N0 of P_D 0.95 under the block's detection rule, then 200 RTL trials at that C/N0 on their own seeds in parallel, with the NumPy search of the trials' own captures and the non-central chi-square prediction beside them, outside CI. It takes hours when the trials capture through the RTL, and about half an hour with `DETECTION_BACKDOOR=1` and `DETECTION_JOBS=3` (`top_detection` in `make test` is a two-trial smoke run). |
| `make handoff-accuracy` | Monte Carlo of the scheduler's verification interpolation and confirmation rule (`dv/scripts/handoff_accuracy.py`, about a minute): the share of confirmed handoffs within 25 Hz at the limits of the Handoff conditions, with and without 50 bit/s data, and the code phase at the verification span. Fails when the share without data bits is below 95% at any limit. A calculation, not a test of the RTL. |

### CI run time

The suite runs one simulation per processor (`nproc`), so you measure the
2-core figure by pinning the whole run, for example
`HOME= taskset -c 0,1 .ci/run` in a fresh clone. The requirements set the
first two aims: ten minutes for `make lint elab test` and half an hour for
the whole CI. The 90-minute aim on two processors is the project's own.

| Figure | Aim | Measured | How it was measured |
| --- | --- | --- | --- |
| `make lint elab test` on the 8-core machine | 10 minutes | 27.0 minutes (lint 6 s, elab 12 s, `make test` 1,603 s, 78 tests passed), not met | the stage times of a `.ci/run` of this release in a fresh clone with an empty `HOME`, with a whole-design `make synth` (3 processors) and `make fft-busy` (4 simulations) beside it for about its first 25 minutes |
| `.ci/run` on the 8-core machine | 30 minutes | 36.2 minutes (2,170 s, with `make formal` 414 s and `make mutants` 549 s side by side), not met | the same run |
| `.ci/run` on two processors | 90 minutes | not measured on this release; about 85 minutes by the rough estimate of the known issues; 81.0 minutes (4,858 s) was measured on an integration state of an earlier release | a clean `.ci/run` pinned by `taskset -c 0,1` with every other process kept off those processors |

## Measured results

Figures are filled in only from runs of the named make target.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| FFT output error against a float FFT | bound of 22 LSB per component, 1.0 LSB rms | worst 2.74 LSB, worst frame 0.674 LSB rms, bit-exact with the model | `make test-fft` |
| Assisted search records at the top level, with check and verification records | bit-exact with the reference model, best bin and cell equal to a NumPy float search | 14 of 14 records bit-exact with the power scale (12 bins of one pass share floor 145), best bin 1,375 Hz cell 601 in both | `make test-top_search` |
| False alarms on noise, 96 bins of 2,048 cells | 0.5 to 2 times the configured 10^-4 per cell (10 to 32 bins alarmed) | 25 bins, about 1.47 x 10^-4 per cell, every record equal to the model | `make test-top_false_alarm` |
| False alarms on noise at K = 20 ms, N = 1, 96 bins of 2,048 cells | 0.5 to 2 times the configured 10^-4 per cell (10 to 32 bins alarmed) | 19 bins, about 1.08 x 10^-4 per cell, every record equal to the model | `make test-top_false_alarm_hs` |
| False alarms on noise at the benchmark's K = 4 ms, N = 24, 96 bins of 2,048 cells | 0.5 to 2 times the configured 10^-4 per cell (10 to 32 bins alarmed) | 20 bins, about 1.14 x 10^-4 per cell, every record equal to the model | `make test-top_false_alarm_bench` |
| Data-bit wipe-off with a bit edge 5 ms into a 20 ms block, K = 20 | peak over the floor within 1 dB of a NumPy search of the same capture, records bit-exact with the model | without host bits 13.54 dB (NumPy 13.52), with them 20.22 dB (NumPy 20.27), all 9 records bit-exact | `make test-top_search_bits` |
| Strongest 2-bit input (80 dB-Hz) at K = 1, 20 and 127 ms with host bits, each at N = 1 and the largest N of the 128 ms buffer | no saturated record, peak over the floor within 1 dB of a NumPy search of the same capture, records bit-exact with the model | none saturated, 15 of 15 records bit-exact, 27.24 to 27.61 dB against NumPy 27.20 to 27.57 dB (at most 0.06 dB apart), largest peak 0.42 x 2^24 | `make test-top_search_range` |
| Strong input (80 dB-Hz) at K = 20, N = 1 | as above | 27.60 dB (NumPy 27.57 dB), none saturated, 3 of 3 records bit-exact | `make test-top_search_strong` |
| Strong input over the 128 ms buffer, six 20 ms blocks and one 120 ms block with host bits | as above | 27.13 dB (NumPy 27.11) and 27.15 dB (NumPy 27.13), none saturated, 7 of 7 records bit-exact | `make test-top_search_long` |
| Peak carried across the 1,023-chip wrap by code Doppler during a 127 ms block with host bits, 23 dB-Hz, -9,500 Hz, truth from cell 2,047.20 to 0.77 | detected at the truth, within 1 dB of a NumPy search of the same capture, records bit-exact with the model, and missed without host bits | detected at cell 2,047, 10.72 dB over the floor (NumPy 10.76 dB, threshold 9.64 dB); without host bits NumPy gives 1.16 dB (six 20 ms blocks) and 0.16 dB (127 blocks of 1 ms) at the truth; 7 of 7 records bit-exact | `make test-top_search_drift` |
| Detection probability, 200 RTL trials at the C/N0 where the NumPy search of the same 2-bit captures reaches P_D 0.95 (assisted command, K = 1 ms, N = 4, one bin of 64 cells; detected when the peak within 1.5 cells of the truth exceeds 1018/256 of the floor, the mean of all 2,048 cells of the pass) | at least 0.90 | 190 of 200 (0.95) at 40.3 dB-Hz, met, on the RTL before the Doppler grid was centred, with the assistance centre at 2,500 Hz, which gave the same bin and fine word (one bin at 2,000 Hz) that the centred grid now gives for a centre of 2,000 Hz; the NumPy sweep of 100 captures per level gave 0.93 at 40 and 1.00 at 41 dB-Hz (an earlier release), and the NumPy search of the trials' own 200 captures detected 190 with the block's decision in all 200; every record bit-exact with the model; regions filled by backdoor (`DETECTION_CN0=40.3 DETECTION_BACKDOOR=1 DETECTION_JOBS=3`), so the capture path is not in the figure | `make detection` |
| FFT busy over a whole command with check and verification, scripted accumulator results, clocks with an input sample: the benchmark shape (2 PRNs, N = 12, and 8 PRNs, N = 24) and 8 PRNs in one-bin passes at K = 2 (N = 4 and N = 1) | at least 90% | benchmark shape 98.94% (2 PRNs, N = 12; the 8-PRN shape, `+full_benchmark`, gave 99.29% on an earlier release and was not run again); one-bin 93.43% at N = 4, 86.70% at N = 1, a listed miss | `make test-search_scheduler` |
| Handoff after a cold search with 500 Hz bins, satellite 240 Hz from the nearest bin | Doppler within 25 Hz of the truth | 10 Hz from the truth (1,500 against 1,510 Hz), code phase 0.075 chip from the truth, PLL lock | `make test-top_verify_handoff` |
| Refined Doppler at Kv = 4 ms with a data-bit edge near the middle of the verification block, 50 dB-Hz, host bits over the span | Doppler within 25 Hz of the truth, records bit-exact with the model | 12 Hz from the truth (1,384 against 1,372 Hz), handed off with it, 24 of 24 records bit-exact; a PRN without host bits is refined 175 Hz from the truth and not confirmed | `make test-top_verify_bits` |
| The requirements' cross-correlation case, cold and assisted, PRN 1 strong and searched in the same command, both PRN orders, recommended 9 dB leak margin | no leakage lobe of the strong PRN reported for the weak one | none reported: every weak-PRN candidate rejected (4 of 4 in each command, the last marked exhausted), every record equal to the model. The weak PRN is not detected (NumPy peak to mean 1.65 at its truth against 3.98) | `make test-top_xcorr`, `make test-top_xcorr_swap` |
| The same case with the strong PRN tracked, capture started with the channel's pull-in, both PRN orders | no leakage lobe of the strong PRN reported for the weak one | none reported: the strong channel is measured in the capture (latched in PLL, C/N0 0) and every weak-PRN candidate is rejected, 23 records equal to the model in each order | `make test-top_xcorr_tracked`, `make test-top_xcorr_tracked_swap` |
| Weak satellite 10 dB below a strong one, 3 kHz away at an unrelated code phase, recommended leak margin | confirmed at its truth | confirmed at 3,000 Hz, cell 301 (truth 300.9) in the cold and the assisted command, 16.2 dB over the predicted leakage against the 9 dB margin | `make test-top_xcorr_clear` |
| Strong channel reassigned between the capture and the check (review case C1) | the check uses the latched PRN | PRN 1 measured and every leakage candidate rejected after channel 3 was reassigned to PRN 12, 10 records equal to the model | `make test-top_xcorr_reassign` |
| High-sensitivity command with host bits for the weak PRN only, strong PRN tracked with bit edges 5 ms later (review case C2) | the leakage is rejected | every leakage candidate rejected, the strong PRN measured 32,179 with the weak PRN's wipe-off and 715 without it, 8 records equal to the model | `make test-top_xcorr_bits` |
| Handoff after a cold search with 500 Hz bins, two satellites 250 Hz from the nearest bins (design review R5) | Doppler within 25 Hz and code phase within 0.1 chip of the truth, PLL lock | 0 and 15 Hz, 0.075 and 0.051 chip from the truth, 0.075 and 0.033 chip when carried 2 s further by the model's rule (0.25 and 0.38 chip from the bins alone), PLL lock after 24 and 22 ms | `make test-top_handoff_cold` |
| Handoff accuracy at the verification limits, Monte Carlo of the scheduler's interpolation (calculated) | refined Doppler within 25 Hz in 95 % of confirmed handoffs; code phase within 0.1 chip | Doppler 97.4 to 100 % without data bits; with 50 bit/s data 10 dB over the limit 93 % (4 ms) and 87 % (8 ms) at `verify_n` 1, at least 97 % at 2 and 4; code phase 95 % within 0.109 to 0.125 chip at the span, a miss | `make handoff-accuracy` |
| Grid centre of an assisted one-bin search, PRN 7 at 1,500 Hz and about 53 dB-Hz, assistance centre 1,500 Hz, one fine step of 0 Hz, K = 2 ms, N = 2 | one bin at the assisted Doppler, satellite detected, records bit-exact with the model | one bin at 1,500 Hz, peak 14,141 at cell 601 (truth 601.38) against a threshold of 540, confirmed, 3 of 3 records bit-exact | `make test-top_search_centre` |
| Grid centre of a cold search over ±2 kHz with one fine step of 0 Hz, two PRNs | bins symmetric about 0 Hz as the grid rule gives them, each satellite detected in its nearest bin, records bit-exact with the model | bins at -1,500, -500, 500 and 1,500 Hz for each PRN, both satellites detected at their cells and confirmed, 12 of 12 records bit-exact | `make test-top_search_cold_centre` |
| Abort to region release | within 8,192 clocks | 84 clocks | `make test-top_acq` |
| Abort to region release in each phase of a command, region filled by backdoor | within 8,192 clocks | search 1,050, check (during a leakage pass) 786, verification 1,008, capture-out 96 clocks | `make test-top_search_abort` |
| FFT busy at the top level over a whole command, check and verification included, counted as clocks in which the FFT takes an input sample (PERF_FFT_BUSY, a frame inside the FFT, in parentheses), regions filled by backdoor: the benchmark (8 PRNs, 96 ms search and 32 ms verification span, ±1.5 kHz, ±32 chips, K = 4, N = 24) | at least 90% | 98.94% (99.92%), 208 records bit-exact with the model, 8 of 8 satellites confirmed | `make fft-busy` |
| The same, the benchmark with eight tracked channels (54 dB-Hz, in PLL at the capture's latch) that qualify as sources of its candidates | at least 90% | 96.85% (99.60%), 208 records bit-exact, 8 measurements | `make fft-busy` |
| The same, an assisted search of 8 PRNs in one-bin passes (one Doppler bin, all 2,048 cells), K = 2, N = 4 | at least 90% | 96.64% (99.61%), 24 records bit-exact | `make fft-busy` |
| The same at N = 1 | at least 90% | 92.16% (98.64%), 24 records bit-exact; the search phase alone 87.49% | `make fft-busy` |
| FFT busy over a whole two-PRN command (N = 4) at the top level, check and verification included, region filled by backdoor (smoke run, not the benchmark) | at least 90% on the benchmark command | 95.57% of clocks with an input sample (98.59% PERF_FFT_BUSY), 52 records bit-exact with the model | `make test-top_fft_busy` |
| Capture-out stream, abort to done, memory latency up to 200 clocks | within 8,192 clocks | 209 clocks at most | `make test-host_if` |
| Output ring record rate, one ring, memory latency 40 and 200 clocks, W always ready | 4 / (L + 16) records per clock, 1/10 at most | 0.0741 and 0.0187 records per clock | `make test-host_if` |
| Ring record rate at a write response latency of 41 clocks, W always ready | at least R(L) = min(1/10, 4/(L + 16)) records per clock, at most 14.2 clocks per record | measurement ring 12.8 clocks per record over 24 records, dump and result rings 10.0 over 4 | `make test-top_ring_rate` |
| 24 channels with 1 ms dumps and epochs, a search and a capture-out at once | no record lost | none lost: 196 dump, 168 measurement and 27 result records, DROPPED 0 on every ring | `make test-top_ring_rate` |
| Loop processor clocks per dump, 24 dumps closing on one sample | at most 400 | 268 at most, 239 on average, smallest margin to the apply sample 1,074 front-end samples (355 at most over the whole unit test, with random C/N0 averaging lengths) | `make test-loop_processor` |
| C/N0 estimate of the loop processor against the signal, in PLL, without bit sync | within three standard deviations of the estimator, about its stated mean error | 30, 45, 55 dB-Hz with 1 ms dumps: 31.71 (mean error +1.62 stated), 44.63, 55.29; 20, 30 dB-Hz with 20 ms dumps: 20.87 (+0.45 stated), 29.78; 50 dB-Hz with a 0.4 rad phase error: 50.24 | `make test-loop_processor` |
| First C/N0 estimate at the top level, two channels each at 30, 40 and 50 dB-Hz with two more satellites at 45 dB-Hz, 1 ms dumps, bit sync, `cn0_average` 1, against a float correlation of the DFE output over the same code periods | within 0.5 dB plus three times 1.4 first-estimate standard deviations, plus 0.03 dB (5.70, 3.51 and 3.34 dB) | 28.48 and 28.84 against 27.69 and 30.35 dB-Hz, 37.51 and 37.84 against 38.10 and 38.62, 47.74 and 47.99 against 48.08 and 48.67, each over 33 code periods | `make test-top_cn0` |
| Random commits under traffic | 1,000, no epoch or dump lost or duplicated, untouched channels unchanged | 1,000, none lost, untouched channels equal to a run without commits | `make test-top_commits` |
| Commit window: the `COMMIT` write swept over the clocks around the 512-clock setup window before an epoch, a `COMMIT` performed in the clock of a code epoch with a measurement latch on that sample, replacing commits inside the window (design review C4), all 24 channels due with epochs and latches on one DFE sample (C5) | each generation first seen at the epoch its due clock gives, or never if replaced; the latch reports the state before the commit; every record bit-exact | 19 cases, 536 banks taken at the epoch the rule gives, 74 replaced generations never seen, 1,044 dumps and 1,272 measurements bit-exact | `make test-top_commit_window` |
| Bank accesses from the first clock after a reset, and a reset during a copy | every access completes with the reset or written values | passes | `make test-top_bank_reset` |
| Standard-cell area of `bul_host_if` before placement, banks in SRAM | at most 3 mm2, macros apart | 2.30 mm2 (170,118 cells), with 23 macros of 64 x 64 (1.16 mm2) apart; +2.325 ns of slack at the slow corner after its counters were registered (the banks in flops were 7.14 mm2) | `make synth DESIGN_NAME=bul_host_if` |
| Tracking after FLL pull-in and PLL lock, 8 ms window | within the stated tolerances | code error at most 0.026 chip, mean Doppler error -0.56 Hz | `make test-top_track` |
| Carrier-phase jitter at 50 dB-Hz, 24 satellites (effective 45.08 dB-Hz by a float correlation of the DFE output), 2 MHz front-end filter, PLL 15 Hz noise bandwidth of the discrete loop, 1 ms dumps | within 20% of the thermal figure, 0.00346 cycle | 0.00311 cycle, 95% interval 0.00287 to 0.00338 (ratio 0.830 to 0.976), passes; one run of 1,450 ms, 11.7 channel-seconds after the 960 ms settling that the test plan fixes from the loops' time constants | `make jitter` |
| Code jitter at 50 dB-Hz, same channels, DLL 2 Hz, 1/2-chip spacing | within 20% of the thermal figure, 0.00402 chip | 0.00252 chip, 95% interval 0.00209 to 0.00317 (ratio 0.520 to 0.788), fails below the figure; cause not found (see the known issues) | `make jitter` |
| Carrier-phase jitter at 25 dB-Hz in weak-signal mode, 20 ms dumps, 24 satellites (effective 23.58 dB-Hz), weak PLL 5 Hz noise bandwidth of the discrete loop without FLL assistance, the weak-signal lock rule | within 20% of the thermal figure, 0.02483 cycle | 0.02482 cycle, 95% interval 0.02147 to 0.02940 (ratio 0.865 to 1.184), passes; one run of 1,350 ms after the drop, 9.3 channel-seconds, no channel lost lock | `make jitter` |
| Code jitter at 25 dB-Hz in weak-signal mode, weak DLL 2 Hz | within 20% of the thermal figure, 0.05326 chip | 0.03911 chip, 95% interval 0.03175 to 0.05095 (ratio 0.596 to 0.957), not decided | `make jitter` |
| DLL resting point against the chip-edge position, 50 dB-Hz, 1/8-chip spacing, 2 MHz front-end filter, float truth over each dump's own DFE samples, held carriers in the middle of a carrier table sector | spread below half the thermal jitter, 0.00075 chip | 0.00054 chip, passes (the lane's zero lies within 0.00004 chip of the float zero on the same samples) | `make test-top_code_jitter` |
| Weak-signal mode at 25 dB-Hz after entry at 40 dB-Hz, 20 ms dumps | every record in weak-signal mode with PLL lock for 45 ms after the drop | 45 of 45 records in weak-signal mode with PLL lock after the drop, two 20 ms dumps on bit edges, two soft bits, every record bit-exact | `make test-top_weak` |
| Four notch retunes (frequency, bandwidth, rate) while a 50 dB-Hz channel tracks | no loss of lock, no carrier phase step beyond the thermal jitter (bound 0.0145 cycle) | lock held, largest change across a retune 0.0034 cycle, every record bit-exact | `make test-top_dfe_retune` |
| Narrowband jammer that prevents lock without the notch | the notch finds it and a 50 dB-Hz channel locks and holds | without the notch 0 of 15 records locked; with it locked after 12 ms, mean Doppler error -1.19 Hz | `make test-top_dfe_notch` |
| AGC settling on noise, 2- and 3-bit input at +12, 0 and -12 dB | within 2 codes of the code for the target share | all six within 1 code, every gain change bit-exact | `make test-top_dfe_agc` |
| Acquisition with pulses, blanker on | detection and a blanked count equal to the model | PRN 7 detected at cell 1,454 (truth 1,453.8), count equal to the model | `make test-top_dfe_pulses` |
| Lock hold over 2 s of PLL lock on 1 ms dumps at 30 and 35 dB-Hz, then a vanished signal | no loss of lock, the loss found within the rule's 1,000 dumps | fails: both 35 dB-Hz channels held and the vanished one was found after 371 dumps, but both 30 dB-Hz channels lost lock during the hold (1,351 records without lock), with the FLL assistance that the loop processor document now rules out below 40 dB-Hz; run on the loop RTL before this release's weak-signal change | `make lock-hold` |
| Layout of units at 98.208 MHz with the stock OpenROAD flow | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | `bul_time_base` closes: 3,987 cells, 0.055 mm2, setup +0.337 ns (slow) and +1.211 ns (fast), hold +0.663 ns and +0.184 ns, recovery +3.412 ns and +4.908 ns, removal +0.749 ns and +0.199 ns, 0 DRC, every net routed; `bul_acq_resampler` closes: 1,207 cells, 0.022 mm2, setup +1.468 ns and +4.133 ns, hold +0.689 ns and +0.181 ns, recovery +3.323 ns and +4.849 ns, removal +0.895 ns and +0.276 ns, 0 DRC, every net routed; `bul_nca` fails hold: 52,194 cells, 0.954 mm2 and two RAMs, setup +0.374 ns and +3.802 ns, hold -0.228 ns and -0.191 ns at the RAMs' data and address pins, recovery +2.895 ns and +4.678 ns, removal +1.446 ns and +0.447 ns, 0 DRC, every net routed; `bul_capture_buffer` does not close after two attempts, in runs before the reset was timed (see the known issues) | `PNR_UNITS=bul_time_base make pnr`, `PNR_UNITS=bul_acq_resampler make pnr`, `PNR_UNITS=bul_nca make pnr` |
| Proofs | unbounded, or a stated depth with its reason | buffer ownership, the dump queue, the commit protocol, the lane's dump intervals (k-induction, depth 8, no assumption on the number of NCO updates per code period), the lane's accumulators (k-induction, depth 2), the time base's latch requests (every request served by the first strobe after it, within 12 clocks; k-induction, depth 4) and the accumulator's read-modify-write order across a pass boundary (bounded, depth 16 from reset: a value goes from its read to its last use within about 11 clocks, and the rest covers filling the write queues); every proof passes | `make formal` |
| Deliberate test bugs (mutants), 30 one-line faults across the units | each killed or proved equivalent, at most two waived | 26 killed, 2 proved equivalent (M13 by SymbiYosys, M33 by EQY), 2 waived with their reasons, none surviving | `make mutants` |
| Gate-level runs of units' netlists | every output known after reset from X in Icarus, and the unit's top-level test passes with the netlist in place of its RTL | `bul_acq_resampler`: 4 of 4 outputs known, `top_acq` passes; `bul_time_base`: 6 of 6 outputs known, `top_track` passes; no other unit has been run at gate level | `make gate` |

Not measured yet: placement and routing of every unit but `bul_time_base`,
`bul_acq_resampler` and `bul_nca` (which misses hold). The slow-corner slack
of each unit before placement, as synthesized, after `repair_design` and after
its gain buffering for unplaced netlists, is in `doc/known_issues.rst` (`make
synth DESIGN_NAME=<unit>`). Every unit meets the clock in at least one of the
buffered timings. `bul_search_scheduler` meets it only after gain buffering
(+0.548 ns, -11.25 ns after `repair_design`), and `bul_corr_lane` only without
it (+0.331 ns, -0.867 ns after gain buffering). The whole design (`make
synth`, 1,259,316 cells, 27.10 mm2 with the SRAM macros) misses by 22.22 ns
after `repair_design`, on an unbuffered read pointer of the accumulator, and
by 1.511 ns after gain buffering, in correlator lane 0.

## Known issues

See `doc/known_issues.rst`.
