#!/usr/bin/env python3
"""Floating-point search map of a 2-bit capture.

Reads the capture written by a test (one hex digit per sample, I sign, I
magnitude, Q sign, Q magnitude from bit 3 down) and a grid file, and writes
the power map maximum of every bin together with the overall best bin and
code cell. The map uses the ideal replica, no fixed-point scaling and the
same code-Doppler cell compensation as the hardware.
"""

import argparse
import json
import sys

import numpy as np

SAMPLE_RATE = 2.048e6
CARRIER_HZ = 1575.42e6
G2_DELAY = [5, 6, 7, 8, 17, 18, 139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
            469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862]


def mls(taps):
    reg = [1] * 10
    out = []
    for _ in range(1023):
        out.append(reg[9])
        fb = 0
        for t in taps:
            fb ^= reg[t - 1]
        reg = [fb] + reg[:9]
    return np.array(out)


def replica(prn):
    g1 = mls([3, 10])
    g2 = np.roll(mls([2, 3, 6, 8, 9, 10]), G2_DELAY[prn - 1])
    chips = 1 - 2 * (g1 ^ g2)
    return chips[(1023 * np.arange(2048)) // 2048].astype(np.float64)


def read_capture(path):
    with open(path) as f:
        count = int(f.readline())
        digits = "".join(line.strip() for line in f)
    codes = np.array([int(c, 16) for c in digits[:count]], dtype=np.int64)
    if len(codes) != count:
        sys.exit(f"float_search: capture has {len(codes)} samples, header says {count}")

    def value(sign, mag):
        return (1 + 2 * mag) * (1 - 2 * sign)

    i = value((codes >> 3) & 1, (codes >> 2) & 1)
    q = value((codes >> 1) & 1, codes & 1)
    return i + 1j * q


def search(x, prn, dopplers, k_ms, blocks, start_ms):
    code_spectrum = np.conj(np.fft.fft(replica(prn)))
    n = np.arange(2048 * k_ms)
    rows = []
    for doppler in dopplers:
        total = np.zeros(2048)
        for b in range(blocks):
            first = (start_ms + b * k_ms) * 2048
            span = x[first:first + 2048 * k_ms] * np.exp(-2j * np.pi * doppler * n / SAMPLE_RATE)
            folded = span.reshape(k_ms, 2048).sum(axis=0)
            corr = np.fft.ifft(np.fft.fft(folded) * code_spectrum) * 2048
            power = np.abs(corr) ** 2
            shift = int(np.floor(b * k_ms * 2048 * doppler / CARRIER_HZ + 0.5))
            total += np.roll(power, shift)
        cell = int(np.argmax(total))
        rows.append((doppler, cell, float(total[cell]), float(total.mean())))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--capture", required=True)
    parser.add_argument("--grid", required=True, help="JSON: prn, dopplers, k_ms, n, start_ms")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    x = read_capture(args.capture)
    with open(args.grid) as f:
        grid = json.load(f)
    print(f"float_search: {len(x)} samples, PRN {grid['prn']}, {len(grid['dopplers'])} bins")
    rows = search(x, grid["prn"], grid["dopplers"], grid["k_ms"], grid["n"], grid["start_ms"])
    best = max(range(len(rows)), key=lambda r: rows[r][2] / rows[r][3])
    with open(args.out, "w") as f:
        for index, (doppler, cell, peak, mean) in enumerate(rows):
            f.write(f"bin {index} {doppler} {cell} {peak / mean:.4f}\n")
        f.write(f"best {best} {rows[best][0]} {rows[best][1]} {rows[best][2] / rows[best][3]:.4f}\n")
    print(f"float_search: best bin {best} Doppler {rows[best][0]} Hz cell {rows[best][1]} "
          f"peak to mean {rows[best][2] / rows[best][3]:.2f}")


if __name__ == "__main__":
    main()
