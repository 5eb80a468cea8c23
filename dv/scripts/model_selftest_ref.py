#!/usr/bin/env python3
"""Write independent expected data for the model self test.

C/A codes by the G2 delay method, float FFTs of random frames, and the DFE
and resampler arithmetic in vectorized NumPy.
"""

import argparse
import os

import numpy as np

G2_DELAY = [5, 6, 7, 8, 17, 18, 139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
            469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862]


def mls(taps):
    """Return one period of the 10-stage sequence with the given feedback taps."""
    reg = [1] * 10
    out = []
    for _ in range(1023):
        out.append(reg[9])
        fb = 0
        for t in taps:
            fb ^= reg[t - 1]
        reg = [fb] + reg[:9]
    return np.array(out, dtype=np.int64)


def ca_codes():
    g1 = mls([3, 10])
    g2 = mls([2, 3, 6, 8, 9, 10])
    return [g1 ^ np.roll(g2, d) for d in G2_DELAY]


def write_ca(path):
    with open(path, "w") as f:
        for code in ca_codes():
            f.write("".join(str(int(c)) for c in code) + "\n")
    print(f"model_selftest_ref: wrote 32 C/A codes to {path}")


def write_fft(path, rng, frames):
    with open(path, "w") as f:
        f.write(f"{frames}\n")
        for n in range(frames):
            inverse = n % 2
            m = [0, 1, 2, 5, 9, 12, 13, 14, 15][n % 9]
            if m == 0:
                x = np.zeros(2048, dtype=np.complex128)
            else:
                bound = (1 << m) - 1
                x = rng.integers(-bound, bound + 1, 2048) + 1j * rng.integers(-bound, bound + 1, 2048)
                if n % 3 == 0:
                    tone = rng.integers(0, 2048)
                    x = np.round(bound * np.exp(2j * np.pi * tone * np.arange(2048) / 2048))
            xr = x.real.astype(np.int64)
            xi = x.imag.astype(np.int64)
            xc = xr + 1j * xi
            y = np.fft.ifft(xc) * 2048 if inverse else np.fft.fft(xc)
            y = y * 2.0 ** (-(m - 3))
            f.write(f"{inverse} {m}\n")
            for a, b in zip(xr, xi):
                f.write(f"{a} {b}\n")
            for v in y:
                f.write(f"{v.real:.6f} {v.imag:.6f}\n")
    print(f"model_selftest_ref: wrote {frames} FFT frames to {path}")


def rnd(v, s):
    if s == 0:
        return v
    return (v + (1 << (s - 1)) - (v < 0)) >> s


def dfe(codes, three_bit, if_freq, shift):
    sign = (codes >> 2) & 1
    mag = (codes & 3) if three_bit else ((codes >> 1) & 1)
    x = (2 * mag + 1) * np.where(sign == 1, -1, 1)
    a = np.arange(64)
    ctab = np.round(127 * np.cos(2 * np.pi * (2 * a + 1) / 128)).astype(np.int64)
    stab = np.round(127 * np.sin(2 * np.pi * (2 * a + 1) / 128)).astype(np.int64)
    k = np.arange(len(codes), dtype=np.uint64)
    phase = (k * np.uint64(if_freq)) & np.uint64(0xFFFFFFFF)
    index = (phase >> np.uint64(26)).astype(np.int64)
    mi = x * ctab[index]
    mq = -x * stab[index]
    h = np.array([3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3], dtype=np.int64)
    yi = np.convolve(mi, h)[: len(codes)]
    yq = np.convolve(mq, h)[: len(codes)]
    yi = yi[1::2]
    yq = yq[1::2]
    fi = np.array([rnd(int(v), 9) for v in yi])
    fq = np.array([rnd(int(v), 9) for v in yq])
    oi = np.clip([rnd(int(v), shift) for v in fi], -7, 7)
    oq = np.clip([rnd(int(v), shift) for v in fq], -7, 7)
    return np.array(oi), np.array(oq)


def resample(di, dq, first_start):
    """Intervals per millisecond from the DFE sample first_start on."""
    out = []
    threshold = 4
    updates = 0
    ms = 0
    start = first_start
    while start + 8184 <= len(di):
        if updates > 0:
            if count >= 1536 and threshold < 27:
                threshold += 1
            elif count < 1024 and threshold > 0:
                threshold -= 1
        updates += 1
        count = 0
        for j in range(2048):
            i0 = -(-1023 * j // 256)
            i1 = -(-1023 * (j + 1) // 256) - 1
            si = int(di[start + i0 : start + i1 + 1].sum())
            sq = int(dq[start + i0 : start + i1 + 1].sum())
            code = 0
            for s in (si, sq):
                large = abs(s) > threshold
                count = min(count + int(large), 8191)
                code = (code << 2) | ((s < 0) << 1) | int(large)
            out.append((ms, j, si, sq, code))
        start += 8184
        ms += 1
    return out


def write_dfe(path, rng, three_bit, if_freq, shift, count, first_start):
    codes = rng.integers(0, 8, count)
    # Bias the input with a tone so the sums are not all noise
    di, dq = dfe(codes, three_bit, if_freq, shift)
    acq = resample(di, dq, first_start)
    with open(path, "w") as f:
        f.write(f"{three_bit} {if_freq} {shift} {count} {first_start}\n")
        for c in codes:
            f.write(f"{c}\n")
        f.write(f"{len(di)}\n")
        for a, b in zip(di, dq):
            f.write(f"{a} {b}\n")
        f.write(f"{len(acq)}\n")
        for row in acq:
            f.write(" ".join(str(v) for v in row) + "\n")
    print(f"model_selftest_ref: wrote {count} front-end samples, {len(di)} DFE samples "
          f"and {len(acq)} acquisition samples to {path}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    write_ca(os.path.join(args.out, "ca_codes.txt"))
    write_fft(os.path.join(args.out, "fft_frames.txt"), rng, 18)
    write_dfe(os.path.join(args.out, "dfe_3bit.txt"), rng, 1, 1073741824 + 12345, 0, 3 * 16368 + 500, 37)
    write_dfe(os.path.join(args.out, "dfe_2bit.txt"), rng, 0, 1048576000, 2, 2 * 16368 + 200, 5)


if __name__ == "__main__":
    main()
