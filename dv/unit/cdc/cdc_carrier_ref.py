#!/usr/bin/env python3
"""Stimulus and reference for the carrier bin measurement of pdsp_cdc."""
import argparse
import sys

import numpy as np

FS = 61.44e9
BAUD = 30.5e9
ROLL_OFF = 0.1
SNR_DB = 10.0  # Es/N0, with the noise white over the sample rate
RMS = 64.0  # per component, the ingress gain target
DISP = 20000.0  # ps/nm
WAVELENGTH = 1550e-9
LIGHT = 299792458.0
WINDOW = 4096
PRODUCTS_MAX = 16
CORDIC_IN_W = 16
ATAN = [2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5]
LATENCY_MAX = 24
BIN_TOLERANCE = 3

# Segments of the stimulus: IF in Hz and the events inside each, in beats from its start.
SEGMENTS = [
    (0.0, [(10, "start")]),
    (3.5e9, [(10, "start")]),
    (-3.5e9, [(10, "start")]),
    (1.7e9, [(10, "start")]),
    (-1.7e9, [(10, "start"), (300, "start")]),
    (5.0e9, [(10, "start")]),
    (-1.0e9, [(10, "start"), (1000, "reset")]),
    (-1.0e9, [(10, "start")]),
]


def sizes(lanes):
    samples = 2 * lanes
    products = min(PRODUCTS_MAX, samples // 2)
    return samples, products


def segment_beats(samples):
    """Beats per segment: a whole period of the symbol and sample clocks, long enough."""
    # 3072 samples hold exactly 1525 symbols at 61.44 GS/s and 30.5 GBaud.
    length = 3072
    while length % samples or length // samples < WINDOW + 400:
        length += 3072
    return length // samples


def raised_cosine(freq):
    a = np.abs(freq)
    inner = BAUD * (1 - ROLL_OFF) / 2
    outer = BAUD * (1 + ROLL_OFF) / 2
    edge = 0.5 * (1 + np.cos(np.pi / (ROLL_OFF * BAUD) * (a - inner)))
    return np.where(a <= inner, 1.0, np.where(a <= outer, edge, 0.0))


def qpsk_segment(rng, count, offset):
    """Both polarizations of a periodic root-raised-cosine QPSK signal with CD, IF and noise."""
    symbols = count * 1525 // 3072
    freq = np.fft.fftfreq(count, 1 / FS)
    shaping = np.sqrt(raised_cosine(freq))
    beta = np.pi * WAVELENGTH**2 * DISP * 1e-3 / LIGHT  # s^2 per unit of f^2
    dispersion = np.exp(-1j * beta * freq**2)
    time = np.arange(count) / FS
    pols = []
    for _ in range(2):
        data = (rng.choice([-1.0, 1.0], symbols) + 1j * rng.choice([-1.0, 1.0], symbols))
        spectrum = np.fft.fft(data)[np.arange(count) % symbols] * shaping * dispersion
        pols.append(np.fft.ifft(spectrum) * np.exp(2j * np.pi * offset * time))
    power = np.mean([np.mean(np.abs(p) ** 2) for p in pols])
    noise = power * FS / BAUD / 10 ** (SNR_DB / 10)
    out = []
    for p in pols:
        p = p + np.sqrt(noise / 2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        p = p * RMS / np.sqrt(np.mean(np.abs(p) ** 2) / 2)
        out.append(np.clip(np.round(p.real), -512, 511) + 1j * np.clip(np.round(p.imag), -512, 511))
    return out


def gen(args):
    samples, _ = sizes(args.lanes)
    per_segment = segment_beats(samples)
    rng = np.random.default_rng(20261221)
    events = []
    with open(args.out, "w") as handle:
        for index, (offset, seg_events) in enumerate(SEGMENTS):
            x, y = qpsk_segment(rng, per_segment * samples, offset)
            for beat in range(per_segment):
                part = slice(beat * samples, (beat + 1) * samples)
                row = [f"{int(v.real)} {int(v.imag)}" for v in np.concatenate([x[part], y[part]])]
                handle.write(" ".join(row) + "\n")
            events += [(index * per_segment + at, word) for at, word in seg_events]
    with open(args.sched, "w") as handle:
        handle.write(f"beats {per_segment * len(SEGMENTS)}\n")
        for at, word in events:
            handle.write(f"{at} {word}\n")


def read_stimulus(path, samples):
    data = np.loadtxt(path, dtype=np.int64)
    beats = data.shape[0]
    data = data.reshape(beats, 2, samples, 2)
    return data[..., 0] + 1j * data[..., 1]


def lag_sum(stim, products, first, last):
    """Exact R over beats first..last, both polarizations, lanes 1 + j*S/P."""
    samples = stim.shape[2]
    lanes = 1 + np.arange(products) * (samples // products)
    now = stim[first:last + 1][:, :, lanes]
    before = stim[first:last + 1][:, :, lanes - 1]
    re = int(np.sum(now.real * before.real + now.imag * before.imag))
    im = int(np.sum(now.imag * before.real - now.real * before.imag))
    return re, im


def cordic_angle(re, im):
    """Angle z of the vectoring CORDIC in the pdsp_foe section "Angles and magnitudes"."""
    if re < 0:
        x, y, z = -4 * re, -4 * im, 8192
    else:
        x, y, z = 4 * re, 4 * im, 0
    for i, step in enumerate(ATAN):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
    return z % 16384


def carrier_bin(re, im, points):
    magnitude = abs(re) | abs(im)
    top = magnitude.bit_length() - 1 if magnitude else 0
    shift = max(0, top - (CORDIC_IN_W - 3))
    z = cordic_angle(re >> shift, im >> shift)
    z = z - 16384 if z >= 8192 else z
    bin_shift = 14 - int(np.log2(points))
    limit = points // 16
    return min(limit, max(-limit, (z + (1 << (bin_shift - 1))) >> bin_shift))


def check(args):
    samples, products = sizes(args.lanes)
    per_segment = segment_beats(samples)
    stim = read_stimulus(args.stim, samples)
    limit = args.points // 16

    # Expected measurements: the last start of a segment that no reset cuts
    expected = []
    for index, (offset, seg_events) in enumerate(SEGMENTS):
        starts = [at for at, word in seg_events if word == "start"]
        resets = [at for at, word in seg_events if word == "reset"]
        begin = index * per_segment + starts[-1] + 1
        end = begin + WINDOW - 1
        if any(index * per_segment + r <= end for r in resets if r > starts[-1]):
            continue
        expected.append((offset, begin, end))

    clock_of = {}
    done = []
    with open(args.got) as handle:
        for line in handle:
            part = line.split()
            if part[0] == "V":
                clock_of[int(part[1])] = int(part[2])
            elif part[0] == "D":
                done.append((int(part[1]), int(part[2])))
            elif part[0] != "R":
                sys.exit(f"unparsed result line: {line.strip()}")

    failures = 0
    if len(done) != len(expected):
        print(f"FAIL: {len(done)} results for {len(expected)} measurements")
        failures += 1
    for (offset, begin, end), (clock, got) in zip(expected, done):
        re, im = lag_sum(stim, products, begin, end)
        rule = carrier_bin(re, im, args.points)
        angle = np.angle(complex(re, im)) * args.points / (2 * np.pi)
        rounded = min(limit, max(-limit, int(np.floor(angle + 0.5))))
        true = offset / (FS / args.points)
        latency = clock - clock_of[end]
        print(f"IF {offset / 1e9:+5.2f} GHz (bin {true:+7.2f}): k0 {got:+4d}, rule {rule:+4d}, "
              f"arg(R) {angle:+7.2f} bins, done {latency} clocks after the last beat")
        if got != rule:
            print("FAIL: k0 differs from the rule")
            failures += 1
        if abs(got - rounded) > 1:
            print("FAIL: k0 more than one bin from arg(R)")
            failures += 1
        if abs(got - min(limit, max(-limit, true))) > BIN_TOLERANCE:
            print(f"FAIL: k0 more than {BIN_TOLERANCE} bins from the carrier")
            failures += 1
        if not 0 < latency <= LATENCY_MAX:
            print(f"FAIL: done {latency} clocks after the last beat, limit {LATENCY_MAX}")
            failures += 1
    sys.exit(1 if failures else 0)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p = sub.add_parser("gen")
    p.add_argument("--lanes", type=int, required=True)
    p.add_argument("--points", type=int, required=True)
    p.add_argument("--out", required=True)
    p.add_argument("--sched", required=True)
    p = sub.add_parser("check")
    p.add_argument("--lanes", type=int, required=True)
    p.add_argument("--points", type=int, required=True)
    p.add_argument("--stim", required=True)
    p.add_argument("--sched", required=True)
    p.add_argument("--got", required=True)
    args = parser.parse_args()
    {"gen": gen, "check": check}[args.command](args)


if __name__ == "__main__":
    main()
