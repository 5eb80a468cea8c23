Time base (bul_time_base)
=========================

The time base gives every DFE output sample its place in receiver time. It
counts front-end samples in 48 bits and receiver milliseconds of 16,368
front-end samples (8,184 DFE samples), marks the first sample of each
millisecond, schedules measurement epochs, latches the sample count on the
time-mark input and generates the PPS output.

All counters describe the next DFE sample, the one whose ``dfe_valid_i`` strobe
has not been seen yet. The ``sample_time_o`` fields are driven straight from
these registers (the epoch flag through a few gates), so they are valid
whenever ``dfe_valid_i`` is asserted and describe that sample. On each strobe
the registers advance to the following sample.

Ports
-----

=====================  =========  =================  ==================================================
Port                   Direction  Type               Description
=====================  =========  =================  ==================================================
``clk_i``              in         logic              98.208 MHz clock
``rst_ni``             in         logic              Asynchronous active-low reset
``cfg_i``              in         ``time_cfg_t``     Epoch and PPS configuration
``meas_request_i``     in         logic              Host request for a measurement epoch, one-clock pulse
``latch_request_i``    in         logic              Channel latch request of the search scheduler, one-clock pulse
``time_mark_i``        in         logic              Asynchronous time-mark pin
``dfe_valid_i``        in         logic              DFE sample strobe, one clock in twelve
``sample_time_o``      out        ``sample_time_t``  Time of the DFE sample strobed in this clock
``status_o``           out        ``time_status_t``  Live counters and the time-mark latch
``epoch_event_o``      out        logic              One-clock pulse after each epoch sample
``time_mark_event_o``  out        logic              One-clock pulse after each time-mark latch
``pps_o``              out        logic              Pulse-per-second output
``pps_event_o``        out        logic              One-clock pulse in the clock where ``pps_o`` rises
=====================  =========  =================  ==================================================

Sample and millisecond counters
-------------------------------

The first DFE sample after reset has ``sample_count`` 0, ``ms_count`` 0 and
``ms_start`` set. Each strobe adds 2 to ``sample_count``. The position inside
the millisecond runs from 0 to 8,183 DFE samples, and the strobe of position
8,183 increments ``ms_count`` and sets ``ms_start`` for the next sample.
``sample_count`` wraps at 2^48 and ``ms_count`` at 2^32.

================================  =====================================================
Field of ``sample_time_o``        Value for the strobed DFE sample
================================  =====================================================
``sample_count``                  2 x (DFE samples since reset)
``ms_count``                      receiver millisecond, (DFE samples since reset) / 8,184
``ms_start``                      1 on position 0 of a millisecond
``meas_epoch``                    1 if the sample is a measurement epoch
``epoch_number``                  number of the epoch on an epoch sample, see below
================================  =====================================================

Measurement epochs
------------------

An epoch is a DFE sample on which every correlator slot latches its state.
Three sources request epochs:

* The periodic source, when ``cfg_i.epoch_enable`` is set, requests an epoch on
  the ``ms_start`` sample of every millisecond whose position in the period is
  0. A running millisecond counter in the period starts at 0 with millisecond 0
  and wraps to 0 after it reaches P - 1, where P is ``epoch_period_ms`` (a value
  of 0 is taken as 1). While P stays the same since reset, millisecond m is an
  epoch millisecond when m mod P = 0. A new period takes effect at the next
  millisecond boundary, counting on from the current position.
* A host request (``meas_request_i`` asserted for one clock) requests an epoch
  on the first DFE sample whose strobe comes at least one clock after the
  request. A request in the same clock as a strobe therefore goes to the
  following sample.
* A time mark, when ``cfg_i.epoch_on_time_mark`` is set, requests an epoch on
  the sample that latches the time mark (see below).
* A latch request (``latch_request_i``) requests an epoch on the first DFE
  sample whose strobe comes at least one clock after it, like a host request
  (see Latch requests).

Merge rule: all requests that are pending when a DFE sample is strobed, from
any source and in any number, merge into a single epoch on that sample. The
epoch counter advances by one per epoch sample, whatever the number of
requests. Requests never queue past one sample.

``epoch_number`` starts at 0 after reset. On an epoch sample
``sample_time_o.epoch_number`` is the number of that epoch (the first epoch
after reset is number 0) and the counter increments with the strobe, so
``status_o.epoch_number`` is the number of measurement epochs since reset, 0
before the first epoch and n after the n-th, which is the number the next
epoch will carry. The host reads it as ``EPOCH_NUMBER``. The counter wraps at
2^32.
``epoch_event_o`` is asserted for one clock in the clock after the strobe of
every epoch sample.

Latch requests
--------------

The search scheduler pulses ``latch_request_i`` when a capture region
becomes valid, and latches every channel's entry of the epoch that serves
it. The request is held in its own register until a DFE sample is strobed,
whatever else is pending, and that sample is an epoch whether or not a
periodic epoch is due. Only that strobe or reset clears the register, so a
latch request is never dropped. With the DFE strobing one clock in twelve the
epoch sample is strobed 1 to 12 clocks after the request, and an assertion
checks that every strobe while a latch request is held makes an epoch.

Time mark
---------

``time_mark_i`` passes through a two-flop ``bul_sync`` and a rising-edge
detector. A detected edge arms the latch, and the first DFE sample whose strobe
comes at least one clock after the clock in which the synchronized edge is
seen is the time-mark sample. On its strobe, ``status_o.time_mark_count`` takes
that sample's ``sample_count`` and ``status_o.time_mark_valid`` is set.
``time_mark_event_o`` is asserted for one clock in the following clock. Edges
that arrive while the latch is armed merge into the same time-mark sample. The
valid flag stays set until reset, and each later time mark overwrites the count.
The synchronizer resets to 0, so a pin that is high when reset ends is seen as
a rising edge.

From a rising edge at the pin to the detected edge, the delay is two to three
clocks (synchronizer and edge register), and the time-mark sample is one to
twelve clocks after that.

PPS
---

PPS edges are placed at the front-end sample counts S_m = ``pps_phase`` + m x
``pps_period`` for m = 0, 1, 2 and so on, counted from sample 0 after reset. No
divider is used. A 48-bit register holds the next edge S and steps by
``pps_period`` after each edge.

While ``cfg_i.pps_enable`` is low, S is loaded with ``pps_phase`` (zero
extended) on every clock, ``pps_o`` is low and no event is given. The phase
must therefore be in place at least one clock before the enable is set. While it is high, each DFE
strobe with sample count c does the following, in order:

1. If c >= S, the edge S has been reached and S steps to S + ``pps_period``.
   If c - S is 0 or 1 the edge is taken: ``pps_o`` is set, the end of the pulse
   is recorded as S + ``pps_width`` and ``pps_event_o`` is asserted. If c - S is
   2 or more, the edge lay before the previous strobe (PPS was enabled late)
   and it is skipped with no pulse, one period per DFE sample, until S is
   ahead again.
2. Otherwise, if c >= the recorded end, ``pps_o`` is cleared.

``pps_o`` and ``pps_event_o`` change in the clock after the strobe. A pulse
therefore lasts from the first DFE sample with count >= S_m to the first DFE
sample with count >= S_m + ``pps_width``, in steps of 12 clocks (2 front-end
samples), and is at least one DFE sample long. ``pps_period`` must be at least
2, and ``pps_width`` must be less than ``pps_period`` for separate pulses. A new
period or width applies from the next edge. A new phase applies only when PPS
is enabled again.

Status
------

=====================  ==================================================
Field of ``status_o``  Value
=====================  ==================================================
``sample_count``       ``sample_count`` of the next DFE sample
``ms_count``           ``ms_count`` of the next DFE sample
``time_mark_count``    count latched by the last time mark
``time_mark_valid``    set by the first time mark after reset
``epoch_number``       number of measurement epochs since reset
=====================  ==================================================

Reset
-----

Reset clears every counter, the pending requests, the time-mark latch and the
PPS state, so ``pps_o`` and all event outputs are low. A request or time-mark
edge that is pending when reset is asserted is lost. A request in the first
clock after reset goes to the first DFE sample, which then has epoch number 0.

Verification
------------

The unit testbench ``time_base`` (run with ``dv/scripts/run_test.sh time_base``)
checks the counters against a model, the ``ms_start`` samples, periodic and
requested epochs with the merge rule, latch requests between periodic epochs
and on the clock of a strobe, each served by the next strobe, the time-mark latch through the
synchronizer, the PPS period, phase and width, a reset alone, a reset in
mid-traffic, and a request in the first clock after reset.
