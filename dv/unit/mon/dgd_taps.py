#!/usr/bin/env python3
"""Equalizer taps of channels with a known DGD, written for the monitor's unit test.

Usage: dgd_taps.py OUTPUT_FILE
"""

import sys

import numpy as np

import tap_growth as growth

TAPS = growth.TAPS
CENTRE = (TAPS - 1) // 2
PEAK = 4000  # largest tap component, near the equalizer's own level
CLEAN_SNR = 40.0  # about the quantization floor of the converters

# Each case is written as "case NAME EXPECTED" and 60 lines "re im" in the order of the
# equalizer's tap output. EXPECTED is n * tau / T + skew, negated with swapped outputs.
# A clean link takes the mean LMS taps after some update terms from the centre-spike
# start, because its band edges converge far more slowly than the band itself.
#
# name, SNR (dB, None for a clean link), DGD (symbols), axis (theta, phi), skew,
# tap phase, outputs swapped, rotation at the receiver, LMS update terms
CASES = (
    ("half", None, 0.5, (np.pi / 2, 0.0), 0, 0, False, False, 30000),
    ("quarter", None, 0.25, (np.pi / 2, 0.0), 0, 0, False, False, 30000),
    ("whole", None, 1.0, (np.pi / 2, 0.0), -1, 0, False, False, 30000),
    ("half_x", None, 0.5, (0.0, 0.0), 1, 1, False, True, 30000),
    ("rotated", 12.0, 40e-12 * growth.BAUD, (0.4, 0.3), 1, 0, False, True, None),
    ("swapped", 14.0, 0.5, (np.pi / 2, 0.0), 0, 0, True, False, None),
    ("axis", 16.0, 0.8, (1.2, 1.0), 0, 1, False, True, None),
)


def random_unitary(rng):
    a, b = rng.standard_normal(2) + 1j * rng.standard_normal(2)
    norm = np.sqrt(abs(a) ** 2 + abs(b) ** 2)
    return np.array([[a, -np.conj(b)], [b, np.conj(a)]]) / norm


def taps_of(case, rng):
    name, snr, dgd, (theta, phi), skew, phase, swapped, rotated, updates = case
    snr_db = CLEAN_SNR if snr is None else snr
    covariance, seen, input_power = growth.channel(snr_db, dgd / growth.BAUD * 1e12, 0.0, theta, phi,
                                                   True, phase)
    if rotated:
        # a rotation after the channel mixes the inputs of every filter
        rotation = np.kron(random_unitary(rng), np.eye(TAPS))
        covariance = rotation @ covariance @ rotation.conj().T
        seen = {k: rotation @ view for k, view in seen.items()}
    # tx X on output X (or Y when swapped), the other output skew symbols later
    first = -(skew // 2)
    if swapped:
        target = np.stack([seen[first][:, 1], seen[first - skew][:, 0]], axis=1)
    else:
        target = np.stack([seen[first][:, 0], seen[first + skew][:, 1]], axis=1)
    solution = np.linalg.solve(covariance, target)
    if updates is None:
        taps = solution
    else:
        start = np.zeros_like(solution)
        start[CENTRE, 0 if not swapped else 1] = abs(solution).max()
        start[TAPS + CENTRE, 1 if not swapped else 0] = abs(solution).max()
        step = growth.STEP * growth.INPUT_POWER / input_power
        values, vectors = np.linalg.eigh(covariance)
        decay = (1 - step * values) ** updates
        taps = solution + vectors @ (decay[:, None] * (vectors.conj().T @ (start - solution)))
    # The model's tap n weights a later sample and its output is taps^H x, while the
    # equalizer's tap n weights an earlier sample, so reverse and conjugate.
    filters = []
    for output in range(2):
        for source in range(2):
            filters.append(np.conj(taps[source * TAPS:(source + 1) * TAPS, output][::-1]))
    filters = np.array(filters)
    scale = PEAK / max(np.abs(filters.real).max(), np.abs(filters.imag).max())
    # slow principal state of the channel in the transmitter's polarizations
    n = -np.cos(2 * theta)
    expected = n * dgd + skew
    return np.round(filters * scale), -expected if swapped else expected


def main():
    rng = np.random.default_rng(20)
    with open(sys.argv[1], "w") as out:
        for case in CASES:
            filters, expected = taps_of(case, rng)
            out.write(f"case {case[0]} {expected:.6f}\n")
            for value in filters.reshape(-1):
                out.write(f"{int(value.real)} {int(value.imag)}\n")


if __name__ == "__main__":
    main()
