#!/usr/bin/env python3
"""Handoff accuracy of the verification phase."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from model_selftest_ref import ca_codes  # noqa: E402

SEED = 20260
FE_RATE = 16.368e6
CHIP_RATE = 1.023e6
CHIPS_PER_SECOND_PER_HZ = CHIP_RATE / 1575.42e6
FE_SAMPLES = 16368
DFE_SAMPLES = 8184
CELLS = 2048
HALF_BAND = np.array([3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3]) / 512.0
FILTER_HALF_CHIPS = 4
FILTER_STEPS = 256
POSITIONS = 128
HOME_CELL = 600
WINDOW = 64
CHECKED = 32
NEAR = 3
NOISE_UNITS = 32
BIN_HZ = 1000
DOPPLER_LIMIT_HZ = 25
CODE_LIMIT_CHIPS = 0.1
REPLICA_CENTRE_CHIPS = 1 / 16
TARGET_SHARE = 0.95

# Verification settings at the limits: verify_k_ms, verify_step_hz, verify_n, verify_margin, dB
LIMITS = [(4, 100, 1, 80, 20.0), (4, 100, 2, 68, 17.0), (4, 100, 4, 56, 14.0),
          (8, 50, 1, 80, 20.0), (8, 50, 2, 68, 17.0), (8, 50, 4, 56, 14.0)]


# Integer measures of the scheduler
def lam(x):
    x = np.asarray(x, dtype=np.int64)
    safe = np.maximum(x, 2)
    e = np.frexp(safe.astype(np.float64))[1].astype(np.int64) - 1
    value = 256 * e + (((safe - (np.int64(1) << e)) << 8) >> e)
    return np.where(x <= 1, 0, value)


def mu(margin):
    return (margin * 5443 + 128) >> 8


def quotient(a, d):
    with np.errstate(divide="ignore"):
        q = np.minimum(8, (16 * a) // np.maximum(d, 1))
    return np.where(d == 0, 0, q)


def offset(minus, centre, plus):
    n = plus - minus
    d = 2 * (2 * centre - minus - plus)
    return np.sign(n) * quotient(np.abs(n), d)


# Correlation shape behind the front end, the DFE and the resampler
def filtered_codes(code, delays, bandwidth):
    """Return front-end samples of the baseband code for each delay in chips."""
    position = np.arange(FE_SAMPLES)[None, :] * CHIP_RATE / FE_RATE - delays[:, None]
    if bandwidth <= 0:
        return code[np.floor(position).astype(np.int64) % 1023].astype(float)

    # Build the step response of the front-end model's windowed sinc
    points = 2 * FILTER_HALF_CHIPS * FILTER_STEPS + 1
    u = np.arange(points) / FILTER_STEPS - FILTER_HALF_CHIPS
    impulse = np.sinc(bandwidth / CHIP_RATE * u) * np.blackman(points)
    impulse /= impulse.sum()
    step = 0.5 * impulse[0] + np.concatenate([[0.0], np.cumsum(0.5 * (impulse[:-1] + impulse[1:]))])

    # Sum the chip edges within the filter span, as the front-end model does
    first = np.ceil(position - FILTER_HALF_CHIPS).astype(np.int64)
    value = code[(first - 1) % 1023].astype(float)
    for k in range(2 * FILTER_HALF_CHIPS + 1):
        boundary = first + k
        change = code[boundary % 1023] - code[(boundary - 1) % 1023]
        table = (position - boundary + FILTER_HALF_CHIPS) * FILTER_STEPS
        index = np.clip(np.floor(table).astype(np.int64), 0, points - 2)
        fraction = table - index
        response = step[index] + fraction * (step[index + 1] - step[index])
        response = np.where(table <= 0, 0.0, np.where(index >= points - 2, 1.0, response))
        value += np.where(position + FILTER_HALF_CHIPS >= boundary, change * response, 0.0)
    return value


def interval_bounds():
    j = np.arange(CELLS)
    return (1023 * j + 255) // 256, (1023 * (j + 1) + 255) // 256 - 1


def acquisition(fe):
    """Half-band filter and decimate, then sum each resampler interval."""
    padded = np.concatenate([fe[:, -10:], fe], axis=1)
    dfe = np.zeros((fe.shape[0], DFE_SAMPLES))
    for t, tap in enumerate(HALF_BAND):
        if tap != 0:
            dfe += tap * padded[:, 11 - t:11 - t + 2 * DFE_SAMPLES:2]
    first, last = interval_bounds()
    total = np.concatenate([np.zeros((fe.shape[0], 1)), np.cumsum(dfe, axis=1)], axis=1)
    return total[:, last + 1] - total[:, first]


def shape_table(bandwidth, code, replica):
    """Correlations at the cells near the peak for POSITIONS sub-cell positions.

    The code epoch lies at HOME_CELL + u in the handoff's own terms, so the
    true code phase at the first DFE sample of the ms is -(1,023 (HOME_CELL +
    u) + 511) / 2,048 chip. DFE sample n is centred on front-end sample 2n - 4.
    """
    u = np.arange(POSITIONS) / POSITIONS
    delays = (1023 * (HOME_CELL + u) + 511) / 2048 - 0.25
    acq = acquisition(filtered_codes(code, delays, bandwidth))
    corr = np.fft.ifft(np.fft.fft(acq, axis=1) * np.conj(np.fft.fft(replica))[None, :], axis=1).real
    peak = np.argmax(corr, axis=1)
    lags = (peak[:, None] + np.arange(-NEAR, NEAR + 1)[None, :]) % CELLS
    near = corr[np.arange(POSITIONS)[:, None], lags]
    scale = near.max()
    energy = np.sum(corr ** 2, axis=1) / scale ** 2
    return u, peak, near / scale, energy, scale


def lag_covariance(replica):
    """Noise covariance of the correlation over neighbouring cells.

    The front-end noise is white and the mixer keeps its power, so the DFE
    noise has the covariance of the half-band taps at even spacings. The
    acquisition noise is taken as stationary and circular, with the
    covariance of the interval sums averaged over the ms.
    """
    dfe_cov = {d: np.sum(HALF_BAND[max(0, -2 * d):11 - max(0, 2 * d)]
                         * HALF_BAND[max(0, 2 * d):11 + min(0, 2 * d)]) for d in range(-5, 6)}
    first, last = interval_bounds()
    acq_cov = np.zeros(5)
    for j in range(CELLS - 4):
        own = np.arange(first[j], last[j] + 1)
        for x in range(5):
            other = np.arange(first[j + x], last[j + x] + 1)
            gaps = (other[None, :] - own[:, None]).ravel()
            acq_cov[x] += sum(dfe_cov.get(int(g), 0.0) for g in gaps)
    acq_cov /= CELLS - 4
    acq_cov = np.concatenate([acq_cov[:0:-1], acq_cov])

    # Correlate with the replica
    spectrum = np.fft.fft(replica)
    replica_auto = np.fft.ifft(spectrum * np.conj(spectrum)).real
    lags = np.arange(-2 * NEAR, 2 * NEAR + 1)
    out = np.array([np.sum(acq_cov * replica_auto[(d + np.arange(-4, 5)) % CELLS]) for d in lags])
    variance = out[2 * NEAR]
    index = np.arange(2 * NEAR + 1)
    matrix = out[index[:, None] - index[None, :] + 2 * NEAR] / variance
    return matrix, np.sum((out / variance) ** 2), variance, acq_cov[5] / acq_cov[4]


def factor(matrix):
    values, vectors = np.linalg.eigh(matrix)
    return vectors * np.sqrt(np.maximum(values, 0))[None, :]


# Coherent response of one block over the verification slots
def segment(omega, start, end):
    """Integral of exp(j omega v) from start to end, over a block of length 1."""
    small = np.abs(omega) < 1e-9
    safe = np.where(small, 1.0, omega)
    value = (np.exp(1j * safe * end) - np.exp(1j * safe * start)) / (1j * safe)
    return np.where(small, end - start, value)


def block_response(doppler, slots_hz, k_ms, blocks, rng, data_bits):
    """Return the signal response of every block and slot, shape (trials, blocks, slots).

    With data bits the edges fall every 20 ms from a uniform first edge, and
    each edge reverses the sign with probability one half.
    """
    trials = doppler.size
    omega = 2 * np.pi * (doppler[:, None] - slots_hz[None, :]) * k_ms * 1e-3
    response = np.empty((trials, blocks, slots_hz.size), dtype=np.complex128)
    first_edge = rng.uniform(0, 20, trials)
    for b in range(blocks):
        whole = segment(omega, 0.0, 1.0)
        if not data_bits:
            response[:, b, :] = whole
            continue
        start = b * k_ms
        count = np.floor((start + k_ms - first_edge) / 20)
        edge = first_edge + 20 * count
        inside = (edge > start) & (edge < start + k_ms)
        flip = inside & (rng.random(trials) < 0.5)
        split = np.where(inside, (edge - start) / k_ms, 1.0)[:, None]
        before = segment(omega, 0.0, split)
        response[:, b, :] = np.where(flip[:, None], 2 * before - whole, whole)
    return response


class Verification:
    """One verification pass of 2V + 1 slots on a given correlation shape.

    In each block the seven cells nearest the peak carry the signal's
    coherent response of the slot times the correlation shape, plus complex
    Gaussian noise whose covariance is the product of the block's kernel over
    the slots and the lag covariance over the cells. The other 57 cells of
    the window hold noise alone, independent over slots. Powers are scaled so
    that the mean noise of a cell is 32 units per block and rounded per block.
    The floor adds the signal energy of every frame to the noise mean, with
    the noise fluctuation of all cells of the pass as a normal deviate.
    """

    def __init__(self, shape, noise, k_ms, step_hz, blocks, margin, bin_hz=BIN_HZ, steps=None):
        self.u, self.peak, self.near, self.energy, _ = shape
        self.lag_cov, self.lag_energy = noise[0], noise[1]
        self.k_ms, self.step_hz, self.blocks, self.margin = k_ms, step_hz, blocks, margin
        self.bin_hz = bin_hz
        self.steps = steps if steps else (bin_hz // 2 + step_hz) // step_hz
        self.slots = 2 * self.steps + 1
        self.slots_hz = step_hz * (np.arange(self.slots) - self.steps)
        spacing = self.slots_hz[:, None] - self.slots_hz[None, :]
        self.slot_cov = segment(-2 * np.pi * spacing * k_ms * 1e-3, 0.0, 1.0)
        self.slot_factor = factor(self.slot_cov)
        self.lag_factor = factor(self.lag_cov)

    def run(self, amplitude2, trials, rng, data_bits=False):
        """Return per trial: Doppler error, true code error, peak over floor in dB, confirmed."""
        position = rng.integers(0, POSITIONS, trials)
        doppler = rng.uniform(-self.bin_hz / 2, self.bin_hz / 2, trials)
        response = block_response(doppler, self.slots_hz, self.k_ms, self.blocks, rng, data_bits)

        # Near cells, each block with its noise correlated over slots and cells
        shape = (trials, self.blocks, self.slots, 2 * NEAR + 1)
        z = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)
        noise = np.matmul(np.matmul(self.slot_factor, z), self.lag_factor.T)
        signal = np.sqrt(amplitude2) * response[..., None] * self.near[position][:, None, None, :]
        block_power = np.rint(NOISE_UNITS * np.abs(signal + noise) ** 2).astype(np.int64)
        quiet = rng.gamma(self.blocks, 1.0, (trials, self.slots, WINDOW))
        powers = np.rint(NOISE_UNITS * quiet).astype(np.int64)
        powers[:, :, CHECKED - NEAR:CHECKED + NEAR + 1] = block_power.sum(axis=1)

        # Floor of the pass over every cell of every slot and block
        cells = self.slots * CELLS
        mean = cells * self.blocks
        spread = np.sqrt(CELLS * self.blocks * np.sum(np.abs(self.slot_cov) ** 2) * self.lag_energy)
        total = mean + spread * rng.standard_normal(trials)
        total += amplitude2 * np.sum(np.abs(response) ** 2, axis=(1, 2)) * self.energy[position]
        floor = np.floor(NOISE_UNITS * total).astype(np.int64) // cells

        # Peak slot, Doppler interpolation
        best = powers.max(axis=2)
        slot = np.argmax(best, axis=1)
        rows = np.arange(trials)
        p0 = best[rows, slot]
        inner = (slot > 0) & (slot < self.slots - 1)
        minus = best[rows, np.maximum(slot - 1, 0)]
        plus = best[rows, np.minimum(slot + 1, self.slots - 1)]
        delta_f = np.where(inner, offset(minus, p0, plus), 0)
        refined = self.slots_hz[slot] + (delta_f * self.step_hz) // 16
        doppler_error = refined - doppler

        # Peak cell and its neighbours among the bin's four peaks
        bin_cells = powers[rows, slot]
        order = np.argsort(-bin_cells, axis=1, kind="stable")[:, :4]
        cell = order[:, 0]
        listed = bin_cells[rows[:, None], order]
        left = np.where(order[:, 1:] == (cell - 1)[:, None], listed[:, 1:], -1)
        right = np.where(order[:, 1:] == (cell + 1)[:, None], listed[:, 1:], -1)
        left = np.where((left >= 0).any(axis=1), left[rows, np.argmax(left >= 0, axis=1)], 0)
        right = np.where((right >= 0).any(axis=1), right[rows, np.argmax(right >= 0, axis=1)], 0)
        delta_c = offset(left, p0, right)
        refined_cell = self.peak[position] + (cell - CHECKED) + delta_c / 16
        code_error = -1023 * (refined_cell - HOME_CELL - self.u[position]) / 2048

        confirmed = (lam(p0) - lam(floor) >= mu(self.margin)) & (np.abs(cell - CHECKED) <= 2)
        over = 10 * np.log10(np.maximum(p0, 1) / np.maximum(floor, 1))
        return doppler_error, code_error, over, confirmed


def calibrate(verification, level_db, rng, trials):
    """Find the signal whose mean peak over the floor is level_db."""
    amplitude2 = 10 ** (level_db / 10) * verification.blocks
    for _ in range(4):
        over = verification.run(amplitude2, trials, rng)[2]
        amplitude2 *= 10 ** ((level_db - over.mean()) / 10)
    return amplitude2


def cn0(amplitude2, k_ms, scale, variance):
    """C/N0 of an ideal front end, without 2-bit quantization, that gives the signal."""
    return 10 * np.log10(amplitude2 * FE_RATE * variance / (k_ms * scale ** 2))


def noise_free_bias(shape):
    """Code error of the handoff without noise at every sub-cell position."""
    u, peak, near, _, _ = shape
    powers = np.rint(near ** 2 * 2 ** 20).astype(np.int64)
    delta_c = offset(powers[:, NEAR - 1], powers[:, NEAR], powers[:, NEAR + 1])
    return -1023 * (peak + delta_c / 16 - HOME_CELL - u) / 2048


def holding_time(errors):
    """Longest time after the span with 95% of the errors within the code limit at 25 Hz."""
    rate = DOPPLER_LIMIT_HZ * CHIPS_PER_SECOND_PER_HZ
    times = np.arange(0, 60.0, 0.01)
    for sign in (1, -1):
        moved = np.abs(errors[None, :] + sign * rate * times[:, None])
        share = np.mean(moved <= CODE_LIMIT_CHIPS, axis=1)
        failing = np.nonzero(share < TARGET_SHARE)[0]
        times = times[:failing[0]] if failing.size else times
    return times[-1] if times.size else None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--trials", type=int, default=20000, help="trials per configuration")
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    code = 1 - 2 * ca_codes()[0]
    replica = code[(1023 * np.arange(CELLS)) // 2048].astype(float)

    # Correlation shapes and noise
    print(f"handoff_accuracy: correlation shapes of PRN 1 over {POSITIONS} sub-cell positions")
    filters = ((0.0, "no front-end filter"), (2.0e6, "2 MHz front-end filter"))
    shapes = {bandwidth: shape_table(bandwidth, code, replica) for bandwidth, _ in filters}
    noise = lag_covariance(replica)
    variance = noise[2]
    print(f"handoff_accuracy: noise correlation of neighbouring cells {noise[0][NEAR, NEAR + 1]:.3f}, "
          f"of neighbouring acquisition samples {noise[3]:.3f}")
    for bandwidth, label in filters:
        print(f"handoff_accuracy: {label}: matched frame energy {shapes[bandwidth][3].mean():.2f} "
              f"times the largest peak")

    # Doppler and code phase at the limits
    print(f"handoff_accuracy: {args.trials} trials per row, satellite uniform over a {BIN_HZ} Hz bin, "
          f"signal set so that the mean peak over the floor is at the limit, confirmed candidates counted")
    failures = []
    codes = {bandwidth: [] for bandwidth, _ in filters}
    for k_ms, step_hz, blocks, margin, level in LIMITS:
        for bandwidth, label in filters:
            check = Verification(shapes[bandwidth], noise, k_ms, step_hz, blocks, margin)
            name = (f"verify_k_ms {k_ms}, {check.steps} steps of {step_hz} Hz, verify_n {blocks}, "
                    f"verify_margin {margin}, {label}")
            amplitude2 = calibrate(check, level, rng, 3000)
            ideal = cn0(amplitude2, k_ms, shapes[bandwidth][4], variance)
            plain = run_trials(check, amplitude2, args.trials, rng, False)
            share = share_within(plain)
            codes[bandwidth].append((k_ms, blocks, plain[1][plain[3]]))
            print(f"handoff_accuracy: {name}: peak {level:.0f} dB (ideal {ideal:.1f} dB-Hz), "
                  f"confirmed {plain[3].mean():.3f}, Doppler within 25 Hz {share:.4f}")
            if not share >= TARGET_SHARE:
                failures.append(name)
            if bandwidth == 0.0:
                continue

            # Data bits at the limit and above it
            for gain_db in (0, 10, 20):
                bits = run_trials(check, amplitude2 * 10 ** (gain_db / 10), args.trials, rng, True)
                print(f"handoff_accuracy:   50 bit/s data without wipe-off, signal {gain_db:+d} dB: "
                      f"confirmed {bits[3].mean():.3f}, Doppler within 25 Hz {share_within(bits):.4f}")

    # Code error without noise by sub-cell position
    for bandwidth, label in filters:
        bias = noise_free_bias(shapes[bandwidth])
        print(f"handoff_accuracy: {label}: code error without noise by sub-cell position, chip "
              f"(positive ahead of the received code)")
        for row in range(0, POSITIONS, 32):
            values = " ".join(f"{value:+.4f}" for value in bias[row:row + 32:4])
            print(f"handoff_accuracy:   u {row / POSITIONS:.3f} to {(row + 28) / POSITIONS:.3f} "
                  f"in steps of 1/32: {values}")
        print(f"handoff_accuracy: {label}: mean {bias.mean():+.4f} chip, from {bias.min():+.4f} to "
              f"{bias.max():+.4f}, rms {np.sqrt(np.mean(bias ** 2)):.4f}")

    # Code error at the span and its growth with a 25 Hz error
    rate = DOPPLER_LIMIT_HZ * CHIPS_PER_SECOND_PER_HZ
    print(f"handoff_accuracy: code error at the span, confirmed candidates at the limits; a locked "
          f"prompt sits 1/16 chip behind the received code; 25 Hz moves the code {rate:.4f} chip/s")
    for bandwidth, label in filters:
        for k_ms, blocks, errors in codes[bandwidth]:
            prompt = errors + REPLICA_CENTRE_CHIPS
            growth = " ".join(f"{t} s {worst_quantile(errors, rate * t):.3f}" for t in (1, 2, 5))
            print(f"handoff_accuracy: {label}, verify_k_ms {k_ms} verify_n {blocks}: received code mean "
                  f"{errors.mean():+.4f}, 95% within {np.quantile(np.abs(errors), 0.95):.4f}, "
                  f"{np.mean(np.abs(errors) <= CODE_LIMIT_CHIPS):.3f} within 0.1 chip, 0.1 chip held "
                  f"for {describe(holding_time(errors))}; locked prompt mean {prompt.mean():+.4f}, "
                  f"95% within {np.quantile(np.abs(prompt), 0.95):.4f}; 95% bound after {growth} chip")

    # The verification of top_handoff_cold at an ideal 44 dB-Hz
    check = Verification(shapes[0.0], noise, 4, 50, 2, 68, bin_hz=500, steps=13)
    amplitude2 = 10 ** 4.4 * 4 * shapes[0.0][4] ** 2 / (FE_RATE * variance)
    result = run_trials(check, amplitude2, args.trials, rng, False)
    prompt = result[1][result[3]] + REPLICA_CENTRE_CHIPS
    print(f"handoff_accuracy: top_handoff_cold verification at an ideal 44 dB-Hz, no front-end filter: "
          f"against the locked prompt mean {prompt.mean():+.4f} chip, standard deviation "
          f"{prompt.std():.4f}, 5% to 95% from {np.quantile(prompt, 0.05):+.4f} to "
          f"{np.quantile(prompt, 0.95):+.4f} chip")

    if failures:
        for name in failures:
            print(f"handoff_accuracy: FAIL {name}: Doppler within {DOPPLER_LIMIT_HZ} Hz "
                  f"below {TARGET_SHARE:.0%}")
        return 1
    print(f"handoff_accuracy: PASS, Doppler within {DOPPLER_LIMIT_HZ} Hz in at least {TARGET_SHARE:.0%} "
          f"at every limit")
    return 0


def worst_quantile(errors, moved):
    return max(np.quantile(np.abs(errors + moved), 0.95), np.quantile(np.abs(errors - moved), 0.95))


def share_within(result):
    errors, _, _, confirmed = result
    if not confirmed.any():
        return 0.0
    return np.mean(np.abs(errors[confirmed]) <= DOPPLER_LIMIT_HZ)


def run_trials(check, amplitude2, trials, rng, data_bits, chunk=4000):
    parts = [check.run(amplitude2, min(chunk, trials - start), rng, data_bits)
             for start in range(0, trials, chunk)]
    return tuple(np.concatenate([part[i] for part in parts]) for i in range(4))


def describe(seconds):
    return "no time" if seconds is None else f"{seconds:.2f} s"


if __name__ == "__main__":
    sys.exit(main())
