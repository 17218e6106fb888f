#!/usr/bin/env python3
"""Tap moments of the 15-tap equalizer, with and without a residual dispersion.

Builds the T/2-spaced 2x2 Wiener equalizer for a root-raised-cosine channel with DGD
about a chosen axis and a residual dispersion, seen through the cubic Lagrange
interpolator of the timing recovery at a fraction spread evenly over one input
sample, and prints the growth of cd_num / cd_den as the monitor section defines it
between zero residual and the residual given, for every skew from -2 to 2 symbols and
both tap phases. A skew of s symbols makes output Y decide the symbol s after the one
that output X decides, split between the two outputs as frame sees it. At tap phase 1
the symbol centres fall on odd input samples, so the taps centre one position late,
which is the half-symbol ambiguity that the timing recovery leaves to the equalizer.

Beside the Wiener taps it prints the expected tap moments of the adaptive equalizer
with the reset step of the equalizer section: the LMS tap noise mu*Jmin/2 on every tap,
and the taps after a given number of update terms from the solution without the
residual. The noise is taken white at the taps, and --no-interpolator leaves the
interpolator out.

Usage: tap_growth.py [snr_db dgd_ps residual_ps_nm updates [--no-interpolator]]
"""

import sys

import numpy as np

BAUD = 30.5e9
PERIOD = 1.0 / BAUD
ADC_RATE = 61.44e9
WAVELENGTH = 1550e-9
LIGHT = 299792458.0
TAPS = 15
ROLLOFF = 0.1
OVERSAMPLE = 32  # grid points per symbol
GRID = 4096  # symbols in the grid
SPAN = 60  # symbols each side that reach the taps
FRACTIONS = 8  # interpolator fractions averaged over
AXES = ((0.0, 0.0), (0.4, 0.3), (0.785, 0.0), (1.2, 1.0))  # (theta, phi) of the DGD axis
SKEWS = (-2, -1, 0, 1, 2)
PHASES = (0, 1)  # taps by which the symbol centre lies after the centre tap

# Equalizer step at the register reset values: mu_dd_shift 9, so every gradient term
# e*conj(x) moves a tap by 2^-(9+12) in units where the output is the tap times the
# input sample. The input sits at the ingress gain target (4,096 per component) and the
# decided symbol has |d|^2 = 131,072.
STEP = 2.0**-21
INPUT_POWER = 2 * 4096.0


def rrc(freq):
    f = np.abs(freq)
    low = (1 - ROLLOFF) / (2 * PERIOD)
    high = (1 + ROLLOFF) / (2 * PERIOD)
    response = np.where(f <= low, 1.0, 0.0)
    edge = (f > low) & (f <= high)
    response[edge] = np.sqrt(0.5 * (1 + np.cos(np.pi * PERIOD / ROLLOFF * (f[edge] - low))))
    return response


def lagrange(freq, fraction):
    """Response of the cubic Lagrange interpolator at a fraction of an input sample."""
    mu = fraction
    weights = (-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
               -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6)
    response = np.zeros_like(freq, dtype=complex)
    for k, weight in zip(range(-1, 3), weights):
        response += weight * np.exp(-2j * np.pi * freq * (k - mu) / ADC_RATE)
    return response


def channel(snr_db, dgd_ps, residual, theta, phi, interpolator, phase):
    """Input covariance at the taps, the tap view of each symbol, and the input power."""
    rate = OVERSAMPLE / PERIOD
    freq = np.fft.fftfreq(GRID * OVERSAMPLE, 1.0 / rate)
    shaped = rrc(freq) * np.exp(-1j * np.pi * residual * 1e-3 * WAVELENGTH**2 * freq**2 / LIGHT)
    axis = np.array([[np.cos(theta), -np.sin(theta) * np.exp(1j * phi)],
                     [np.sin(theta) * np.exp(-1j * phi), np.cos(theta)]])
    delay = np.array([np.exp(-1j * np.pi * freq * dgd_ps * 1e-12), np.exp(1j * np.pi * freq * dgd_ps * 1e-12)])
    jones = np.einsum("ji,jn,jk->ikn", axis.conj(), delay, axis)
    centre = GRID * OVERSAMPLE // 2
    half = OVERSAMPLE // 2
    fractions = [(i + 0.5) / FRACTIONS for i in range(FRACTIONS)] if interpolator else [None]
    covariance = np.zeros((2 * TAPS, 2 * TAPS), complex)
    seen = {k: np.zeros((2 * TAPS, 2), complex) for k in range(-SPAN, SPAN + 1)}
    energy = 0.0
    for fraction in fractions:
        filtered = shaped if fraction is None else shaped * lagrange(freq, fraction)
        response = np.fft.fftshift(np.fft.ifft(jones * filtered[None, None, :], axis=2), axes=2)
        energy += np.sum(np.abs(response[0, 0]) ** 2 + np.abs(response[1, 0]) ** 2) / half / len(fractions)
        for k in seen:
            window = np.zeros((2 * TAPS, 2), complex)
            for pol in range(2):
                for n in range(TAPS):
                    window[pol * TAPS + n, :] = response[pol, :, centre + (n - (TAPS - 1) // 2 - phase) * half - k * OVERSAMPLE]
            seen[k] += window / len(fractions)
            covariance += window @ window.conj().T / len(fractions)
    noise = energy / 10 ** (snr_db / 10)
    covariance += noise * np.eye(2 * TAPS)
    return covariance, seen, np.real(np.trace(covariance)) / (2 * TAPS)


def wiener(covariance, seen, skew):
    first_x = -(skew // 2)
    first_y = skew + first_x
    target = np.stack([seen[first_x][:, 0], seen[first_y][:, 1]], axis=1)
    taps = np.linalg.solve(covariance, target)
    error = 1.0 - np.real(np.sum(target.conj() * taps, axis=0))
    return taps, target, error


def moments(power):
    """cd_num / cd_den of a [2*TAPS, 2] array of tap powers."""
    offset = np.tile(np.arange(TAPS) - (TAPS - 1) / 2, 2)
    return np.sum(offset[:, None] ** 2 * power) / np.sum(power)


def adaptive(covariance, target, error, start, updates, input_power):
    """Expected tap powers of the LMS after a number of update terms from start."""
    step = STEP * INPUT_POWER / input_power
    values, vectors = np.linalg.eigh(covariance)
    solution = np.linalg.solve(covariance, target)
    if updates is None:
        mean = solution
    else:
        decay = (1 - step * values) ** updates
        mean = solution + vectors @ (decay[:, None] * (vectors.conj().T @ (start - solution)))
    return np.abs(mean) ** 2 + step * error[None, :] / 2


def main():
    snr = float(sys.argv[1]) if len(sys.argv) > 1 else 16.0
    dgd = float(sys.argv[2]) if len(sys.argv) > 2 else 40.0
    residual = float(sys.argv[3]) if len(sys.argv) > 3 else 300.0
    updates = int(sys.argv[4]) if len(sys.argv) > 4 else 28000
    interpolator = "--no-interpolator" not in sys.argv
    period = PERIOD
    freq = np.linspace(0, (1 + ROLLOFF) / (2 * period), 4001)
    power = rrc(freq) ** 2
    spread = residual * 1e-3 * WAVELENGTH**2 / LIGHT * np.sqrt(np.sum(freq**2 * power) / np.sum(power))
    formula = (spread / (period / 2)) ** 2
    print(f"formula {formula:.3f} for {residual:.0f} ps/nm, {updates} update terms after the retune")
    low = high = None
    for phase in PHASES:
        for theta, phi in AXES if dgd else AXES[:1]:
            before_stats = channel(snr, dgd, 0.0, theta, phi, interpolator, phase)
            after_stats = channel(snr, dgd, residual, theta, phi, interpolator, phase)
            for skew in SKEWS:
                taps_before, target_before, error_before = wiener(*before_stats[:2], skew)
                taps_after, target_after, error_after = wiener(*after_stats[:2], skew)
                growth = moments(np.abs(taps_after) ** 2) - moments(np.abs(taps_before) ** 2)
                held = adaptive(before_stats[0], target_before, error_before, None, None, before_stats[2])
                moved = adaptive(after_stats[0], target_after, error_after, taps_before, updates, after_stats[2])
                lms = moments(moved) - moments(held)
                print(f"phase {phase} axis {theta:.3f} {phi:.3f} skew {skew:+d}: Wiener growth {growth:.3f} "
                      f"({growth / formula - 1:+.1%}), adaptive {lms:.3f} ({lms / formula - 1:+.1%})")
                for value in (growth, lms):
                    low = value if low is None else min(low, value)
                    high = value if high is None else max(high, value)
    print(f"range {low:.3f} to {high:.3f} ({low / formula - 1:+.1%} to {high / formula - 1:+.1%})")

if __name__ == "__main__":
    main()
