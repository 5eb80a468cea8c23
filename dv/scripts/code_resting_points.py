#!/usr/bin/env python3
"""Noise-free DLL resting points of the correlator lane at 0 Hz.

A satellite at 0 Hz is passed through the front-end model's band-limiting
filter, the DFE mixer and half-band filter, and correlated in floating point
with three early and late replicas 1/8 chip apart: the lane's soft replica
with its 8-bit weight, the exact mean of the code over the sample, and the
band-limited code itself. The zero of the early-minus-late envelope
discriminator is found by bisection for each chip-edge position, and its
spread over the positions is the code-phase-dependent bias of that replica.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from model_selftest_ref import ca_codes  # noqa: E402

FE_RATE = 16.368e6
CHIP_RATE = 1.023e6
SAMPLES = 16368
HALF_BAND = np.array([3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3]) / 512.0
FILTER_HALF_CHIPS = 4
FILTER_STEPS = 256
HARMONICS = np.arange(-SAMPLES // 2, SAMPLES // 2)


def impulse_response(bandwidth):
    """Blackman-windowed sinc of the front-end model, per 1/256 chip."""
    u = np.arange(-FILTER_HALF_CHIPS * FILTER_STEPS,
                  FILTER_HALF_CHIPS * FILTER_STEPS + 1) / FILTER_STEPS
    cutoff = 0.5 * bandwidth / CHIP_RATE
    h = np.sinc(2 * cutoff * u) * np.blackman(len(u))
    return u, h / h.sum()


def code_spectrum(code):
    """Fourier series of one code period of rectangular chips, 1 kHz apart."""
    spectrum = np.fft.fft(code)[HARMONICS % 1023] / 1023
    return spectrum * np.sinc(HARMONICS / 1023) * np.exp(-1j * np.pi * HARMONICS / 1023)


def received(spectrum, gain, delay):
    """Front-end samples of one period of the filtered code delayed by delay chips."""
    shift = np.exp(-2j * np.pi * HARMONICS * 1e3 * delay / CHIP_RATE)
    return (np.fft.ifft(np.fft.ifftshift(spectrum * gain * shift)) * SAMPLES).real


def dfe(x):
    """Mix the IF at a quarter of the sample rate to baseband, filter and decimate."""
    k = np.arange(SAMPLES)
    mixed = 2 * x * np.cos(np.pi * k / 2) * np.exp(-0.5j * np.pi * k)
    filtered = np.convolve(np.concatenate([mixed[-10:], mixed]), HALF_BAND, "valid")
    return filtered[1::2]


def make_replicas(code, u, h):
    """Return the three replica functions of the prompt-relative code phase."""
    fine = np.repeat(code, FILTER_STEPS).astype(float)
    kernel = np.zeros(len(fine))
    kernel[:len(h)] = h
    kernel = np.roll(kernel, -(len(h) // 2))
    smooth = np.real(np.fft.ifft(np.fft.fft(fine) * np.fft.fft(kernel)))

    def lane(phase):
        whole = np.floor(phase).astype(int)
        sixteenths = (phase - whole) * 16
        weight = np.where(sixteenths >= 14, np.floor((sixteenths - 14) * 128), 0)
        a, b = code[whole % 1023], code[(whole + 1) % 1023]
        return (a * (256 - weight) + b * weight) / 256

    def mean(phase):
        whole = np.floor(phase).astype(int)
        weight = np.clip((phase - whole - 0.875) * 8, 0, 1)
        return code[whole % 1023] * (1 - weight) + code[(whole + 1) % 1023] * weight

    def matched(phase):
        # Sample the filtered code at the centre of the box that the other two average
        x = ((phase + 1 / 16) % 1023) * FILTER_STEPS
        i = np.floor(x).astype(int)
        a = x - i
        return smooth[i % len(smooth)] * (1 - a) + smooth[(i + 1) % len(smooth)] * a

    return {"lane": lane, "mean": mean, "matched": matched}


def resting_point(y, replica, guess):
    """Bisect for the prompt phase of sample 0 where early and late envelopes are equal."""
    n = np.arange(len(y)) / 8.0

    def disc(theta):
        early = abs(np.sum(y * replica(n + theta + 1 / 16)))
        late = abs(np.sum(y * replica(n + theta - 1 / 16)))
        return (early - late) / (early + late)

    low, high = guess - 0.05, guess + 0.05
    f_low = disc(low)
    for _ in range(40):
        mid = 0.5 * (low + high)
        f_mid = disc(mid)
        if np.sign(f_mid) == np.sign(f_low):
            low, f_low = mid, f_mid
        else:
            high = mid
    return 0.5 * (low + high)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bandwidth", type=float, default=2.0e6,
                        help="double-sided front-end bandwidth in Hz, 0 for none")
    parser.add_argument("--prn", type=int, default=11)
    parser.add_argument("--positions", type=int, default=16,
                        help="chip-edge positions spread evenly over one DFE sample")
    args = parser.parse_args()

    code = 1 - 2 * ca_codes()[args.prn - 1]
    u, h = impulse_response(args.bandwidth) if args.bandwidth > 0 else (None, None)
    spectrum = code_spectrum(code)
    if args.bandwidth > 0:
        gain = (h[None, :] * np.exp(-2j * np.pi * (HARMONICS * 1e3 / CHIP_RATE)[:, None]
                                    * u[None, :])).sum(axis=1).real
        loss = 10 * np.log10(np.sum(np.abs(spectrum * gain) ** 2) / np.sum(np.abs(spectrum) ** 2))
        print(f"code_resting_points: {args.bandwidth / 1e6:.1f} MHz filter, signal power {loss:.2f} dB")
        replicas = make_replicas(code, u, h)
    else:
        replicas = make_replicas(code, *impulse_response(16 * CHIP_RATE))
        del replicas["matched"]
    print("code_resting_points: edge position (chip before a DFE sample), resting error in chip")

    results = {name: [] for name in replicas}
    positions = (np.arange(args.positions) + 0.5) / (8 * args.positions)
    for position in positions:
        delay = 100.0 + position
        if args.bandwidth > 0:
            x = received(spectrum, gain, delay)
        else:
            phase = np.arange(SAMPLES) * CHIP_RATE / FE_RATE - delay
            x = code[np.floor(phase).astype(int) % 1023].astype(float)
        y = dfe(x)
        # Sample n of the DFE is centred on front-end sample 2n - 4
        truth = -0.25 - delay
        row = []
        for name, replica in replicas.items():
            error = resting_point(y, replica, truth - 1 / 16) - truth
            results[name].append(error)
            row.append(f"{name} {error:+.5f}")
        print(f"code_resting_points: {position:.5f}  " + "  ".join(row))
    for name, errors in results.items():
        errors = np.array(errors)
        print(f"code_resting_points: {name:8s} replica: spread {errors.max() - errors.min():.5f} chip, "
              f"mean {errors.mean():+.5f} chip")


if __name__ == "__main__":
    main()
