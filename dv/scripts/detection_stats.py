#!/usr/bin/env python3
"""Chi-square predictions for the search detection tests.

A cell of the accumulator holds the sum of N block powers. On noise alone it
is a chi-square variable with 2N degrees of freedom, and the floor is its
mean, so a cell divided by the floor follows a gamma law with shape N and
scale 1/N. With a signal it is non-central with parameter 2 N K (C/N0) T,
T = 1 ms, less the implementation loss. The floor of a pass is the mean of its
cells, so in a narrow window it also holds the signal's main lobe, about 1.5
times the peak's signal power spread over the window.
"""

import argparse
import json
import math

from scipy import stats


def threshold_factor(pfa, blocks):
    """Return the threshold over the floor for a per-cell false-alarm rate."""
    return stats.gamma.isf(pfa, a=blocks, scale=1.0 / blocks)


def bin_rate(pfa, cells):
    """Return the chance that a bin of independent cells has a false alarm."""
    return 1.0 - (1.0 - pfa) ** cells


def detection(cn0_dbhz, k_ms, blocks, factor, loss_db, cells, lobe):
    """Return the detection chance of the signal cell."""
    snr = 2.0 * 10.0 ** ((cn0_dbhz - loss_db) / 10.0) * k_ms * 1e-3
    noncentrality = blocks * snr
    # Take the floor as 2N in units of the noise power per component, plus the lobe
    floor = 2.0 * blocks + lobe * noncentrality / cells
    return stats.ncx2.sf(factor * floor, 2 * blocks, noncentrality)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pfa", type=float, default=1e-4)
    parser.add_argument("--blocks", type=int, required=True)
    parser.add_argument("--k-ms", type=int, default=1)
    parser.add_argument("--cells", type=int, default=2048)
    parser.add_argument("--bins", type=int, default=1)
    parser.add_argument("--cn0", type=float, default=None)
    parser.add_argument("--loss-db", type=float, default=1.5)
    parser.add_argument("--lobe", type=float, default=1.5,
                        help="signal power of the main lobe in the floor, in peaks")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    factor = threshold_factor(args.pfa, args.blocks)
    q88 = int(math.floor(factor * 256.0 + 0.5))
    per_bin = bin_rate(args.pfa, args.cells)
    # Bins with a false alarm that put the per-cell estimate within 0.5x to 2x
    low = math.ceil(args.bins * bin_rate(0.5 * args.pfa, args.cells))
    high = math.floor(args.bins * bin_rate(2.0 * args.pfa, args.cells))
    result = {
        "pfa": args.pfa,
        "blocks": args.blocks,
        "threshold_factor": factor,
        "threshold_q88": q88,
        "bin_false_alarm": per_bin,
        "expected_bins": per_bin * args.bins,
        "bins_low": int(low),
        "bins_high": int(high),
    }
    if args.cn0 is not None:
        result["p_detect"] = detection(args.cn0, args.k_ms, args.blocks, q88 / 256.0,
                                       args.loss_db, args.cells, args.lobe)
    with open(args.out, "w") as f:
        json.dump(result, f, indent=1)
        f.write("\n")
    # Write the integers the testbench reads
    with open(args.out + ".txt", "w") as f:
        f.write(f"{q88} {result['bins_low']} {result['bins_high']}\n")
    print(f"detection_stats: N {args.blocks}, Pfa {args.pfa:g}: factor {factor:.4f} "
          f"(Q8.8 {q88}), {per_bin * args.bins:.1f} of {args.bins} bins expected")
    if "p_detect" in result:
        print(f"detection_stats: P_D {result['p_detect']:.4f} at {args.cn0} dB-Hz")


if __name__ == "__main__":
    main()
