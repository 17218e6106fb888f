#!/usr/bin/env python3
"""Tap moments of the 15-tap MMSE equalizer, with and without a residual dispersion.

Builds the T/2-spaced 2x2 Wiener equalizer for a root-raised-cosine channel with DGD
about a chosen axis and a residual dispersion, and prints cd_num / cd_den and
dgd_num / dgd_den as the monitor section defines them, at zero residual and at the
residual given, with their growth. A skew of s symbols makes output Y decide the
symbol s after the one that output X decides, split between the two outputs as
frame sees it.

Usage: tap_growth.py [snr_db dgd_ps residual_ps_nm skew]
"""

import sys

import numpy as np

BAUD = 30.5e9
PERIOD = 1.0 / BAUD
WAVELENGTH = 1550e-9
LIGHT = 299792458.0
TAPS = 15
ROLLOFF = 0.1
OVERSAMPLE = 32  # grid points per symbol
GRID = 4096  # symbols in the grid
SPAN = 60  # symbols each side that reach the taps
AXES = ((0.0, 0.0), (0.4, 0.3), (0.785, 0.0), (1.2, 1.0))  # (theta, phi) of the DGD axis


def rrc(freq):
    f = np.abs(freq)
    low = (1 - ROLLOFF) / (2 * PERIOD)
    high = (1 + ROLLOFF) / (2 * PERIOD)
    response = np.where(f <= low, 1.0, 0.0)
    edge = (f > low) & (f <= high)
    response[edge] = np.sqrt(0.5 * (1 + np.cos(np.pi * PERIOD / ROLLOFF * (f[edge] - low))))
    return response


def equalizer(snr_db, dgd_ps, residual, skew, theta, phi):
    rate = OVERSAMPLE / PERIOD
    freq = np.fft.fftfreq(GRID * OVERSAMPLE, 1.0 / rate)
    shaped = rrc(freq) * np.exp(-1j * np.pi * residual * 1e-3 * WAVELENGTH**2 * freq**2 / LIGHT)
    axis = np.array([[np.cos(theta), -np.sin(theta) * np.exp(1j * phi)],
                     [np.sin(theta) * np.exp(-1j * phi), np.cos(theta)]])
    delay = np.array([np.exp(-1j * np.pi * freq * dgd_ps * 1e-12), np.exp(1j * np.pi * freq * dgd_ps * 1e-12)])
    jones = np.einsum("ji,jn,jk->ikn", axis.conj(), delay, axis)
    response = np.fft.fftshift(np.fft.ifft(jones * shaped[None, None, :], axis=2), axes=2)
    centre = GRID * OVERSAMPLE // 2
    half = OVERSAMPLE // 2

    def taps_seen(symbol):
        window = np.zeros((2 * TAPS, 2), complex)
        for pol in range(2):
            for n in range(TAPS):
                window[pol * TAPS + n, :] = response[pol, :, centre + (n - (TAPS - 1) // 2) * half - symbol * OVERSAMPLE]
        return window

    seen = {k: taps_seen(k) for k in range(-SPAN, SPAN + 1)}
    energy = np.sum(np.abs(response[0, 0]) ** 2 + np.abs(response[1, 0]) ** 2) / half
    noise = energy / 10 ** (snr_db / 10)
    covariance = sum(v @ v.conj().T for v in seen.values()) + noise * np.eye(2 * TAPS)
    first_x = -(skew // 2)
    first_y = skew + first_x
    tx_x = np.linalg.solve(covariance, seen[first_x][:, 0])
    tx_y = np.linalg.solve(covariance, seen[first_y][:, 1])
    return np.stack([tx_x, tx_y], axis=1)


def moments(weights):
    offset = np.arange(TAPS) - (TAPS - 1) / 2
    energy = second = first_x = first_y = 0.0
    for output in range(2):
        for pol in range(2):
            power = np.abs(weights[pol * TAPS:(pol + 1) * TAPS, output]) ** 2
            energy += power.sum()
            second += (offset**2 * power).sum()
            if output == 0:
                first_x += (offset * power).sum()
            else:
                first_y += (offset * power).sum()
    return second / energy, (first_x - first_y) / energy


def main():
    snr = float(sys.argv[1]) if len(sys.argv) > 1 else 16.0
    dgd = float(sys.argv[2]) if len(sys.argv) > 2 else 40.0
    residual = float(sys.argv[3]) if len(sys.argv) > 3 else 300.0
    skew = int(sys.argv[4]) if len(sys.argv) > 4 else 0
    for theta, phi in AXES:
        before = moments(equalizer(snr, dgd, 0.0, skew, theta, phi))
        after = moments(equalizer(snr, dgd, residual, skew, theta, phi))
        print(f"axis {theta:.3f} {phi:.3f}: cd {before[0]:.3f} to {after[0]:.3f}, growth {after[0] - before[0]:.3f}, "
              f"dgd {before[1]:.3f} and {after[1]:.3f} symbols")


if __name__ == "__main__":
    main()
