#!/usr/bin/env python3
import argparse
import sys

import numpy as np
import scipy.fft
import scipy.signal

FS = 61.44e9
WAVELENGTH = 1550e-9
LIGHT = 299792458.0
K_Q = 1039429302
K_FRAC = 24
FFT_FRAC = 16  # 4 fraction bits inside the transforms
COEF_FULL = 2047
CARRIER_BEATS = 2**12  # measurement window
CARRIER_DONE = 24  # clocks from the window's last beat to carrier_done, at most
BAUD = 30.5e9
ROLLOFF = 0.1


def sizes(lanes, points):
    new = 5 * points // 8
    beats = new // (2 * lanes)
    par = 1
    while par * beats < points:
        par *= 2
    return dict(overlap=3 * points // 8, new=new, beats=beats, par=par,
                slots=points // par, s=2 * lanes)


def bitrev(value, width):
    return int(format(value, f"0{width}b")[::-1], 2) if width else 0


def bin_order(points, par):
    """Bin held by slot s, lane l of a transform beat."""
    slots = points // par
    width = slots.bit_length() - 1
    order = np.zeros((slots, par), dtype=int)
    for s in range(slots):
        for lane in range(par):
            order[s, lane] = bitrev(s, width) + slots * lane
    return order


def latency(lanes, points):
    z = sizes(lanes, points)
    return z["beats"] + 3 * z["slots"] + 6 + 6 * (points.bit_length() - 1)


# RESPONSE
def kd_int(disp, points):
    k_n = K_Q * (1024 // points) ** 2
    value = (disp * k_n + (1 << (K_FRAC - 1))) >> K_FRAC
    return ((value + (1 << 31)) % (1 << 32)) - (1 << 31)


def signed_bins(points):
    k = np.arange(points)
    return np.where(k < points // 2, k, k - points)


def taper(disp, points, carrier=0):
    """Amplitude a(k) for signed bins in FFT order, from the integer rule about the carrier bin."""
    kd = abs(kd_int(disp, points))
    m = kd * np.abs(signed_bins(points) - carrier).astype(object)
    z = np.zeros(points, dtype=int)
    for i in range(16):
        z += np.array([int(v > 3 * 2**21 * (48 + i)) for v in m])
    return np.where(z >= 16, 0.0, 0.5 * (1 + np.cos(np.pi * z / 16)))


def response(disp, points, mask=None, carrier=0):
    """Float H[k] in FFT order, tapered by the rule at the mask's dispersion.

    The quadratic phase is taken about the carrier bin, and its constant part
    -K·D·k0² is kept, so H matches the coefficients bin for bin.
    """
    kf = np.pi * WAVELENGTH**2 * (FS / points) ** 2 / LIGHT * 1e-3
    d = 3 * points // 16
    ks = signed_bins(points).astype(float)
    phase = kf * disp * ((ks - carrier) ** 2 - carrier**2) - 2 * np.pi * d * ks / points
    return taper(disp if mask is None else mask, points, carrier) * np.exp(1j * phase)


def overlap_save(x, disp, points, carrier=0):
    """Block-wise float overlap-save, output index equals input index."""
    z = sizes(1, points)
    h = response(disp, points, carrier=carrier)
    y = np.zeros(len(x), dtype=complex)
    xp = np.concatenate([np.zeros(z["overlap"], dtype=complex), x])
    for b in range(len(x) // z["new"]):
        block = xp[z["new"] * b: z["new"] * b + points]
        if len(block) < points:
            break
        out = scipy.fft.ifft(scipy.fft.fft(block) * h)
        y[z["new"] * b: z["new"] * b + z["new"]] = out[z["overlap"]:]
    return y


def linear(x, disp, points, carrier=0):
    h = scipy.fft.ifft(response(disp, points, carrier=carrier))
    return scipy.signal.oaconvolve(x, h)[:len(x)]


# FILES
def read_beats(path):
    """Lines: clock valid-tag then integer pairs; returns list of (clock, values)."""
    beats = []
    with open(path) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            clock = int(parts[0])
            vals = np.array([int(v) for v in parts[1:]], dtype=float)
            beats.append((clock, vals[0::2] + 1j * vals[1::2]))
    return beats


def write_ints(path, rows):
    with open(path, "w") as f:
        for row in rows:
            f.write(" ".join(str(int(v)) for v in row) + "\n")


def db(err, ref):
    return 10 * np.log10(np.sum(np.abs(err) ** 2) / np.sum(np.abs(ref) ** 2))


# TRANSFORM TESTS
def gen_transform(args):
    rng = np.random.default_rng(args.seed)
    z = sizes(args.lanes, args.points)
    n = args.blocks * args.points
    data = np.clip(np.round(rng.normal(0, args.rms, (n, 2))), -32768, 32767)
    rows = []
    for b in range(args.blocks):
        blk = data[b * args.points:(b + 1) * args.points]
        for s in range(z["slots"]):
            lanes = blk[s * z["par"]:(s + 1) * z["par"]]
            rows.append(lanes.reshape(-1))
    write_ints(args.out, rows)
    return 0


def check_transform(args):
    z = sizes(args.lanes, args.points)
    stim = np.loadtxt(args.stim, dtype=float, ndmin=2)
    stim = stim[:, 0::2] + 1j * stim[:, 1::2]
    got = read_beats(args.got)
    slots, par, points = z["slots"], z["par"], args.points
    order = bin_order(points, par)
    blocks = len(stim) // slots
    if len(got) != blocks * slots:
        print(f"FAIL: {len(got)} output beats, expected {blocks * slots}")
        return 1
    worst = -999.0
    for b in range(blocks):
        beat_in = stim[b * slots:(b + 1) * slots]
        beat_out = np.array([v for _, v in got[b * slots:(b + 1) * slots]])
        if args.inverse:
            spectrum = np.zeros(points, dtype=complex)
            spectrum[order.reshape(-1)] = beat_in.reshape(-1)
            expect = scipy.fft.ifft(spectrum, norm="ortho").reshape(slots, par)
        else:
            spectrum = scipy.fft.fft(beat_in.reshape(-1), norm="ortho")
            expect = spectrum[order]
        err = db(beat_out - expect, expect)
        worst = max(worst, err)
    print(f"transform error, worst block: {worst:.1f} dB (bound {args.bound} dB)")
    return 0 if worst <= args.bound else 1


# FILTER TESTS
# Segments start at a clock and set (disp, bypass, use_scan, scan_disp).
SCENARIOS = {
    "filter": [(0, 0, 0, 0, 0), (1, 5000, 0, 0, 0), (2, -5000, 0, 0, 0), (3, 20000, 0, 0, 0),
               (4, 20000, 0, 1, -20000), (5, 20000, 1, 0, 0)],
    "short": [(0, 0, 0, 0, 0), (1, 20000, 0, 0, 0), (2, -5000, 0, 0, 0)],
    "retune": [(0, 5000, 0, 0, 0), (1.0, 20000, 0, 0, 0), (1.08, -20000, 0, 0, 0),
               (2.0, -5000, 0, 0, 0), (2.1, -20000, 0, 0, 0), (3.0, 0, 0, 0, 0),
               (3.02, 0, 0, 1, 0), (3.5, 0, 0, 1, -20000), (4.5, 20000, 0, 1, -20000)],
    "reset": [(0, 20000, 0, 0, 0), (1.3, -5000, 0, 0, 0), (2.6, 5000, 0, 0, 0)],
}
SCENARIOS["all"] = (SCENARIOS["filter"]
                    + [(6 + seg[0], *seg[1:]) for seg in SCENARIOS["retune"]]
                    + [(11 + seg[0], *seg[1:]) for seg in SCENARIOS["reset"]])
# Resets as (segment position, clocks low)
RESETS = {"reset": [(0.55, 1), (1.42, 5), (2.9, 3)]}
RESETS["all"] = [(11 + pos, length) for pos, length in RESETS["reset"]]


def segment_clocks(lanes, points):
    z = sizes(lanes, points)
    fill = points // 8 + 32
    return fill + latency(lanes, points) + 24 * z["beats"]


def effective(seg):
    _, disp, bypass, use_scan, scan = seg
    return 0 if bypass else (scan if use_scan else disp)


def scale_disp(value, points):
    # Smaller transforms hold proportionally less dispersion in the same overlap.
    return int(round(value * points / 1024))


# Carrier scenario: parts of one IF in GHz, each with a measurement at its start and
# then segments of (disp, bypass). The bin of the last part lies beyond the clamp.
CARRIER_PARTS = [(3.5, [(20000, 0), (20000, 1), (-20000, 0)]),
                 (-3.5, [(20000, 0)]),
                 (4.5, [(-20000, 0)])]


def band_noise(rng, count, if_hz, rms):
    """Complex noise with a raised-cosine power spectrum of the line signal, moved to if_hz."""
    freq = scipy.fft.fftfreq(count, 1.0 / FS)
    edge = np.abs(freq) - (1 - ROLLOFF) * BAUD / 2
    power = np.where(edge <= 0, 1.0, 0.5 * (1 + np.cos(np.pi * np.clip(edge, 0, ROLLOFF * BAUD) / (ROLLOFF * BAUD))))
    white = rng.normal(size=count) + 1j * rng.normal(size=count)
    shaped = scipy.fft.ifft(scipy.fft.fft(white) * np.sqrt(power))
    shaped *= rms * np.sqrt(2) / np.sqrt(np.mean(np.abs(shaped) ** 2))
    return shaped * np.exp(2j * np.pi * if_hz * np.arange(count) / FS)


def gen_carrier(args):
    z = sizes(args.lanes, args.points)
    rng = np.random.default_rng(args.seed)
    seg_len = segment_clocks(args.lanes, args.points)
    measure = CARRIER_BEATS + CARRIER_DONE + 2
    lines = []
    parts = []
    beat = 0
    for if_ghz, segs in CARRIER_PARTS:
        start = beat
        lines.append(f"{beat + 1} carrier")
        for number, (disp, bypass) in enumerate(segs):
            lines.append(f"{beat} {scale_disp(disp, args.points)} {bypass} 0 0")
            beat += seg_len + (measure if number == 0 else 0)
        parts.append((start, beat, if_ghz))
    data = np.zeros((beat, 2, z["s"]), dtype=complex)
    for start, stop, if_ghz in parts:
        for pol in range(2):
            data[start:stop, pol, :] = band_noise(rng, (stop - start) * z["s"], if_ghz * 1e9,
                                                  args.rms).reshape(-1, z["s"])
    rows = np.clip(np.round(np.stack([data.real, data.imag], axis=-1)), -512, 511)
    write_ints(args.out, rows.reshape(beat, -1))
    with open(args.sched, "w") as f:
        f.write(f"beats {beat}\n")
        f.write("\n".join(lines) + "\n")
    return 0


def gen_filter(args):
    if args.scenario == "carrier":
        return gen_carrier(args)
    if args.scenario in RECENTRES:
        return gen_recentre(args)
    z = sizes(args.lanes, args.points)
    rng = np.random.default_rng(args.seed)
    seg_len = segment_clocks(args.lanes, args.points)
    segs = SCENARIOS[args.scenario]
    clocks = int(seg_len * (segs[-1][0] + 1))
    data = np.clip(np.round(rng.normal(0, args.rms, (clocks, 2, z["s"], 2))), -512, 511)
    write_ints(args.out, data.reshape(clocks, -1))
    with open(args.sched, "w") as f:
        f.write(f"beats {clocks}\n")
        for seg in segs:
            start = int(round(seg[0] * seg_len))
            disp, scan = scale_disp(seg[1], args.points), scale_disp(seg[4], args.points)
            f.write(f"{start} {disp} {seg[2]} {seg[3]} {scan}\n")
        for pos, length in RESETS.get(args.scenario, []):
            f.write(f"{int(round(pos * seg_len))} reset {length}\n")
    return 0


def read_schedule(path):
    segs, resets, pulses = [], [], []
    with open(path) as f:
        for line in f:
            p = line.split()
            if p[0] == "beats":
                continue
            if p[1] == "reset":
                resets.append((int(p[0]), int(p[2])))
            elif p[1] == "carrier":
                pulses.append(int(p[0]))
            else:
                segs.append((int(p[0]), int(p[1]), int(p[2]), int(p[3]), int(p[4])))
    return segs, resets, pulses


def target_at(segs, clock, bins=()):
    """Dispersion and bank carrier bin that the unit works towards at a beat.

    bins holds (beat of carrier_done, carrier_bin) of the epoch. A bank in bypass has
    bin 0, and so has every bank at zero dispersion, whose response does not depend on it.
    """
    value = effective(segs[0])
    bypass = segs[0][2]
    for seg in segs:
        if seg[0] <= clock:
            value = effective(seg)
            bypass = seg[2]
    carrier = 0
    for beat, found in bins:
        if beat <= clock:
            carrier = found
    return (value, 0 if bypass or value == 0 else carrier)


def carrier_estimate(stim, pulse, points):
    """Bin of round(arg(R)·POINTS/2π), clamped, over the window that follows a pulse."""
    s = stim.shape[2]
    count = min(16, s // 2)
    at = 1 + np.arange(count) * (s // count)
    window = stim[pulse + 1:pulse + 1 + CARRIER_BEATS]
    lag = np.sum(window[:, :, at] * np.conj(window[:, :, at - 1]))
    k0 = int(np.rint(np.angle(lag) * points / (2 * np.pi)))
    return int(np.clip(k0, -points // 16, points // 16))


def check_carrier(stim, pulses, found, points):
    """Every pulse answered once, in time and within one bin of the float estimate."""
    failures = []
    left = sorted(found)
    for pulse in pulses:
        last = pulse + CARRIER_BEATS
        answers = [k for k in left if last <= k[0] <= last + CARRIER_DONE + 3]
        if len(answers) != 1:
            failures.append(f"carrier pulse at beat {pulse}: {len(answers)} carrier_done between beats "
                            f"{last} and {last + CARRIER_DONE + 3}")
            continue
        left.remove(answers[0])
        expect = carrier_estimate(stim, pulse, points)
        print(f"carrier pulse at beat {pulse}: bin {answers[0][1]} at beat {answers[0][0]}, "
              f"float estimate {expect}")
        if abs(answers[0][1] - expect) > 1:
            failures.append(f"carrier pulse at beat {pulse}: bin {answers[0][1]}, float estimate {expect}")
    for beat, value in left:
        failures.append(f"carrier_done at beat {beat} (bin {value}) without a pulse")
    return failures


def check_filter(args):
    if args.scenario in RECENTRES:
        return check_recentre(args)
    z = sizes(args.lanes, args.points)
    s, new, beats = z["s"], z["new"], z["beats"]
    lat = latency(args.lanes, args.points)
    fill = args.points // 8 + 32
    fft_delay = z["beats"] + z["slots"] + 1 + 3 * (args.points.bit_length() - 1)
    stim = np.loadtxt(args.stim, dtype=float, ndmin=2)
    stim = stim[:, 0::2] + 1j * stim[:, 1::2]
    stim = stim.reshape(len(stim), 2, s)
    segs, resets, pulses = read_schedule(args.sched)
    epochs = {}
    swaps = []
    found = []
    with open(args.got) as f:
        for line in f:
            p = line.split()
            if p[0] == "E":
                epochs[int(p[1])] = dict(start=int(p[2]), out={})
            elif p[0] == "S":
                swaps.append((int(p[1]), int(p[2]), (int(p[3]), int(p[4]) if len(p) > 4 else 0)))
            elif p[0] == "K":
                # clock of carrier_done from the epoch start, as a beat of the stimulus
                found.append((int(p[1]), epochs[int(p[1])]["start"] + int(p[2]), int(p[3])))
            elif p[0] == "O":
                v = np.array([int(t) for t in p[3:]], dtype=float)
                epochs[int(p[1])]["out"][int(p[2])] = (v[0::2] + 1j * v[1::2]).reshape(2, s)
    failures = check_carrier(stim, pulses, [(beat, value) for _, beat, value in found], args.points)
    stats = {}
    checked_blocks = 0
    for e, ep in sorted(epochs.items()):
        start = ep["start"]
        bins = [(beat, value) for epoch, beat, value in found if epoch == e]
        end = min([r[0] for r in resets if r[0] > start] + [len(stim)])
        x = np.concatenate([stim[start:end, pol, :].reshape(-1, 1) for pol in range(2)], axis=1)
        rels = sorted(ep["out"])
        if not rels:
            failures.append(f"epoch {e}: no output")
            continue
        if rels != list(range(rels[0], rels[0] + len(rels))):
            failures.append(f"epoch {e}: o_valid not continuous once started")
        first_m = s * (rels[0] - lat)
        if first_m % new != 0 or first_m < new:
            failures.append(f"epoch {e}: first output sample y[{first_m}] is not a block start")
            continue
        y = np.zeros((s * len(rels), 2), dtype=complex)
        for i, r in enumerate(rels):
            y[i * s:(i + 1) * s, :] = ep["out"][r].T
        m0 = first_m
        nblocks = len(y) // new
        if m0 + nblocks * new > len(x):
            nblocks = (len(x) - m0) // new
        refs = {}
        cands = sorted({(d, k if d else 0) for d in {effective(seg) for seg in segs}
                        for k in {0} | {value for _, value in bins}})
        for d, k in cands:
            refs[d, k] = (np.stack([linear(x[:, pol], d, args.points, k) for pol in range(2)], 1),
                          np.stack([overlap_save(x[:, pol], d, args.points, k) for pol in range(2)], 1))
        for b in range(nblocks):
            m = m0 + b * new
            got = y[b * new:(b + 1) * new]
            errs = {d: db(got - refs[d][0][m:m + new], refs[d][0][m:m + new]) for d in cands}
            best = min(errs, key=errs.get)
            blk = m // new
            t_mul = blk * beats + fft_delay
            target = target_at(segs, start + t_mul, bins)
            settled = all(target_at(segs, start + t, bins) == target
                          for t in range(t_mul - fill - 2 * beats, t_mul + 1))
            in_force = {target_at(segs, t, bins) for t in range(0, start + t_mul + beats + 1)}
            if best not in in_force:
                failures.append(f"epoch {e} block {blk}: uses D, k0 = {best} before it was set")
            if settled and best != target:
                failures.append(f"epoch {e} block {blk}: uses D, k0 = {best}, expected {target} "
                                f"(retune too slow)")
            st = stats.setdefault(best, dict(lin=[], ref=[], os=[], osref=[], first=[], firstref=[],
                                             last=[], lastref=[], maxerr=0.0))
            lin = refs[best][0][m:m + new]
            osr = refs[best][1][m:m + new]
            st["lin"].append(got - lin)
            st["ref"].append(lin)
            st["os"].append(got - osr)
            st["osref"].append(osr)
            st["first"].append(got[:16] - lin[:16])
            st["firstref"].append(lin[:16])
            st["last"].append(got[-16:] - lin[-16:])
            st["lastref"].append(lin[-16:])
            if best[0] == 0:
                d = got - lin
                st["maxerr"] = max(st["maxerr"], np.abs(d.real).max(), np.abs(d.imag).max())
            if errs[best] > -10:
                failures.append(f"epoch {e} block {blk}: error {errs[best]:.1f} dB against "
                                f"every candidate (mixed coefficients or wrong output)")
            checked_blocks += 1
    for (d, k), st in sorted(stats.items()):
        cat = lambda key: np.concatenate(st[key])
        e_os = db(cat("os"), cat("osref"))
        e_lin = db(cat("lin"), cat("ref"))
        e_first = db(cat("first"), cat("firstref"))
        e_last = db(cat("last"), cat("lastref"))
        own = {"all": db(cat("osref") - cat("ref"), cat("ref"))}
        first_os = np.concatenate([o[:16] for o in st["osref"]])
        last_os = np.concatenate([o[-16:] for o in st["osref"]])
        own["first 16"] = db(first_os - cat("firstref"), cat("firstref"))
        own["last 16"] = db(last_os - cat("lastref"), cat("lastref"))
        bounds = {}
        for name, val in own.items():
            small = args.points < 1024
            bounds[name] = max(args.bound_linear, val + 1.0) if small else args.bound_linear
        print(f"D={d:6d} k0 {k:4d}: blocks {len(st['lin'])}, against float overlap-save {e_os:.1f} dB, "
              f"against linear {e_lin:.1f} dB (first 16 {e_first:.1f}, last 16 {e_last:.1f}), "
              f"float overlap-save itself {own['all']:.1f} dB")
        if e_os > args.bound_os:
            failures.append(f"D={d} k0 {k}: {e_os:.1f} dB against float overlap-save, bound {args.bound_os}")
        for name, val in (("all", e_lin), ("first 16", e_first), ("last 16", e_last)):
            if val > bounds[name]:
                failures.append(f"D={d} k0 {k}: {name} {val:.1f} dB against linear, bound {bounds[name]:.1f}")
        if d == 0:
            print(f"D=0: largest component error {st['maxerr']:.0f} LSB")
            if st["maxerr"] > 1 + 1e-6:
                failures.append(f"D=0: component error {st['maxerr']:.0f} LSB, bound 1")
    expected = {effective(seg) for seg in segs}
    missing = expected - {d for d, _ in stats}
    if missing:
        failures.append(f"no output block checked at D in {sorted(missing)}")
    missing = {value for _, _, value in found} - {k for d, k in stats if d} - {0}
    if missing:
        failures.append(f"no output block checked with carrier bin in {sorted(missing)}")
    swap_values = [(d, k if d else 0) for _, _, (d, k) in swaps]
    for pair in stats:
        if pair not in swap_values:
            failures.append(f"D, k0 = {pair} used but never shown by active_disp and active_carrier "
                            f"at a swap")
    print(f"{checked_blocks} blocks checked, {len(swaps)} swaps, {len(epochs)} epochs")
    for f_ in failures[:20]:
        print("FAIL:", f_)
    return 1 if failures or checked_blocks == 0 else 0


# RE-CENTRE TEST
# Parts of (beat, dispersion, IF in GHz). A part that sets a dispersion also starts an
# acquisition measurement in the same beat. The IF steps inside a part are re-centred by
# tracking measurements.
# Re-centre scenarios: parts of (first beat, dispersion or None to keep it, IF in GHz), and
# the run length. recentre_far steps the carrier across the whole range, which takes a chain
# of re-centres from one measurement.
RECENTRES = {
    "recentre": ([(0, 20000, 0.0), (6000, None, 2.0), (20000, -20000, -1.0), (26000, None, 1.0)],
                 40000),
    "recentre_far": ([(0, 20000, -3.5), (6000, None, 3.5)], 20000),
}
SETTLE = 400  # beats after a change of the target within which no decision is modelled
DECIDE = 20  # beats from the end of a measurement to the new target, at most


def symbol_phase(points):
    return int(round(2**32 * (61.44 / 30.5) / points))


def nearest_move(t, sym):
    m = 0
    for i in range(4):
        if 2 * t >= (2 * i + 1) * sym:
            m += 1
        if 2 * t <= -(2 * i + 1) * sym:
            m -= 1
    return m


def recentre_step(k_m, k0, r, disp, points):
    """The re-centre rule of the specification on integers: (k0, r, m), or None."""
    kd = kd_int(disp, points)
    sym = symbol_phase(points)
    diff = k_m - k0
    n = 0
    while n < abs(diff) and 2 * abs(kd) * (n + 1) <= 4 * sym:
        n += 1
    if n == 0:
        return None
    delta = n if diff > 0 else -n
    t = 2 * kd * delta - r
    m = nearest_move(t, sym)
    return k0 + delta, r + m * sym - 2 * kd * delta, m


def response_trim(disp, points, carrier, trim):
    ks = signed_bins(points).astype(float)
    return response(disp, points, carrier=carrier) * np.exp(-2j * np.pi * trim * ks / 2**32)


def linear_trim(x, disp, points, carrier, trim):
    h = scipy.fft.ifft(response_trim(disp, points, carrier, trim))
    return scipy.signal.oaconvolve(x, h)[:len(x)]


def gen_recentre(args):
    z = sizes(args.lanes, args.points)
    rng = np.random.default_rng(args.seed)
    lines = []
    parts, total = RECENTRES[args.scenario]
    data = np.zeros((total, 2, z["s"]), dtype=complex)
    bounds = [p[0] for p in parts] + [total]
    for (beat, disp, if_ghz), stop in zip(parts, bounds[1:]):
        if disp is not None:
            lines.append(f"{beat} {scale_disp(disp, args.points)} 0 0 0")
            lines.append(f"{beat} carrier")
        for pol in range(2):
            data[beat:stop, pol, :] = band_noise(rng, (stop - beat) * z["s"], if_ghz * 1e9,
                                                 args.rms).reshape(-1, z["s"])
    rows = np.clip(np.round(np.stack([data.real, data.imag], axis=-1)), -512, 511)
    write_ints(args.out, rows.reshape(total, -1))
    with open(args.sched, "w") as f:
        f.write(f"beats {total}\n")
        f.write("\n".join(lines) + "\n")
    return 0


def window_estimate(stim, first, points):
    """Bin of round(arg(R)·POINTS/2π), clamped, over the window from beat first."""
    return carrier_estimate(stim, first - 1, points)


def check_recentre(args):
    z = sizes(args.lanes, args.points)
    s, new, beats = z["s"], z["new"], z["beats"]
    lat = latency(args.lanes, args.points)
    fill = args.points // 8 + 32
    fft_delay = z["beats"] + z["slots"] + 1 + 3 * (args.points.bit_length() - 1)
    sym = symbol_phase(args.points)
    stim = np.loadtxt(args.stim, dtype=float, ndmin=2)
    stim = stim[:, 0::2] + 1j * stim[:, 1::2]
    stim = stim.reshape(len(stim), 2, s)
    segs, resets, pulses = read_schedule(args.sched)
    failures = []
    out = {}
    measures = []
    acquired = []
    marks = []
    swaps = []
    start = None
    with open(args.got) as f:
        for line in f:
            p = line.split()
            if p[0] == "E":
                if start is not None:
                    failures.append("more than one epoch")
                start = int(p[2])
            elif p[0] == "M":
                measures.append((start + int(p[2]), int(p[3])))
            elif p[0] == "K":
                acquired.append((start + int(p[2]), int(p[3])))
            elif p[0] == "V":
                marks.append((int(p[2]), int(p[3]), int(p[4]), int(p[5])))
            elif p[0] == "S":
                swaps.append((start + int(p[2]), int(p[3]), int(p[4])))
            elif p[0] == "O":
                v = np.array([int(t) for t in p[3:]], dtype=float)
                out[int(p[2])] = (v[0::2] + 1j * v[1::2]).reshape(2, s)
    if start is None or not out:
        print("FAIL: no output")
        return 1

    # A measurement is an acquisition when a pulse came after the previous one ended.
    # Its result must then show as carrier_done and carrier_bin in the next clock.
    classified = []
    previous = -1
    for beat, k_m in measures:
        acq = any(previous < pulse <= beat for pulse in pulses)
        classified.append((beat, k_m, acq))
        previous = beat
        if acq and (beat + 1, k_m) not in acquired:
            failures.append(f"acquisition at beat {beat}: bin {k_m} not shown by carrier_done "
                            f"in the next clock")
    if len(acquired) != sum(1 for c in classified if c[2]):
        failures.append(f"{len(acquired)} carrier_done pulses for "
                        f"{sum(1 for c in classified if c[2])} acquisitions")
    measures = classified

    # Model of the target (D, k0, r) over time, from the schedule and the measurements
    k0, r = 0, 0
    events = sorted([(seg[0], "D", effective(seg)) for seg in segs]
                    + [(b, "M", (k, acq)) for b, k, acq in measures])
    disp_now = effective(segs[0])
    last_change = 0
    timeline = [(0, disp_now, 0, 0)]
    recentres = []
    tracking = False
    for beat, kind, value in events:
        if kind == "D":
            disp_now = value
            last_change = beat
            timeline.append((beat, disp_now, k0, r))
            continue
        k_m, acq = value
        if acq:
            k0, r = k_m, 0
            tracking = True
            last_change = beat
            timeline.append((beat + 1, disp_now, k0, r))
            continue
        if not tracking:
            failures.append(f"tracking measurement at beat {beat} before any acquisition")
            continue
        if beat in pulses:
            continue
        first = None
        for b2, _, _ in measures:
            if b2 < beat:
                first = b2 + 2
        if first is not None and first + CARRIER_BEATS <= len(stim):
            expect = window_estimate(stim, first, args.points)
            if abs(expect - k_m) > 1:
                failures.append(f"tracking measurement at beat {beat}: bin {k_m}, float {expect}")
        if args.recentre == 0 or abs(k_m - k0) * (1024 // args.points) <= args.recentre:
            continue
        if beat - last_change < SETTLE:
            failures.append(f"measurement at beat {beat} too close to a change at {last_change}")
            continue
        # The first re-centre follows the measurement, and each further one of the chain
        # follows the swap of the bank before it, while the carrier is still far.
        decided = beat
        while True:
            step = recentre_step(k_m, k0, r, disp_now, args.points)
            if step is None:
                break
            old = (disp_now, k0, r)
            k0, r, m = step
            kd = kd_int(disp_now, args.points)
            if 2 * kd * (k0 - old[1]) + r - old[2] != m * sym or abs(m) > 4 or 2 * abs(r) > sym:
                failures.append(f"model re-centre at beat {decided} breaks the whole-symbol rule")
            last_change = decided + DECIDE
            timeline.append((decided + DECIDE, disp_now, k0, r))
            recentres.append(dict(beat=decided, old=old, new=(disp_now, k0, r), m=m))
            print(f"re-centre at beat {decided}: measured {k_m}, k0 {old[1]} -> {k0}, "
                  f"trim {old[2]} -> {r}, move {m} symbols")
            if abs(k_m - k0) * (1024 // args.points) <= args.recentre:
                break
            swapped = [b for b, d, k in swaps if b > decided and d == disp_now and k == k0]
            if not swapped:
                failures.append(f"re-centre at beat {decided}: its bank was never swapped in")
                break
            decided = swapped[0]

    timeline.sort(key=lambda entry: entry[0])

    def target(beat):
        value = timeline[0][1:]
        for b, *v in timeline:
            if b <= beat:
                value = tuple(v)
        d, k, t = value
        return (d, k, t) if d else (0, 0, 0)

    rels = sorted(out)
    if rels != list(range(rels[0], rels[0] + len(rels))):
        failures.append("o_valid not continuous once started")
    first_m = s * (rels[0] - lat)
    if first_m % new != 0 or first_m < new:
        failures.append(f"first output sample y[{first_m}] is not a block start")
        first_m = (first_m // new + 1) * new
    y = np.zeros((s * len(rels), 2), dtype=complex)
    for i, rel in enumerate(rels):
        y[i * s:(i + 1) * s, :] = out[rel].T
    x = np.concatenate([stim[start:, pol, :].reshape(-1, 1) for pol in range(2)], axis=1)
    cands = sorted({target(b) for b, *_ in timeline})
    refs = {c: np.stack([linear_trim(x[:, pol], c[0], args.points, c[1], c[2]) for pol in range(2)], 1)
            for c in cands}
    offset = first_m - s * (rels[0] - lat)
    nblocks = (len(y) - offset) // new
    used = []
    errors = []
    for b in range(nblocks):
        m_ = first_m + b * new
        got = y[offset + b * new: offset + (b + 1) * new]
        ref_err = {c: db(got - refs[c][m_:m_ + new], refs[c][m_:m_ + new]) for c in cands}
        best = min(ref_err, key=ref_err.get)
        blk = m_ // new
        t_mul = blk * beats + fft_delay
        want = target(t_mul)
        settled = all(target(t) == want for t in range(t_mul - fill - 2 * beats, t_mul + 1))
        if settled and best != want:
            failures.append(f"block {blk}: uses {best}, expected {want}")
        if ref_err[best] > args.bound_linear:
            failures.append(f"block {blk}: {ref_err[best]:.1f} dB against the linear reference of {best}")
        errors.append(ref_err[best])
        clock = blk * beats + lat
        used.append((blk, best, clock))

    # Every re-centre: the mark on the first beat of the first block of the new bank
    seen = set()
    for rc in recentres:
        blocks = [(blk, clock) for blk, best, clock in used if best == rc["new"]]
        if not blocks:
            failures.append(f"re-centre at beat {rc['beat']}: no block with {rc['new']}")
            continue
        blk, clock = blocks[0]
        prev = [best for b2, best, _ in used if b2 == blk - 1]
        if prev and prev[0] != rc["old"]:
            failures.append(f"re-centre at beat {rc['beat']}: block before the new bank uses {prev[0]}")
        found = [mk for mk in marks if mk[0] == clock]
        if rc["m"] == 0:
            if found:
                failures.append(f"re-centre at beat {rc['beat']}: move 0 marked")
            continue
        seen.add(clock)
        if len(found) != 1 or found[0][1:] != (rc["m"], 0, 1):
            failures.append(f"re-centre at beat {rc['beat']}: mark {found} at clock {clock}, "
                            f"expected move {rc['m']} on lane 0")
        # Delay of the new bank's output against the old bank's reference: the fractional
        # shift of the reference that correlates best with the output, on a fine grid. The
        # reference is shifted over a longer window, so its edges stay outside the span.
        # The span ends where the next bank of a chain takes over.
        lo = offset + (blk - first_m // new) * new
        later = [b2 for b2, best, _ in used if b2 > blk and best != rc["new"]]
        span = min(16 * new, len(y) - lo, ((later[0] if later else blk + 16) - blk) * new)
        m_lo = blk * new
        margin = 256
        expect = rc["m"] * 61.44 / 30.5
        wide = [refs[rc["old"]][m_lo - margin:m_lo + span + margin, pol] for pol in range(2)]
        spectra = [scipy.fft.fft(w) for w in wide]
        freq = scipy.fft.fftfreq(len(wide[0]))

        def score(tau):
            total = 0.0
            for pol in range(2):
                shifted = scipy.fft.ifft(spectra[pol] * np.exp(-2j * np.pi * freq * tau))
                total += np.real(np.vdot(shifted[margin:margin + span], y[lo:lo + span, pol]))
            return total

        coarse = expect + np.arange(-30, 31) * 0.05
        centre = coarse[int(np.argmax([score(tau) for tau in coarse]))]
        fine = centre + np.arange(-10, 11) * 0.005
        delay = fine[int(np.argmax([score(tau) for tau in fine]))]
        print(f"re-centre at beat {rc['beat']}: output moved by {delay:.3f} samples, "
              f"{rc['m']} symbols are {expect:.3f}")
        if abs(delay - expect) > 0.05:
            failures.append(f"re-centre at beat {rc['beat']}: moved {delay:.3f} samples, expected {expect:.3f}")
    for mk in marks:
        if mk[0] not in seen:
            failures.append(f"mark at clock {mk[0]} without a re-centre")
    if not recentres:
        failures.append("no re-centre took place")
    if errors:
        print(f"{len(errors)} blocks, worst error against the linear reference {max(errors):.1f} dB "
              f"(bound {args.bound_linear})")
    for f_ in failures[:20]:
        print("FAIL:", f_)
    return 1 if failures else 0


# COEFFICIENT TEST
def check_coef(args):
    z = sizes(args.lanes, args.points)
    order = bin_order(args.points, z["par"])
    fills = []
    with open(args.got) as f:
        for line in f:
            p = line.split()
            if p[0] == "D":
                mask = int(p[2]) if len(p) > 2 else int(p[1])
                carrier = int(p[3]) if len(p) > 3 else 0
                fills.append((int(p[1]), mask, carrier, np.zeros(args.points, dtype=complex)))
            else:
                s_, lane, re, im = (int(t) for t in p)
                fills[-1][3][order[s_, lane]] = re + 1j * im
    worst = 0.0
    for disp, mask, carrier, got in fills:
        expect = COEF_FULL * response(disp, args.points, mask, carrier)
        err = np.abs(got - expect)
        k = int(np.argmax(err))
        print(f"D={disp:6d} mask {mask:6d} k0 {carrier:4d}: largest coefficient error {err.max():.2f} LSB "
              f"at bin {k}, {int(np.sum(np.abs(got) == 0))} bins zero")
        worst = max(worst, err.max())
    print(f"{len(fills)} fills, largest error {worst:.2f} LSB (bound {args.bound})")
    return 0 if fills and worst <= args.bound else 1


def main():
    ap = argparse.ArgumentParser()
    sub = ap.add_subparsers(dest="cmd", required=True)
    for name in ("gen-transform", "check-transform"):
        p = sub.add_parser(name)
        p.add_argument("--lanes", type=int, required=True)
        p.add_argument("--points", type=int, required=True)
        p.add_argument("--inverse", type=int, default=0)
        p.add_argument("--blocks", type=int, default=8)
        p.add_argument("--seed", type=int, default=1)
        p.add_argument("--rms", type=float, default=1600.0)
        p.add_argument("--bound", type=float, default=-45.0)
        p.add_argument("--out")
        p.add_argument("--stim")
        p.add_argument("--got")
    for name in ("gen-filter", "check-filter"):
        p = sub.add_parser(name)
        p.add_argument("--lanes", type=int, required=True)
        p.add_argument("--points", type=int, required=True)
        p.add_argument("--scenario", default="filter",
                       choices=sorted(SCENARIOS) + ["carrier"] + sorted(RECENTRES))
        p.add_argument("--recentre", type=int, default=0)
        p.add_argument("--seed", type=int, default=1)
        p.add_argument("--rms", type=float, default=100.0)
        p.add_argument("--bound-linear", type=float, default=-30.0)
        p.add_argument("--bound-os", type=float, default=-35.0)
        p.add_argument("--out")
        p.add_argument("--sched")
        p.add_argument("--stim")
        p.add_argument("--got")
    p = sub.add_parser("check-coef")
    p.add_argument("--lanes", type=int, required=True)
    p.add_argument("--points", type=int, required=True)
    p.add_argument("--bound", type=float, default=4.0)
    p.add_argument("--got")
    args = ap.parse_args()
    handlers = {"gen-transform": gen_transform, "check-transform": check_transform,
                "gen-filter": gen_filter, "check-filter": check_filter,
                "check-coef": check_coef}
    return handlers[args.cmd](args)


if __name__ == "__main__":
    sys.exit(main())
