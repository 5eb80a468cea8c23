#!/usr/bin/env python3
"""Pooled jitter figures of long top_jitter runs."""

import argparse
import math
import os
import sys
from collections import defaultdict

import numpy as np
from scipy import stats

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from model_selftest_ref import ca_codes  # noqa: E402

NCO_HZ = 8.184e6 / 2**32
IF_HZ = 4.092e6
CARRIER_HZ = 1575.42e6
CHIP_RATE = 1.023e6
FE_PER_MS = 16368
SUB_STEPS = 8
RESOLUTION = 1.0 / 1024.0
TARGET_SHARE = 0.2
RHO_LIMIT = math.exp(-1.0)

# Records left out at the start, five time constants 1 / (zeta w0) of the slowest carrier
# loop measured (the weak PLL of 5 Hz on 20 ms dumps, 190.6 ms), by the test plan
SETTLE_MS = 960


def read_run(path):
    """Return the parameters, satellites and error samples of one run."""
    params, sats, errors, complete, cn0 = {}, [], [], False, {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "param":
                params[fields[1]] = float(fields[2])
            elif fields[0] == "sat":
                sats.append({"index": int(fields[1]), "prn": int(fields[2]),
                             "cn0_dbhz": float(fields[3]), "doppler_hz": float(fields[4])})
            elif fields[0] == "error":
                errors.append((int(fields[1]), int(fields[2]), float(fields[3]),
                               float(fields[4]), int(fields[5]), int(fields[6])))
            elif fields[0] == "cn0":
                cn0[int(fields[1])] = (float(fields[2]), int(fields[3]))
            elif fields[0] == "end":
                complete = True
            else:
                sys.exit(f"jitter_stats: {path}:{number}: unparsed line: {line.strip()}")
    if not params or not sats:
        sys.exit(f"jitter_stats: {path}: no parameters or satellites")
    params["measured_cn0"] = cn0
    return params, sats, errors, complete


def filter_impulse(band_limit_hz, steps):
    """Return the front-end model's band-limiting filter, a Blackman-windowed sinc over
    +-4 chips with a gain of 0.5 at half the double-sided bandwidth, at steps points a chip
    and with a gain of 1 at the carrier."""
    points = 2 * 4 * steps + 1
    index = np.arange(points)
    chips = (index - 4 * steps) / steps
    window = (0.42 - 0.5 * np.cos(2 * np.pi * index / (points - 1))
              + 0.08 * np.cos(4 * np.pi * index / (points - 1)))
    impulse = window * np.sinc(band_limit_hz / CHIP_RATE * chips)
    return chips, impulse / impulse.sum()


def filter_gain(band_limit_hz):
    """Return the correlation of the filtered code with the unfiltered replica at zero delay,
    the filter's impulse response weighted by the triangle of the code's autocorrelation."""
    if band_limit_hz <= 0:
        return 1.0
    chips, impulse = filter_impulse(band_limit_hz, 256)
    return float(np.sum(impulse * np.clip(1.0 - np.abs(chips), 0.0, None)))


def effective_cn0(params, sats, index):
    """Return the C/N0 of one satellite after the 2-bit quantizer, with the others as noise.

    The quantizer input (thermal noise and every satellite) is taken as Gaussian.
    The output is its linear part g x plus a distortion uncorrelated with x
    (Bussgang), and the distortion is taken as white. The other satellites pass
    with the gain g and add C_j kappa to the noise density, with kappa = 2 / (3
    R_c) the spectral separation of two rectangular-chip codes. A band-limiting
    filter scales the wanted satellite's correlation by filter_gain(); it changes
    kappa by less than 0.02 dB at 2 MHz, which is left out.
    """
    if params.get("three_bit", 0):
        sys.exit("jitter_stats: only the 2-bit front end is modelled")
    sigma = params["noise_sigma"]
    rate = params["sample_rate"]
    n0 = 2.0 * sigma**2 / rate
    powers = [n0 * 10 ** (s["cn0_dbhz"] / 10) for s in sats]
    total = math.sqrt(sigma**2 + sum(powers))
    threshold = params["threshold"] * sigma
    density = stats.norm.pdf(threshold / total) / total
    gain = 2.0 * stats.norm.pdf(0.0) / total + 2.0 * 2.0 * density
    outer = 2.0 * stats.norm.sf(threshold / total)
    output_power = (1.0 - outer) * 1.0 + outer * 9.0
    distortion = output_power - gain**2 * total**2
    kappa = 2.0 / (3.0 * CHIP_RATE)
    others = sum(p for j, p in enumerate(powers) if j != index)
    noise = n0 + 2.0 * distortion / (gain**2 * rate) + kappa * others
    wanted = powers[index] * filter_gain(params.get("band_limit_hz", 0)) ** 2
    return 10 * math.log10(wanted / noise)


def float_cn0(params, sats, length_ms, rng):
    """Return the mean C/N0 of all channels from a float correlation of a 2-bit front end.

    The input is built as the front-end model builds it (thermal noise of
    sigma, every satellite's C/A code on its IF carrier, the 2-bit quantizer
    with levels 1 and 3), each satellite at a random code delay and carrier
    phase, and is correlated over 1 ms with each satellite's own truth code
    and carrier. With the carrier phase known, the signal lies in I and Q
    holds noise only, so C/N0 = E[I]^2 / (2 var(Q) T), pooled over the channels.
    A band-limiting filter is applied to the code at the sample rate.
    """
    band_limit_hz = params.get("band_limit_hz", 0)
    margin = 0
    if band_limit_hz > 0:
        steps = int(round(params["sample_rate"] / CHIP_RATE))
        _, impulse = filter_impulse(band_limit_hz, steps)
        margin = 4 * steps
    codes = [1.0 - 2.0 * c for c in ca_codes()]
    sigma = params["noise_sigma"]
    rate = params["sample_rate"]
    threshold = params["threshold"] * sigma
    per_ms = int(round(rate * 1e-3))
    delays = rng.uniform(0.0, 1023.0, len(sats))
    phases = rng.uniform(0.0, 1.0, len(sats))
    amplitudes = [2.0 * sigma * math.sqrt(10 ** (s["cn0_dbhz"] / 10) / rate) for s in sats]
    in_phase = np.zeros((length_ms, len(sats)))
    quadrature = np.zeros((length_ms, len(sats)))
    for block in range(length_ms):
        t = (block * per_ms + np.arange(per_ms)) / rate
        carriers, replicas = [], []
        x = sigma * rng.standard_normal(per_ms)
        wide = (block * per_ms + np.arange(-margin, per_ms + margin)) / rate
        for j, sat in enumerate(sats):
            chips = CHIP_RATE * (wide + sat["doppler_hz"] * wide / CARRIER_HZ) - delays[j]
            code = codes[sat["prn"] - 1][np.floor(chips).astype(np.int64) % 1023]
            sent = np.convolve(code, impulse, mode="valid") if margin else code
            code = code[margin:margin + per_ms]
            cycles = 2 * np.pi * ((IF_HZ + sat["doppler_hz"]) * t + phases[j])
            x += amplitudes[j] * sent * np.cos(cycles)
            carriers.append(cycles)
            replicas.append(code)
        y = np.sign(x) * np.where(np.abs(x) > threshold, 3.0, 1.0)
        for j in range(len(sats)):
            in_phase[block, j] = np.sum(y * replicas[j] * np.cos(carriers[j]))
            quadrature[block, j] = np.sum(y * replicas[j] * np.sin(carriers[j]))
    # Pool the channels, removing the noise share of the squared mean of I
    signal = np.mean(in_phase, axis=0) ** 2 - np.var(in_phase, axis=0) / length_ms
    noise = np.mean(quadrature**2, axis=0)
    return 10 * math.log10(float(np.mean(signal)) / (2.0 * float(np.mean(noise)) * 1e-3))


def loop_response(kp, ki_ms, kf, dump_ms, run_ms, trials, rng):
    """Return record-rate errors of the loop for unit white discriminator noise.

    kp is the proportional gain (Hz per unit error), ki_ms the integral gain per
    millisecond of dump, kf the gain of the FLL assistance on the change of the
    error. The error integrates the word, which changes 1/8 ms after each dump's
    closing epoch, and a record samples the error at every millisecond epoch.
    """
    dumps = run_ms // dump_ms
    error = np.zeros(trials)
    integ = np.zeros(trials)
    word = np.zeros(trials)
    old_word = np.zeros(trials)
    previous = None
    records = np.zeros((dumps * dump_ms, trials))
    for dump in range(dumps):
        mean = np.zeros(trials)
        for ms in range(dump_ms):
            # Integrate the error over the millisecond, the old word for its first 1/8
            if ms == 0:
                middle = error - old_word * 0.125e-3
                end = middle - word * 0.875e-3
                mean += 0.125 * (error + middle) / 2 + 0.875 * (middle + end) / 2
            else:
                end = error - word * 1e-3
                mean += (error + end) / 2
            error = end
            records[dump * dump_ms + ms] = error
        measured = mean / dump_ms + rng.normal(0.0, 1.0, trials)
        if previous is not None:
            integ += kf * (measured - previous)
        integ += ki_ms * dump_ms * measured
        old_word = word
        word = integ + kp * measured
        previous = measured
    return records


def loop_statistics(kp, ki_ms, kf, dump_ms, rng):
    """Return the autocorrelation of the record errors and the loop's noise bandwidth."""
    run_ms = 8000 if dump_ms == 1 else 40000
    records = loop_response(kp, ki_ms, kf, dump_ms, run_ms, 400, rng)
    records = records[run_ms // 4:]
    # The loop error has zero mean, so no mean is removed, which would bias the tail of rho
    variance = np.mean(records**2)
    lags = min(2000, records.shape[0] // 2)
    length = records.shape[0]
    spectrum = np.fft.rfft(records, n=2 * length, axis=0)
    products = np.fft.irfft(np.abs(spectrum) ** 2, axis=0)[:lags].mean(axis=1)
    rho = products / (length - np.arange(lags)) / variance
    # Error variance for discriminator noise of unit variance per dump of T is 2 B T
    bandwidth = variance / (2.0 * dump_ms * 1e-3)
    return rho, bandwidth, variance


def decimation(rho):
    """Return the record step past which the correlation stays within 1/e."""
    beyond = np.nonzero(np.abs(rho) > RHO_LIMIT)[0]
    return int(beyond[-1]) + 1 if beyond.size else 1


def pll_thermal(bandwidth, cn0_dbhz, dump_s):
    cn0 = 10 ** (cn0_dbhz / 10)
    return math.sqrt(bandwidth / cn0 * (1 + 1 / (2 * dump_s * cn0))) / (2 * math.pi)


def dll_thermal(bandwidth, cn0_dbhz, dump_s, spacing):
    cn0 = 10 ** (cn0_dbhz / 10)
    return math.sqrt(bandwidth * spacing / (2 * cn0) * (1 + 2 / ((2 - spacing) * dump_s * cn0)))


class LoopModel:
    """Moments of the jitter statistic of one channel, from runs of the loop model.

    Each channel's errors start from a known state at its origin (its start on
    the truth, or the drop to the measured level), so their variance builds up
    over the loop's time constant. The statistic is the sum of squares of the
    picked records about the mean of the kept records. The model runs the
    same statistic from a zero state, which gives its expectation and variance
    in units of the stationary error variance.
    """

    def __init__(self, kp, ki_ms, kf, dump_ms, variance, rng):
        self.gains = (kp, ki_ms, kf, dump_ms)
        self.variance = variance
        self.rng = rng
        self.cache = {}

    def moments(self, total, kept_from, step):
        key = (total, kept_from, step)
        if key not in self.cache:
            kp, ki_ms, kf, dump_ms = self.gains
            length = -(-total // dump_ms) * dump_ms
            records = loop_response(kp, ki_ms, kf, dump_ms, length, 2000, self.rng)[:total]
            kept = records[kept_from:]
            picked = kept[::step]
            values = np.sum((picked - kept.mean(axis=0)) ** 2, axis=0) / self.variance
            self.cache[key] = (float(values.mean()), float(values.var()))
        return self.cache[key]


def judge(name, unit, channels, thermal, thermal_nominal, thermal_discrete):
    """Print one figure with its 95% interval and return pass, fail or open.

    channels holds, per channel and run, the number of picked samples, their
    sum of squares about the mean of the kept records, and the expectation
    and variance of that sum in units of sigma^2 from the loop model. The
    degrees of freedom are those of a chi-square with the same spread.
    """
    count = sum(c["picked"] for c in channels)
    square = sum(c["square"] for c in channels)
    share = sum(c["share"] for c in channels)
    if share <= 1.0:
        print(f"jitter_stats:   {name}: too few samples after the settling time, FAILED")
        return "fail"
    dof = 2.0 * share**2 / sum(c["share_variance"] for c in channels)
    variance = square / share - RESOLUTION**2 / 12
    measured = math.sqrt(max(variance, 0.0))
    low = measured * math.sqrt(dof / stats.chi2.ppf(0.975, dof))
    high = measured * math.sqrt(dof / stats.chi2.ppf(0.025, dof))
    print(f"jitter_stats:   {name} jitter {measured:.5f} {unit} (rounding removed), "
          f"95% interval {low:.5f} to {high:.5f}, from {count} decimated samples on "
          f"{len(channels)} channel runs, {dof:.0f} degrees of freedom")
    verdicts = {}
    for label, figure in (("configured bandwidth", thermal),
                          ("discrete loop's bandwidth", thermal_discrete)):
        ratio, ratio_low, ratio_high = measured / figure, low / figure, high / figure
        if ratio_low >= 1 - TARGET_SHARE and ratio_high <= 1 + TARGET_SHARE:
            verdicts[label] = "pass"
        elif ratio_high < 1 - TARGET_SHARE or ratio_low > 1 + TARGET_SHARE:
            verdicts[label] = "fail"
        else:
            verdicts[label] = "open"
        print(f"jitter_stats:   {name} thermal {figure:.5f} {unit} for the {label} at the "
              f"effective C/N0, ratio {ratio:.3f} (95% interval {ratio_low:.3f} to "
              f"{ratio_high:.3f}), {verdicts[label]}")
    print(f"jitter_stats:   {name} ratio {measured / thermal_nominal:.3f} against the configured "
          f"bandwidth at the nominal C/N0")

    # Compare the spread of the channel means with the loop's noise, as a check on biases
    means = np.array([c["mean"] for c in channels])
    print(f"jitter_stats:   {name} channel means {means.mean():+.5f} {unit} on average, spread "
          f"{np.sqrt(np.mean((means - means.mean()) ** 2)):.5f} {unit} rms")
    return verdicts["configured bandwidth"]


def analyse(files, pll_settle_ms, dll_settle_ms, weak_settle_ms, check_ms, seed,
            locked_only=False):
    params, sats, _, _ = files[0][1]
    rng = np.random.default_rng(seed)
    dump_ms = int(params["dump_ms"])
    dump_s = dump_ms * 1e-3
    spacing = params["spacing_chips"]
    cn0 = params["cn0_dbhz"]
    print(f"jitter_stats: {cn0:.1f} dB-Hz, {len(sats)} satellites, {dump_ms} ms dumps, "
          f"{len(files)} runs (seeds {', '.join(str(int(f[1][0]['seed'])) for f in files)})")

    # Effective C/N0 of every channel and run, from the testbench's float correlation of
    # the DFE output over the measured samples
    effective, blocks = [], 0
    for path, (run_params, _, _, _) in files:
        measured = run_params["measured_cn0"]
        if len(measured) != len(sats):
            sys.exit(f"jitter_stats: {path}: float C/N0 of {len(measured)} of {len(sats)} "
                     f"channels")
        effective += [value for value, _ in measured.values()]
        blocks += sum(count for _, count in measured.values())
    print(f"jitter_stats:   effective C/N0 from the float correlation of the DFE output "
          f"{min(effective):.2f} to {max(effective):.2f} dB-Hz, mean "
          f"{10 * math.log10(np.mean([10 ** (e / 10) for e in effective])):.2f} over {blocks} "
          f"code periods (nominal {cn0:.1f})")
    computed = [effective_cn0(params, sats, i) for i in range(len(sats))]
    print(f"jitter_stats:   for comparison, the Gaussian model of the 2-bit quantizer and the "
          f"other satellites gives {min(computed):.2f} to {max(computed):.2f} dB-Hz")
    if check_ms > 0:
        checked = float_cn0(params, sats, check_ms, np.random.default_rng(seed + 1))
        print(f"jitter_stats:   and by a NumPy correlation of {check_ms} ms of the 2-bit front "
              f"end without the DFE: {checked:.2f} dB-Hz over all channels")

    # Loop bandwidths, configured and discrete
    pll_kp = params["pll_k1"] * NCO_HZ
    pll_ki = params["pll_k2"] / 16 * NCO_HZ
    fll_kf = params["fll_k1"] * NCO_HZ
    dll_kp = params["dll_k1"] / 8 * NCO_HZ
    dll_ki = params["dll_k2"] / 8192 * NCO_HZ
    pll_rho, pll_discrete, pll_variance = loop_statistics(pll_kp, pll_ki, fll_kf, dump_ms, rng)
    dll_rho, dll_discrete, dll_variance = loop_statistics(dll_kp, dll_ki, 0.0, dump_ms, rng)
    pll_step = decimation(pll_rho)
    dll_step = decimation(dll_rho)
    print(f"jitter_stats:   PLL {params['pll_hz']:.2f} Hz configured, {pll_discrete:.2f} Hz for "
          f"the discrete loop, decimated to every {pll_step} ms")
    print(f"jitter_stats:   DLL {params['dll_hz']:.2f} Hz configured, {dll_discrete:.2f} Hz for "
          f"the discrete loop, decimated to every {dll_step} ms")

    pll_model = LoopModel(pll_kp, pll_ki, fll_kf, dump_ms, pll_variance, rng)
    dll_model = LoopModel(dll_kp, dll_ki, 0.0, dump_ms, dll_variance, rng)

    # Gather each channel's samples of each run after its origin and the settling time
    carrier, code = [], []
    unlocked, wrong_mode, left_out, span_ms = 0, 0, 0, 0.0
    wanted_mode = 2 if dump_ms > 1 else 1
    for path, (run_params, run_sats, errors, complete) in files:
        if not complete:
            print(f"jitter_stats:   {path} was cut short, its samples up to the cut are used")

        # A weak-signal run drops to its level at measure_from less its settling time
        if dump_ms > 1 and "measure_from" not in run_params:
            print(f"jitter_stats:   {path} ended before the drop to its level, left out")
            continue
        drop = run_params["measure_from"] - run_params["settle_ms"] * FE_PER_MS \
            if "measure_from" in run_params else -1
        by_channel = defaultdict(list)
        for entry in errors:
            by_channel[entry[0]].append(entry)
        for channel in range(len(run_sats)):
            entries = sorted(by_channel.get(channel, []), key=lambda e: e[1])
            if not entries:
                print(f"jitter_stats:   {path}: channel {channel} has no records")
                continue
            origin = max(entries[0][1], drop)
            after = [e for e in entries if e[1] >= origin]
            settle_first = weak_settle_ms if drop >= 0 else pll_settle_ms
            first_kept = after[min(settle_first, len(after) - 1)] if after else None
            if first_kept is None or first_kept[4] != wanted_mode:
                print(f"jitter_stats:   {path}: channel {channel} is not in mode {wanted_mode} "
                      f"after the settling time, left out")
                left_out += 1
                continue
            # Leave out a channel that loses lock, for the diagnostic figure only
            lost = [e for e in after[settle_first:] if e[4] != wanted_mode or not e[5]]
            if locked_only and lost:
                print(f"jitter_stats:   {path}: channel {channel} leaves mode {wanted_mode} or "
                      f"PLL lock {(lost[0][1] - origin) / FE_PER_MS:.0f} ms after its origin, "
                      f"left out of this diagnostic")
                continue
            index = [round((e[1] - after[0][1]) / FE_PER_MS) for e in after] if after else []
            if len(set(index)) != len(index) or (index and index[-1] + 1 != len(index)):
                sys.exit(f"jitter_stats: {path}: channel {channel} records are not 1 ms apart")
            # The loops have settled by then, which leaves only the build-up of the error
            # variance, and the loop model covers it
            pll_settle = weak_settle_ms if drop >= 0 else pll_settle_ms
            dll_settle = weak_settle_ms if drop >= 0 else dll_settle_ms
            for settle, step, model, values, column in (
                    (pll_settle, pll_step, pll_model, carrier, 2),
                    (dll_settle, dll_step, dll_model, code, 3)):
                if len(after) < settle + 2:
                    continue
                series = np.array([e[column] for e in after])
                kept = series[settle:]
                picked = kept[::step]
                share, share_variance = model.moments(len(series), settle, step)
                values.append({
                    "picked": len(picked),
                    "mean": float(kept.mean()),
                    "square": float(np.sum((picked - kept.mean()) ** 2)),
                    "share": share,
                    "share_variance": share_variance,
                })
            late = after[settle_first:]
            unlocked += sum(1 for e in late if not e[5])
            wrong_mode += sum(1 for e in late if e[4] != wanted_mode)
            if late:
                span_ms += (late[-1][1] - late[0][1]) / FE_PER_MS
    print(f"jitter_stats:   {span_ms / 1000:.2f} channel-seconds after the settling time, "
          f"{unlocked} records without PLL lock, {wrong_mode} records in another mode")

    mean_cn0 = 10 * math.log10(np.mean([10 ** (e / 10) for e in effective]))
    verdicts = []
    verdicts.append(judge(
        "carrier phase", "cycle", carrier,
        pll_thermal(params["pll_hz"], mean_cn0, dump_s),
        pll_thermal(params["pll_hz"], cn0, dump_s),
        pll_thermal(pll_discrete, mean_cn0, dump_s)))
    verdicts.append(judge(
        "code", "chip", code,
        dll_thermal(params["dll_hz"], mean_cn0, dump_s, spacing),
        dll_thermal(params["dll_hz"], cn0, dump_s, spacing),
        dll_thermal(dll_discrete, mean_cn0, dump_s, spacing)))
    if unlocked or wrong_mode or left_out:
        verdicts.append("fail")
    return verdicts


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("files", nargs="+", help="error files of top_jitter runs")
    parser.add_argument("--settle-ms", type=int, default=SETTLE_MS,
                        help="records left out after a channel's start, or after the drop of a "
                        "weak-signal run")
    parser.add_argument("--check-ms", type=int, default=400,
                        help="length of the float correlation that checks the effective C/N0")
    parser.add_argument("--seed", type=int, default=1, help="seed of the models' noise")
    parser.add_argument("--locked-only", action="store_true",
                        help="leave out every channel that loses lock, as a diagnostic that "
                        "gives no verdict")
    args = parser.parse_args()

    # Pool runs with the same level and loop settings
    groups = defaultdict(list)
    for path in args.files:
        run = read_run(path)
        params = run[0]
        key = tuple(params.get(k) for k in ("cn0_dbhz", "sats", "dump_ms", "spacing_chips",
                                             "fll_k1", "pll_k1", "pll_k2", "dll_k1", "dll_k2",
                                             "band_limit_hz"))
        groups[key].append((path, run))
    verdicts = []
    for key in sorted(groups, reverse=True):
        verdicts += analyse(groups[key], args.settle_ms, args.settle_ms,
                            args.settle_ms, args.check_ms,
                            args.seed, args.locked_only)
    if args.locked_only:
        print("jitter_stats: DIAGNOSTIC ONLY (channels that lost lock left out), no verdict")
        return 1
    if all(v == "pass" for v in verdicts):
        print("jitter_stats: PASSED")
        return 0
    if "fail" in verdicts:
        print("jitter_stats: FAILED")
        return 1
    print("jitter_stats: NOT DECIDED (an interval reaches past the 20% bound)")
    return 1


if __name__ == "__main__":
    sys.exit(main())
