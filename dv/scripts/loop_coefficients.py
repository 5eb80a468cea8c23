#!/usr/bin/env python3
"""Loop coefficients whose discrete noise bandwidth is the wanted bandwidth.

The loop of the loop processor is modelled as a linear discrete loop: the
discriminator gives the mean phase (or code) error over the dump plus white
noise, the loop filter runs once per dump with the coefficient scaling of the
loop processor document, and the new NCO word applies 1,024 DFE samples after
the epoch that closed the dump. The replica phase is piecewise linear, so its
response to one unit of discriminator noise is integrated exactly. The noise
bandwidth is the time average of the replica phase variance over the white
discriminator noise:

    B = integral of h(t)^2 dt / (2 T^2)

which is the bandwidth that makes the thermal-noise expressions hold. The
design keeps the shape of the analog loop (second order with a damping of
0.707, third order with the factors 1.1 and 2.4) and scales its natural
frequency until the discrete noise bandwidth equals the wanted bandwidth.
The FLL keeps the analog words for its bandwidth, which sets the pull-in.
"""

import argparse
import math

NCO_HZ = 8.184e6 / 2**32
DELAY_S = 1024 / 8.184e6
COEF_MAX = 65535
FLL_K1_PER_HZ = 1400
FLL_K2_PER_HZ2 = 119.5


def gains(loop, coefs):
    """Return the proportional, integral and double-integral gains in 1/s, 1/s^2, 1/s^3."""
    if loop == "dll":
        return coefs["k1"] * NCO_HZ / 8, coefs["k2"] * NCO_HZ * 1000 / 8192, 0.0
    proportional = (coefs["k1"] + coefs.get("fll_k1", 0)) * NCO_HZ
    integral = coefs["k2"] * NCO_HZ * 1000 / 16
    double = coefs.get("k3", 0) * NCO_HZ * 1e6 / 8192
    # The third-order loop shares the rate integrator with the FLL assistance
    if double:
        integral += coefs.get("fll_k2", 0) * NCO_HZ * 1000 / 64
    return proportional, integral, double


def noise_bandwidth(loop, coefs, dump_ms, dumps=None):
    """Return the noise bandwidth in Hz of the discrete loop with these coefficients."""
    period = dump_ms * 1e-3
    proportional, integral, double = gains(loop, coefs)
    if dumps is None:
        slowest = max(0.05, min(proportional, math.sqrt(integral) if integral else proportional))
        dumps = int(60 / (slowest * period)) + 200

    # Run the loop on a unit discriminator impulse in the first dump
    phase = 0.0
    old_freq = 0.0
    freq = 0.0
    integ = 0.0
    rate = 0.0
    energy = 0.0
    for n in range(dumps):
        # Replica phase over the dump, the old word until the delay
        start = phase
        at_delay = start + old_freq * DELAY_S
        end = at_delay + freq * (period - DELAY_S)
        mean = (DELAY_S * (start + at_delay) + (period - DELAY_S) * (at_delay + end)) / (2 * period)
        energy += DELAY_S * (start * start + start * at_delay + at_delay * at_delay) / 3
        energy += (period - DELAY_S) * (at_delay * at_delay + at_delay * end + end * end) / 3
        phase = end

        # Run the loop filter on the error, with the impulse in the first dump
        error = -mean + (1.0 if n == 0 else 0.0)
        rate += double * period * error
        integ += integral * period * error + rate * period
        old_freq = freq
        freq = integ + proportional * error
    return energy / (2 * period * period)


def analog(loop, order, design_hz, fll_k1=0, fll_k2=0):
    """Return the coefficients of the analog design for a bandwidth in Hz."""
    if order == 2:
        w0 = design_hz / 0.53
        proportional, integral, double = 1.414 * w0, w0 * w0, 0.0
    else:
        w0 = design_hz / 0.7845
        proportional, integral, double = 2.4 * w0, 1.1 * w0 * w0, w0**3
    if loop == "dll":
        return {"k1": proportional * 8 / NCO_HZ, "k2": integral * 8192 / (NCO_HZ * 1000)}
    coefs = {"k1": proportional / NCO_HZ - fll_k1, "k2": integral * 16 / (NCO_HZ * 1000),
             "fll_k1": fll_k1}
    if order == 3:
        coefs["k2"] -= fll_k2 / 4
        coefs["k3"] = double * 8192 / (NCO_HZ * 1e6)
        coefs["fll_k2"] = fll_k2
    return coefs


def rounded(coefs):
    """Round the coefficients to the 16-bit values that are written."""
    out = dict(coefs)
    for name in ("k1", "k2", "k3"):
        if name in out:
            value = round(out[name])
            if value < 0 and name == "k1" and out.get("fll_k1", 0) > 0:
                raise SystemExit(f"loop_coefficients: the FLL assistance fll_k1 = {out['fll_k1']} "
                                 "is wider than this PLL on its own, so narrow the FLL first")
            if value < 0 or value > COEF_MAX:
                raise SystemExit(f"loop_coefficients: {name} = {value} cannot be set")
            out[name] = value
    return out


def design(loop, order, bandwidth, dump_ms, fll_k1=0, fll_k2=0):
    """Return the design bandwidth and the rounded coefficients for a noise bandwidth."""
    low, high = 0.2 * bandwidth, bandwidth
    for _ in range(60):
        middle = 0.5 * (low + high)
        if noise_bandwidth(loop, analog(loop, order, middle, fll_k1, fll_k2), dump_ms) > bandwidth:
            high = middle
        else:
            low = middle
    design_hz = 0.5 * (low + high)
    return design_hz, rounded(analog(loop, order, design_hz, fll_k1, fll_k2))


def fll_words(bandwidth):
    """Return fll_k1 and fll_k2 of the FLL rule for a bandwidth in Hz."""
    return rounded({"k1": FLL_K1_PER_HZ * bandwidth, "k2": FLL_K2_PER_HZ2 * bandwidth**2})


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--loop", choices=("fll", "pll", "dll"), default="pll")
    parser.add_argument("--order", type=int, choices=(2, 3), default=2)
    parser.add_argument("--bandwidth", type=float, required=True, help="noise bandwidth in Hz")
    parser.add_argument("--dump-ms", type=int, default=1, help="dump length in ms")
    parser.add_argument("--fll-k1", type=int, default=0,
                        help="fll_k1 of the FLL assistance, for the PLL")
    parser.add_argument("--fll-k2", type=int, default=0,
                        help="fll_k2 of the FLL assistance, for a third-order PLL")
    parser.add_argument("--fll-hz", type=float,
                        help="bandwidth of the FLL assistance, sets --fll-k1 and --fll-k2 by the rule")
    args = parser.parse_args()

    if args.loop == "fll":
        words = fll_words(args.bandwidth)
        print(f"loop_coefficients: fll, {args.bandwidth} Hz: fll_k1 {words['k1']}, "
              f"fll_k2 {words['k2']}")
        return
    if args.fll_hz is not None:
        words = fll_words(args.fll_hz)
        args.fll_k1, args.fll_k2 = words["k1"], words["k2"]

    print(f"loop_coefficients: {args.loop}, order {args.order}, {args.bandwidth} Hz, "
          f"{args.dump_ms} ms dumps, fll_k1 {args.fll_k1}")
    design_hz, coefs = design(args.loop, args.order, args.bandwidth, args.dump_ms,
                             args.fll_k1, args.fll_k2)
    plain = rounded(analog(args.loop, args.order, args.bandwidth, args.fll_k1, args.fll_k2))
    print(f"loop_coefficients: analog table for {args.bandwidth} Hz: {plain}, discrete noise "
          f"bandwidth {noise_bandwidth(args.loop, plain, args.dump_ms):.3f} Hz")
    print(f"loop_coefficients: design bandwidth {design_hz:.4f} Hz "
          f"({design_hz / args.bandwidth:.4f} of the wanted): {coefs}, discrete noise "
          f"bandwidth {noise_bandwidth(args.loop, coefs, args.dump_ms):.3f} Hz")


if __name__ == "__main__":
    main()
