#!/usr/bin/env python3
"""Carrier phase excursions of the weak-signal PLL with and without FLL assistance.

The carrier loop of the loop processor is run in floating point on 20 ms
dumps aligned to the data bits: the prompt is the carrier averaged over the
dump with the replica of the words in effect (each word applies 1/8 ms after
the closing epoch), times the data bit, plus complex Gaussian noise for the
C/N0. The discriminators are the document's: e_p is the prompt angle folded
to half a cycle and d_f the fold of the angle change. The FLL assistance adds
d_f fll_k1 to the frequency integrator; the PLL adds its integral and
proportional terms. The script prints the carrier phase jitter against the
thermal figure and how many channels' phase error passed 0.1 cycle (about
the lock threshold of top_jitter) in the run.
"""

import argparse

import numpy as np

NCO_HZ = 8.184e6 / 2**32
SUB_STEPS = 160


def fold(cycles):
    return cycles - 0.5 * np.floor(cycles / 0.5 + 0.5)


def run(args, fll_k1, pll_k1, pll_k2, rng):
    channels = args.channels
    dump_s = args.dump_ms * 1e-3
    cn0 = 10 ** (args.cn0 / 10)
    sigma = np.sqrt(1 / (2 * cn0 * dump_s))
    phase = rng.normal(0, 0.02, channels)
    freq = np.zeros(channels)
    word = np.zeros(channels)
    old_word = np.zeros(channels)
    previous = np.zeros(channels)
    errors = []
    for n in range(args.dumps):
        # Integrate the carrier over the dump with the words in effect
        prompt = np.zeros(channels, complex)
        for step in range(SUB_STEPS):
            applied = old_word if step == 0 else word
            phase -= applied * NCO_HZ * dump_s / SUB_STEPS
            prompt += np.exp(2j * np.pi * phase) / SUB_STEPS
        bits = rng.integers(0, 2, channels) * 2 - 1
        prompt = prompt * bits + sigma * (rng.normal(size=channels) + 1j * rng.normal(size=channels))

        # Run the discriminators and the filter steps
        theta = np.angle(prompt) / (2 * np.pi)
        e_p = fold(theta)
        d_f = fold(theta - previous) if n > 0 else np.zeros(channels)
        freq = freq + d_f * fll_k1 + e_p * args.dump_ms * pll_k2 / 16
        old_word = word
        word = freq + e_p * pll_k1
        previous = theta
        errors.append(fold(phase))
    errors = np.array(errors[args.settle:])
    excursions = np.sum(np.max(np.abs(errors), axis=0) > 0.1)
    return np.sqrt(np.mean(errors**2)), excursions


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cn0", type=float, default=24.4, help="C/N0 in dB-Hz")
    parser.add_argument("--dump-ms", type=int, default=20)
    parser.add_argument("--bandwidth", type=float, default=5.0, help="PLL noise bandwidth in Hz")
    parser.add_argument("--assisted", type=int, nargs=3, default=[1400, 4107, 462],
                        metavar=("FLL_K1", "PLL_K1", "PLL_K2"))
    parser.add_argument("--plain", type=int, nargs=2, default=[5507, 462],
                        metavar=("PLL_K1", "PLL_K2"))
    parser.add_argument("--channels", type=int, default=500)
    parser.add_argument("--dumps", type=int, default=110)
    parser.add_argument("--settle", type=int, default=10, help="dumps left out at the start")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    cn0 = 10 ** (args.cn0 / 10)
    dump_s = args.dump_ms * 1e-3
    thermal = np.sqrt(args.bandwidth / cn0 * (1 + 1 / (2 * dump_s * cn0))) / (2 * np.pi)
    seconds = args.channels * (args.dumps - args.settle) * dump_s
    print(f"loop_assist: {args.channels} channels at {args.cn0:.1f} dB-Hz on {args.dump_ms} ms "
          f"dumps, {seconds:.0f} channel-seconds, thermal jitter {thermal:.4f} cycle")
    cases = (("with FLL assistance", *args.assisted), ("without FLL assistance", 0, *args.plain))
    for name, fll_k1, pll_k1, pll_k2 in cases:
        rms, excursions = run(args, fll_k1, pll_k1, pll_k2, np.random.default_rng(args.seed))
        print(f"loop_assist: {name} (fll_k1 {fll_k1}, pll_k1 {pll_k1}, pll_k2 {pll_k2}): "
              f"jitter {rms:.4f} cycle, ratio {rms / thermal:.3f}, {excursions} channels past "
              f"0.1 cycle")


if __name__ == "__main__":
    main()
