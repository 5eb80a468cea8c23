#!/usr/bin/env python3
"""Leakage of a strong C/A signal with echoes against the check's prediction."""

import numpy as np

TAP1 = [2, 3, 4, 5, 1, 2, 1, 2, 3, 2, 3, 5, 6, 7, 8, 9, 1, 2, 3, 4, 5, 6, 1, 4, 5, 6, 7, 8, 1, 2, 3, 4]
TAP2 = [6, 7, 8, 9, 9, 10, 8, 9, 10, 3, 4, 6, 7, 8, 9, 10, 4, 5, 6, 7, 8, 9, 3, 6, 7, 8, 9, 10, 6, 7, 8, 9]
DFE_PER_MS = 8184
EDGES = np.ceil(1023 * np.arange(2049) / 256).astype(int)
ECHOES = [(0.25, -9.0, 0.05), (0.9, -12.0, 0.1)]  # delay in chips, gain in dB, phase in cycles
PAIRS = [(1, 26), (26, 1), (2, 5), (7, 19), (11, 30), (3, 17), (14, 22), (8, 31), (4, 12), (20, 27),
         (6, 9), (15, 32)]


def ca_code(prn):
    g1 = [1] * 10
    g2 = [1] * 10
    chips = []
    for _ in range(1023):
        chips.append(1 - 2 * (g1[9] ^ g2[TAP1[prn - 1] - 1] ^ g2[TAP2[prn - 1] - 1]))
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    return np.array(chips, float)


def acquisition_samples(prn, delay_chips, gain_db=0.0, phase_cycles=0.0):
    """One ms of a path at 0 Hz, summed over the resampler's intervals of DFE samples."""
    dfe = np.arange(DFE_PER_MS)
    code = ca_code(prn)[np.floor(dfe / 8.0 - delay_chips).astype(int) % 1023]
    value = 10 ** (gain_db / 20) * np.exp(2j * np.pi * phase_cycles) * code
    total = np.concatenate([[0], np.cumsum(value)])
    return total[EDGES[1:]] - total[EDGES[:-1]]


def search_power(samples, prn, doppler_hz):
    """Power of the circular correlation with the replica of prn searched at doppler_hz."""
    n = np.arange(2048)
    replica = ca_code(prn)[(1023 * n) // 2048]
    mixed = samples * np.exp(-2j * np.pi * doppler_hz * n / 2.048e6)
    return np.abs(np.fft.ifft(np.fft.fft(mixed) * np.conj(np.fft.fft(replica)))) ** 2


def db(value):
    return 10 * np.log10(value)


def paths(prn, delay, echo_list=ECHOES):
    direct = acquisition_samples(prn, delay, 0.0, 0.15)
    echoes = direct.copy()
    for extra, gain, phase in echo_list:
        echoes += acquisition_samples(prn, delay + extra, gain, 0.15 + phase)
    return direct, echoes


def window_max(values):
    return np.max([np.roll(values, d) for d in range(-2, 3)], axis=0)


def show_cell(strong, weak, doppler, cell):
    direct, echoes = paths(strong, 608.27)
    peak = search_power(direct, strong, 0.0).max()
    plain = search_power(direct, weak, doppler) / peak
    real = search_power(echoes, weak, doppler) / peak
    print(f"PRN {strong} at 0 Hz, 608.27 chips into PRN {weak} at {doppler:+.0f} Hz, cell {cell}: "
          f"direct path {db(plain[cell]):.2f} dB, largest of cells {cell - 2} to {cell + 2} "
          f"{db(window_max(plain)[cell]):.2f} dB, with echoes {db(real[cell]):.2f} dB "
          f"(relative to the direct path's own peak)")


def main():
    show_cell(1, 26, -3000.0, 501)
    show_cell(26, 1, -5000.0, 490)
    excess = []
    for index, (strong, weak) in enumerate(PAIRS):
        print(f"pair {index + 1} of {len(PAIRS)}: PRN {strong} into PRN {weak}")
        for delay in (608.27, 100.6, 333.1):
            direct, echoes = paths(strong, delay)
            peak = search_power(direct, strong, 0.0).max()
            measured = search_power(echoes, strong, 0.0).max()
            for khz in range(-5, 6):
                plain = search_power(direct, weak, -1000.0 * khz) / peak
                real = search_power(echoes, weak, -1000.0 * khz) / peak
                widest = window_max(plain)
                lobes = (real >= np.roll(real, 1)) & (real >= np.roll(real, -1)) & (real > real.max() / 2)
                for cell in np.nonzero(lobes)[0]:
                    excess.append((db(real[cell] / plain[cell]), db(real[cell] / widest[cell]),
                                   db(real[cell] / widest[cell] * peak / measured)))
    excess = np.array(excess)
    print(f"{len(excess)} leakage lobes within 3 dB of the largest of their search, "
          f"kHz offsets -5 to 5, real leakage above the prediction:")
    names = ["direct path at c, direct-path power", "largest of c - 2 to c + 2, direct-path power",
             "largest of c - 2 to c + 2, measured peak power"]
    for column, name in enumerate(names):
        print(f"  {name}: median {np.median(excess[:, column]):+.2f} dB, "
              f"largest {excess[:, column].max():+.2f} dB")


def worst_over_phases(name, profile):
    """Largest excess over the measured-peak prediction, with every echo phase from 0 to 0.9 cycle."""
    worst = -100.0
    for step in range(10):
        echo_list = [(extra, gain, (step * 0.1 * (index + 1)) % 1.0)
                     for index, (extra, gain) in enumerate(profile)]
        for strong, weak in PAIRS[:6]:
            for delay in (608.27, 100.6):
                direct, echoes = paths(strong, delay, echo_list)
                measured = search_power(echoes, strong, 0.0).max()
                for khz in range(-5, 6):
                    plain = search_power(direct, weak, -1000.0 * khz)
                    real = search_power(echoes, weak, -1000.0 * khz)
                    widest = window_max(plain)
                    lobes = (real >= np.roll(real, 1)) & (real >= np.roll(real, -1)) & (real > real.max() / 2)
                    peak = search_power(direct, strong, 0.0).max()
                    for cell in np.nonzero(lobes)[0]:
                        worst = max(worst, db(real[cell] / widest[cell] * peak / measured))
        print(f"  {name}: echo phase step {step + 1} of 10, worst so far {worst:+.2f} dB")
    return worst


def sweep():
    print("worst excess over the measured-peak prediction over echo phases, 6 pairs, 2 delays, -5 to 5 kHz:")
    strong = worst_over_phases("strong satellite of the case, 0.25 chip -9 dB and 0.9 chip -12 dB",
                               [(0.25, -9.0), (0.9, -12.0)])
    nlos = worst_over_phases("echoes only, 0.4 chip -4 dB and 1.1 chip -9 dB behind a 0 dB first ray",
                             [(0.4, -4.0), (1.1, -9.0)])
    print(f"strong satellite of the case: {strong:+.2f} dB, echoes-only profile: {nlos:+.2f} dB")


if __name__ == "__main__":
    main()
    sweep()
