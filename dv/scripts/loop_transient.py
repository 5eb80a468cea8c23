#!/usr/bin/env python3
"""Carrier Doppler error of a second-order PLL with FLL assistance across a commit.

The loop of the loop processor is run in floating point, one dump per
millisecond, on a signal with a Doppler rate: the prompt angle is the mean
phase error over the dump plus Gaussian noise of variance 1 / (2 C/N0 T)
rad^2, the FLL assistance integrates the angle difference, the PLL adds its
integral and proportional terms, and each new carrier word applies 1/8 ms
after the epoch that closed the dump. The coefficients change at the commit
and the integrators are kept. The statistic is the one of the top-level
tests: the mean over a window of measurement records of the carrier word
minus the true Doppler.
"""

import argparse

import numpy as np

NCO_HZ = 8.184e6 / 2**32
SUB_STEPS = 8


def coefficients(fll_hz, pll_hz):
    """Second-order coefficients from the bandwidth table of the loop processor."""
    return {"fll_k1": min(65535, round(1400 * fll_hz)),
            "pll_k1": min(65535, round(1400 * pll_hz)),
            "pll_k2": min(65535, round(29.9 * pll_hz * pll_hz))}


def run(args, before, after, noise, rng):
    """Return the window means before and after the commit, one per trial."""
    trials = args.trials if noise else 1
    sigma = np.sqrt(1 / (2 * 10 ** ((args.cn0 - args.loss) / 10) * 1e-3)) / (2 * np.pi)
    freq = np.zeros(trials)
    word = np.zeros(trials)
    old_word = np.zeros(trials)
    phase = np.zeros(trials)
    previous = np.zeros(trials)
    first = True
    before_errors, after_errors = [], []
    settle = args.settle
    for ms in range(settle + args.window):
        c = before if ms < settle else after

        # Integrate the phase error over the dump, the old word for the first 1/8 ms
        mean_phase = np.zeros(trials)
        for step in range(SUB_STEPS):
            time = (ms + (step + 0.5) / SUB_STEPS) * 1e-3
            applied = old_word if step == 0 else word
            phase += (args.rate * time - applied * NCO_HZ) * 1e-3 / SUB_STEPS
            mean_phase += phase / SUB_STEPS
        angle = mean_phase + (rng.normal(0, sigma, trials) if noise else 0)

        # Record the word in effect against the Doppler at the epoch
        error = word * NCO_HZ - args.rate * (ms + 1) * 1e-3
        if settle - args.window <= ms < settle:
            before_errors.append(error)
        elif ms >= settle:
            after_errors.append(error)

        # Run the FLL assistance, the PLL integral and the proportional term
        difference = np.zeros(trials) if first else angle - previous
        freq = freq + difference * c["fll_k1"] + angle * c["pll_k2"] / 16
        old_word = word
        word = freq + angle * c["pll_k1"]
        previous = angle
        first = False
    return np.mean(before_errors, axis=0), np.mean(after_errors, axis=0)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cn0", type=float, default=48.0, help="C/N0 in dB-Hz")
    parser.add_argument("--loss", type=float, default=0.55,
                        help="implementation loss in dB (2-bit quantizer at one sigma)")
    parser.add_argument("--rate", type=float, default=3.0, help="Doppler rate in Hz/s")
    parser.add_argument("--before", type=float, nargs=2, default=[20.0, 46.0],
                        metavar=("FLL", "PLL"), help="bandwidths before the commit in Hz")
    parser.add_argument("--after", type=float, nargs=2, default=[10.0, 30.0],
                        metavar=("FLL", "PLL"), help="bandwidths after the commit in Hz")
    parser.add_argument("--window", type=int, default=8, help="records in each window")
    parser.add_argument("--settle", type=int, default=300, help="milliseconds before the commit")
    parser.add_argument("--trials", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    before = coefficients(*args.before)
    after = coefficients(*args.after)
    rng = np.random.default_rng(args.seed)
    print(f"loop_transient: before {before}, after {after}")
    quiet_before, quiet_after = run(args, before, after, False, rng)
    print(f"loop_transient: without noise the window means are {quiet_before[0]:+.4f} Hz before "
          f"and {quiet_after[0]:+.4f} Hz after the commit")
    noisy_before, noisy_after = run(args, before, after, True, rng)
    for name, means in (("before", noisy_before), ("after", noisy_after)):
        magnitude = np.abs(means)
        print(f"loop_transient: {name} the commit: mean {means.mean():+.3f} Hz, "
              f"standard deviation {means.std():.3f} Hz, "
              f"99.73% of |mean| below {np.quantile(magnitude, 0.9973):.2f} Hz, "
              f"{100 * np.mean(magnitude > 1.5):.1f}% above 1.5 Hz")


if __name__ == "__main__":
    main()
