#!/usr/bin/env python3
"""Write the FFT testbench frames and their floating-point transforms.

frames.txt holds the frame count, then per frame a header line
"gap inverse mag_bits exponent user reset_after" and 2,048 lines "re im".
expected.txt holds per frame 2,048 lines "re im" in natural index order: the
exact transform of the integer input times 2^-(mag_bits - 3), times 256 and
rounded, so the testbench can compare in fractions of an output LSB.
"""

import argparse
import os

import numpy as np

POINTS = 2048
EXPECT_SCALE = 256
NO_RESET = -1


def bit_count(values):
    """Return the mag_bits a producer would report for these samples."""
    largest = int(np.max(np.abs(values))) if values.size else 0
    return min(15, largest.bit_length())


class Plan:
    """Collect frames and their schedule."""

    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.frames = []

    def add(self, name, data, inverse, gap=0, mag_bits=None, reset_after=NO_RESET):
        data = np.asarray(data, dtype=complex)
        re = np.round(data.real).astype(np.int64)
        im = np.round(data.imag).astype(np.int64)
        assert re.min() >= -32768 and re.max() <= 32767
        assert im.min() >= -32768 and im.max() <= 32767
        if mag_bits is None:
            mag_bits = bit_count(np.concatenate([re, im]))
        exponent = int(self.rng.integers(-100, 100))
        user = int(self.rng.integers(0, 1 << 16))
        self.frames.append(dict(name=name, re=re, im=im, inverse=int(inverse), gap=int(gap),
                                mag_bits=int(mag_bits), exponent=exponent, user=user,
                                reset_after=int(reset_after)))

    def random_frame(self, mag_bits):
        limit = (1 << mag_bits) - 1 if mag_bits < 15 else 32767
        low = -limit - (1 if mag_bits == 15 else 0)
        re = self.rng.integers(low, limit + 1, POINTS)
        im = self.rng.integers(low, limit + 1, POINTS)
        re[self.rng.integers(0, POINTS)] = -limit
        return re + 1j * im


def build_plan(seed):
    plan = Plan(seed)
    rng = plan.rng
    n = np.arange(POINTS)

    print("fft_reference: back-to-back frames")
    impulse = np.zeros(POINTS, complex)
    impulse[0] = 12000 - 7000j
    plan.add("impulse at 0", impulse, inverse=0)
    impulse = np.zeros(POINTS, complex)
    impulse[5] = 3 + 1j
    plan.add("small impulse at 5", impulse, inverse=1)
    plan.add("tone bin 37", np.round(8000 * np.exp(2j * np.pi * 37 * n / POINTS)), inverse=0)
    plan.add("tone bin 1000", np.round(8000 * np.exp(2j * np.pi * 1000 * n / POINTS)), inverse=1)
    corner = np.full(POINTS, -32768 - 32768j)
    plan.add("all -32768", corner, inverse=0, mag_bits=15)
    plan.add("all -32768 inverse", corner, inverse=1, mag_bits=15)
    plan.add("full-scale random", plan.random_frame(15), inverse=0)
    tone = np.clip(np.round(32768 * np.exp(2j * np.pi * 333 * n / POINTS)).real, -32768, 32767) + \
        1j * np.clip(np.round(32768 * np.exp(2j * np.pi * 333 * n / POINTS)).imag, -32768, 32767)
    plan.add("full-scale tone", tone, inverse=1)
    for mag_bits in (15, 13, 6, 0):
        # Square-wave phases that align every sample with bin 77, the largest growth
        angle = 2 * np.pi * 77 * n / POINTS
        level = 1 << mag_bits if mag_bits < 15 else 32767
        worst = level * (np.where(np.cos(angle) >= 0, 1, -1) +
                         1j * np.where(np.sin(angle) >= 0, 1, -1))
        plan.add(f"worst-case growth m={mag_bits}", worst, inverse=mag_bits % 2,
                 mag_bits=mag_bits)
    plan.add("all zero", np.zeros(POINTS), inverse=0, mag_bits=0)
    edge = plan.random_frame(5)
    edge[10] = -32 + 32j
    plan.add("components at -2^m and 2^m", edge, inverse=0, mag_bits=5)
    two_bit = rng.choice([-3, -1, 1, 3], POINTS) + 1j * rng.choice([-3, -1, 1, 3], POINTS)
    plan.add("2-bit samples", two_bit, inverse=0)
    summed = sum(rng.choice([-3, -1, 1, 3], POINTS) + 1j * rng.choice([-3, -1, 1, 3], POINTS)
                 for _ in range(4))
    plan.add("four summed blocks", summed, inverse=0)
    for index, mag_bits in enumerate(rng.permutation(16)):
        plan.add(f"random m={mag_bits}", plan.random_frame(int(mag_bits)), inverse=index % 2)

    print("fft_reference: frames with gaps")
    for gap in (1, 2, 17, 1000, 2047, 2200, 5000, 3):
        mag_bits = int(rng.integers(0, 16))
        plan.add(f"gap {gap}", plan.random_frame(mag_bits), inverse=gap % 2, gap=gap)

    print("fft_reference: resets")
    plan.add("reset after 700 samples", plan.random_frame(12), inverse=0, gap=0, reset_after=700)
    plan.add("first cycle after reset", plan.random_frame(11), inverse=1, gap=0)
    plan.add("back-to-back after reset", plan.random_frame(14), inverse=0, gap=0)
    plan.add("reset while in flight", plan.random_frame(9), inverse=1, gap=0,
             reset_after=POINTS + 1500)
    plan.add("first cycle after second reset", plan.random_frame(15), inverse=0, gap=0)
    plan.add("gap after reset", plan.random_frame(3), inverse=1, gap=40)
    plan.add("last frame flushes", plan.random_frame(10), inverse=0, gap=0)
    return plan


def expected(frame):
    data = frame["re"] + 1j * frame["im"].astype(float)
    if frame["inverse"]:
        result = np.fft.ifft(data) * POINTS
    else:
        result = np.fft.fft(data)
    return result * 2.0 ** (-(frame["mag_bits"] - 3))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=os.environ.get("BUILD", "."))
    parser.add_argument("--seed", type=int, default=2048)
    args = parser.parse_args()
    plan = build_plan(args.seed)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "frames.txt"), "w", encoding="ascii") as frames, \
            open(os.path.join(args.out, "expected.txt"), "w", encoding="ascii") as golden:
        frames.write(f"{len(plan.frames)}\n")
        for frame in plan.frames:
            frames.write(f"{frame['gap']} {frame['inverse']} {frame['mag_bits']} "
                         f"{frame['exponent']} {frame['user']} {frame['reset_after']}\n")
            frames.writelines(f"{re} {im}\n" for re, im in zip(frame["re"], frame["im"]))
            result = expected(frame) * EXPECT_SCALE
            golden.writelines(f"{int(round(re))} {int(round(im))}\n"
                              for re, im in zip(result.real, result.imag))
            print(f"fft_reference: frame '{frame['name']}' inverse {frame['inverse']} "
                  f"mag_bits {frame['mag_bits']} gap {frame['gap']}")
    print(f"fft_reference: wrote {len(plan.frames)} frames to {args.out}")


if __name__ == "__main__":
    main()
