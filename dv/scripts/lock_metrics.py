#!/usr/bin/env python3
"""Lock metric statistics of the loop processor on noise."""

import argparse

import numpy as np

UNITS_PER_CYCLE = 65536
METRIC_SHIFT = 3


def fold(angle):
    """Low 15 bits of a 16-bit angle, sign-extended from bit 14."""
    low = np.bitwise_and(angle, 0x7FFF)
    return np.where(low >= 0x4000, low - 0x8000, low)


def pll_jitter_rad(cn0_hz, dump_s, bandwidth_hz):
    """Thermal phase jitter of a Costas PLL, one sigma in radians."""
    variance = bandwidth_hz / cn0_hz * (1.0 + 1.0 / (2.0 * dump_s * cn0_hz))
    return np.sqrt(variance)


def prompt_angles(rng, count, rho, loop_phase):
    """16-bit prompt angles of one dump of every channel."""
    amplitude = np.sqrt(2.0 * rho)
    data = rng.integers(0, 2, count) * np.pi
    phase = loop_phase + data
    i = amplitude * np.cos(phase) + rng.standard_normal(count)
    q = amplitude * np.sin(phase) + rng.standard_normal(count)
    angle = np.round(np.arctan2(q, i) / (2 * np.pi) * UNITS_PER_CYCLE)
    return np.bitwise_and(angle.astype(np.int64), 0xFFFF)


def update_metric(metric, error, shift=METRIC_SHIFT):
    """One step of the document's metric filter, arithmetic shift."""
    return metric + ((np.abs(error) - metric) >> shift)


def simulate(args, cn0_dbhz, thresholds, seed, fade=False):
    """Metric samples and losses over channels times dumps.

    With fade set the signal is removed after the settling dumps, and the
    result holds the number of dumps each channel took to lose lock.
    """
    rng = np.random.default_rng(seed)
    dump_s = args.dump_ms * 1e-3
    cn0_hz = 10.0 ** (cn0_dbhz / 10.0)
    rho = cn0_hz * dump_s
    sigma = pll_jitter_rad(cn0_hz, dump_s, args.pll_bandwidth)
    # Correlate the loop phase over about 1 / (4 B), an AR(1) step per dump
    keep = np.exp(-4.0 * args.pll_bandwidth * dump_s)
    channels = args.channels
    loop_phase = sigma * rng.standard_normal(channels)
    prev_angle = prompt_angles(rng, channels, rho, loop_phase)
    pll_metric = np.full(channels, 16384, dtype=np.int64)
    fll_metric = np.full(channels, 16384, dtype=np.int64)

    # Settle the metrics before counting
    shift = METRIC_SHIFT + args.lock_average
    for _ in range(8 * (1 << shift) * 4):
        loop_phase = keep * loop_phase + np.sqrt(1 - keep**2) * sigma * \
            rng.standard_normal(channels)
        angle = prompt_angles(rng, channels, rho, loop_phase)
        pll_metric = update_metric(pll_metric, fold(angle), shift)
        fll_metric = update_metric(fll_metric, fold(angle - prev_angle), shift)
        prev_angle = angle

    if fade:
        rho = 0.0
    pll_threshold, fll_threshold = thresholds
    pll_high = np.zeros(channels, dtype=np.int64)
    fll_high = np.zeros(channels, dtype=np.int64)
    count = max(args.lock_count, 1)
    losses = 0
    pll_samples = []
    fll_samples = []
    detect = np.full(channels, -1, dtype=np.int64)
    for dump in range(args.dumps):
        loop_phase = keep * loop_phase + np.sqrt(1 - keep**2) * sigma * \
            rng.standard_normal(channels)
        angle = prompt_angles(rng, channels, rho, loop_phase)
        pll_metric = update_metric(pll_metric, fold(angle), shift)
        fll_metric = update_metric(fll_metric, fold(angle - prev_angle), shift)
        prev_angle = angle
        pll_samples.append(pll_metric.copy())
        fll_samples.append(fll_metric.copy())

        # Count the dumps in a row at or above threshold, as the debounce does
        pll_high = np.where(pll_metric >= pll_threshold, pll_high + 1, 0)
        fll_high = np.where(fll_metric >= fll_threshold, fll_high + 1, 0)
        lost = (pll_high >= count) | (fll_high >= count)
        losses += int(lost.sum())
        detect[lost & (detect < 0)] = dump + 1
        pll_high[lost] = 0
        fll_high[lost] = 0

    if fade:
        return detect
    return np.concatenate(pll_samples), np.concatenate(fll_samples), losses


def degrees(units):
    return units * 360.0 / UNITS_PER_CYCLE


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cn0", type=float, nargs="+", default=[35.0],
                        help="C/N0 in dB-Hz")
    parser.add_argument("--dump-ms", type=int, default=1)
    parser.add_argument("--pll-bandwidth", type=float, default=18.0)
    parser.add_argument("--pll-threshold", type=int, default=6000)
    parser.add_argument("--fll-threshold", type=int, default=8000)
    parser.add_argument("--lock-count", type=int, default=4)
    parser.add_argument("--lock-average", type=int, default=0,
                        help="lock_average, which lengthens the metric filter to 2^(3 + n)")
    parser.add_argument("--channels", type=int, default=2000)
    parser.add_argument("--dumps", type=int, default=5000)
    parser.add_argument("--sigmas", type=float, default=None,
                        help="set both thresholds to the mean plus this many "
                        "standard deviations of a first run")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    print(f"lock_metrics: {args.dump_ms} ms dumps, PLL {args.pll_bandwidth} Hz, "
          f"lock_count {args.lock_count}, lock_average {args.lock_average}, "
          f"{args.channels} x {args.dumps} dumps")
    print(f"{'C/N0':>6} {'PLL mean':>9} {'sd':>6} {'FLL mean':>9} {'sd':>6} "
          f"{'PLL thr':>8} {'FLL thr':>8} {'losses':>7} {'s between':>10} "
          f"{'fade mean/99%':>14}")
    for cn0 in args.cn0:
        thresholds = (args.pll_threshold, args.fll_threshold)
        if args.sigmas is not None:
            # Place the thresholds from an independent first run
            pll, fll, _ = simulate(args, cn0, thresholds, args.seed + 1000)
            thresholds = tuple(int(round(m.mean() + args.sigmas * m.std()))
                               for m in (pll, fll))
        pll, fll, losses = simulate(args, cn0, thresholds, args.seed)
        dumps = args.channels * args.dumps
        seconds = dumps * args.dump_ms * 1e-3
        between = f"{seconds / losses:.3g}" if losses else f"> {seconds:.3g}"

        # Time a real loss of signal from the same settled state
        detect = simulate(args, cn0, thresholds, args.seed + 2000, fade=True)
        found = detect[detect > 0]
        fade = (f"{found.mean():.1f}/{np.quantile(found, 0.99):.0f}"
                if found.size == detect.size else "missed")
        print(f"{cn0:6.1f} {degrees(pll.mean()):9.2f} {degrees(pll.std()):6.2f} "
              f"{degrees(fll.mean()):9.2f} {degrees(fll.std()):6.2f} "
              f"{thresholds[0]:8d} {thresholds[1]:8d} {losses:7d} {between:>10} "
              f"{fade:>14}")


if __name__ == "__main__":
    main()
