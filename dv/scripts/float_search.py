#!/usr/bin/env python3
"""Floating-point search map of a 2-bit capture.

Reads the capture written by a test (one hex digit per sample, I sign, I
magnitude, Q sign, Q magnitude from bit 3 down) and a grid file, and writes
the power map maximum of every bin together with the overall best bin and
code cell. The map uses the ideal replica, no fixed-point scaling and the
same code-Doppler cell compensation as the hardware.

A grid may name a probe cell, whose peak-to-mean ratio is then written for
every bin, and a stronger satellite of the capture. With a probe cell and a
code window (window_start and cells) the probe's peak is also written over the
mean of the window's cells over every bin of the grid, the floor that a search
limited to its window would take. For the stronger satellite the same map is
made from its noiseless signal, and the leakage at each bin's best cell is
written in dB relative to the satellite's own correlation peak.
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


def wipe_off(x, edge, signs):
    """Return the capture with the given data bits removed.

    Bit j covers capture samples edge + 40,960 j to edge + 40,960 j + 40,959,
    and a sign of 1 negates it. Samples outside the bits are left as they are.
    """
    bit = np.floor_divide(np.arange(len(x)) - edge, 40960)
    held = (bit >= 0) & (bit < len(signs))
    factor = np.ones(len(x))
    factor[held] = 1.0 - 2.0 * np.asarray(signs, dtype=np.float64)[bit[held]]
    return x * factor


def fold(span, doppler, slip):
    """Fold a block onto 2,048 cells, optionally following the code Doppler.

    With slip the block keeps the code delay of its first sample, as the
    datapath does: a sample whose slip count grows is dropped, and the others
    go to cell n - s(n) with s(n) = floor(n d + 1/2), d = -Doppler / L1.
    """
    if not slip:
        return span.reshape(-1, 2048).sum(axis=0)
    n = np.arange(len(span))
    count = np.floor(n * (-doppler / CARRIER_HZ) + 0.5).astype(np.int64)
    keep = np.ones(len(span), dtype=bool)
    keep[1:] = count[1:] != count[:-1] + 1
    folded = np.zeros(2048, dtype=np.complex128)
    np.add.at(folded, (n[keep] - count[keep]) % 2048, span[keep])
    return folded


def search(x, prn, dopplers, k_ms, blocks, start_ms, probe_cell=None, slip=False, window=None):
    code_spectrum = np.conj(np.fft.fft(replica(prn)))
    n = np.arange(2048 * k_ms)
    rows = []
    probes = []
    window_means = []
    for doppler in dopplers:
        total = np.zeros(2048)
        for b in range(blocks):
            first = (start_ms + b * k_ms) * 2048
            span = x[first:first + 2048 * k_ms] * np.exp(-2j * np.pi * doppler * n / SAMPLE_RATE)
            folded = fold(span, doppler, slip)
            corr = np.fft.ifft(np.fft.fft(folded) * code_spectrum) * 2048
            power = np.abs(corr) ** 2
            shift = int(np.floor(b * k_ms * 2048 * doppler / CARRIER_HZ + 0.5))
            total += np.roll(power, shift)
        cell = int(np.argmax(total))
        if probe_cell is not None:
            # Take the strongest cell within 1.5 cells of the probe
            near = np.arange(int(np.ceil(probe_cell - 1.5)), int(np.floor(probe_cell + 1.5)) + 1)
            probe = int(near[np.argmax(total[near % 2048])]) % 2048
            probes.append((doppler, probe, float(total[probe]) / float(total.mean()), total[probe]))
        if window is not None:
            window_means.append(total[(window[0] + np.arange(window[1])) % 2048].mean())
        rows.append((doppler, cell, float(total[cell]), float(total.mean())))

    # Divide each probe peak by the pass floor, the mean of the window over every bin
    window_probes = []
    if window is not None and probe_cell is not None:
        floor = float(np.mean(window_means))
        window_probes = [(doppler, probe, float(power) / floor) for doppler, probe, _, power in probes]
    probes = [(doppler, probe, ratio) for doppler, probe, ratio, _ in probes]
    return rows, probes, window_probes


def source_signal(source, region_ms, length_ms):
    """Return the noiseless signal of a satellite at the acquisition samples of a region."""
    n = np.arange(2048 * length_ms)
    ms = region_ms + n // 2048
    fe_sample = 2.0 * (8184.0 * ms + (1023.0 * (n % 2048) + 511.0) / 256.0) - 4.0
    t = fe_sample / 16.368e6
    g1 = mls([3, 10])
    g2 = np.roll(mls([2, 3, 6, 8, 9, 10]), G2_DELAY[source["prn"] - 1])
    code = 1 - 2 * (g1 ^ g2)
    x = np.zeros(len(n), dtype=np.complex128)
    for delay, gain_db, phase in source["paths"]:
        chips = 1.023e6 * t * (1.0 + source["doppler_hz"] / CARRIER_HZ) - source["delay_chips"] - delay
        x += 10.0 ** (gain_db / 20.0) * code[np.floor(chips).astype(np.int64) % 1023] * np.exp(
            2j * np.pi * (source["doppler_hz"] * t + phase))
    return x


def leakage(x, grid, rows):
    """Return the leakage of the stronger satellite at each bin's best cell.

    The level is in dB below the satellite's own correlation peak. The ratio is
    the peak-to-mean ratio that the leakage alone would give in the capture,
    with the satellite's power measured by its own search.
    """
    source = grid["source"]
    clean = source_signal(source, source["region_ms"], grid["start_ms"] + grid["k_ms"] * grid["n"])
    own = float((2048 * 2048 * grid["k_ms"]) ** 2 * grid["n"])
    seen = leak_map(x, source["prn"], source["doppler_hz"], grid["k_ms"], grid["n"],
                    grid["start_ms"])
    gain = (seen.max() - seen.mean()) / own
    result = []
    for doppler, cell, _, mean in rows:
        total = leak_map(clean, grid["prn"], doppler, grid["k_ms"], grid["n"], grid["start_ms"])
        level = 10.0 * np.log10(max(total[cell], 1e-12) / own)
        result.append((level, 1.0 + gain * total[cell] / mean))
    return result


def leak_map(x, prn, doppler, k_ms, blocks, start_ms):
    """Return the power map of one bin without normalization."""
    code_spectrum = np.conj(np.fft.fft(replica(prn)))
    n = np.arange(2048 * k_ms)
    total = np.zeros(2048)
    for b in range(blocks):
        first = (start_ms + b * k_ms) * 2048
        span = x[first:first + 2048 * k_ms] * np.exp(-2j * np.pi * doppler * n / SAMPLE_RATE)
        folded = span.reshape(k_ms, 2048).sum(axis=0)
        corr = np.fft.ifft(np.fft.fft(folded) * code_spectrum) * 2048
        shift = int(np.floor(b * k_ms * 2048 * doppler / CARRIER_HZ + 0.5))
        total += np.roll(np.abs(corr) ** 2, shift)
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--capture", required=True)
    parser.add_argument("--grid", required=True,
                        help="JSON: prn, dopplers, k_ms, n, start_ms, optional bit_edge and bit_signs")
    parser.add_argument("--out", required=True)
    parser.add_argument("--slip", action="store_true",
                        help="follow the code Doppler inside each block as the datapath does")
    args = parser.parse_args()
    x = read_capture(args.capture)
    with open(args.grid) as f:
        grid = json.load(f)
    print(f"float_search: {len(x)} samples, PRN {grid['prn']}, {len(grid['dopplers'])} bins")
    if "bit_signs" in grid:
        print(f"float_search: wiping off {len(grid['bit_signs'])} data bits from sample "
              f"{grid['bit_edge']}")
        x = wipe_off(x, grid["bit_edge"], grid["bit_signs"])
    window = (grid["window_start"], grid["cells"]) if "cells" in grid else None
    rows, probes, window_probes = search(x, grid["prn"], grid["dopplers"], grid["k_ms"], grid["n"],
                                         grid["start_ms"], grid.get("probe_cell"), args.slip,
                                         window)
    best = max(range(len(rows)), key=lambda r: rows[r][2] / rows[r][3])
    with open(args.out, "w") as f:
        for index, (doppler, cell, peak, mean) in enumerate(rows):
            f.write(f"bin {index} {doppler} {cell} {peak / mean:.4f}\n")
        for index, (doppler, cell, ratio) in enumerate(probes):
            f.write(f"probe {index} {doppler} {cell} {ratio:.4f}\n")
        for index, (doppler, cell, ratio) in enumerate(window_probes):
            f.write(f"window {index} {doppler} {cell} {ratio:.4f}\n")
        if "source" in grid:
            for index, (level, ratio) in enumerate(leakage(x, grid, rows)):
                f.write(f"leak {index} {rows[index][0]} {rows[index][1]} {level:.2f} {ratio:.4f}\n")
        f.write(f"best {best} {rows[best][0]} {rows[best][1]} {rows[best][2] / rows[best][3]:.4f}\n")
    print(f"float_search: best bin {best} Doppler {rows[best][0]} Hz cell {rows[best][1]} "
          f"peak to mean {rows[best][2] / rows[best][3]:.2f}")


if __name__ == "__main__":
    main()
