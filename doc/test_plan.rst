Top-level test plan
===================

The top-level tests drive the whole block through its ports only. A testbench
harness instantiates ``bul_baseband`` with a front-end model on the sample
input, an AXI4-Lite driver on the register slave and a memory model on the
AXI4 manager. Every expected value comes from a transaction-level reference
model or from an independent NumPy computation, both written from the
specifications (*Bulrush-GPS interface specification*, *Register map* and the
unit documents), never from the RTL. Where the RTL and a specification
disagree, the specification decides and the test stays as written.

You run a test with ``make test-<name>`` or ``dv/scripts/run_test.sh <name>``.
Each test prints its progress and ends with ``TEST PASSED`` or ``TEST
FAILED``. Seeds are fixed in the tests, and the runner starts every flop from
a random value.

Combined build
--------------

Every top-level test is compiled into one Verilator build, whose top module
``bul_tb_top`` (``dv/tests/common/bul_tb_top.sv``) instantiates the module of
each test and one device, a harness named ``u_device`` that holds
``bul_baseband`` and the port assertions. The runner chooses the test at run
time with ``+test=<name>``. The harness of the chosen test hands the device's
interfaces to its test, drives the device's clock and reset, and starts its
own clock. The harnesses of the other tests hand out idle interfaces and never
start a clock, and their tests wait for selection at no cost. A run
whose ``+test`` selects no harness fails, so a test that is missing from
``bul_tb_top`` fails the suite and is never skipped. The build is shared by
every top-level test and rebuilt only when a source or an option changes.
``TEST_BUILD=own make test-<name>`` builds the test alone for debugging.

There is one device rather than one per test because Verilator 5 emits the
scheduling code of every instance of a module separately. A first version with
a device in each of the 12 harnesses generated 98 MB of C++ for the design
instead of 8.6 MB. The combined build with one device generates about 19 MB of
C++ in 74 files (one test alone about 16 MB), took 300 to 520 s with two
build jobs on a machine with a load average near 20 (a test alone about 100
to 360 s), and its largest compiler process needed about 630 MB.

Top-level builds compile the hot C++ with ``-O2`` (``OPT_FAST``, Verilator's
default is ``-Os``) and use ``-x-assign fast``. Initial values stay random
(``-x-initial unique`` and ``+verilator+rand+reset+2``), assertions stay on,
and nothing is traced. The table gives the processor time of the first 10 ms
of ``top_track`` (982,080 clocks, ``+max_cycles=1000000``). Each pair of rows
ran at the same time on the same loaded machine, so compare rows of one pair
only.

.. list-table::
   :header-rows: 1
   :widths: 10 40 22 28

   * - Pair
     - Build
     - Processor time
     - Clocks per processor second
   * - A
     - test alone, ``-Os``, ``-x-assign unique``
     - 35.0 s
     - 28,100
   * - A
     - combined, ``-Os``, ``-x-assign unique``
     - 53.9 s
     - 18,200
   * - B
     - combined, ``-Os``, ``-x-assign unique``
     - 56.9 s
     - 17,300
   * - B
     - combined, ``-O2``, ``-x-assign fast``
     - 46.5 s
     - 21,100

The options take 18% off the processor time. Two further sets were tried
on ``top_xcorr_clear``, each run side by side with another build on the
shared machine: ``OPT_FAST=-O3``, and ``-fno-pie -no-pie
-fno-semantic-interposition -fno-plt`` with ``-O2``. Every run printed the
same log apart from its timing lines. Against the default build, ``-O3``
saved 2.4% in one pair and cost 4.0% in another, and the ``-fno-pie`` set
saved 2.8%. That is below the 5% that a change needs, so the build keeps
``-O2``.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Pair
     - First build
     - Second build
   * - 1
     - default, 89.0 s
     - ``-O3``, 86.9 s
   * - 2
     - default, 81.9 s
     - ``-fno-pie`` set, 79.6 s
   * - 3
     - ``-O3``, 78.6 s
     - ``-fno-pie`` set, 82.7 s
   * - 4
     - default, 74.7 s
     - ``-O3``, 77.6 s

A test runs as fast in the
combined build as in a build of its own: run side by side, ``top_backdoor``
took 41.1 s of processor time in the combined build and 42.4 s alone. The
suite builds the design once instead of once per test.

A top-level test joins the combined build when it has this shape:

* The folder is ``dv/tests/<name>`` and holds ``tb.f`` and
  ``tb_<name>.sv``, which defines the module ``tb_<name>``. The folder name is
  the test name.
* ``tb.f`` lists ``dv/tests/common/bul_tb_harness.sv`` (that line marks a
  top-level test) and the same common files as the other tests, followed by
  the test's own files. The combined file list takes every line of every
  ``tb.f`` once, so two tests must not define modules, packages or
  ``define`` macros of the same name, and a test's own helper modules and
  include files must have names of their own.
* The module ``tb_<name>`` has no ports and no parameters, instantiates
  ``bul_tb_harness`` once as ``u_harness`` and waits on ``u_harness.clk``
  before it touches the device. ``u_harness.fe_if``, ``axil_if`` and
  ``axi_if`` are virtual interfaces, so the test reads and drives them from
  procedural code (models, tasks and clocked ``always`` blocks) and never from
  a continuous assignment. The watchdog limit is the harness parameter
  ``MaxCycles`` or, at run time, ``u_harness.watchdog_limit`` (``+max_cycles=``
  overrides both).
* The test's initial block begins with ``wait (u_harness.selected);``, right
  after its declarations, and the test has no other initial block. A test
  that started its models in every copy would read files, print or call
  ``$finish`` (for example in a ``+gen_search`` mode) in runs of other tests,
  and its processes waiting on virtual-interface events would be woken at
  every step: with the models of 12 tests started, ``top_track`` took 2.3
  times the processor time of its own build.
* ``pre_run.sh`` calls the simulator as ``"$SIM"``, which already carries the
  test's ``+test`` selection, and writes only under ``$BUILD``.
* The test ends with ``$finish`` after it prints ``TEST PASSED`` or ``TEST
  FAILED``.
* The test is listed in ``bul_tb_top`` with one line,
  ``tb_<name> tb_<name> ();``. That line is the only change outside the
  test's folder.

A folder with a ``top`` file (``top_search_cold3``, ``top_search_wrap``) runs
the module named there with the plusargs in its ``plusargs`` file, and needs
no line of its own.

Capture-buffer backdoor
-----------------------

A test whose subject is the search can fill a capture-buffer region in zero
time instead of capturing it through the DFE and the resampler, which takes
about 6 s of processor time per millisecond of samples. The words come from
the reference DFE and resampler run on the test's own front-end stimulus, and
``top_backdoor`` shows that they equal an RTL capture of the same stimulus
word for word, for a snapshot and for a ring after its wrap.

You use it in three steps, after reset and with the reference DFE configured
as the design is:

1. Park the region with a snapshot command whose start is
   ``u_harness.BackdoorParkMs`` (``host.region_command(region, first_segment,
   num_segments, RegionCmdSnapshot, u_harness.BackdoorParkMs)``). The RTL
   takes the segments, drops the valid regions that overlap them and refuses
   the command on an owned region, as for a real capture, but never starts
   writing.
2. Run the front-end model to the end of the region and pack its reference
   capture, for example with ``scenario.prepare()`` and
   ``ref_model.region_word(start_ms, w)`` for every word ``w`` of the region.
3. Call ``u_harness.backdoor_region(region, time_tag_ms, words)``. It writes
   the words through the simulation backdoor of the SRAM wrapper's
   behavioural model, sets the region valid with no owners and the given
   time tag, and starts the channel latch of the region, which an RTL
   capture starts when it ends. It returns once the latch is written. A
   fourth argument places the oldest word of a ring at that word offset, and
   a fifth, cleared, skips the latch.

The task checks that the region is parked and that the words fill it, and
fails the test otherwise. The samples that the front-end model produces for
the backdoor never reach the device's pins, so afterwards the design's DFE and
time base no longer follow the reference chain, and its receiver millisecond
count stays behind the region's time tag. A test that checks the DFE, the
time base, tracking or a handoff after the fill must capture through the RTL.
The fill raises no capture-done interrupt. The front-end model must run
without its gain law (``gain_law`` cleared), because samples drawn ahead of
the pins cannot follow ``fe_gain_o``.

The tests below use the backdoor, each through ``+backdoor`` in its
``plusargs`` file. Every other top-level test that captures does so through
the RTL, among them ``top_search``, ``top_acq`` and ``top_backdoor`` for
snapshots and ``top_backdoor`` and ``top_ring_latch`` for rings. The tracked
forms of ``top_xcorr`` capture through the RTL too, because their check uses
the latch of a channel that tracks the same samples at the pins.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Region
   * - ``top_search_wrap``
     - 5 segments, assisted search across the code wrap
   * - ``top_search_cold3``
     - 1 segment, 3-bit input, cold search of two PRNs
   * - ``top_search_bits``
     - 3 segments, data-bit wipe-off
   * - ``top_search_strong``
     - 3 segments, one PRN at 80 dB-Hz
   * - ``top_search_long``
     - 16 segments, the whole buffer with data-bit wipe-off
   * - ``top_search_range``, ``top_search_drift``
     - 16 segments, one bin over the whole buffer
   * - ``top_xcorr``, ``top_xcorr_swap``
     - 6 segments, the cross-correlation case of the requirements
   * - ``top_xcorr_source_bits``
     - 8 segments, the cross-correlation case with data bits in 20 ms blocks
   * - ``top_xcorr_offbin``
     - 15 segments, the cross-correlation case in one 100 ms block
   * - ``top_xcorr_clear``
     - 6 segments, a weak satellite away from the leakage lobes
   * - ``top_search_coarse``
     - 16 segments, one pass of 16 coarse shifts over 96 ms
   * - ``top_false_alarm``
     - noise only, 96 bins
   * - ``top_false_alarm_hs``, ``top_false_alarm_bench``
     - noise only, 96 bins at K = 20 ms and at K = 4 ms with N = 24
   * - ``top_fft_busy``
     - the two-PRN smoke run of the FFT load figure, and the four shapes of
       ``make fft-busy``
   * - ``top_search_onebin``
     - 1 segment, four PRNs in one-bin passes at K = 2 ms, N = 1
   * - ``top_search_passes``
     - 1 segment, one-bin and six-bin passes at N = 1
   * - ``top_search_cold_centre``
     - 1 segment, cold search of two PRNs with one fine step of 0 Hz
   * - ``top_abort_queued``
     - 6 segments, filled twice into two regions
   * - ``top_detection``
     - each smoke trial (``make detection`` captures through the RTL unless
       ``DETECTION_BACKDOOR=1`` is set)
   * - ``top_search_abort``
     - aborts in every phase of a command
   * - ``top_abort_latch``
     - an abort while the check waits on a latch read, with three other
       regions filled over and over

Models
------

The models are plain SystemVerilog classes in the package ``bul_dv_pkg``
(``dv/models``). The harness in ``dv/tests/common`` holds the clock, the reset,
the interfaces, the device and the port assertions.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Model
     - What it does
     - Used by
   * - ``bul_dv_rng``
     - Seeded xorshift64* source with uniform and Box-Muller Gaussian draws,
       so every stimulus repeats exactly for a seed
     - every test
   * - ``bul_ca_code``
     - C/A codes of PRN 1 to 32 from the G1 and G2 registers with the phase
       selector taps, written independently of the RTL generator
     - ``model_selftest``, ``top_search``
   * - ``bul_fe_model``
     - Real low-IF samples at 16.368 MS/s quantized to 2 or 3 bits in sign and
       magnitude, one strobe in six clocks. Any number of satellites with PRN,
       code delay, Doppler, Doppler rate, 50 bps data, C/N0 and multipath
       echoes, plus thermal noise, a narrowband jammer and pulses. The code
       and carrier phase of each satellite are exact functions of the sample
       number (the truth) and are logged every millisecond. Jammers (any
       number, each a carrier with a power relative to the noise, a linear
       drift and a sinusoidal sweep) and trains of RF pulses (period, width,
       peak amplitude and carrier) sit in front of the gain law described in
       *Front end*.
       number (the truth) and are logged every millisecond. An optional
       band-limiting filter (``band_limit_hz``) shapes the code of every path
       as the RF filter of a front end does, a Blackman-windowed sinc over
       ±4 chips with a gain of 0.5 at half the double-sided bandwidth from
       the carrier. It is linear-phase, so the truth is unchanged. The noise
       stays white.
       echoes, plus thermal noise, a narrowband jammer and pulses. A satellite
       can be received through its echoes alone, with its C/N0 then the total
       power of the echoes. The code and carrier phase of each satellite are
       exact functions of the sample number (the truth) and are logged every
       millisecond.
     - every top-level test and ``model_selftest``. The ``top_search``
       scenario uses every feature: data bits, Doppler rate, an echo, a
       jammer at -10 dB J/N and pulses.
   * - ``bul_ref_dfe``
     - DFE arithmetic: input decoding, pulse blanker, AGC histograms and gain,
       IF NCO table, mixer, half-band filter, both adaptive notches with their
       CORDIC, the notch bank apply rule and the requantizer, bit-exact. Driven
       from the pins it takes every DFE register write with its clock.
     - ``model_selftest``, ``top_search``, ``top_acq``, ``top_false_alarm``
   * - ``bul_ref_resampler``
     - Interval sums, adaptive 2-bit requantizer and block tags, bit-exact
     - ``model_selftest``, ``top_search``, ``top_acq``, ``top_false_alarm``
   * - ``bul_ref_fft``
     - The 2,048-point block floating point FFT, forward and inverse, with
       the documented normalization, roundings, saturation and output order
     - ``model_selftest``, ``top_search``, ``top_false_alarm``
   * - ``bul_ref_search``
     - Grid and pass planning of the scheduler, summing lanes with fine NCO,
       wipe-off and code-Doppler slip, code, forward and inverse frames,
       power scaling, accumulator with window, floor, threshold and top-four
       peaks, the candidate table, the check phase (stronger sources
       selected by C/N0, the measurement of tracked sources in the capture
       with the candidate's wipe-off, the measurement of candidate sources
       with another wipe-off on sub-bins 500 / K Hz apart, the Doppler
       tolerance widened to the grid error, the log-domain measures, replica and
       leakage frames, the channel latch with PRN and assignment count
       carried to the time tag, the exhausted flag), the verification pass with its
       interpolation, the handoff fields from the refined values, and the
       search, check and verification records of a command
     - ``model_selftest``, every search test
   * - ``bul_ref_model``
     - Runs the front-end samples through the DFE, time base and resampler
       models into a capture stream and forms regions and buffer words
     - ``top_search``, ``top_acq``, ``top_false_alarm``
   * - ``bul_axil_driver``
     - AXI4-Lite writes and reads with random valid and ready delays, response
       checks (SLVERR expected on unmapped addresses) and masked compares
     - every top-level test
   * - ``bul_axi_mem``
     - AXI4 slave of 64-bit INCR bursts with random latency, random ready on
       AW, W and AR, random B and R valid, several outstanding transactions,
       B responses out of order across IDs, one-shot SLVERR or DECERR on a
       chosen transaction, and a sparse memory. It checks burst size, type,
       alignment, 4 KB crossings, cache and prot values, strobes and WLAST.
     - every top-level test
   * - ``bul_host_model``
     - Ring setup, command producer, consumers of the result, measurement and
       dump rings with a random service delay, region commands and status
     - every top-level test
   * - ``bul_ring_scoreboard``
     - Record type, sequence numbers with no repeat, gaps compared with
       ``DROPPED`` and ``SEQUENCE``, and record compare against a prediction
     - every top-level test
   * - ``bul_search_scenario``
     - The search stimulus shared by the search tests (the default two
       satellites, the cross-correlation case, the benchmark command and the
       abort case), the search bank writer, the files for the NumPy search and
       the comparison with its result
     - ``model_selftest``, every search test

The NumPy scripts in ``dv/scripts`` are ``model_selftest_ref.py`` (C/A codes by
the G2 delay method, floating-point FFTs, and the DFE and resampler arithmetic
in vectorized form), ``float_search.py`` (the floating-point search map of a
2-bit capture with the ideal replica), ``code_resting_points.py`` (noise-free
DLL resting points of three replicas against the chip-edge position, for a
given front-end bandwidth) and ``loop_transient.py`` (the carrier Doppler
error of the PLL with FLL assistance across a coefficient commit, with and
without noise), ``loop_assist.py`` (the carrier jitter and phase excursions of
the PLL with and without FLL assistance, floating point) and
``loop_replay.py`` (the loop trace of a ``top_jitter`` run, written with
``JITTER_TRACE=1``, replayed through the document's loop in floating point,
with the folds of the FLL discriminator, the falls back to FLL pull-in with
the detector that fell, and the C/N0 of the traced sums). A test's
``pre_run.sh`` runs the test's
in vectorized form) and ``float_search.py`` (the floating-point search map of a
2-bit capture with the ideal replica). For the cross-correlation tests
``float_search.py`` also builds the noiseless signal of the strong satellite
with its echoes, searches it with the weak PRN's replica, and writes for every
bin the leakage at the best cell in dB below the strong satellite's own peak
and the peak-to-mean ratio that the leakage alone would give, scaled by the
strong satellite's power as its own float search measures it. The
cross-correlation tests write the region once it is captured or filled and
run ``float_search.py`` from the simulation, with a probe at the false peak
and one at the weak satellite's truth. Other tests' ``pre_run.sh`` runs the test's
own simulation binary with ``+gen_search`` to write the capture that the
front-end and reference models will produce, and then runs the NumPy search on
it. ``detection_stats.py`` gives the threshold factor for a per-cell
false-alarm rate from the chi-square law of a sum of N block powers, the
window of alarmed bins that puts the per-cell rate within 0.5 to 2 times the
target, and the detection chance from the non-central chi-square law, with
the signal's main lobe in the floor of a narrow window. It needs SciPy.

Checks and invariants
---------------------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Check
     - Where
     - Tests
   * - AXI4-Lite ready and response valids low in reset, ready low in the
       first clock after reset, B and R held with stable payload until taken
     - SVA in ``bul_port_checks``
     - ``top_host``, ``top_search``
   * - AXI4 manager valids low in reset, AW, W and AR held with stable
       payload until taken, BREADY and RREADY high from the second clock
       after the logic leaves reset, WLAST on the last beat of every burst
     - SVA and a beat counter in ``bul_port_checks``
     - ``top_host``, ``top_search``
   * - ``irq_o`` and ``pps_o`` low in reset
     - SVA in ``bul_port_checks``
     - ``top_host``, ``top_search``
   * - Burst attributes, strobes, 4 KB boundary
     - ``bul_axi_mem``
     - ``top_host``, ``top_search``
   * - Register reset values, SLVERR and no effect on unmapped or misaligned
       addresses, byte strobes, RO registers ignore writes
     - ``top_host``
     - ``top_host``
   * - An access in the first clock after reset is held and then accepted
     - ``top_host``
     - ``top_host``
   * - A commit applies at the channel's next code epoch: the last dump under
       the old generation closes on the first epoch after the commit write,
       the next dump one millisecond later carries the new generation, and
       untouched channels keep their generation
     - dump records and active-bank registers
     - ``top_host``
   * - No record lost or repeated: the sequence gaps of each ring equal
       ``DROPPED`` and the last number equals ``SEQUENCE``
     - ``bul_ring_scoreboard``
     - ``top_host``
   * - An error response stops only its ring, sets ``STATUS`` and the
       ring-error interrupt, and ``restart`` resumes it
     - ``top_host`` (SLVERR on a dump write, DECERR on a command read)
     - ``top_host``
   * - Status records of refused and malformed commands match the prediction
     - ``bul_ring_scoreboard``
     - ``top_host``
   * - Reset in mid-DMA with responses delivered after the reset
     - ``top_host``
     - ``top_host``
   * - Captured region streamed out by capture-out equals the reference
       capture word for word
     - ``top_search``
     - ``top_search``
   * - Search result records equal the reference prediction in every field
       but the sequence number (peaks, floor, threshold, Doppler, detection,
       saturation)
     - ``bul_ring_scoreboard``
     - ``top_search``
   * - The predicted best bin and cell equal the NumPy float search of the
       same 2-bit capture (cell within one), and the float cell is within 1.5
       cells of the truth
     - ``bul_search_scenario``
     - ``top_search``, ``model_selftest``
   * - A search releases its regions
     - region status register
     - ``top_search``
   * - Capture-out with an error response ends with status 5, and the next
       one streams the region correctly
     - ``top_acq``
     - ``top_acq``
   * - Abort of a running search: the region returns to Valid with no owner
       within 8,192 clocks of the ABORT write (measured by polling
       ``REGION_STATUS``), the command ends with status 4 and the abort-done
       interrupt is set
     - ``top_acq``
     - ``top_acq``
   * - A snapshot command on an owned region is refused (``refused`` set,
       capture-refused interrupt, state stays Owned) and the samples stay in
       place
     - ``top_acq``
     - ``top_acq``
   * - An error response on a result write stops the result ring with
       ``STATUS`` 5, and the sequence numbers missing after the restart equal
       ``DROPPED``
     - ``bul_ring_scoreboard``
     - ``top_acq``
   * - Reset during a capture and during a capture-out DMA: regions Idle, an
       access in the first clock after reset, and a new capture that matches
       the reference
     - ``top_acq``
     - ``top_acq``
   * - Per-cell false alarms on noise alone within 0.5 to 2 times 10^-4, and
       every record equal to the reference prediction
     - ``top_false_alarm``
     - ``top_false_alarm``

The sequence check counts the numbers missing between received records and
the numbers given after the last received record (``SEQUENCE`` minus the next
expected number), and their sum must equal ``DROPPED`` once the sources have
stopped.

The false-alarm rate is measured through the ``detected`` bit of the result
records, because a record reports only the four strongest cells of a bin. A bin
alarms when any of its W cells exceeds the threshold, so k alarmed bins out of
B give the per-cell estimate 1 - (1 - k/B)^(1/W). With B = 96 bins of 2,048
cells (196,608 cells) the window 0.5 to 2 times 10^-4 is 10 to 32 bins.

The invariant that no output record mixes two generations is checked through
the dump records of ``top_host`` (every dump of a channel before the switch
carries the old generation, every dump after it the new one). The invariant
that the writer never enters an owned region is checked in ``top_acq``: a
snapshot command on an owned region is refused, the region stays Owned, and
its samples equal the reference afterwards. The invariant that every sample enters exactly
one dump is checked by the tracking tests, whose dump sums must equal the
correlator reference model bit for bit.

Tests
-----

The results below are from runs of ``dv/scripts/run_test.sh`` (or the same
Verilator command on the same file list) with the seeds in the tests.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Scope
     - Result
   * - ``model_selftest``
     - C/A codes of all 32 PRNs against the ICD first ten chips and the G2
       delay method, the FFT model against NumPy within the documented error
       bounds, the DFE and resampler models against NumPy bit for bit, the
       Gaussian source, and the reference search against the NumPy float
       search of the same capture
     - passes
   * - ``top_host``
     - Register access, reset values, SLVERR, first-clock accesses after two
       resets, channel commits applied at the first code epoch whose take
       point is at or after the due clock, three output rings
       and the command ring through the memory model with backpressure and
       random latency, a stalled consumer with drops, SLVERR on a dump write,
       DECERR on a command read, refused and malformed commands, reset in
       mid-DMA with leftover responses
     - passes (31 ms of block time, about 150 s)
   * - ``top_bank_reset``
     - Accesses to the banks in SRAM from the first clock after a reset:
       shadow writes to two channels (one the last row of lane 1), the search
       bank and the assistance table read back, pending and active words at
       their reset values, a COMMIT that the disabled channels take after the
       setup window, a shadow write and COMMIT presented at once after a
       reset, and the reset values of every bank after a reset that cuts a
       copy short
     - passes (51 checks, under a second of processor time)
   * - ``top_search``
     - Snapshot capture of two satellites in noise, capture-out to host
       memory compared with the reference, an assisted search compared with
       the reference model record for record and with the NumPy search
     - passes with the pass floor, the 32 last-block frames, the product
       stage and the data-bit path merged (14 records equal with the check
       and verification records, the 12 bins of the pass share floor 145,
       best bin 1,375 Hz and cell 601 as in the NumPy search, 85 s under
       load)
   * - ``top_search_cold3``
     - The ``top_search`` testbench with 3-bit input and a cold search of
       PRN 7 and PRN 19 over ±3 kHz with two fine steps of 500 Hz, every
       record compared with the reference and PRN 7 with the NumPy search
     - passes with the pass floor, the product stage and the data-bit path
       merged (28 records equal with the check and verification records,
       PRN 7 best at 1,250 Hz and cell 601 as in the NumPy search, 83 s
       under load)
   * - ``top_search_bits``
     - PRN 12 at 42 dB-Hz and 1,200 Hz with alternating data bits, one of
       whose edges falls 5 ms into the first 20 ms block. Assisted one-bin
       search over the whole code period, K = 20 ms and N = 1, verification
       of 4 ms. Three commands on the same capture: without host bits, with
       the host bits of the true edge (3 bits), and with those bits
       inverted. Every record is compared with the reference model, the
       inverted bits must give the same peak within 0.1 dB, and the peak over the floor
       without and with the bits is compared with a NumPy search of the same
       capture without and with the same wipe-off, within 1 dB, as is the
       gain of the wipe-off. ``+model_only`` runs the reference model alone.
     - passes (all 9 records equal to the reference model). Without host
       bits the peak is 13.54 dB over the floor (NumPy 13.52 dB), with them
       20.22 dB (NumPy 20.27 dB), a gain of 6.68 dB (NumPy 6.74 dB). With the
       bits inverted the peak is 20.20 dB at the same cell, because the
       FFT's rounding is not symmetric about zero, so the check allows
       0.1 dB there (174 s in its own build on a loaded machine)
   * - ``top_search_strong``
     - The ``top_search_bits`` testbench with PRN 12 at 80 dB-Hz and no data
       bits, so the 2-bit samples follow the signal, K = 20 ms. No record
       may be saturated, the largest sum component must stay below 32,767,
       and the peak over the floor must agree with the NumPy search within
       1 dB.
     - passes with the per-pass power scale (3 records equal to the
       reference model with scale 134 and shift 54, none saturated, peak
       1,856,407 over floor 3,223, 27.60 dB against 27.57 dB for NumPy,
       largest sum component 3,944, 4 s of processor time with the region
       filled by backdoor, 149 s with the capture through the RTL). Before
       the scale the peak was held at 2^24 - 1 (23.34 dB).
   * - ``top_search_long``
     - The ``top_search_bits`` testbench over the whole 128 ms buffer: PRN 21
       at 80 dB-Hz and 5,000 Hz with random data bits, its code cell 0.3 at
       the region start. Code Doppler moves the peak by about 0.76 cell
       during the 120 ms search span (8 ms verification), towards cell 1, so
       the peak does not cross the code wrap (``top_search_drift`` does). One
       command sums six 20 ms blocks without host bits, a second sums one
       120 ms block with 8 host bits. Both are compared with the reference
       model and with the NumPy search, and no record may be saturated. A
       third command gives too few bits for the 120 ms block and expects
       one status 8 record.
     - passes with the per-pass power scale (7 records equal to the
       reference model, none saturated, cell offset 1 from block 4 on). Six
       20 ms blocks: 27.13 dB over the floor at cell 0 (NumPy 27.11 dB); one
       120 ms block: 27.15 dB (NumPy 27.13 dB), peak 5,059,572. 23 s of
       processor time with the region filled by backdoor, 637 s with the
       128 ms capture through the RTL, which gave the same records. Before
       the scale the peaks were held at 2^24 - 1 (21.22 and 12.48 dB).
   * - ``top_search_range``
     - The strongest 2-bit input over the whole 128 ms buffer: PRN 12 at
       80 dB-Hz and 1,200 Hz with random data bits, host bits for every
       block, an assisted one-bin search over the whole code period. Five
       commands on one capture: K = 1 ms at N = 1 and N = 127, K = 20 ms at
       N = 1 and N = 6, and K = 127 ms at N = 1, each with the threshold
       factor for 10^-4 per cell at its N and a 1 ms verification span in
       the last ms of the region. A search command needs a verification
       span disjoint from its search span, so 127 ms is the longest K and
       N = 127, 6 and 1 are the largest N that the buffer allows. Every
       record is compared with the reference model (the power scale
       fields included), no record of the block or the model may be
       saturated, and the peak must be within 1.5 cells of the truth and
       its power over the floor within 1 dB of a NumPy search of the same
       capture with the same wipe-off. ``+model_only`` runs the reference
       model alone.
     - passes (15 records equal to the reference model, none saturated).
       Peak over the floor against NumPy: K = 1, N = 1: 27.52 dB (27.48);
       K = 1, N = 127: 27.24 dB (27.20), peak 7,056,247; K = 20, N = 1:
       27.61 dB (27.57); K = 20, N = 6: 27.58 dB (27.52), peak 6,120,488;
       K = 127, N = 1: 27.57 dB (27.54), peak 6,227,613, largest sum
       component 18,501. The largest peak is 0.42 x 2^24. The region is
       filled by backdoor (49 s of processor time, against 644 s with the
       128 ms capture through the RTL, which gave the same records).
   * - ``top_search_coarse``
     - Review case P4: PRN 7 at 7,020 Hz and PRN 19 at -6,990 Hz, 45 dB-Hz,
       each searched in one pass of 16 coarse shifts (-8,000 to 7,000 Hz,
       1 kHz bins) with a 64-cell window, K = 4 ms and N = 24, and verified
       on the last 32 ms, so each satellite lies 8 kHz from the Doppler whose
       code drift its sums use. Every record is compared with the reference
       model, each satellite's bin must detect it within one cell of its
       truth at the region start, and both must be confirmed.
     - passes (36 records equal, 43 s of processor time). PRN 7 peaks at
       cell 423 (truth 423.20) in slot 15, PRN 19 at cell 1,469 (truth
       1,469.25) in slot 1.
   * - ``top_search_drift``
     - The corner case of a peak that code Doppler carries across the
       1,023-chip wrap during a 128 ms dwell. PRN 21 at 23 dB-Hz and
       -9,500 Hz with random data bits over the whole 128 ms buffer, its
       code cell 2,047.20 at the region start and 0.77 after 127 ms (the
       test checks the crossing from the truth). At 10 kHz the code moves
       only 1.66 cells in 128 ms, so the peak cannot start more than about
       one cell before the wrap. One assisted one-bin search of K = 127 ms
       with host bits must detect the peak within 1.5 cells of the truth,
       within 1 dB of the NumPy search of the same capture. Two comparison
       commands without host bits, six 20 ms blocks and 127 blocks of
       1 ms (the accumulator's cell offset then carries the track across
       the wrap), must miss the truth in the NumPy search and in the block.
       Every record is compared with the reference model. The NumPy search
       of this capture gives the 127 ms block about 3.7 dB less than
       C/N0 x T, so the test runs at 23 dB-Hz rather than 20 dB-Hz, where
       the peak at the truth stays below the threshold (9.17 dB against
       9.64 dB at 21 dB-Hz).
     - passes (7 records equal to the reference model). K = 127 ms with
       host bits: peak at cell 2,047, 10.72 dB over the floor (NumPy
       10.76 dB), threshold 9.64 dB. Without host bits the NumPy search
       gives 1.16 dB at the truth for six 20 ms blocks (threshold 5.13 dB)
       and 0.16 dB for 127 blocks of 1 ms (threshold 1.35 dB), and the
       block's strongest peaks lie elsewhere (the 1 ms blocks raise a
       false alarm at cell 1,931). The region is filled by backdoor (35 s
       of processor time, against 630 s with the capture through the RTL,
       which gave the same records).
   * - ``top_false_alarm_hs``
     - The ``top_false_alarm`` testbench with K = 20 ms and N = 1: 96 bins
       of 2,048 cells (196,608 cells) on a 24 ms noise capture, threshold
       from the exponential law for 10^-4 per cell
     - passes with the power scale of K = 20 (134, shift 54) and the region
       filled by backdoor (19 of 96 bins, about 1.08 x 10^-4 per cell, the
       reference predicts 19, window 10 to 32, all 102 records equal to the
       reference model, 75 s of processor time)
   * - ``top_false_alarm_bench``
     - The ``top_false_alarm`` testbench at the benchmark's K = 4 ms and
       N = 24: 96 bins of 2,048 cells (196,608 cells) on a noise capture of
       13 segments, the threshold factor of the chi-square law with 48
       degrees of freedom for 10^-4 per cell (497/256), every record compared
       with the reference model and the alarm count against the window of
       0.5 to 2 times 10^-4 per cell. It checks that the power scale of K = 4
       (167, shift 52, about 32 units of noise per frame) keeps the cell
       statistics of 24 summed frames.
     - passes (20 of 96 bins, about 1.14 x 10^-4 per cell, the reference
       predicts 20, window 10 to 32, all 102 records equal to the reference
       model, both with the capture through the RTL and with the region
       filled by backdoor). With the backdoor fill it takes 541 s of
       processor time (1,044 s with the capture), far over the three-minute
       budget of a CI test, because the 96 passes of 24 blocks are
       read-bound (121 ms of block time). Mark it long when the suite is
       split.
   * - ``top_search_wrap``
     - The ``top_search`` testbench with PRN 7 alone at 50 dB-Hz and
       19,000 Hz, its code cell 0.25 at the region start, and an assisted
       search of K = 4 ms, N = 7 over 28 ms with a 64-cell window across the
       code wrap. Code Doppler moves the peak by 0.59 cell by the last block,
       so only the last block is accumulated with a cell offset of 1 (the
       test checks this from the offset rule) and its raw peak at index 2,047
       lands in cell 0. A 5-segment capture-out is compared as well. The
       Doppler was doubled from 9,500 Hz so that the same drift happens in
       half the span.
     - passes (cell offset 0 in block 5 and 1 in the last block, 3 records
       equal with the check and verification records, peak in cell 0 as in
       the NumPy search, 5,120 capture-out words equal, 43 ms of block time,
       403 s of processor time in the combined build, against 986 s for the
       earlier 9,500 Hz, 48 ms stimulus)
   * - ``top_acq``
     - Reset during capture, capture-out with and without an error response,
       abort in mid-search with the release time, capture refused on an owned
       region, error response on a result write, reset during capture-out,
       search without a verification span
     - passes (26 ms of block time, about 100 s). Last run with the
       reference model of the three phases but before the block's check and
       verification phases were merged.
   * - ``top_false_alarm``
     - Noise-only capture, cold search of three PRNs over 32 kHz (96 bins of
       2,048 cells, N = 2), records compared with the reference, alarm count
       against the chi-square window
     - passes with the pass floor, the product stage and five leakage frames
       per source (25 of 96 bins, the reference predicts 25, window 10 to
       32, all 102 records equal to the reference model, 409 s on a loaded
       machine)
   * - ``top_host_rings``
     - Ring cases from the interface specification and the register map,
       with malformed commands as the record source: SIZE_LOG2 of 0 (two
       slots, four records in the FIFO, one dropped, nothing written past
       slot 1) and of 20 (one free slot of 65,536 takes exactly one record at
       index 6), CONSUMER written to 2^32 - 6 while disabled and advanced
       across 2^32 with the ring full on both sides, ``enable`` cleared while
       a burst waits 600 clocks for its response (the burst completes, no
       burst starts while disabled, records offered meanwhile get no number
       and no count, the FIFO records follow in order after the enable),
       all rings with 24 channels, 1 ms epochs and dumps, status commands
       and a capture-out at once (no loss, capture equal to the reference),
       a capture-out to 0x1_0020_0000 (bits [63:32] ignored, so every burst
       lies at 0x0020_0000 and the words equal the reference), and a
       measurement ring held
       full for four epochs (every epoch numbers its 24 records, sequence
       gaps equal ``DROPPED``, the epoch of each record follows from its
       sequence number)
     - passes in the integrated block (the dump ring under the all-rings
       load: 96 records, none missing, ``DROPPED`` 0)
   * - ``top_ring_rate``
     - The record rate of the measurement ring over the 24 records of one
       epoch and of the dump and result rings over a FIFO of records held
       back by a full ring, with every write response at a latency of 40
       clocks and no backpressure, against the stated rate
       R(L) = min(1/10, 4 / (L + 16)) records per clock for the longest
       latency L seen. Then the full load: 24 channels with 1 ms dumps,
       epochs every millisecond, a cold search and a 1,024-word capture-out
       for 6 ms with 70% ready and a response latency of 40 clocks, where
       no record may be lost (no sequence gap, ``DROPPED`` and
       ``EPOCHS_DROPPED`` unchanged) and the capture must equal the
       reference
     - passes (45 checks). At a response latency of up to 41 clocks the
       measurement ring wrote 24 records at 12.6 clocks per record (stated at
       most 14.2), the dump and result rings 4 records at 10.0 clocks per
       record, the W-channel limit. Under the full load no record was lost
       (168 measurement, 196 dump and 27 result records). Records that a
       ring numbered before the test read ``SEQUENCE`` may still leave its
       FIFO first, and the scoreboard accepts them in order.
       In the integrated block the dump ring loses no record under the full
       load (196 records, ``DROPPED`` 0), but the test fails on its own
       sequence expectation, see the known issues

   * - ``top_xcorr``
     - The cross-correlation case of the requirements: PRN 1 at 50 dB-Hz,
       0 Hz, 608.27 chips with echoes at +0.25 chip (-9 dB) and +0.9 chip
       (-12 dB), and PRN 26 at 25 dB-Hz, 4,000 Hz, 604.03 chips received
       through three echoes only, in a 48 ms snapshot. A cold and an assisted
       command of both PRNs (K = 8 ms, N = 4, verification on the last 16 ms;
       the cold command takes one coarse bin with nine fine steps of 1 kHz
       from -4 to +4 kHz, so that a bin lies on the false peak's 0 Hz, and
       the assisted command six 1 kHz bins from -1 to +4 kHz around PRN 1's
       Doppler), so PRN 1 is a stronger candidate of
       the same command, then the cold command with ``check_margin`` 255 so
       that no source qualifies. Every command uses the recommended
       ``leak_margin`` of 36. Every record is compared with the reference
       model. A report is a confirmed verification record, and PRN 26 must
       never be reported away from its truth, which rules out the false
       0 Hz, 109.05-chip peak and every other leakage lobe of PRN 1. After
       the capture the test writes the region and runs the NumPy search of
       PRN 26 on it (``dv/scripts/float_search.py``), which must find PRN
       26's best peak away from the truth, above the threshold, and explained
       by PRN 1's leakage alone. With the check disabled the reference model
       must report a false peak. For each command the log says whether PRN
       26 is detected at its truth, and if not, gives the NumPy peak to mean
       within 1.5 cells of the truth against the threshold.
     - passes with the region filled by backdoor (64 records equal to the
       reference model). The cold command rejects every PRN 26 candidate
       against PRN 1 as a candidate source (the first with a log power of
       2,629 against a largest leakage of 2,063), and the last check record
       has ``exhausted`` set, so PRN 26 gets no verification record. The
       assisted command likewise rejects every candidate.
       The NumPy search finds PRN 26's best peak at 2,000 Hz, cell 461, peak
       to mean 8.47 against 3.98, explained by PRN 1's leakage alone. With
       the check disabled PRN 26 is confirmed at 2,000 Hz, cell 461. PRN 26
       is not detected: its true peak (4,000 Hz, cell 1,209) is among no
       record's four peaks, and the NumPy search gives it a peak to mean of
       1.65 against 3.98.
   * - ``top_xcorr_swap``
     - ``top_xcorr`` with the roles of the PRNs exchanged: PRN 26 strong at
       0 Hz and PRN 1 weak at 4,000 Hz, so the weak PRN is checked before the
       strong one is searched in PRN order. The false peak that mirrors
       109.05 chips lies at 84.49 chips.
     - passes with the region filled by backdoor (68 records equal, 140 s of
       processor time). Both commands reject all four PRN 1 candidates
       against PRN 26 as a candidate source (among them 0 Hz cell 666, log
       power 2,651 against 2,260, and in the assisted command 3,000 Hz cell
       438, 2,612 against 2,102, which the 6 dB margin let through before),
       the last with ``exhausted`` set. The NumPy search finds PRN 1's best
       peak at 0 Hz, cell 666, peak to mean 6.52. PRN 1 is not detected
       (NumPy 1.97 within 1.5 cells of its truth against 3.98).
   * - ``top_xcorr_tracked``, ``top_xcorr_tracked_swap``
     - ``top_xcorr`` (and its swap) with the strong satellite tracked by
       channel 3, and the commands searching the weak PRN alone, so the
       tracked channel is the only source and the check measures its power
       in the capture. The channel starts from the truth and the snapshot
       starts 1 ms later, so the pull-in runs during the capture. The
       channel must show PLL tracking once the region is valid, and the
       measurement record of the latch epoch must give ``TrackPll``. The
       channel latch is read from that record, given to the reference model,
       and its phase carried to the time tag must lie within 0.05 chip of the
       truth. No confirmed verification record may
       lie on the false peak or anywhere away from the truth, and the log
       says what became of the true peak, as in ``top_xcorr``.
     - both pass. The snapshot covers ms 4 to 51. The channel latches in
       ``TrackPll`` with a C/N0 of 0 (no estimate yet), so it is always
       measured. Its phase carried to the time tag is 0.0098 chip from the
       truth. In ``top_xcorr_tracked`` (23 records equal, 61 ms of signal)
       the measurement gives PRN 1 a power of 96,173, and both commands
       reject all four PRN 26 candidates (2,000 Hz cell 461, log power 2,808
       against a predicted leakage of 2,407 from channel 3, then 1,000 Hz
       cell 1,624 and -1,000 Hz cells 301 and 1,534), the last with
       ``exhausted`` set. PRN 26 is not detected (NumPy peak to mean 2.21
       within 1.5 cells of its truth against 3.98). In
       ``top_xcorr_tracked_swap`` (23 records equal, 61 ms) the latched phase
       is 0.0010 chip from the truth, PRN 26 measures 102,974, both commands
       reject all four PRN 1 candidates (among them -2,000 Hz cell 1,975, log
       power 2,669 against 2,407, and in the assisted command 3,000 Hz cell
       439), and PRN 1 is not detected (NumPy 1.46 against 3.98).
   * - ``top_xcorr_clear``
     - A weak satellite that is not a leakage lobe: PRN 1 as in ``top_xcorr``
       and PRN 26 received directly at 40 dB-Hz, 10 dB below it, 3,000 Hz
       away and at 150.3 chips, where PRN 1's leakage within two cells is
       about -25 dB (the median cell of that bin is -26 dB, the largest lobe
       -20 dB). The cold and the assisted command of ``top_xcorr`` with both
       PRNs and the recommended leak margin. PRN 1 qualifies as a source
       and its leakage pass runs, and PRN 26 must be confirmed at its truth
       in both commands, every record equal to the reference model. The
       NumPy search must put PRN 26's best peak at its truth.
     - passes with the region filled by backdoor (40 records equal, 69 s of
       processor time). PRN 26's candidate at 3,000 Hz, cell 301 has a log
       power of 3,179 against a predicted leakage of 1,797 from PRN 1
       (16.2 dB apart against the 9 dB margin), passes the check and is
       confirmed at its truth in both commands. The NumPy search puts its
       best peak there (peak to mean 23.87 against 3.98).
   * - ``top_xcorr_reassign``
     - Review case C1: ``top_xcorr_tracked`` with channel 3 reassigned to
       PRN 12 after the capture and before the command, checked in the
       channel's active bank. The assisted command must still measure and
       test PRN 1 from the latch, every record equal to the reference model
       with the latched entry. The reference model then runs the same
       command with PRN 12 in the latch in place of PRN 1, as a check of the
       channel's current PRN would, and must report a false peak there.
     - passes (10 records equal, 56 ms of signal). Channel 3's active
       bank holds PRN 12 before the command starts. The check measures PRN 1
       from the latch (power 96,173, assignment 1 in word 6 of each check
       record) and rejects all four PRN 26 candidates, as in
       ``top_xcorr_tracked``. With PRN 12 in the latch the reference model
       measures noise, no source qualifies, and PRN 26 is confirmed at
       2,000 Hz, cell 461, the case that the latch prevents.
   * - ``top_xcorr_bits``
     - Review case C2: ``top_xcorr_tracked`` with data bits on both
       satellites, PRN 1's edges 5 ms after PRN 26's, and one assisted
       command of one 40 ms block (threshold factor 9.21 for N = 1) with host
       bits for PRN 26 only, verified on 20 ms. Before the capture the test
       sets PRN 1's two bits after the span start so that its bits cancel
       over the block without PRN 26's wipe-off. The reference model's
       measurement of channel 3 without the wipe-off must fall short of
       ``check_margin`` over PRN 26's strongest candidate and with it must
       reach it, and no leakage lobe of PRN 1 may be reported.
     - passes (8 records equal, 72 ms of signal). The snapshot covers ms 4
       to 67 and the channel latches in ``TrackPll`` with a C/N0 of 0. The
       model measures PRN 1 at 715 without PRN 26's wipe-off and 32,179 with
       it, against PRN 26's strongest candidate at 779 and a
       ``check_margin`` of 510 log units, so only the measurement with the
       wipe-off qualifies. The check rejects PRN 26's candidates at 2,000 Hz
       cell 461 and 0 Hz cell 327, the last with ``exhausted`` set. PRN 26 is
       not detected (NumPy peak to mean 3.75 within 1.5 cells of its truth
       against 9.21).
   * - ``top_ring_latch``
     - The ring case of the second design reading: ``top_xcorr_tracked``
       with the strong satellite at 3,080 Hz and the weak one at 7,080 Hz, a
       48 ms ring started at the beginning of the run and frozen once the
       ring holds a whole region and the channel tracks in PLL, so
       the channels are latched at the freeze and carried back about 48 ms to
       the time tag. Assisted command only (bins 2,080 to 7,080 Hz).
     - passes (10 records equal, 55 ms of signal). The ring starts at ms 1
       and is frozen at ms 50, 2 ms after it first holds a whole region, so
       its time tag is ms 3. The latched phase carried back to it is
       0.0015 chip from the truth, and all four PRN 26 candidates are
       rejected against channel 3 (power 100,305).
   * - ``top_xcorr_source_bits``
     - Review case F4: the cross-correlation case with PRN 1 at 55 dB-Hz and
       both satellites carrying the same alternating data bits, their edges
       8 ms into every 20 ms block, so that PRN 1's own sums keep a fifth of
       their amplitude while its leakage through PRN 26's wipe-off stays
       whole. One assisted command of both PRNs (K = 20 ms, N = 2, eight
       125 Hz bins with one on 0 Hz, 64-cell windows on PRN 1's peak and on
       the false peak, verified on 20 ms) with host bits for PRN 26 only, so
       PRN 1 is a candidate source with another wipe-off set and is measured
       on sub-bins with PRN 26's bits. Every record is compared with the
       reference model, a check record must reject PRN 26 on the false
       peak, and no confirmed record may lie on it. The reference model run
       with PRN 1's own search power as its source power must let the false
       peak pass the check.
     - passes (20 records equal, 22 s of processor time). PRN 1 is measured
       at 277,891 on four sub-bins against its own search power of 18,091,
       and both PRN 26 candidates (0 Hz cells 220 and 247) are rejected, the
       last with ``exhausted`` set. With the own search power the model
       passes the candidate at 0 Hz cell 220 and confirms it there, which is
       also what the block did before it measured candidate sources.
   * - ``top_xcorr_offbin``
     - Review case P3: the cross-correlation case with the same data bits on
       both satellites, both PRNs searched with host bits in one 100 ms block
       (threshold factor 9.21 for N = 1, verified on 20 ms) on four 25 Hz
       bins. PRN 26 has a bin on PRN 1's Doppler, and PRN 1's nearest bin is
       8 Hz away from it (``+offbin_hz`` sets the offset), so PRN 1 is a
       candidate source found off its bin centre. Every record is compared
       with the reference model, a check record must reject PRN 26 on the
       false peak, and no confirmed record may lie on it. The reference
       model run with PRN 1 measured at its bin centre alone must let the
       false peak pass the check.
     - passes (13 records equal, 51 s of processor time). PRN 1 is found at
       8 Hz (17,386), measured at 316,232 on four sub-bins (17,436 at the bin
       centre alone), and all three PRN 26 candidates (0 Hz cells 220, 242
       and 189) are rejected. Measured at the bin centre alone, the model
       confirms PRN 26 at 0 Hz, cell 220, which is also what the block did
       before it measured candidate sources.
   * - ``top_latch_queue``
     - Review case F5: channel 3 on PRN 1 from the truth and the other 23
       channels on PRN 26, all with zero loop gains, so every epoch gives 24
       records and channel 3's code phase grows by exactly 1/16 chip per
       sample. A 16 ms snapshot of the cross-correlation pair. In the
       snapshot's last millisecond the memory model stops answering and the
       host requests an epoch, whose records then wait in the measurement
       ring's FIFO. The channel latch epoch must come within 128 clocks of
       the region being seen valid (EPOCH_NUMBER polled), the ring must drop
       that epoch (EPOCHS_DROPPED plus one, channel 3's records of the epochs
       before and after it two apart), and channel 3 must keep its words and
       carry its phase exactly between those two epochs. Its entry is then
       taken from the earlier record, which gives the same carried phase as
       the latch, and an assisted command of PRN 26 must measure channel 3,
       every record equal to the reference model.
     - passes (6 records equal, 56 s of processor time). The latch epoch
       is seen 12 clocks after the region, EPOCHS_DROPPED goes to 1 and
       the records around it are epochs 0 and 2.
   * - ``top_detection``
     - SMOKE RUN in ``make test`` of two trials of the detection test (see
       Long tests), every record compared with the reference model
     - passes with the pass floor: 4 records equal to the reference model,
       the second trial detected by the block and the model alike
   * - ``top_search_abort``
     - A 16 ms capture of the cross-correlation pair and a cold search of
       both PRNs with five 1 kHz fine steps from -2 to +2 kHz and a low
       threshold, aborted during a
       leakage pass of the check phase (1,500 clocks after the last search
       record reaches the ring), then a capture-out aborted in mid-stream
       with a slow memory, then the search aborted in the search phase and
       in the verification phase. The aborts with buffer reads come last
       because their failure stops the run. Each release is timed
       against 8,192 clocks, the records before the aborted record must be
       the reference model's prediction, and the next predicted record must
       belong to the phase aimed at. Before the abort in the search phase
       the host commits the search bank again while the command runs and
       writes a data-bit shadow word behind the copy, whose response must
       come within 268 clocks of the ``COMMIT`` response (the 200-clock copy,
       40 clocks behind the scheduler's table reads, 20 behind an earlier
       bank access and the handshakes). The whole command then runs once more.
     - passes (search 1,050, check 786, verification 1,008 and capture-out
       96 clocks from the abort to the release, and the held shadow write
       answered 36 clocks after the ``COMMIT``)
   * - ``top_abort_latch``
     - ``top_search_abort``'s command run whole, then run again while the
       other three regions are made valid by backdoor over and over from two
       search records before the end of the search phase, each again as soon
       as its channel latch is stored, so that a latch is always pending or
       running and the check phase waits on its latch read. No capture can
       make a region valid that often, so this holds the read longer than
       the 520-clock bound of captures. The last search record stays in the
       output stage until a check record follows it, so the test waits twice
       the whole run's time from the record before it plus 2,000 clocks,
       sees it still held, and aborts. The region must be released within
       8,192 clocks and the records before the aborted record must be the
       prediction up to the check phase. The latches then stop, and the whole
       command runs again with every record equal to the reference model.
     - passes (34 records equal, 19 s of processor time). The last search
       record is written 312 clocks after the one before it in the whole run
       and is still held 2,637 clocks after it in the held run, after 199
       latches. The region is released 6 clocks after the abort.
   * - ``top_verify_handoff``
     - PRN 14 at 44 dB-Hz and 1,510 Hz, 240 Hz from the nearest bin of a cold
       search with 500 Hz bins (K = 1 ms, N = 8), verified with 13 steps of
       50 Hz (Kv = 4 ms, Nv = 2) and handed off to channel 5. Records against
       the reference model, the active bank against the model's refined
       handoff, the handed-off Doppler within 25 Hz and the code phase within
       0.1 chip of the truth, and PLL lock within 40 ms, still held 8 ms
       after it is first seen. The test ends there.
     - passes (10 records equal. The best search bin is 240 Hz from the
       truth, the verification refines it to 1,500 Hz, 10 Hz from the truth,
       the active bank equals the model's handoff, the code phase is
       0.075 chip from the truth, and the channel is in PLL lock after
       16 ms and still 8 ms later. 47 ms of block time, 450 s of processor
       time in the combined build, against 776 s with the fixed 40 ms)
   * - ``top_handoff_cold``
     - Design review case R5 at its smallest: PRN 14 at 1,500 Hz and PRN 22
       at -1,000 Hz, both 44 dB-Hz, each midway between two bins of a cold
       search with 500 Hz bins (K = 1 ms, N = 8), searched in one command with
       an absent PRN 30, verified with 13 steps of 50 Hz (Kv = 4 ms, Nv = 2)
       and handed off to channels 5 and 6. Each best search bin must be
       250 Hz from the truth. Records against the reference model, each
       active bank against the model's refined handoff, the handed-off
       Doppler within 25 Hz and the code phase within 0.1 chip of the truth,
       and both channels in PLL lock within 40 ms and still 8 ms later. The
       test then carries each handoff 2 s further with the model's handoff
       rule (bit-exact with the block at the real start), as a handoff made
       seconds after the capture would be, and requires the code phase
       there within the same 0.1 chip, the scheduler document's aim for a
       handoff. The document's calculation (``make handoff-accuracy``) puts
       95 % of handoffs only within 0.109 to 0.125 chip of the received code
       at the span, growing by 0.016 chip per second with a 25 Hz Doppler
       error, so the test checks two handoffs and not that figure. For
       comparison it prints the same handoff from the search bin alone. The
       2 s are not simulated, and no 32-PRN search is run.
     - passes (30 records equal, 270 s of processor time). Both best search
       bins are 250 Hz from the truth (1,250 and -1,250 Hz). The
       verification refines PRN 14 to 1,500 Hz and PRN 22 to -985 Hz, the
       active banks equal the model's handoffs, and the code phases at the
       start sample are 0.075 and -0.051 chip from the truth. Carried 2 s
       further, the refined handoffs are 0.075 and -0.033 chip from the
       truth, against -0.253 and -0.380 chip from the search bins alone.
       Both channels are in PLL lock after 24 and 22 ms and still 8 ms
       later.
   * - ``top_verify_bits``
     - PRN 9 at 1,372 Hz, PRN 17 at -2,097 Hz and PRN 23 at 3,040 Hz, each
       at 50 dB-Hz with alternating data bits whose edges fall 5 ms after
       the start of a 24 ms region filled by backdoor. Two assisted commands
       search the first 3 ms (K = 3 ms, N = 1, four bins 250 Hz apart around
       each assistance centre) and verify from 3 ms on. The first verifies
       PRNs 9 and 17 with Kv = 4 ms, Nv = 1 and nine steps of 50 Hz, so that
       each edge lies in the middle half of the block, and hands off to
       channel 5. PRN 9 has a data-bit entry of two bits over the span and
       PRN 17 none. Every record is compared with the reference model, PRN 9
       must be confirmed with its refined Doppler within 25 Hz of the truth,
       and the active bank must equal the model's handoff. PRN 17's refined
       Doppler error is printed but not checked, because no accuracy is
       stated for a block that a bit edge splits. The model alone must then
       refine PRN 9 without its entry more than 25 Hz from the truth (or not
       confirm it), so that the checks depend on the wipe-off. The second
       command commits 25 Hz steps and verifies PRNs 9 and 23 with
       Kv = 21 ms over 3 to 24 ms. PRN 23 passes the check but its entry of
       one bit ends inside the span, so it must get status 8, and PRN 9 must
       be confirmed, every record equal to the model.
     - passes (24 records equal, 8.4 s of processor time in the combined
       build). The edges fall at 55, 38 and 45 % of the first block. PRN 9
       is refined to 1,384 Hz (12 Hz from the truth, peak 22.6 dB over the
       floor) and handed off with that Doppler. Without its bits the model
       confirms it at 1,225 Hz, 147 Hz from the truth. PRN 17 is not
       confirmed (status 7, 19.7 dB) and refined to -1,922 Hz, 175 Hz from
       the truth. At Kv = 21 ms PRN 23 gets status 8 and PRN 9 is refined
       to 1,373 Hz.
   * - ``top_fft_busy``
     - SMOKE RUN in ``make test``: the benchmark command's shape with 2 PRNs
       at 45 dB-Hz, K = 4, N = 4 (threshold factor 3.98) and 8 ms of
       verification. ``+shape=`` selects a shape of ``make fft-busy``. The
       benchmark: 8 PRNs at 45 dB-Hz, 96 ms search and 32 ms verification
       span of a full-buffer snapshot, ±1.5 kHz in 125 Hz steps, ±32 chips,
       K = 4, N = 24, Kv = 4, Nv = 8, V = 2. The tracked shape adds 8
       satellites at 54 dB-Hz on other PRNs, each 1 kHz from the bin of one
       searched satellite (which is placed 10 Hz above its bin), tracked by
       channels 0 to 7 from the truth with a C/N0 average of 16 dumps. Once
       all 8 are in PLL tracking with a published C/N0 the region is filled
       and latched, the channels are disabled (the check
       uses only the latch), and the model must measure all 8 as sources.
       Its region is drawn from a second front-end model with the same
       satellites, so that the stream at the pins stays in step with the
       channels. The one-bin shapes search 8 PRNs, each in one bin of 250 Hz
       with all 2,048 cells, at K = 2 and N = 4 or N = 1 (threshold factors
       3.98 and 9.21), verified on the next 2N ms with Kv = 2, Nv = N. Every
       region is filled by backdoor. Two shares of PERF_SEARCH_ACTIVE are
       taken over the command, from the clear of the counters before it to
       the read after its last record. The input share counts the clocks in
       which the FFT takes an input sample, seen by the testbench at the
       in_valid_i and in_first_i ports of the FFT instance (a frame being the
       2,048 clocks from an in_first_i outside a frame). The PERF_FFT_BUSY
       share counts the clocks with a frame inside the FFT, which an input gap
       shorter than the FFT latency does not lower. The target of at least
       90% is judged on the input share, the stricter of the two, in every
       shape but the smoke run, and a miss fails the shape. The test also
       checks that every frame the FFT took had 2,048 samples and that
       in_valid_i was never high outside a frame. The counters are also read
       once the search phase's last record is in the ring, which gives the
       search phase alone, polled every 100 clocks and not held to the
       target. Every record is compared with the reference
       model and every searched satellite must be confirmed.
     - smoke run passes (52 records equal, 300 frames, input 95.57% and
       PERF_FFT_BUSY 98.59%). ``make fft-busy`` passes every shape, every
       record equal and every searched satellite confirmed. Input share first,
       PERF_FFT_BUSY share second: benchmark 98.94% and 99.92% (6,800
       frames, 13,926,400 and 14,064,288 of 14,075,874 clocks, 208 records,
       search phase 99.91% and 99.96%), tracked 96.85% and 99.60% (7,248
       frames, 14,843,904 and 15,265,232 of 15,326,122 clocks, 208 records,
       8 measurements and 40 leakage frames, the channels latched at ms 20
       with C/N0 from 46.7 to 53.3 dB-Hz), one-bin N = 4 96.64% and 99.61%
       (400 frames, 819,200 and 844,344 of 847,690 clocks, 24 records, search
       phase 93.45% and 99.59%), one-bin N = 1 92.16% and 98.64% (112
       frames, 229,376 and 245,514 of 248,888 clocks, 24 records, search
       phase 87.49% and 98.86%). On the RTL before passes without gaps, with
       PERF_FFT_BUSY only: benchmark 99.90%, tracked 99.59%, one-bin N = 4
       99.54% (search phase 99.46%), one-bin N = 1 97.82% (search phase
       95.45%). The benchmark and the tracked shape ran 7 and 9 minutes on the
       pipelined scheduler with other runs sharing the machine, and up to
       23 minutes on a more loaded machine.
   * - ``top_search_onebin``
     - ``top_fft_busy`` with ``+shape=onebin +prns=4 +n=1 +smoke``: an
       assisted search of PRNs 2, 5, 9 and 12 in one-bin passes of 2,048
       cells at K = 2, N = 1, region filled by backdoor, every record
       compared with the reference model. The busy figure is printed and
       not held to the target.
     - passes (12 records equal, 56 frames, input 87.10% and PERF_FFT_BUSY
       98.81%, search phase 78.11% and 98.40%, and PERF_FFT_BUSY 97.31% and
       92.48% before passes without gaps)
   * - ``top_search_passes``
     - Passes without gaps at N = 1 (design review P1). Four satellites at
       47 dB-Hz, PRNs 4 and 5 searched in six-bin passes of 256 cells and
       PRNs 7 and 11 in one-bin passes of 2,048 cells, so that a six-bin
       pass follows a six-bin pass, a one-bin pass follows a six-bin pass and
       a one-bin pass follows a one-bin pass. The first command runs at
       K = 1 ms under generation 50. Once its first record is in the ring,
       the host commits generation 51 with another threshold factor and fine
       step, checks that the command still runs, and queues a second
       command at K = 2 ms behind it. Every record of both commands is
       compared with the reference model, and each record's generation and
       power scale must be those of its own command.
     - passes (22 and 22 records equal, the commit performed after 5 of
       the first command's 22 records)
   * - ``top_search_centre``
     - Grid centre of an assisted one-bin search. PRN 7 at 1,500 Hz and
       about 53 dB-Hz, captured through the RTL into a snapshot of one
       segment. ``SEARCH_FINE`` keeps its reset value (one fine step of
       0 Hz), and the assistance entry gives 1,500 Hz with a half width of
       0 Hz and 40 cells around the satellite. The command searches 0 to
       4 ms at K = 2 ms, N = 2 and verifies on 4 to 8 ms at K = 4 ms, N = 1.
       The one search record must lie at 1,500 Hz, the grid rule's bin
       computed in the test, and detect the satellite at its cell, and every
       record is compared with the reference model.
     - passes (3 records equal, search peak 14,141 at cell 601 against a
       threshold of 540, truth 601.38, confirmed)
   * - ``top_search_cold_centre``
     - Grid centre of a cold search. PRNs 7 and 19 at +520 and -1,470 Hz,
       50 dB-Hz, ``COLD_RANGE`` 2,000 Hz with one fine step of 0 Hz, search
       0 to 4 ms at K = 2 ms, N = 2, verification on 4 to 8 ms at K = 4 ms,
       N = 1, region filled by backdoor. The record Dopplers of each PRN must
       be the four bins of the grid rule (-1,500, -500, 500 and 1,500 Hz),
       each bin's mirror about 0 Hz must be searched too, each satellite must
       be detected at its cell in its nearest bin, and every record is
       compared with the reference model.
     - passes (12 records equal, PRN 7 at 500 Hz peak 6,148 at cell 601,
       PRN 19 at -1,500 Hz peak 6,567 at cell 1,625, both confirmed)
   * - ``top_abort_queued``
     - Abort during the last pass of a command with the next one queued
       (design review P2). Two PRNs at K = 4, N = 4, each verified with
       Kv = 4, Nv = 8, in two regions filled with the same capture. The
       command runs once alone to time it from its push to its last record.
       It is then pushed with a second command on the other region queued
       behind it, and ABORT is written 5,000 clocks before the first would
       end, which must still be running. The release of its region is timed
       against 8,192 clocks, its records before the aborted record must be
       the model's prediction, and every record of the queued command must
       equal the model's.
     - passes (the abort after 50 of 52 records, 51 written before the
       aborted record, region released 12 clocks after the write, 52
       records of the queued command equal)

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Finding
     - Test
     - Status
   * - 1
     - Reassignment of a tracking channel with NCO words and loop state
       against the reference model
     - ``top_reassign``
   * - 2
     - Cross-correlation case as cold and assisted commands
     - ``top_xcorr`` and ``top_xcorr_swap`` (strong PRN in the command),
       ``top_xcorr_tracked`` and ``top_xcorr_tracked_swap`` (strong PRN
       tracked), each cold and assisted, all passing with the default
       margin. ``top_xcorr_clear`` (a weak satellite that is not a leakage
       lobe is still confirmed) passes.
   * - 3
     - Command without a verification span gives status 3 and owns nothing
     - ``top_host`` (status record), ``top_acq`` (status record and the
       searched region still Valid with no owner)
   * - 4
     - Random commits across 1 ms, N ms and weak-signal channels
     - ``top_commits`` (1,000 commits, dump lengths 1 to 20 ms). Channels in
       weak-signal mode are not among the committed channels.
   * - 5
     - Commit to all channels during a handing-off command
     - ``top_handoff`` (commit to a pool channel refused, a channel outside
       the pool committed, handoff stamped with the newest generation)
   * - 6
     - Commit swept over a 12-clock window around an epoch with a latch
     - ``top_commits`` (20-clock sweep of the due clock around the epoch
       slot, once per millisecond), ``top_commit_window`` (due clock swept
       from 17 clocks before to 14 clocks after the take point of every slot
       of both lanes, with a measurement latch on every epoch, and two
       commits performed in the take point of slot 0 and of slot 11, the
       clock of those channels' code epoch and measurement latch)
   * - 7
     - All 24 channels closing dumps on one sample
     - ``top_epoch24``
   * - 8
     - Code jitter at 0 Hz, 1 kHz and high Doppler
     - ``top_code_jitter`` (0 Hz, 1 kHz and 4.3 kHz)
   * - R1
     - Host bandwidth commit after a handoff keeps the handed-off satellite
     - ``top_handoff`` (assignment count unchanged, no stale dump)
   * - R2
     - Coherent-length commit on a channel without bit sync, commit on a
       stopped channel
     - unit test ``corr_lane``. A top-level case waits for bit sync.
   * - R3
     - Search commit in the middle of a multi-PRN command
     - unit test ``search_scheduler``. Planned at the top level: commit a new
       search bank while a command of several PRNs runs and check that every
       record of the command carries the old generation.
   * - R4
     - Recapture of a command's verification region during its search
       phase
     - unit test ``search_scheduler``, ``top_acq`` (capture on an owned
       region refused). Planned at the top level: a capture command on the
       verification region while the search phase runs.
   * - R5
     - Handoff after a long cold search with 500 Hz bins
     - ``top_handoff_cold`` (two satellites midway between 500 Hz bins,
       handoff within 25 Hz and 0.1 chip, also when carried 2 s further by
       the model's rule, PLL lock, passes). ``top_verify_handoff`` (one
       satellite 240 Hz from a bin, passes). No 32-PRN search is run.
   * - R6
     - Cross-correlation check on a ring region frozen long after its start
     - ``top_ring_latch`` (a 48 ms ring frozen once the channel tracks in
       PLL). A ring frozen at ms 10,000 is not run.
   * - F2
     - Three measured and qualifying channels of one candidate, so that a
       measurement follows a first one after the candidate's code frame
     - unit test ``search_scheduler`` (op stream against the reference, and
       every leakage frame must read a code bank holding its candidate's
       code)
   * - F4
     - Strong untracked PRN without host bits, its bits changing inside the
       blocks, as a source of a weak PRN searched with host bits
     - ``top_xcorr_source_bits`` (passes)
   * - F5
     - Latch request while an earlier epoch's records are still queued, and
       an abort while the check waits on a latch read
     - ``top_latch_queue`` (passes), ``top_abort_latch`` (passes)
   * - P3
     - Strong untracked PRN found 8 Hz from its bin centre in 25 Hz bins at
       K = 100 ms as a source of PRN 26 with host bits
     - ``top_xcorr_offbin`` (passes)
   * - P4
     - Search pass of many coarse shifts over a long dwell
     - ``top_search_coarse`` (passes). Two sources 9 kHz apart measured in
       one read are not run at the top level.
   * - C1
     - Strong channel reassigned between the capture and the check
     - ``top_xcorr_reassign`` (passes)
   * - C2
     - High-sensitivity command with host bits for the weak PRN only beside
       a tracked strong PRN whose bit edges fall 5 ms later
     - ``top_xcorr_bits`` (passes)
   * - C4
     - Commit replaced inside its setup window, each generation applied at
       the epoch its due clock gives or never seen
     - ``top_commit_window`` (six replacing cases, two with the replacing
       ``COMMIT`` in a take point), ``top_commits``
       (replacements at random)
   * - C5
     - Due commits on all 24 channels with their epochs on one DFE sample,
       repeated, every channel's first dump under the new generation
     - ``top_commit_window`` (four cases of 24 due commits, and the 24
       channels of every sweep case)

Tracking
--------

The tracking tests compare every dump record and every measurement record
that reaches host memory with a transaction-level model of the time base, the
two correlator lanes, the loop processor and the channel banks. The model is
written from *Correlator lane*, *Loop processor*, *Time base*, *Digital front
end*, *bul_host_if* and the register map, and it is bit-exact: a record must
equal the prediction in every bit but the sequence number, which must count
up from zero without a gap.

The model is fed from the pins. A monitor samples the front-end strobe and
sample in the middle of every clock, and it logs each register write with the
clock in which the slave performs it, which is the clock before BVALID rises.
That is the clock after both the address and the data handshakes
(*bul_host_if*, AXI4-Lite slave), and the monitor fails a write whose BVALID
comes at any other clock, except a shadow-bank or ``COMMIT`` write, which the
slave may hold while a bank copy runs. With these clocks the model applies
each write to the shadow, pending and active banks in the same order as the
block does. DFE sample n is strobed to the lanes in clock T, 11 clocks after
the front-end strobe of sample 2n + 1, and the take point of slot s is clock
T + 2 + s. Each pending bank carries the due clock of the write that last
replaced it, the clock of its ``COMMIT`` plus the setup window S, and a slot
takes it only at a take point at or after that clock (*Bulrush-GPS interface
specification*, Commits and generations). The model logs every bank it takes,
with its DFE sample, and every bank a later commit replaces, and the commit
tests check the records and their own prediction against this log. A dump
goes through the loop model as soon as it closes, and its NCO
update is stored in the slot at once. This is exact because every update is
applied 1,024 DFE samples later and the slot cannot close another dump in
between. The model takes no handoffs, because the clock of a handoff
handshake is not seen at the ports. The handoff tests check the handed-off
pending and active banks through the registers and the records against the
truth. The due clock of a handoff (16 clocks after its handshake) is not
checked at the top level.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Model
     - What it does
     - Used by
   * - ``bul_ref_track_monitor``
     - Logs front-end samples and register writes with their clock, and
       resets, in segments between resets
     - every tracking test
   * - ``bul_ref_track``
     - Register banks and commits, DFE samples through ``bul_ref_dfe``, time
       base and measurement epochs, the pass of every slot in the order of
       the lane document (update check, restart, soft replica, wipe-off,
       saturating accumulators, dump close on regular, bit-edge and
       weak-signal boundaries, measurement latch, take with the bit-edge rule
       of coherent-length commits), and the predicted dump, soft-bit and
       measurement records
     - every tracking test
   * - ``bul_ref_loop``
     - CORDIC, divider, carrier and code discriminators, loop filters with
       the weak-signal coefficients, NCO words, lock detectors, C/N0
       estimator with its logarithm, bit-edge histogram, soft bits, mode
       changes, stale-dump rule and the staged channel status of the loop
       processor, with the loop state kept per channel
     - every tracking test
   * - ``bul_ref_track_float``
     - Floating-point DFE and early and late correlators with the exact mean
       of the code over each sample as replica, run on the recorded
       front-end samples or on one satellite without noise
     - ``top_code_jitter``
   * - ``bul_ref_track_env``
     - Loop coefficients from the bandwidth table of the loop processor,
       start fields from the front-end truth, ring setup, record comparison,
       dump stream checks and truth errors
     - every tracking test

The truth of a measurement is taken at front-end sample ``sample_count - 4``,
the centre of the half-band filter. A locked prompt replica sits 1/16 chip
behind the received code, because the soft replica of a sample spans the 1/8
chip after the prompt phase. The carrier check uses the accumulated carrier
phase against the front-end carrier phase, with the constant offset of the
Costas loop removed.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it checks
     - Limits
   * - ``top_track``
     - One satellite (PRN 7, 1,520 Hz, 0.8 Hz/s, 48 dB-Hz) assigned by a
       commit 0.03 chip and 8 Hz off, with FLL 20 Hz, PLL 46 Hz and DLL 2 Hz
       from the bandwidth table (lock thresholds 8,000 for the FLL and 6,000
       for the PLL, lock count 1), and a second channel with no signal on the
       other lane (2 ms dumps, 1/4 chip spacing, very early and very late
       taps). The start sample is chosen where the signal carrier phase is
       within 0.01 cycle of a multiple of half a cycle, because a 40 ms run
       cannot wait for a PLL that starts on the Costas boundary. Every record
       bit-exact. The tracked channel must go from FLL to PLL mode and hold
       PLL lock at the end, and over the last 8 ms its code and carrier must
       follow the truth.
     - code error below 0.05 chip, mean Doppler error below 1.5 Hz and every
       carrier word within 12 Hz (the proportional term of a 46 Hz PLL moves
       the word by about 2 Hz rms), carrier phase within 0.1 cycle of its mean
   * - ``top_reassign``
     - A running channel moved to another satellite, then reloaded, then
       moved again while it waits for its start sample, next to an untouched
       channel. Every record bit-exact, so the NCO words and loop state of
       each new assignment match the model. The reassigned channel shows
       assignments 1, 2 and 4 (3 is replaced before it starts), each ending
       in a stale dump, epoch counts that add up within each assignment, and
       no dump after a stale one. The untouched channel keeps its assignment.
     - code error of each new assignment below 0.1 chip
   * - ``top_commits``
     - 1,000 commits under traffic on seven channels of both lanes: loop
       coefficients, spacing, dump length, early and late offsets, new
       satellites, reloads and disables. Once per millisecond a commit is aimed
       at the epoch of a channel whose code epochs fall on the millisecond
       start, which is also a measurement epoch, with its due clock swept from
       4 clocks before the strobe to 16 after it. Every record bit-exact,
       measurement epoch numbers without a gap, epoch counts without a gap in
       every dump stream of a committed channel, and the dumps of two untouched
       channels equal to a model run without any of the other channels' writes.
       Every dump, soft-bit and measurement record must carry the generation
       of the model's last take on its channel before its sample, and no
       replaced generation may appear.
     - both the last clock before and the first clock of the slot must be hit.
       An aimed commit due by the take point of the timing channel (slot 0)
       must be taken at that epoch, and one due later must not.
   * - ``top_commit_window``
     - All 24 channels run with open loops and one code phase, so every code
       epoch of every channel falls on a millisecond start, which is also a
       measurement epoch. Channels with an even number close 1 ms dumps and
       the others 2 ms dumps, and the cases fall 2 and 3 ms apart in turn, so
       that a take meets both a regular boundary and the middle of an
       interval. Each case changes spacing, early and late offsets, lock
       thresholds or lock count on all 24 channels and commits them: four
       cases of 24 due commits (due 300 and 60 clocks before the strobe, on
       the strobe, and in the last clock of slot 0), seven sweep cases (due 4
       clocks before to 16 clocks after the strobe, so that the due clock
       falls from 17 clocks before to 14 clocks after the take point of each
       slot), and four replacing cases. These commit all 24 channels and
       replace 8 or all 24 of them with a second commit, the two due clocks
       aimed at 88 before and 52 after the strobe, 160 and 20 before it, 88
       before and 8 after it, and 5 and 60 after it. The second commit lands
       later where its shadow writes take longer than the gap. Two more
       cases perform the ``COMMIT`` write itself in the take point of slot 0
       and of slot 11, the clock in which those channels run their code
       epoch and measurement latch. The test measures the write latency on
       ``IRQ_ENABLE`` first and fails the case if the write is performed in
       any other clock. The latch of that epoch must report the state before
       the commit, and the bank must apply one epoch later, since its due
       clock is S after the epoch. Two replacing cases commit all channels
       due 300 clocks before the strobe and replace 8 of them with a
       ``COMMIT`` performed in the take point of slot 0 and of slot 11. The
       due bank of the channels in that slot is replaced in the clock of its
       take and never appears, and in the slot 11 case the channels of
       earlier slots have taken it. The test applies the specification's rule to the
       clocks at which the commits were performed and gives each channel and
       generation its take epoch or marks it replaced.
     - the model's log must agree with the rule for every bank. For every
       channel, the first dump of a generation must follow the dump closed at
       its take epoch and the first measurement must be the next epoch's,
       and no replaced generation may appear. Both outcomes of the window and
       a replacement must occur. The four commits aimed at a take point must
       be performed in the aimed clock. Every record bit-exact.
   * - ``top_epoch24``
     - All 24 channels start on one sample with one code phase and rate, so
       they close dumps on one sample every millisecond. The code rate runs
       a quarter sample per millisecond fast, so the update sample walks over
       the millisecond start and the measurement epochs fall on the update
       sample and on the sample after it. Every record bit-exact, which puts
       each NCO update on its sample. No dump missing from any channel.
     - at least 14 samples with 24 dumps, 24 latches on and 24 after an
       update sample
   * - ``top_bitsync``
     - Four satellites with data bits that change at six of every eight bit
       edges, each on a channel with 1 ms dumps and bit sync after two sign
       changes in one bin (``bit_sync_min_count`` 2, ``bit_sync_threshold``
       255). The main channel (45 dB-Hz) must show bit sync with the bit edge
       that the front-end model's truth gives. A commit of 20 ms dumps inside
       a bit must wait for the next bit edge (no partial dump, the first dump
       of the new generation 20 ms long and ending on a bit edge), and a
       commit of new DLL coefficients inside a 20 ms bit must close a partial
       dump and split the bit into two partial soft-bit records of 20 ms in
       all. Every soft bit must carry the sign of the bit the front end sent,
       with one Costas sign for the channel. The three other channels (35,
       40 and 45 dB-Hz) must publish a C/N0 estimate. Every dump, soft-bit
       and measurement record bit-exact. Every channel pulls in with wide
       lock settings (PLL 6,000, FLL 8,000, lock count 4). As a host would,
       the test then commits each channel's own lock settings from the rule
       of the loop processor document (Choosing the thresholds), taken at the
       table row at or below the channel's C/N0 after the quantizer and the
       other satellites: the level channels together once all three show
       ``TrackPll``, the main channel with its 20 ms commit. The 35 dB-Hz
       channel (34.25 dB-Hz, row 34) gets an FLL threshold above 8,192,
       which the document allows only after the pull-in.
     - C/N0 within three standard deviations of the estimator's accuracy
       statement for the number of 1 ms dumps averaged, plus its 0.03 dB of
       rounding, around the configured level less the 0.55 dB of the 2-bit
       quantizer and the cross-correlation of the other satellites
   * - ``top_weak``
     - Three satellites at 40 dB-Hz with data bits, on channels with bit
       sync, ``weak_enable``, ``weak_enter_cn0`` 42 dB-Hz and weak loops of
       5 Hz (PLL) and 0.5 Hz (DLL). The satellites of two channels are
       switched off once both show PLL lock and bit sync (within 45 ms): the
       one with ``fallback_stop`` clear must fall back to FLL pull-in with bit
       sync kept, and the one with it set must stop, with its last dump stale
       and none after it, and both must set ``LOCK_LOST``. The third channel,
       with ``cn0_average`` 3, must enter weak-signal mode within 90 ms with
       the bit edge of the truth. Once its first 20 ms dump has arrived, its
       satellite drops to 25 dB-Hz, and for 45 ms every record must stay in weak-signal
       mode with PLL lock, every dump must last 20 ms and end on a bit edge,
       and every soft bit must carry the sent sign. Every record bit-exact.
     - all records in lock after the drop, at least two weak dumps and two
       soft bits
   * - ``top_code_jitter``
     - Four satellites at 0 Hz and 50 dB-Hz whose chip edges lie 1/64, 3/64,
       5/64 and 7/64 chip before a DFE sample, one at 1 kHz and one at
       4.3 kHz, all through the 2 MHz band-limiting filter of the front-end
       model. Three channels per 0 Hz satellite are held at code offsets of
       -1/16, 0 and +1/16 chip with the code loop open (1/8 chip spacing) and
       the carrier loop open, the replica carrier 1/32 cycle (the middle of a
       carrier table sector) from a quarter cycle, and the zero of their mean
       code discriminator (formed from the early and
       late sums of the dump records as the loop processor forms it) gives
       the resting point of a DLL at that delay. The floating-point
       correlator ``bul_ref_track_float`` finds the same zero from the
       reference DFE model's output (bit-exact with the lane's input), each
       dump taken over exactly its own samples, the first from the start
       sample with the folded partial period, and on each satellite alone
       without noise. The held replicas' measured code phase against the
       truth plus their offset is printed. The resting point
       with the noise removed is the RTL zero minus the float zero on the
       same samples plus the noise-free zero, and its spread over the four
       edge positions is checked. Three closed code loops (k1 56,000, k2
       61,200, noise bandwidth 3.6 Hz) on a 0 Hz, the 1 kHz and the 4.3 kHz
       satellite give the rms code error against the truth after 4 ms. The
       thermal figure is the expression for a non-coherent early-minus-late
       DLL, sqrt(B d / (2 C/N0) (1 + 2 / ((2 - d) T C/N0))) = 0.0015 chip.
     - spread of the resting point below half the thermal figure
       (0.00075 chip), rms errors below three times the thermal figure
       (0.0045 chip)
   * - ``top_jitter``
     - Carrier-phase and code jitter against the standard thermal-noise
       expressions. Each channel tracks its own satellite (1 ms dumps, PLL
       15 Hz with a 1 Hz FLL assistance, DLL 2 Hz, 1/2-chip spacing), started
       on the truth, and the satellites are spread in Doppler so that their
       codes slide over the sample grid, behind the 2 MHz filter of the
       front-end model. Weak-signal runs commit the weak-signal lock rule of
       the loop processor document once every channel shows ``TrackWeak``.
       After the settling time every
       measurement record is compared with the truth, the carrier phase
       folded to half a cycle, each channel about its own mean, and the
       rounding of the 1/1024 fields is removed. Each loop takes the
       coefficients that the loop processor document (Coefficient design)
       gives for its bandwidth and dump length: PLL 15 Hz and DLL 2 Hz on
       1 ms dumps, weak PLL 5 Hz and weak DLL 2 Hz on 20 ms dumps, the 1 ms
       PLL with the FLL assistance of 1,400 and the weak PLL without it,
       because weak-signal mode takes none. The test computes the noise
       bandwidth of the sampled loop from the committed words (state update
       with the words applied 1,024 DFE samples after the closing epoch) and
       requires each within 0.5% of its configured value. The effective
       C/N0 is measured by a floating-point correlation of the reference
       DFE model's output with the truth code, data and carrier over the
       measured samples, and must lie within 1 dB (2 dB in the smoke run) of
       the Gaussian model of the 2-bit quantizer and the other satellites,
       less the filter's loss of the wanted satellite's correlation.
       In ``make test`` it is a smoke run of 14 ms on three channels that
       checks the records and the arithmetic of the measurement but not the
       target. The long runs of ``make jitter`` run the DFE model without the
       tracking model and write the truth error of every measurement record
       and the float C/N0 of every channel, and ``jitter_stats.py`` pools
       them (see Long tests).
     - smoke run: both jitters below three times the thermal figure. Long
       run (``make jitter``): the 95% interval of each jitter's ratio to the
       thermal figure at the effective C/N0 lies within 0.8 to 1.2. An
       interval that reaches past either bound is reported as not decided
   * - ``top_cn0``
     - Two channels each at 30, 40 and 50 dB-Hz and two more satellites at
       45 dB-Hz, all with data bits, 1 ms dumps, PLL 15 Hz and DLL 2 Hz from
       the design rule, ``cn0_average`` 1. The channels are held in FLL
       pull-in (FLL threshold 0) until every one shows bit sync, so that
       every pair of the estimate is taken with bit sync. Until then the
       30 dB-Hz satellites are sent at 40 dB-Hz, because at 30 dB-Hz about
       one dump in six changes sign on noise and clears a histogram that
       needs two changes in one bin (``bit_sync_min_count`` 2,
       ``bit_sync_threshold`` 255), and each channel's first two bit edges
       fall 4 and 24 code periods after its start. Then the satellites drop
       to their levels and the channels enter ``TrackPll`` with an FLL
       threshold of 65,535 and a PLL threshold of 0, so that no loss of lock
       restarts the average. Each channel's first published estimate, from
       PLL records that all follow the drop, is compared with the C/N0
       measured by a floating-point correlation of the reference DFE model's
       output (bit-exact with the block's DFE) with the truth code, data and
       carrier over the code periods from the channel's first PLL record to
       the estimate, so the quantizer, the DFE and the other satellites are
       included. The lanes of the model are off, and records are not
       compared.
     - within 0.5 dB (the stated mean error of a first estimate) plus three
       times 1.4 times the first-estimate standard deviation of the accuracy
       table (1.23, 0.71 and 0.67 dB at 30, 40 and 50 dB-Hz), plus 0.03 dB of
       rounding
   * - ``top_weak_commits``
     - Five satellites at 40 dB-Hz with data bits. Four channels on both
       lanes enter weak-signal mode after bit sync (``weak_enter_cn0``
       45 dB-Hz, ``cn0_average`` 3) with the weak loops of the design rule
       (5 Hz and 2 Hz on 20 ms dumps). Then 20 commits at random times carry
       random weak PLL and DLL coefficients, tap offsets and lock thresholds
       to three of them, which splits their 20 ms dumps and bits, and
       halfway the fourth is reassigned to another satellite in the middle
       of a bit. Every dump, soft-bit and measurement record bit-exact with
       the reference model. For every channel the epoch counts add up
       within each assignment, close samples rise, and every measurement
       record inside a dump carries the dump's generation. The reassigned
       channel has one stale dump, and its new assignment starts in FLL
       pull-in on 1 ms dumps.
     - at least 10 partial dumps and 10 partial soft bits from the 20
       commits, at least one dump longer than 1 ms per committed channel
   * - ``top_lock_hold``
     - Two satellites each at 30 and 35 dB-Hz with data bits, 1 ms dumps,
       PLL 15 Hz and DLL 2 Hz from the design rule. The channels pull in with
       PLL 7,000, FLL 8,000 and lock count 4, and once all show ``TrackPll``
       the test commits the weak-signal rule of the loop processor document
       (Weak signals): ``lock_average`` 5, PLL threshold 7,400, lock count 16,
       FLL threshold 65,535. From 26 ms after the commit every measurement
       record must show ``TrackPll`` with PLL lock and ``LOCK_LOST`` must stay
       clear. ``make lock-hold`` holds for 2 s of signal and then switches off
       one satellite at each level and times the fall of ``LOCK_LOST`` in
       dumps, while the other two must keep lock. In ``make test`` it is a
       smoke run of 60 ms that checks the settings and the hold over that
       time but not the 2 s or the loss of a vanished signal. The reference
       model is off, and records are not compared.
     - no record without lock, loss within the 1,000 dumps that the
       document states
   * - ``top_track_reset``
     - Two channels track, the block is reset in mid-tracking while rings
       write, a write to ``DFE_CONTROL`` is presented in the first clock after
       the reset and a read of ``ID`` follows. The write must be performed at
       least two clocks after the release and take effect. After the channels
       are assigned again, every record is bit-exact with a model that
       restarted at the reset, and both channels follow their satellites.
       ``EPOCH_NUMBER`` must read 0 after the reset and 1 once a requested
       epoch has passed.
     - code error below 0.06 chip
   * - ``top_handoff``
     - One satellite (PRN 7, 1,537 Hz, 3 Hz/s, 48 dB-Hz) is captured in one
       segment and found by an assisted search with handoff (K = 6 ms, 15
       fine bins 50 Hz apart, pool of channels 5 and 6, both disabled with
       the ``top_track`` loop bank). The loop bank of channel 5 must still be
       inactive when a read issued right after its commit returns, and active
       three DFE samples after its due clock. A commit to pool channel 6 and to
       channel 10 while the command runs must be refused for channel 6 only
       (``COMMIT_REFUSED``, interrupt bit 12, shadow still dirty). Channel 5
       must get the detection: pending and active banks with the PRN,
       ``enable``, ``handoff`` and the newest committed generation, start
       fields equal to those that the search reference model hands off from
       its verification outcome on the same capture (refined Doppler, peak
       cell and code fraction, verification time tag), the loop words of its
       active bank kept, and the PRN and start fields in its shadow bank. The
       channel must start in FLL mode, reach PLL mode with PLL lock, and
       follow the truth. A commit of narrower loops (PLL 30 Hz, FLL 10 Hz)
       must then leave the assignment count, the lock and the start fields
       unchanged, with no stale dump and the new generation in later dumps.
     - best bin within 75 Hz (1.5 fine steps) and 1.5 cells of the truth,
       handoff code phase within 0.30 chip (half a cell plus 0.05 chip). Over
       the last 8 ms before and the 8 ms after the commit, every record in PLL
       lock, code error below 0.30 chip because the 2 Hz DLL removes little
       of the handoff error in the run, and carrier words within 12 Hz. The
       mean of the carrier words is within 1.5 Hz before the commit, as in
       ``top_track``, and within 2.4 Hz after it (see below)

Carrier Doppler limit after a bandwidth commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mean of 8 carrier words against the true Doppler is mostly the change of
the carrier phase error over the window divided by 8 ms, so its spread follows
the phase jitter of the loop and not the stress of the 3 Hz/s Doppler rate.
``loop_transient.py`` runs the loop of the loop processor in floating point
with the committed coefficients (second-order PLL with a first-order FLL
assistance, 46 Hz and 20 Hz before, 30 Hz and 10 Hz after), 1 ms dumps, the
1/8 ms apply delay, the Doppler rate and the noise of 48 dB-Hz less the
0.55 dB of the 2-bit quantizer, over 20,000 trials.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Window
     - Without noise
     - Standard deviation
     - 99.73% of the magnitude below
   * - 8 records before the commit (wide loops)
     - -0.001 Hz
     - 0.88 Hz
     - 2.7 Hz
   * - 8 records after the commit (narrowed loops)
     - -0.017 Hz
     - 0.81 Hz
     - 2.4 Hz

Without noise the mean moves by 0.02 Hz, so the commit causes no step: the
integrators are kept, and the proportional term changes only by the
difference of the gains times the phase error, which is near zero for this
Doppler rate. The narrowed loop starts from the phase error of the wider
loop, so its 8-record mean spreads almost as much as the wider loop's, and a
limit of 1.5 Hz would fail about 6% of runs on noise alone. The test
therefore checks the 99.73% point, 2.4 Hz, after the commit. Runs with
seed 1 gave +2.06 Hz (handoff from the best search bin) and +1.76 Hz (handoff
from the verification outcome), up to about 2.5 standard deviations of the
predicted spread.

Open points of the tracking tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The mode, lock flags and C/N0 of a measurement record are those staged by
  the channel's last dump whose apply sample lies before the record's sample
  (*Loop processor*, Channel status), so the model compares them exactly.
* The loop processor reads the active bank after the lane took a pending bank
  at the closing epoch, so a dump closed by a commit is processed with the new
  coefficients. This follows from the slot timing and agrees with the
  interface specification (the first dump processed after the epoch).
* The bit-edge histogram compares the prompt angle with the angle of the
  previous dump, and it counts only when ``prev_valid`` was set before the
  dump. The reference model therefore takes ``prev_angle`` and ``prev_valid``
  from before the loop filters' write-back, although the loop processor
  document lists the histogram after it.
* The ``pll_lock`` flag of a soft-bit record is taken after the lock detectors
  of the dump and before its mode change, because the soft-bit step comes
  before the mode change.
* In the lane, an applied update that sets bit sync on a slot without it sets
  realign, and in every other pass with a code epoch realign is cleared.
* A ``MEAS_REQUEST`` pulse is taken to be in the clock in which the write is
  performed, so its epoch is the first DFE sample strobed at least one clock
  later. The tests use the periodic source and do not depend on this.
* ``TB_CONTROL`` is taken to enable the periodic source from the clock after
  the write.
* ``dump_len`` values 6 and 7 are not defined and are not used.
* The model does not follow DFE configuration changes while samples run, so
  the tests write ``DFE_CONTROL`` before the first front-end sample.
* A record dropped by the loop processor's record FIFO leaves no sequence
  gap, so the tests count records against the model instead.

Results of the tracking tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each figure below was measured with ``dv/scripts/run_test.sh <test>`` (seed 1).
``top_track``, ``top_bitsync``, ``top_handoff``, ``top_weak``, ``top_jitter``,
``top_reassign`` and ``top_epoch24`` were run on the loop processor with the
C/N0 estimator, bit sync, soft bits and the staged channel status and on the
lane with the 6-bit replica weight, ``top_track``, ``top_bitsync``,
``top_jitter``, ``top_reassign`` and ``top_epoch24`` in the combined build
(``top_reassign`` and ``top_epoch24`` passed again with the figures below).
``top_code_jitter`` and ``top_jitter`` (combined build) were last run on the
lane with the 8-bit weight, ``top_jitter`` after the last merge of the host
and build changes.
``top_track_reset`` passed on this release's RTL with its EPOCH_NUMBER
checks. ``top_commits`` and
``top_commit_window`` were run in the combined build on the channel banks in
SRAM with the lanes' slot fields read back from the macros after each take,
the search tables in SRAM and the model's setup window at 512 clocks, and
passed before that on the banks in flops with the window at 0 (figures in
parentheses).

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Result
     - Status
   * - ``top_track``
     - 55 dumps and 76 measurements bit-exact. FLL to PLL 8 ms after the
       start, PLL lock 7 ms later. Last 8 ms: code error up to 0.026 chip,
       mean Doppler error -0.56 Hz, carrier words within 6.7 Hz, carrier
       phase within 0.006 cycle.
     - passes
   * - ``top_reassign``
     - 40 dumps and 43 measurements bit-exact. Assignments 1, 2 and 4 with six
       dumps each, the first two ending stale. Code errors 0.018 and -0.021
       chip on the new satellites.
     - passes
   * - ``top_commits``
     - 1,000 commits, 708 banks taken (779), 1,080 replaced (1,009), 147
       dumps and 180 measurements (146 and 178) bit-exact, 327 records each
       with the generation of the model's last take before it. Aimed
       commits due from 4 clocks before to 16 clocks after the epoch strobe,
       each clock at least once. The 10 due by the take point were taken at
       their epoch, and the 14 due later were not (all of them replaced before
       the next epoch). 96 dumps (95) of the committed channels without an
       epoch gap, and 51 dumps of the untouched channels equal the run without
       commits. 143 s of processor time on a loaded machine (144 s).
     - passes
   * - ``top_commit_window``
     - 25 commits in 19 cases, 1,044 dumps (846) and 1,272 measurements
       (1,032) bit-exact. The model's log agrees with the rule for all 536
       banks. 462 channel generations (398) first seen in the dump after their
       epoch and in the next epoch's measurement, 252 of them (264) taken at
       the epoch they were aimed at and 210 (134) one epoch later, and 74 (26)
       replaced and never seen. The review case C4 ran as aimed: due 88 clocks
       before the strobe, replaced on 8 channels by a commit due 52 after it,
       which applied one epoch later while the first never appeared there.
       The four commits aimed at a take point were performed in that clock:
       in the epoch and latch clock of slot 0 (due 514 clocks after the
       strobe) and of slot 11 (525), and the replacing commits in the take
       point of slot 0 and of slot 11. The second commit of the two cases
       that replace all 24 channels came due 117 and 207 clocks after the
       strobe, later than aimed, because the slave held its 24 shadow
       writes. 289 s of processor time on a loaded
       machine, 237 s at a lower load (248 s).
     - passes
   * - ``top_epoch24``
     - 384 dumps and 432 measurements bit-exact. 16 samples closed 24 dumps
       and none closed fewer. 96 latches on an update sample and 96 on the
       sample after it.
     - passes
   * - ``top_bitsync``
     - Combined build, with the weak-signal lock rule for the 35 dB-Hz
       channel: 320 dump and soft-bit records and 359 measurements bit-exact.
       Main channel bit sync with bit edge 4, as the truth gives. Soft bits:
       one whole bit of 20 ms and the split bit as 9 ms under generation 2
       and 11 ms under generation 3, all with the sent sign. The level
       channels enter PLL mode at 13 to 16 ms and keep PLL lock. C/N0 34.99,
       37.48 and 43.52 dB-Hz at 35, 40 and 45 dB-Hz against 34.94, 38.05 and
       44.08 dB-Hz from the float correlation of the DFE output over 76 to 79
       code periods, bounds ±3.11, ±2.84 and ±2.61 dB. 522 s of processor
       time.
     - passes
   * - ``top_cn0``
     - Combined build, lanes of the model off. Every channel has bit sync at
       28 ms with the bit edge of the truth, and all six publish their first
       estimate 32 pairs after entering ``TrackPll``: 28.48 and 28.84 dB-Hz
       against 27.69 and 30.35 dB-Hz from the float correlation (30 dB-Hz),
       37.51 and 37.84 against 38.10 and 38.62 (40 dB-Hz), 47.74 and 47.99
       against 48.08 and 48.67 (50 dB-Hz), each over 33 code periods, bounds
       ±5.70, ±3.51 and ±3.34 dB. 62 ms of signal, 318 s of processor time.
     - passes
   * - ``top_lock_hold``
     - Combined build, 60 ms smoke hold. Every channel in PLL mode at 26 ms,
       the weak-signal rule committed then, and no record without PLL lock
       and ``LOCK_LOST`` clear over the checked records. 86 ms of signal,
       446 s of processor time. ``make lock-hold`` has not been run.
     - passes (smoke)
   * - ``top_weak``
     - 264 dump and soft-bit records and 314 measurements bit-exact. The weak
       channel entered weak-signal mode with bit edge 4, as the truth gives,
       at a first estimate of 38.29 dB-Hz, and after the drop to 25 dB-Hz
       all 45 records stayed in weak-signal mode with PLL lock, with two
       20 ms dumps on bit edges and two soft bits of the sent sign. The
       fallback channel ended in FLL pull-in with bit sync kept, the stopping
       channel stopped with its last dump stale, and both set ``LOCK_LOST``.
       About 490 s of processor time in its own build.
     - passes
   * - ``top_code_jitter``
     - Combined build, held carriers in the middle of a table sector: 404
       dumps and 420 measurements bit-exact. Lane zero minus float zero on
       the same samples at edge positions 1/64, 3/64, 5/64 and 7/64 chip:
       -0.00002, +0.00002, -0.00003 and +0.00004 chip. Resting points with
       the noise removed: +0.00028, +0.00024, -0.00024 and -0.00026 chip, a
       spread of 0.00054 chip against the bound of 0.00075 chip. Closed
       loops: 0.0032 chip rms at 0 Hz, 0.0017 chip at 1 kHz and 0.0005 chip
       at 4.3 kHz over 20 epochs. 139 s of processor time.
     - passes
   * - ``top_jitter``
     - Smoke run in its own build (26 s) with the design-rule loops:
       15.000 Hz (PLL) and 2.000 Hz (DLL) from the committed words, every
       record bit-exact. ``make jitter`` with the 2 MHz front-end filter and
       960 ms of settling, one run a level: at 50 dB-Hz seed 3 (1,450 ms,
       11.7 channel-seconds), carrier 0.00311 cycle (ratio 0.830 to 0.976,
       95%, passes) and code 0.00252 chip (0.520 to 0.788, fails below); at
       25 dB-Hz with the weak-signal lock rule seed 4 (1,350 ms after the
       drop, 9.3 channel-seconds), carrier 0.02482 cycle (0.865 to 1.184,
       passes) and code 0.03911 chip (0.596 to 0.957, not decided). No
       channel lost lock after the settling time (see *Known issues*).
     - passes (smoke), ``make jitter`` fails
   * - ``top_handoff``
     - The reference model verifies the candidate at 1,525 Hz (one
       hypothesis, so the refined Doppler is the same), cell 623 and 1/16,
       verification time tag 7, and the pending bank holds exactly the
       handoff fields it gives (code phase 711.5304 chip, 0.199 chip from the
       truth). 37 dumps of the handed-off channel checked, search, bank,
       refusal and lock checks pass, PLL lock 17 ms after the start sample.
       Mean carrier Doppler error +0.08 Hz over the 8 ms before the commit
       and +1.79 Hz over the 8 ms after it. Combined build on the banks and
       search tables in SRAM, 176 s of processor time on a loaded machine.
     - passes
   * - ``top_track_reset``
     - Records before the reset match the model up to the reset, the write
       of the first clock is held and takes effect, and 12 dumps and 14
       measurements after the reset are bit-exact. Code errors 0.029 and
       -0.031 chip.
     - passes

The front-end model had no RF filter when ``top_code_jitter`` was first
written, so every code edge was sampled on a 1/16-chip grid, and even an exact
floating-point correlator rested where the sample grid put it
(``code_resting_points.py --bandwidth 0`` gives a spread of 0.089 chip over
one DFE sample). A replica matched to the 2 MHz filter rests at the same point
for every edge position (spread below 10^-5 chip), so the filtered stimulus
carries no code-phase-dependent bias of its own. The mean-over-sample replica
of the lane document gives 0.0006 chip noise-free in the test and 0.0007 chip
over 16 positions by ``code_resting_points.py`` (0.0032 and 0.013 chip with a
4 MHz and an 8 MHz filter).

The earlier difference of up to 0.0022 chip between the lane's zero and the
float zero on the same samples came from the test. Its held channels kept the
carrier loop closed on a replica phase that the start fields put on a quarter
cycle, which is a sector edge of the lane's 16-sector carrier table. The loop
noise then switched the carrier weight between two sectors about 37 degrees
apart inside a dump, so the lane's sums no longer shared the noise of the
float correlator of the raw DFE samples, and the difference of the two zeros
kept about a third of the resting-point noise. With the carrier held in the
middle of a sector the weight is a constant factor and the two zeros agree
within 0.00004 chip, as the correlator lane document states (Discriminator
zero against a float correlator). The four 0 Hz satellites also
cross-correlate coherently with one another, which moves each raw resting
point by up to 0.03 chip. The float correlator on the same samples sees the
same cross-correlation, so it cancels from the noise-removed figure.

Limits of the tracking runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole block simulates at about 4 s per millisecond of signal on a shared
machine, so most tracking tests cover 16 to 40 ms (``top_bitsync`` and
``top_weak``, which wait for C/N0 estimates, 92 and 112 ms). The loops are set
wide (FLL 20 Hz, PLL 25 to 46 Hz) and the channels start close to the truth, so
that FLL pull-in and PLL lock happen within that time. A 2 Hz DLL moves only part
of its initial 0.03 chip offset in the run. The closed code loops of
``top_code_jitter`` run for about 0.4 of their time constant, so the rms error
measured there is a short-window figure, not the steady-state jitter. The
resting-point check with the held channels does not depend on the loop time
constant. The jitter targets are measured by ``make jitter`` (see Long
tests).

Run length
~~~~~~~~~~

The top-level tests are the longest part of ``make test``, so each runs only
as long as its checks need. The table gives what sets the length of the
tracking and front-end tests, with the processor time of a run in the
combined build on the shared machine (single-core figures from a suite run
before the change, where one was made).

.. list-table::
   :header-rows: 1
   :widths: 18 12 50 20

   * - Test
     - Signal
     - What sets the length
     - Processor time
   * - ``top_weak``
     - 112 ms, was 135 ms
     - PLL mode and bit sync, then weak-signal mode at a C/N0 estimate with
       ``cn0_average`` 3 and the first 20 ms dump on a bit edge, which arrived
       67 ms after the start, then 45 ms at 25 dB-Hz for two 20 ms dumps and
       two soft bits. The other two satellites are switched off once their
       channels have PLL lock and bit sync (34 ms), inside this time. The
       hold is not shortened, because two 20 ms dumps need about 40 ms after
       the drop.
     - 948 s before, 479 s
   * - ``top_weak_commits``
     - 101 ms
     - Weak-signal mode on all four channels, reached 46 ms after the start
       with ``cn0_average`` 3 and the first bit edges of the satellites 4 to
       8 ms in, then the 20 commits spread over 30 ms (50 ms before) and
       25 ms for the 25 dumps that the new assignment must close.
     - 709 s before, 523 s
   * - ``top_bitsync``
     - 92 ms
     - The first C/N0 estimate of the three level channels (PLL mode at 13
       to 16 ms plus 64 dumps at ``cn0_average`` 0, about 80 ms) and the
       main channel's bits. Bit sync needs two bit edges (about 5 and 25 ms),
       the coherent-length commit waits for the next edge (45 ms), a whole
       20 ms bit follows, and the split bit's second part closes on the edge
       at 85 ms. Not shortened, because each of these steps is checked and
       a shorter C/N0 average would widen the estimate's bound.
     - 522 s
   * - ``top_cn0``
     - 62 ms
     - Bit sync on every channel (about 28 ms, the weak satellites at
       40 dB-Hz until then and the first two bit edges placed 4 and 24 code
       periods after each start), then 32 pairs of ``cn0_average`` 1 in
       ``TrackPll``. Shortened from a 140 ms run whose 30 dB-Hz channels
       never reached bit sync.
     - 318 s (850 s of wall time in a clean ``make test`` before)
   * - ``top_lock_hold``
     - 86 ms
     - PLL mode on every channel (26 ms), the 26 ms for the committed rule to
       raise PLL lock, then the checked hold. The smoke hold was shortened
       from 80 to 60 ms, which leaves 34 ms of checked records per channel.
     - 446 s (611 s of wall time in a clean ``make test`` before)
   * - ``top_track``
     - 40 ms
     - FLL to PLL mode 8 ms and PLL lock 15 ms after the start, then the
       PLL settles before the window of the last 8 ms. Not shortened. A
       30 ms run kept every record bit-exact but gave a mean Doppler error
       of -2.30 Hz over its last 8 ms against the limit of 1.5 Hz, because
       that window starts only 7 ms after PLL lock.
     - 762 s, 276 s for the 30 ms run, 185 s in its own build
   * - ``top_handoff``
     - search and 38 ms
     - PLL lock 18 ms after the start sample, the 8 ms window that ends 30 ms
       after it, and 8 ms after the bandwidth commit. Not shortened, because
       the lock leaves 4 ms of margin.
     - 698 s before, 275 s in its own build
   * - ``top_dfe_retune``
     - 28 ms, was 34 ms
     - PLL lock about 12 ms after the start, then four retunes 2 ms apart
       (seven before). The four keep both ends of the notch 0 rate (0 and
       5) and of the notch 1 bandwidth (5 and 10), notch 1 at 0.5 and 3.1 kHz
       from the carrier and at 1 MHz, and notch 0 from 0.5 kHz below to
       4 kHz above the jammer. No requirement gives a number of retunes.
     - 465 s before, 257 s
   * - ``top_dfe_exact``, ``top_dfe_exact3``, ``top_dfe_jammers``
     - 10, 10 and 22 ms
     - Five AGC histograms and a notch retune at 6 ms in ``top_dfe_exact``
       and ``top_dfe_exact3``, eleven notch reads and PLL lock at 14 ms in
       ``top_dfe_jammers``. Not changed.
     - 99, 104 and 236 s

Front end
---------

The front-end tests drive the blanker, the AGC and the two notch filters
through the pins and compare the block with ``bul_ref_dfe``, written from
*Digital front end (bul_dfe)*, the register map and the interface
specification. They reuse the tracking environment, so the DFE model runs
inside the tracking model on the front-end samples and register writes that
the monitor logs, and every dump and measurement record must be bit-exact.

Observation
~~~~~~~~~~~

The DFE output has no port of its own. It is observed, as in the tracking
tests, through the correlator dumps of the running channels, which sum every
DFE sample into five complex correlators each, and in ``top_dfe_pulses``
through the capture buffer, streamed out word by word. A wrong DFE sample
changes the sums of every channel that runs over it, so a bit-exact dump
stream stands for a bit-exact DFE stream over the channels' spans. The gain
code is observed on ``fe_gain_o`` in every clock, and each change must come in
the clock and with the value of the model (clock 7 of the completing sample
for an AGC step, the second clock after the ``DFE_CONTROL`` write for the
manual gain). The status registers are read while samples run. The unit
document gives the clock of each status update inside the DFE but not the
delay from ``status_o`` to the register read, so a read must equal a value
that the model held within the 30 clocks up to the clock in which the read is
taken as performed. *bul_host_if* performs a read in the third clock after
its address handshake, but the testbench takes the fourth, so it also accepts
a value that the model reached one clock after the read. The histograms are
also read between two reads of ``AGC_STATUS`` with the same window count and
compared with that window of the model.

Every test keeps the front-end strobe running to its end and reads the status
registers while samples flow, instead of stopping the stream to drain the
rings as the tracking tests do. Records that the model closed more than 1 ms
before its last sample must all have arrived.

Gain law of the front-end model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the gain law on, the analog input (noise, satellites, jammers and pulses)
is multiplied by

   10^((L + (g - g0) * 1 dB) / 20)

before the converter, where g is the code on ``fe_gain_o`` in the clock that
drives the sample, g0 = 32 is the reference code and L (``input_level_db``)
is the input level at the reference code. The converter thresholds stay fixed
at multiples of the noise sigma at L = 0 and g = g0: the 2-bit magnitude
threshold at 1 sigma and the 3-bit steps at 1, 2 and 3 sigma. A code one
higher therefore raises the input by 1 dB, and the code at which noise gives
a share s of largest codes is g0 + 20 log10(t / x) - L, where t is the largest
threshold and 2 Q(x) = s.

Pulses are bursts of a carrier (4.2 or 4.3 MHz) with a peak amplitude in noise
sigma at the reference gain, so a pulse of 25 sigma or more drives the
converter to its largest codes with the sign of the carrier, as a real pulse
saturates an ADC.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it checks
     - Limits
   * - ``top_dfe_exact``
     - Three satellites (46 to 50 dB-Hz) on both lanes, a 20 dB J/N jammer
       at +180 kHz and a 12 dB one at -600 kHz, 25-sigma pulses every half
       millisecond, 2-bit input behind the gain law at +3 dB. Blanker on
       (threshold 6 in 8, hold 16), AGC on (window 2,048, step 2), notch 0
       adapting from 160 kHz (b 6, R 4), notch 1 held at -600 kHz (b 7), and
       notch 0 retuned by a commit at 6 ms. 10 ms. Every dump and
       measurement record, every gain change, five histograms and every
       status read bit-exact.
     - both notches engaged, at least two banks applied, some samples
       blanked, the gain moved
   * - ``top_dfe_exact3``
     - The ``top_dfe_exact`` stimulus with 3-bit input, 24-sample pulses of
       40 sigma, the blanker at 14 in 16 and the AGC starting at manual gain
       12, below its settling point.
     - as ``top_dfe_exact``
   * - ``top_dfe_notch``
     - One satellite at 50 dB-Hz and a jammer 47,137 Hz above its carrier at
       20 dB J/N, 3-bit input with AGC. The channel runs 18 ms with both
       notches off, then notch 0 is switched on from 0 Hz (adapting, b 6,
       R 2) and the channel is restarted in the same commit and runs 22 ms.
       Every record bit-exact.
     - no record in PLL lock without the notch. With the notch,
       ``NOTCH0_FOUND`` within 1 kHz of the jammer (2.5% of the 40 kHz notch
       width at b 6), PLL lock within 16 ms of the restart and held to the
       end, code error below 0.1 chip, mean Doppler error below 1.5 Hz
   * - ``top_dfe_retune``
     - One satellite at 50 dB-Hz and a 15 dB J/N jammer 60 kHz above it,
       3-bit input with AGC. Notch 0 follows the jammer, notch 1 holds a
       frequency. After 18 ms the host retunes both notches four times, 2 ms
       apart, each time a new frequency (notch 0 up to 4 kHz from the jammer,
       notch 1 from -1.6 kHz to +1 MHz, twice within 3.1 kHz of the carrier),
       a new bandwidth (b 5 to 10) and for notch 0 a new rate (R 0 to 5), each
       by one commit. Every record bit-exact.
     - ``NOTCH_GENERATION`` equal to each commit, PLL lock held from the
       first locked record to the end, ``LOCK_LOST`` zero, and the change
       of carrier phase error between the epochs around a retune below
       3 sqrt(2) times the thermal PLL jitter of the configured loop
       (46 Hz, 1 ms, 50 dB-Hz: 0.0034 cycle, bound 0.0145 cycle)
   * - ``top_dfe_jammers``
     - One satellite at 50 dB-Hz, a fixed jammer 180 kHz below it and one
       90 kHz above it that sweeps ±4 kHz with a period of 8 ms (up to
       3.1 kHz per ms), both at 15 dB J/N, 3-bit input with AGC. Both notches
       adapt, each started 15 kHz below its jammer. 22 ms, every record
       bit-exact.
     - every 2 ms both ``NOTCHn_FOUND`` within 1 kHz of their jammer's
       frequency at the read, the channel in PLL lock from its first locked
       record to the end
   * - ``top_dfe_pulses``
     - The ``top_search`` scenario with 40-sample pulses of 40 sigma every
       4,105 samples at 4.2 MHz in place of its weak pulses, run twice after
       a reset, with the blanker off and on (threshold 14 in 16, hold 24). A
       snapshot of 8 ms, capture-out against the reference word for word,
       an assisted search of PRN 7 against the reference record for record,
       and every status read against the timed model.
     - ``BLANKED_COUNT`` zero with the blanker off. With it on, at least
       half the pulse samples blanked and at most 1.2 times the pulse samples
       times (width + hold) / width, so that noise alone hardly fires the
       blanker. In both runs the strongest bin detected, its cell within 1.5
       cells of the truth
   * - ``top_dfe_agc``
     - Noise alone behind the gain law, 2- and 3-bit input at +12, 0 and
       -12 dB, and 2-bit at -12 dB with ``gain_max`` 25, each after a reset,
       AGC window 1,024, step 4, target 0x5555, start at manual gain 32. Two
       cases hold the gain, raise the input by 6 dB and release the hold.
       Every gain change on ``fe_gain_o``, one histogram per millisecond and
       every status read bit-exact.
     - settled gain within 2 codes of the code the gain law gives for the
       target share (or at the limit), no change while held, and within 2
       codes of the old code minus 6 after the release

Open points of the front-end tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The direct DFE fields are written before the first sample in every test,
  except ``AGC_LIMITS`` in ``top_dfe_agc``, whose ``hold`` bit the model takes
  as seen by the gain update in clock 2 of the completing sample. A write
  landing within the few clocks of a gain update could be modelled a window
  early or late.
* The model takes the notch bank for DFE sample n + 1 from the commits
  performed before the strobe of front-end sample 2n + 3, which is clock 12
  of DFE sample n only with the regular strobe. The tests keep the strobe
  regular.
* The gain law, the pulse shapes and the jammer levels are those of the
  front-end model. No measured RF front end is modelled.

Results of the front-end tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each figure below was measured with ``make test-<test>`` (seed 1) in the
combined build.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Result
     - Status
   * - ``top_dfe_exact``
     - 22 dumps, 24 measurements, 65 status reads, 13 gain changes and 5
       histograms bit-exact with the AGC counting blanked samples and both
       notches steering on the cascade output. 82 AGC windows, gain down
       from 32 to 8, 52,947 samples blanked in 10 ms, notch 0 engaged for
       84,694 and notch 1 for 71,902 DFE samples, 2 banks applied. 99 s of
       processor time
     - passes
   * - ``top_dfe_exact3``
     - 22 dumps, 24 measurements, 65 status reads, 4 gain changes and 5
       histograms bit-exact with the AGC counting blanked samples and both
       notches steering on the cascade output. 284 samples blanked, 82 AGC
       windows, gain settled at 17, notch 0 engaged for 84,721 and notch 1
       for 84,357 of about 85,000 DFE samples, 2 banks applied. 104 s of
       processor time
     - passes
   * - ``top_dfe_notch``
     - 36 dumps, 36 measurements, 16 status reads and 7 gain changes
       bit-exact. Without the notch 0 of 15 records in PLL lock. With the
       notch, NOTCH0_FOUND 48,582.4 Hz for a jammer at 48,657.0 Hz, PLL lock
       12 ms after the restart and held, code error up to 0.031 chip, mean
       Doppler error -1.19 Hz over 8 locked records with notch 0 steering on
       the cascade output, 426 s of processor time (earlier runs gave -1.17
       and -1.86 Hz, see *Known issues*)
     - passes
   * - ``top_dfe_retune``
     - 26 dumps, 26 measurements, 19 status reads and 5 gain changes
       bit-exact, 5 banks applied, with both notches steering on the
       cascade output. PLL lock 12 ms after the start and held through four
       retunes. Largest change of carrier phase error across a retune
       0.0034 cycle, rms change between other epochs 0.0034 cycle, bound
       0.0145 cycle. (With seven retunes, before the notch change: 0.0073
       and 0.0027 cycle.)
     - passes
   * - ``top_dfe_jammers``
     - 20 dumps, 20 measurements, 37 status reads and 7 gain changes
       bit-exact with both notches steering on the cascade output. Notch 0
       within 157 Hz of the fixed jammer and notch 1 within 237 Hz of the
       moving jammer at all eleven reads (before the notches steered on the
       cascade output, notch 0 stayed 1.4 to 1.9 kHz from its jammer). PLL
       lock 14 ms after the start and held. 236 s of processor time
     - passes
   * - ``top_dfe_pulses``
     - Blanker off: 1,600 samples inside pulses, none blanked, capture-out
       of 1,024 words equal to the reference, best bin 1,625 Hz and cell 601
       (truth 601.38), detected. Blanker on: the reference blanked 2,250
       samples for the same 1,600 pulse samples, capture-out equal, best bin
       1,375 Hz and cell 1,454 (truth 1,453.82), detected. 28 search records
       and 30 status reads bit-exact, with the AGC counting blanked samples.
       261 s of processor time
     - passes
   * - ``top_dfe_agc``
     - Every gain change, 23 guarded histograms and 395 status reads
       bit-exact. Settled codes 20, 32 and 44 for 2-bit input at +12, 0 and
       -12 dB (ideal 20.3, 32.3, 44.3), 30, 42 and 54 for 3-bit (ideal 29.8,
       41.8, 53.8), 25 at the limit of 25. Held at 32 and 42 through a 6 dB
       step, then 26 and 36 after the release
     - passes

Long tests
----------

``make jitter`` runs ``dv/scripts/jitter_run.sh``, outside the per-landing CI.
It builds ``top_jitter`` alone, runs its smoke pass (``JITTER_SMOKE=0``
skips it when the build exists), and then runs the long runs of
``JITTER_RUNS`` in parallel, ``JITTER_JOBS`` at a time, each with ``nice -n
10`` in its own session (the kernel shares the processor among sessions) and
with its own seed for the front-end noise and the host's service times. An
entry of ``JITTER_RUNS`` is the level in dB-Hz, the number of satellites and
optionally the run length in milliseconds (``JITTER_MS`` otherwise). The seeds
count up from ``JITTER_FIRST_SEED`` (1 by default), the logs and error files
go to ``JITTER_OUT`` (``build/jitter`` by default), and ``JITTER_POOL`` names
the error files of earlier runs on other seeds, which are pooled with the new
ones. The long runs leave the tracking model off, so the records are not
compared with it there (the smoke pass compares them). Each run writes the
truth error of every measurement record and the float C/N0 of every channel,
and ``dv/scripts/jitter_stats.py`` pools the runs of each level and judges
them.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Level
     - Channels
     - Setting
   * - 50 dB-Hz
     - 24
     - 1 ms dumps, PLL 15 Hz (``pll_k1`` 18,652, ``pll_k2`` 6,131 with the
       FLL assistance ``fll_k1`` 1,400), DLL 2 Hz (22,250 and 60,392), 1/2-chip
       spacing, lock thresholds 6,000 (PLL) and 8,000 (FLL) with a lock count
       of 1.
   * - 25 dB-Hz
     - 24
     - Weak-signal mode with 20 ms dumps, weak PLL 5 Hz (5,507 and 462,
       without FLL assistance), weak DLL 2 Hz (20,181 and 49,682). The
       satellites start at 40 dB-Hz with data bits and the pull-in lock
       settings above, and the channels enter weak-signal mode at their
       first C/N0 estimate. Once every channel shows ``TrackWeak``, the test
       commits the weak-signal lock rule of the loop processor document
       (Weak signals) for 20 ms dumps: ``lock_average`` 2,
       ``pll_lock_threshold`` 7,400, ``lock_count`` 16 and
       ``fll_lock_threshold`` 65,535. After 100 ms every satellite drops to
       25 dB-Hz.

Both levels pass the signals through the 2 MHz band-limiting filter of the
front-end model. A real L1 front end has such a filter, and the correlator
lane's replica is designed for it (see the analysis of ``top_code_jitter``
above). Without it every code edge is sampled on a 1/16-chip grid, and even an
exact floating-point correlator rests where that grid puts it, by up to
0.089 chip at 1/8-chip spacing (``code_resting_points.py --bandwidth 0``), so
a channel whose code phase slides slowly over the grid carries a wander that
the stimulus makes and that no thermal expression contains. The figures keep
the standard thermal DLL expression for an unlimited bandwidth. With a
double-sided bandwidth B of 2 MHz the 1/2-chip spacing lies just below
1/(B Tc) = 0.51 chip, where the band-limited form of the expression takes
0.51 chip for the spacing and 1 for the squaring term's 2/(2 - d), and its
figure differs from the unlimited one by about 1% at both levels.

The weak-signal rule applies at 25 dB-Hz with 20 ms dumps, although the
document's first rule reaches down to that level, because a real channel
has more phase error than the white-noise model of the first rule's table
(the document puts it at 2 to 4 dB lower C/N0), and the weak rule's table
covers 18 to 25 dB-Hz on 20 ms dumps. The first rule at 25 dB-Hz would keep
``lock_average`` 0 and an FLL threshold of 5,638, which is 2.5 standard
deviations above the white-noise mean. The test does not commit the pull-in
values again on a loss of lock, because a channel that loses lock stays in
the figure anyway.

Every bandwidth is the noise bandwidth of the discrete loop, by the design
rule of the loop processor document, and the smoke pass checks it within
0.5% from the committed words. Each satellite's signal is noise to the other
channels, so the thermal figures use the effective C/N0: the mean over the
channels of the float correlation of the DFE output with each satellite's
truth code, data and carrier (at 50 dB-Hz from the start, at 25 dB-Hz from
the end of the settling time after the drop). For comparison the script prints the figure of a
Gaussian model of the 2-bit quantizer with the other satellites as white
noise, and that of a NumPy correlation of 400 ms of the same 2-bit front end
without the DFE. Both take the filter, which scales the correlation of the
wanted satellite with its unfiltered replica by 0.902 (0.90 dB) and changes
the other satellites' share of the noise by less than 0.02 dB.

The error samples are independent only over the loop's correlation time. The
script runs a floating-point model of the loop processor's filters (the
proportional, integral and FLL assistance terms of the committed
coefficients, each word applied 1/8 ms after its dump's closing epoch) on
white discriminator noise, and takes from it the autocorrelation of the
record errors. The samples of each channel are decimated to the lag past
which that autocorrelation stays within 1/e (29 ms for the PLL, 215 ms for
the DLL, 93 ms for the weak PLL and 222 ms for the weak DLL). Each channel's
errors are taken after a settling time of 960 ms, counted from its start on
the truth at 50 dB-Hz and from the drop at 25 dB-Hz, and about the mean of
those records. The error variance builds up from that origin over the loop's
time constant, and the
mean and the remaining correlation take a share of the sum of squares. The
same loop model, run from a zero state with the same record selection, gives
the expectation and the variance of each channel's sum of squares in units of
the stationary variance, and so both the estimate and its degrees of freedom
(those of a chi-square of the same spread). The 95% interval of the jitter is
that chi-square's. The rounding of the 1/1024 record fields is removed. On
error series that the loop model itself produces at the thermal level, the
script recovers the jitter of the discrete loop within its interval.

The settling time comes from the loops' own time constants and is the same
at both levels. A second-order loop with a damping of 0.707 takes an initial
error down as exp(-0.707 w0 t), with w0 = Bd / 0.53 from the design rule of
the loop processor document (Coefficient design). Its time constant is 52 ms
for the 15 Hz PLL on 1 ms dumps and 191 ms for the 5 Hz weak PLL on 20 ms
dumps, and the settling time is five time constants of the slower loop. A
Costas loop can start tracking with up to a quarter cycle of phase error,
which five time constants take below 0.002 cycle. The weak PLL takes over
before the drop with the error that the 1 ms PLL has left after about 70 ms,
and the drop is the later origin. The DLLs (time constants 377 and 416 ms)
start on the truth code phase and have no comparable error to settle.

A figure passes when its whole interval lies within 0.8 to 1.2 of the thermal
figure and fails when it lies wholly outside. A record out of its mode or
without PLL lock after the settling time fails the run, and its samples stay
in the figures. ``jitter_stats.py --locked-only`` leaves such channels out,
as a diagnostic that gives no verdict and that is biased low, because the
channels left out are those with the largest errors.

``top_search_wrap`` fills its 40 ms region by backdoor and took 3.6 s of
processor time in the combined build, against about 210 s when it captured
59 ms of block time through the RTL. The detection test (200 trials at the C/N0 where the NumPy
search reaches P_D 0.95, at least 0.90 detected) runs outside ``make test``
as ``make detection`` (see below).
``top_xcorr`` and its variants run 48 ms of capture
(64 ms in ``top_xcorr_bits``) and up to three commands. The untracked forms
fill their region by backdoor. The tracked forms capture through the RTL,
because the latch must come from a channel that tracks the same samples, and
they start the snapshot 1 ms after the channel, so that the pull-in overlaps
the capture. The channel latch comes at the end of the capture, so the
device must run for at least the region's 48 ms, and a backdoor fill would
save no simulated time. The table gives the simulated time and the processor
time of each tracked form in the combined build, one run each on the shared
machine. The load average was about 25 for the runs before the change and 33
for those after, and the processor time of ``top_xcorr_tracked`` per
simulated ms rose from 4.0 s to 5.6 s with it, so compare the simulated
times.

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Test
     - Signal before
     - Processor before
     - Signal after
     - Processor after
   * - ``top_xcorr_tracked``
     - 70 ms
     - 281 s
     - 61 ms
     - 344 s
   * - ``top_xcorr_tracked_swap``
     - not run
     - not run
     - 61 ms
     - 291 s
   * - ``top_xcorr_reassign``
     - not run
     - not run
     - 56 ms
     - 241 s
   * - ``top_xcorr_bits``
     - 81 ms
     - 351 s
     - 72 ms
     - 389 s
   * - ``top_ring_latch``
     - not run
     - not run
     - 55 ms
     - 304 s

Two runs are kept out of ``make test`` because they take too long:

* ``make fft-busy`` runs ``dv/scripts/fft_busy_run.sh``, which runs the four
  shapes of ``top_fft_busy`` in parallel, one simulation each with its log in
  ``build/test/top_fft_busy-<shape>``, and prints one line per shape with its
  input and PERF_FFT_BUSY figures and the pass or miss of the 90% target,
  which is judged on the input figure. The benchmark and the tracked
  shape each take about 20 minutes on a loaded machine, the one-bin shapes
  under a minute. ``make test`` runs the same test as a smoke run of two PRNs,
  which says so in its log and does not apply the 90% target.
* ``make detection`` runs ``dv/scripts/detection_run.sh``. It generates 100
  captures of PRN 9 at each C/N0 from 37 to 43 dB-Hz with the front-end and
  reference models (``top_detection`` with ``+gen_search``), runs the NumPy
  search on each, and counts a detection when the peak within 1.5 cells of
  the truth exceeds 1018/256 of the mean of all 2,048 cells of the pass,
  which is also the block's floor (``probe`` lines of ``float_search.py``).
  The count over the mean of the 64-cell code window alone is printed beside
  it (``window`` lines, from the grid's ``window_start`` and ``cells``). The
  script
  interpolates the C/N0 where the float P_D reaches 0.95, runs 200 trials
  there through the block, 8 trials per simulation and each simulation on its
  own seed, in parallel (``DETECTION_JOBS``, 2 by default), and requires at
  least 0.90 detected and every record equal to the reference model. Each
  trial also writes its capture (``+write_captures``), and the float search
  of those 200 captures is printed as a paired figure. The DETECTION line of
  a trial gives the listed peak within 1.5 cells of the truth, the floor and
  the threshold of its record. The non-central chi-square prediction of
  ``detection_stats.py`` is printed beside the float and RTL figures. It
  assumes 1.5 dB of quantizer, filter and straddle loss and is optimistic
  against the float sweep. The search is a one-bin assisted search with a
  64-cell window, K = 1 ms and N = 4. ``DETECTION_CN0`` skips the sweep and
  runs the trials at a C/N0 from an earlier sweep. The trials capture through
  the block's DFE and resampler, about 50 s of processor time each, so 200
  trials take about 45 minutes with ``DETECTION_JOBS=4`` on four free cores.
  ``DETECTION_BACKDOOR=1`` fills each trial's region by backdoor instead,
  about 2 s of processor time per trial, which leaves the capture path out of
  the figure. ``DETECTION_OUT`` names the output folder (``build/detection``
  by default). The run fails at once when NumPy or SciPy is missing.

  The float sweep of 100 captures per level reaches P_D 0.95 at 40.3 dB-Hz
  (0.93 at 40 and 1.00 at 41 dB-Hz). ``DETECTION_CN0=40.3
  DETECTION_BACKDOOR=1 DETECTION_JOBS=4 make detection`` then detected 190 of
  200 trials on the whole-pass floor, every record equal to the reference
  model, and the float search of the same 200 captures detected 190, with the
  block's decision in all 200. Before the floor change the block took the
  floor over the 64-cell window, which held the peak's own lobe (14 to 17%
  above the 2,048-cell mean), and the same run gave 175 of 200. On that
  design 24 trials at 40.75 dB-Hz captured through the DFE and the resampler
  matched the backdoor trials of the same seeds.
  ``make test`` runs ``top_detection`` as a smoke run of two trials, which says
  so in its log.

Coverage
--------

Every build of ``make test`` counts the RTL's lines and branches
(``--coverage-line``) and the cover points of the testbench
(``--coverage-user``), and every run writes its own
``build/test/<name>/coverage.dat``. ``make coverage`` then merges the files of
the tests that passed in the last ``make test`` with ``verilator_coverage``,
writes annotated sources to ``build/coverage/annotated`` and prints, per unit,
the share of lines and branches hit. ``build/coverage/report.txt`` lists
every line and branch that no test reached. Only files under ``rtl/`` are
counted. The testbenches are left out by ``dv/coverage/coverage.vlt``, and
``COVERAGE=0`` builds a test without counters.

Verilator marks the arms of an outer ``if`` or ``case`` as line points and
the arms of nested ``if`` statements and of ``?:`` as branch points. The
report counts every arm of either kind as a branch, and a line as hit when a
point that holds it was hit. Points are merged over instances, so a line of
``bul_corr_lane`` is hit when either lane ran it. A generate branch that no
build elaborates has no points and is not in the figures.

An exclusion is a row of ``dv/coverage/exclusions.txt`` with the file, a text
on the excluded line and the reason. Code that is reachable and specified
gets a test instead. A row that matches no point fails ``make coverage``.

Cover points
~~~~~~~~~~~~

The cover points are in ``dv/coverage/bul_cover_points.sv``, a monitor
bound into ``bul_baseband`` that sees the register slave and the signals
between the units, never a unit's internals. The names are listed in
``dv/coverage/cover_points.txt``. ``make coverage`` prints each one's count
and fails when a listed point was never hit, unless
``dv/coverage/known_misses.txt`` lists it with its reason. The monitor
applies these rules.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Rule of the monitor
   * - Commit on an epoch and a latch
     - The ``COMMIT`` write completes 2 + s clocks after a DFE strobe, the
       take point of slot s, and within 24 clocks one lane pushes a dump of
       slot s and latches a measurement of the same channel.
   * - Replacing commit
     - A ``COMMIT`` reaches a channel whose earlier generation, from a
       commit or a handoff, is still pending and not taken. A commit reaches
       every channel whose shadow bank was written since its last commit and
       that is not in the busy handoff pool, and a take in the clock of the
       commit leaves nothing to replace. Writes count in the clock in which
       the slave performs them, which the monitor takes from ``BVALID``.
   * - Bit edge in a coherent block
     - A Sum operation whose data signs change at an edge strictly inside
       its K ms block.
   * - Peak across the wrap
     - A detected result record whose strongest peak is on cell 2,047 or
       cell 0.
   * - Reset during capture or DMA
     - ``rst_ni`` falls while a region is capturing, or between a DMA request
       of the capture buffer and its last word.
   * - Abort in each phase
     - An abort reaches the scheduler while a command runs. A command starts
       when ``search_take`` rises, in the order in which the scheduler
       accepted the commands, in the capture-out phase for a capture-out
       command and in the search phase otherwise. The check phase starts with
       the end of the last search pass, which is the accumulator's pass done
       that leaves no pass open while no forward frame waits for its inverse
       frames. The verification phase starts with the first Sum outside the
       search span, or with a verification record.
   * - Ring full
     - ``PRODUCER - CONSUMER`` equals the ring's size, ``2^SIZE_LOG2``
       records with the register's reset value of 4 and every write that the
       slave performs (0 acts as 1 and above 16 as 16). For the command ring
       the written ``PRODUCER`` is compared in every clock with ``CONSUMER``,
       which advances with every command that the scheduler accepts and is
       corrected by each read of it. For the result, measurement and dump
       rings it is a read of ``PRODUCER``, compared with ``CONSUMER`` as
       written before that read, and counted once until ``CONSUMER`` or
       ``SIZE_LOG2`` is written again. A ring that fills and drains between
       two such reads is not counted.
   * - Result status
     - The status of every result record that leaves the scheduler, one bin
       for each of the nine codes.
   * - Tracking mode and mode change
     - The mode of a channel when a lane latches its measurement, and every
       change of ``chan_status.mode`` that the tracking-mode table of the
       loop processor allows, including a restart of a stopped channel.

Open points
-----------

The specifications leave these points open. The tests assume the answer given.

* An unmapped address inside a register block, such as word 0x918 after
  ``SEARCH_GENERATION``, is taken to be unmapped like any other unlisted word.
* A disabled channel that is enabled by a commit is taken to produce its
  first dump one code period after the commit applies. The test does not rely
  on the exact time of that first dump.
* Whether a channel disabled by a commit writes a final dump is not stated.
  The test accepts a final dump under either generation.
* The front-end strobe is started 16 clocks after ``rst_ni`` rises, so the DFE
  numbers its first sample 0 as the DFE document requires.
* The datapath document says the noise power of one block is about 79 K on
  the common power scale. The arithmetic of the same document gives about 79
  (2-bit input of mean square 5, 2,048 samples, scale 2^-42). The reference
  model follows the arithmetic. The bound q = m_S + m_C + 1 of an inverse
  frame lies about six bits above the actual products in these tests, so
  noise leaves the inverse FFT at about 4 LSB and the power of a noise cell
  is quantized to steps of a few percent of its mean.
* At time zero the harness drives ``rst_ni`` high and then low, because a
  simulator does not see a reset that starts low as an edge. The reset checks
  skip the first two clock edges.

Checks against planted errors
-----------------------------

Each check was shown to fail by a copy of a test, kept outside the
repository, with one expected value made wrong. The copies were built and run
like the tests.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Check
     - Wrong expected value in the copy
     - Caught by
   * - Register read compare
     - ``IF_FREQ`` reset value 0x40000001
     - ``top_host`` copy, register mismatch
   * - Response check of the AXI4-Lite driver
     - SLVERR expected at the mapped address 0x810
     - ``top_host`` copy, write and read response errors
   * - Result record compare
     - status 1 instead of 3 for the command without a verification span
     - ``top_host`` copy, status record differs
   * - Sequence and drop count
     - ``DROPPED`` taken as one more than read
     - ``top_host`` copy, every ring reports the count mismatch
   * - Generation switch at the epoch
     - generation 9 expected after the commit of 8
     - ``top_host`` copy, no dump of the expected generation
   * - Memory model burst checks
     - AxCACHE 0b0010 expected
     - ``top_host`` copy, every burst reported
   * - Port assertions
     - a ready or valid expected high in reset
     - ``top_host`` copy, ``irq_reset`` assertion fails at the first reset
   * - Capture word compare
     - expected buffer word with bit 0 inverted
     - ``top_acq`` copy, every compared word differs
   * - Abort release bound
     - bound of 1,000 clocks instead of 8,192
     - ``top_acq`` copy, release after 1,824 clocks reported
   * - C/A generator, FFT bound, float comparison
     - PRN 3 first chips 1711, FFT error bound 1 LSB, float cell plus 3
     - ``model_selftest`` copy, all three reported
   * - False-alarm window and reference compare
     - lower bound of the window raised by 20 bins, floor of one predicted
       record plus 1
     - ``top_false_alarm`` copy, both reported
   * - Tracking dump and measurement record compare
     - prompt in-phase sum of every predicted dump plus 1, lowest bit of
       every predicted accumulated carrier phase inverted
     - ``top_epoch24`` copy, all 384 dump records and 432 measurement
       records reported

Known issues
------------

No test of the acquisition and host sections fails with the RTL as run.
``top_host`` checks the dump and measurement records for their headers,
sequence, generation and epoch timing only. Their sums and phases are checked
by the tracking tests.
