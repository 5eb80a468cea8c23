#!/usr/bin/env python3
"""Accuracy of the loop processor's C/N0 estimator.

The estimator of the loop processor document is run in floating point on
prompt sums of a carrier in white Gaussian noise with 50 bps data: the pair
product z of consecutive prompts, signed inside one data bit by bit sync and
taken as a magnitude otherwise, and the power of both prompts, both averaged
exponentially with the forget shift of the averaging length. The figures are
the mean error and the standard deviation of the estimate in dB, at its first
publication and once the average has settled, over many trials.
"""

import argparse

import numpy as np


def run(cn0_dbhz, dump_ms, average, bit_sync, trials, rng, phase_rad=0.0, jitter_rad=0.0):
    """Return the estimates in dB-Hz at the first publication and after settling."""
    dump_s = dump_ms * 1e-3
    rho = 10 ** (cn0_dbhz / 10) * dump_s
    amplitude = np.sqrt(2 * rho)
    forget = 7 - average
    needed = 64 >> average
    settled = needed + 8 * (1 << forget)
    dumps = settled + 1

    # Data bits of 20 ms, dumps of dump_ms within them
    epochs = np.arange(dumps + 1) * dump_ms
    bits = rng.integers(0, 2, (trials, epochs[-1] // 20 + 2)) * 2 - 1
    data = bits[:, epochs // 20]
    keep = np.exp(-dump_s / 0.014)
    phase = np.full(trials, phase_rad)
    signal = np.zeros(trials)
    power = np.zeros(trials)
    previous = None
    first = None
    for k in range(dumps + 1):
        phase = phase_rad + keep * (phase - phase_rad) + \
            np.sqrt(1 - keep**2) * jitter_rad * rng.standard_normal(trials)
        prompt = amplitude * data[:, k] * np.exp(1j * phase) + \
            rng.standard_normal(trials) + 1j * rng.standard_normal(trials)
        if previous is not None:
            z = (prompt * np.conj(previous)).real
            inside = bit_sync and dump_ms < 20 and epochs[k] % 20 != 0
            term = 2 * z if inside else 2 * np.abs(z)
            signal += term - signal / (1 << forget)
            power += np.abs(prompt) ** 2 + np.abs(previous) ** 2 - power / (1 << forget)
            if k == needed:
                first = estimate(signal, power, dump_s)
        previous = prompt
    return first, estimate(signal, power, dump_s)


def estimate(signal, power, dump_s):
    noise = power - signal
    with np.errstate(divide="ignore", invalid="ignore"):
        value = 10 * np.log10(signal / (noise * dump_s))
    return np.where((signal > 0) & (noise > 0), value, np.nan)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cn0", type=float, nargs="+", default=[20, 25, 30, 35, 40, 45, 50, 55])
    parser.add_argument("--dump-ms", type=int, nargs="+", default=[1, 20])
    parser.add_argument("--average", type=int, nargs="+", default=[0, 1, 2, 3])
    parser.add_argument("--phase", type=float, default=0.0, help="static phase error in rad")
    parser.add_argument("--jitter", type=float, default=0.0, help="phase jitter in rad rms")
    parser.add_argument("--trials", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    print(f"cn0_accuracy: {args.trials} trials, phase {args.phase} rad, jitter {args.jitter} rad")
    print(f"{'dump':>5} {'sync':>5} {'avg':>4} {'C/N0':>6} {'first bias':>11} {'sd':>6} "
          f"{'settled bias':>13} {'sd':>6}")
    for dump_ms in args.dump_ms:
        for bit_sync in (True, False):
            for average in args.average:
                for cn0 in args.cn0:
                    first, last = run(cn0, dump_ms, average, bit_sync, args.trials, rng,
                                      args.phase, args.jitter)
                    print(f"{dump_ms:5d} {int(bit_sync):5d} {average:4d} {cn0:6.1f} "
                          f"{np.nanmean(first) - cn0:+11.2f} {np.nanstd(first):6.2f} "
                          f"{np.nanmean(last) - cn0:+13.2f} {np.nanstd(last):6.2f}", flush=True)


if __name__ == "__main__":
    main()
