#!/usr/bin/env python3
"""Replay the loop trace of a top_jitter run through a floating-point loop.

top_jitter writes, with +jitter_loop_trace=<file>, one line per live dump:
the dump's sums, the discriminator outputs and the loop state and NCO words
that the loop processor formed, and one line per lock step with the lock
detectors' results. This script

1. runs the loop of the loop processor document in floating point on the
   discriminator outputs of the trace, one dump at a time from the state the
   RTL left after the dump before, and reports the largest difference of the
   carrier and code words (the rounding of the fixed-point steps only);
2. forms the discriminators in floating point from the traced sums (atan2 and
   exact magnitudes) and reports their largest difference from the RTL's;
3. lists, per channel, the dumps of PLL tracking where the FLL assistance
   input differs from the change of the PLL error by half a cycle (a fold of
   the FLL discriminator, which leaves a lasting frequency step of fll_k1 / 2
   carrier NCO units in the frequency integrator where the assistance is on),
   with the frequency step;
4. lists every fall back to FLL pull-in with the detector that fell, and,
   given the error file of the same run, the largest carrier error against
   the truth in the 200 ms before it;
5. on 1 ms dumps in PLL tracking, compares the channel's last published C/N0
   with the pair estimator of the document in floating point on the last
   128 pairs of traced prompt sums, with a moment estimate of the same sums
   (the mean of |I| against the spread of Q) and with the float correlation
   of the DFE output from the error file.
"""

import argparse
import math
from collections import defaultdict

NCO_HZ = 8.184e6 / 2**32
AID = 43577 / 2**26
HALF = 32768
MODES = {0: "FLL", 1: "PLL", 2: "weak", 3: "stopped"}


def fold(angle):
    """Map an angle in 2^-16 cycle modulo half a cycle into -16384 to 16383."""
    return ((int(angle) + 16384) % HALF) - 16384


def sum24(value):
    """Keep the low 24 bits of a traced correlator sum as a signed value."""
    value &= 0xFFFFFF
    return value - (1 << 24) if value & 0x800000 else value


def read_trace(path):
    dumps = defaultdict(list)
    locks = defaultdict(list)
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "dump" and len(fields) >= 23:
                v = [int(x) for x in fields[1:]]
                v[7:13] = [sum24(x) for x in v[7:13]]
                dumps[v[0]].append({
                    "close": v[1], "length": v[2], "pll": v[3], "next_mode": v[4],
                    "pll_lock": v[5], "fll_lock": v[6], "prompt": (v[7], v[8]),
                    "early": (v[9], v[10]), "late": (v[11], v[12]), "theta": v[13] & 0xFFFF,
                    "e_p": v[14], "d_f": v[15], "e_c": v[16], "freq": v[17], "rate": v[18],
                    "code": v[19], "carrier_word": v[20], "code_word": v[21] & 0xFFFFFFFF,
                    "published": v[22] if len(v) > 22 else 0, "cn0": v[23] if len(v) > 23 else 0})
            elif fields[0] == "lock" and len(fields) == 7:
                v = [int(x) for x in fields[1:]]
                locks[v[0]].append({"pll_metric": v[1], "fll_metric": v[2], "pll_lock": v[3],
                                    "fll_lock": v[4], "lost": v[5]})
    return dumps, locks


def read_errors(path):
    errors = defaultdict(list)
    params = {}
    meter = {}
    if not path:
        return errors, params, meter
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "error":
                errors[int(fields[1])].append((int(fields[2]), float(fields[3])))
            elif fields and fields[0] == "param":
                params[fields[1]] = fields[2]
            elif fields and fields[0] == "cn0":
                meter[int(fields[1])] = float(fields[2])
    return errors, params, meter


def step(state, dump, mode, coefs):
    """Run the document's filter steps in floating point and return the two words."""
    weak = mode == 2
    pll = mode in (1, 2)
    k1, k2 = (coefs["weak_pll_k1"], coefs["weak_pll_k2"]) if weak else (coefs["pll_k1"],
                                                                        coefs["pll_k2"])
    d1, d2 = (coefs["weak_dll_k1"], coefs["weak_dll_k2"]) if weak else (coefs["dll_k1"],
                                                                        coefs["dll_k2"])
    f1, f2 = (0, 0) if (weak and coefs["weak_no_assist"]) else (coefs["fll_k1"], coefs["fll_k2"])
    length = dump["length"]
    freq, rate, code = state
    if not pll:
        rate += dump["d_f"] * f2 / 4
    freq += dump["d_f"] * f1 / 256
    if pll:
        freq += dump["e_p"] * length * k2 / 4096
    else:
        freq += rate * length / 4096
    prop = dump["e_p"] * k1 / 65536 if pll else 0.0
    code += dump["e_c"] * length * d2 / 4096
    cprop = dump["e_c"] * d1 / 4
    carrier = freq / 256 + prop
    code_word = 2**29 + carrier * AID + (code + cprop) / 65536
    return (freq, rate, code), carrier, code_word


def float_discriminators(dump, spacing):
    i, q = dump["prompt"]
    theta = math.atan2(q, i) / (2 * math.pi) * 65536
    early = math.hypot(*dump["early"])
    late = math.hypot(*dump["late"])
    total = early + late
    d = 0.0 if total == 0 else (early - late) / total * 32768
    return theta, d * (1 - 2.0 ** -(spacing + 1))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("trace")
    parser.add_argument("--errors", help="error file of the same run")
    parser.add_argument("--fll-k1", type=int, default=1400)
    parser.add_argument("--fll-k2", type=int, default=120)
    parser.add_argument("--pll", type=int, nargs=2, default=[18652, 6131])
    parser.add_argument("--dll", type=int, nargs=2, default=[22250, 60392])
    parser.add_argument("--weak-pll", type=int, nargs=2, default=[5507, 462])
    parser.add_argument("--weak-dll", type=int, nargs=2, default=[20181, 49682])
    parser.add_argument("--spacing", type=int, default=1, help="spacing code, 1 for 1/2 chip")
    parser.add_argument("--weak-assist", action="store_true",
                        help="replay a trace of RTL that took the FLL assistance in weak-signal "
                        "mode")
    args = parser.parse_args()
    coefs = {"fll_k1": args.fll_k1, "fll_k2": args.fll_k2, "pll_k1": args.pll[0],
             "pll_k2": args.pll[1], "dll_k1": args.dll[0], "dll_k2": args.dll[1],
             "weak_pll_k1": args.weak_pll[0], "weak_pll_k2": args.weak_pll[1],
             "weak_dll_k1": args.weak_dll[0], "weak_dll_k2": args.weak_dll[1],
             "weak_no_assist": not args.weak_assist}

    dumps, locks = read_trace(args.trace)
    errors, params, meter = read_errors(args.errors)
    measure_from = int(params.get("measure_from", 0))
    print(f"loop_replay: {sum(len(d) for d in dumps.values())} dumps of {len(dumps)} channels")

    worst_carrier = worst_code = worst_theta = worst_code_error = 0.0
    for channel in sorted(dumps):
        trace = dumps[channel]
        mode = 0
        wraps = []
        previous_e_p = None
        for n, dump in enumerate(trace):
            if n > 0:
                # Step 1: the documented loop from the RTL's previous state
                before = trace[n - 1]
                state = (before["freq"], before["rate"], before["code"])
                _, carrier, code_word = step(state, dump, mode, coefs)
                worst_carrier = max(worst_carrier, abs(carrier - dump["carrier_word"]))
                code_difference = (code_word - dump["code_word"] + 2**31) % 2**32 - 2**31
                worst_code = max(worst_code, abs(code_difference))

                # Step 3: a fold of the FLL discriminator while the PLL tracks
                if mode in (1, 2) and before["pll"] and previous_e_p is not None:
                    jump = dump["d_f"] - (dump["e_p"] - previous_e_p)
                    if abs(jump) > HALF // 4:
                        sign = 1 if jump > 0 else -1
                        assist = 0 if (mode == 2 and coefs["weak_no_assist"]) else coefs["fll_k1"]
                        wraps.append((n, dump["close"], sign * assist / 2 * NCO_HZ, MODES[mode]))

            # Step 2: floating-point discriminators on the same sums
            theta, e_c = float_discriminators(dump, args.spacing)
            angle = (theta - dump["theta"] + HALF) % 65536 - HALF
            worst_theta = max(worst_theta, abs(angle))
            worst_code_error = max(worst_code_error, abs(e_c - dump["e_c"]))

            previous_e_p = dump["e_p"] if dump["pll"] else None
            mode = dump["next_mode"]

        # Step 4: falls back to FLL pull-in and the detector that fell
        falls = []
        for n, dump in enumerate(trace):
            if dump["pll"] and dump["next_mode"] == 0 and n < len(locks[channel]):
                lock = locks[channel][n]
                detector = " and ".join(name for name, flag in (("PLL", lock["pll_lock"]),
                                                                ("FLL", lock["fll_lock"]))
                                        if not flag)
                falls.append((dump["close"], detector, lock["pll_metric"], lock["fll_metric"]))
        if wraps or falls:
            print(f"loop_replay: channel {channel}")
        for n, close, step_hz, mode_name in wraps:
            late = "" if close >= measure_from else " (before the measurement)"
            effect = f"frequency step {step_hz:+.3f} Hz" if step_hz else "no step without assistance"
            print(f"loop_replay:   dump {n} at sample {close} in {mode_name}: FLL discriminator "
                  f"fold, {effect}{late}")
        for close, detector, pll_metric, fll_metric in falls:
            near = [abs(e) for s, e in errors[channel] if close - 200 * 16368 <= s <= close]
            worst = f", largest carrier error {max(near):.3f} cycle in the 200 ms before" \
                if near else ""
            print(f"loop_replay:   fall back to FLL at sample {close}: {detector} lock fell "
                  f"(PLL metric {pll_metric}, FLL metric {fll_metric}){worst}")

    # Step 5: C/N0 of the traced prompt sums against the RTL's estimate and the float meter
    cn0_rows = []
    for channel in sorted(dumps):
        window = [d for d in dumps[channel][-129:] if d["pll"] and d["length"] == 1]
        if len(window) < 129 or not window[-1]["published"] or channel not in meter:
            continue
        prompt = [complex(*d["prompt"]) for d in window]
        pairs = [(a * b.conjugate()).real for a, b in zip(prompt[1:], prompt[:-1])]
        power = [abs(a) ** 2 + abs(b) ** 2 for a, b in zip(prompt[1:], prompt[:-1])]
        signal = 2 * sum(abs(z) for z in pairs) / len(pairs)
        pair_dbhz = 10 * math.log10(signal / (sum(power) / len(power) - signal) / 1e-3)
        amplitude = sum(abs(p.real) for p in prompt) / len(prompt)
        q_mean = sum(p.imag for p in prompt) / len(prompt)
        q_var = sum((p.imag - q_mean) ** 2 for p in prompt) / (len(prompt) - 1)
        moment_dbhz = 10 * math.log10(amplitude**2 / (2 * q_var) / 1e-3)
        cn0_rows.append((channel, window[-1]["cn0"] / 100, pair_dbhz, moment_dbhz, meter[channel]))
    for channel, rtl, pair, moment, float_cn0 in cn0_rows:
        print(f"loop_replay: channel {channel} C/N0: RTL estimate {rtl:.2f}, float pair estimator "
              f"on the lane's last 128 pairs {pair:.2f}, I and Q moments of the same sums "
              f"{moment:.2f}, float correlation of the DFE output {float_cn0:.2f} dB-Hz")
    if cn0_rows:
        count = len(cn0_rows)
        print("loop_replay: mean C/N0 against the float correlation: RTL "
              f"{sum(r[1] - r[4] for r in cn0_rows) / count:+.2f} dB, pair estimator "
              f"{sum(r[2] - r[4] for r in cn0_rows) / count:+.2f} dB, moments "
              f"{sum(r[3] - r[4] for r in cn0_rows) / count:+.2f} dB over {count} channels")

    print(f"loop_replay: largest difference of the float loop from the RTL's words: "
          f"carrier {worst_carrier:.2f} NCO units, code {worst_code:.2f} NCO units")
    print(f"loop_replay: largest difference of float discriminators from the RTL's: "
          f"angle {worst_theta:.1f} (2^-16 cycle), code error {worst_code_error:.1f} (2^-15 chip)")


if __name__ == "__main__":
    main()
