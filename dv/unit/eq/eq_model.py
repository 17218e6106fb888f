#!/usr/bin/env python3
"""Channel, floating-point model and scoring for the equalizer unit tests.

gen:     writes the case parameters, the input samples and the model's scores
score:   scores the RTL output against the transmitted symbols and the model
"""
import argparse
import json
import os
import pathlib
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

BAUD = 30.5e9
AMPLITUDE = 256.0  # decided symbol component
INPUT_RMS = 64.0  # per component at the equalizer input
TAPS = 15
CENTRE = TAPS // 2
MODEL_DELAY = 32  # beats from the last beat of a block to the first beat with its taps
MOVE_STEPS = (1, -2, 1)  # trials, towards the lighter side first
CALM_POWER = 16384  # DD error power of a calm block
HIGH_POWER = 20480  # DD error power of a high block at least
MODULUS_POWER = 8192  # CMA error power above which the modulus is garbled
MOVE_CALM = 16  # calm blocks in a row before a move may happen
MOVE_NOISE_GAIN = 2.5  # a high block is this far above the noise level of calm blocks
BLOCK_SHIFT_MAX = 4  # longer blocks are cut to 2^4 beats

# Channel, run length and events per case, at 16 lanes unless the case names another. Events
# are (beat, kind, value). The model follows restart, reset, freeze, dd and pol_same
# events, and the testbench alone acts on feedback corruption and limit changes.
CASES = {
    "static": dict(beats=3000, rotation=0.0, dgd_ps=50.0, events=[(600, "dd", 1)]),
    "rotate": dict(beats=8000, rotation=1e5, dgd_ps=50.0, segment_start=0.25,
                   events=[(600, "dd", 1)]),
    "singular": dict(beats=6000, rotation=0.0, dgd_ps=50.0, theta0=np.pi / 4, phi=0.3,
                     y_off_beats=1500, events=[(3000, "dd", 1), (3600, "pol_same", 1)]),
    "diverge": dict(beats=5000, rotation=0.0, dgd_ps=50.0, dd_rearm=600,
                    events=[(600, "dd", 1), (1200, "fb_corrupt", 1), (1400, "fb_corrupt", 0),
                            (1700, "tap_limit", 1000), (1800, "tap_limit", 16384)]),
    "ddswitch": dict(beats=4000, rotation=0.0, dgd_ps=50.0,
                     events=[(1500, "dd", 1), (2200, "dd", 0), (2300, "dd", 1)]),
    "latency": dict(beats=2400, rotation=0.0, dgd_ps=50.0, block_shift=0,
                    events=[(200, "restart", 1), (600, "dd", 1), (1600, "freeze", 1),
                            (1700, "freeze", 0)]),
    "reset": dict(beats=4000, rotation=0.0, dgd_ps=50.0,
                  events=[(500, "reset", 5), (900, "reset", 1), (1100, "restart", 1),
                          (1300, "dd", 1)]),
    "lanes80": dict(beats=2000, rotation=1e5, dgd_ps=50.0, events=[(600, "dd", 1)]),
    "lanes4": dict(beats=5000, rotation=1e5, dgd_ps=50.0, events=[(1500, "dd", 1)]),
    "leak": dict(beats=3000, rotation=0.0, dgd_ps=50.0, leak_shift=10, div_blocks=0,
                 score_end=0.95, events=[(600, "dd", 1), (2900, "mu", 31), (2900, "leak", 3)]),
    "blockshift": dict(beats=5500, rotation=0.0, dgd_ps=50.0, clean_from=1500,
                       events=[(600, "dd", 1), (1500, "block", 0), (2300, "block", 4),
                               (3100, "block", 7), (3900, "block", 15)]),
    "blockshift_clean": dict(beats=5500, rotation=0.0, dgd_ps=50.0, esn0=None, clean_from=1500,
                             events=[(600, "dd", 1), (1500, "block", 0), (2300, "block", 4),
                                     (3100, "block", 7), (3900, "block", 15)]),
    "move": dict(beats=4000, rotation=0.0, dgd_ps=50.0, segment_start=0.5,
                 events=[(600, "dd", 1), (1200, "move", -3), (1800, "move", 3)]),
    "move_fraction": dict(beats=4000, rotation=0.0, dgd_ps=50.0, esn0=None, segment_start=0.6,
                          events=[(600, "dd", 1), (1200, "shift", -260), (1700, "shift", 260)]),
    "noise10": dict(beats=12000, rotation=1e5, dgd_ps=50.0, esn0=10.0, segment_start=0.25,
                    events=[(1500, "dd", 1)]),
}

CONFIG = dict(mu_cma_shift=8, mu_dd_shift=9, block_shift=1, leak_shift=0,
              cma_radius=8192, tap_limit=16384, err_limit=60000, div_blocks=8,
              sing_thresh=3277, cma_blocks=8)


def rrc(beta, span, sps):
    t = (np.arange(span * sps + 1) - span * sps / 2) / sps
    h = np.zeros_like(t)
    for i, x in enumerate(t):
        if abs(x) < 1e-9:
            h[i] = 1 - beta + 4 * beta / np.pi
        elif abs(abs(x) - 1 / (4 * beta)) < 1e-9:
            h[i] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                        + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        else:
            h[i] = (np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta))) / (
                np.pi * x * (1 - (4 * beta * x) ** 2))
    return h / np.sqrt(np.sum(h ** 2))


def make_channel(case, lanes, seed):
    p = CASES[case]
    rng = np.random.default_rng(seed)
    esn0 = p.get("esn0", 16.0)
    nsym = p["beats"] * lanes + 64
    bits = rng.integers(0, 2, size=(2, nsym, 2))
    sym = (1 - 2 * bits[:, :, 0]) + 1j * (1 - 2 * bits[:, :, 1])
    if p.get("y_off_beats"):
        sym[1, : p["y_off_beats"] * lanes] = 0

    # transmit pulses, two samples per symbol
    up = np.zeros((2, 2 * nsym), complex)
    up[:, ::2] = sym
    h = rrc(0.2, 24, 2)
    tx = np.stack([np.convolve(up[i], h)[: 2 * nsym] for i in range(2)])

    # DGD on axes at 45 degrees, then a rotating Jones matrix
    tau = p["dgd_ps"] * 1e-12 * BAUD * 2  # samples
    f = np.fft.fftfreq(2 * nsym)
    rot45 = np.array([[1, -1], [1, 1]]) / np.sqrt(2)
    a = rot45.conj().T @ tx
    a[0] = np.fft.ifft(np.fft.fft(a[0]) * np.exp(-1j * np.pi * f * tau))
    a[1] = np.fft.ifft(np.fft.fft(a[1]) * np.exp(1j * np.pi * f * tau))
    a = rot45 @ a
    t = np.arange(2 * nsym) / (2 * BAUD)
    theta = p.get("theta0", 0.5) + p["rotation"] * t
    phi = p.get("phi", 0.7)
    c = np.cos(theta)
    s = np.sin(theta)
    rx = np.empty_like(a)
    rx[0] = c * a[0] - s * np.exp(-1j * phi) * a[1]
    rx[1] = s * np.exp(1j * phi) * a[0] + c * a[1]

    sigma2 = 0.0 if esn0 is None else 2.0 / 10 ** (esn0 / 10)
    rx += np.sqrt(sigma2 / 2) * (rng.standard_normal(rx.shape) + 1j * rng.standard_normal(rx.shape))

    # a move of the signal by whole samples from a beat on, later samples earlier
    for beat, kind, value in p["events"]:
        if kind == "move":
            at = beat * 2 * lanes
            if value < 0:
                rx = np.concatenate([rx[:, :at], rx[:, at - value:], np.zeros((2, -value), complex)], axis=1)
            else:
                rx = np.concatenate([rx[:, :at], rx[:, at - value:at], rx[:, at:-value]], axis=1)

        elif kind == "shift":
            # hundredths of a sample, by a delay in the frequency domain
            at = beat * 2 * lanes
            f = np.fft.fftfreq(rx.shape[1])
            moved = np.fft.ifft(np.fft.fft(rx, axis=1) * np.exp(-2j * np.pi * f * value / 100), axis=1)
            rx = np.concatenate([rx[:, :at], moved[:, at:]], axis=1)

    # scale to the input level of a full-power signal and quantize to 10 bits
    scale = INPUT_RMS / np.sqrt(np.mean(np.abs(tx[0]) ** 2) / 2 + sigma2 / 2)
    re = np.clip(np.round(rx.real * scale), -512, 511)
    im = np.clip(np.round(rx.imag * scale), -512, 511)
    return sym, re + 1j * im


class Model:
    """Floating-point version of the equalizer algorithm of the specification."""

    def __init__(self, lanes, cfg, events, rearm=0):
        self.lanes = lanes
        self.cfg = dict(cfg)
        self.events = sorted(events)
        self.rearm = rearm
        self.corrupt = False
        self.rng = np.random.default_rng(7)
        self.dd_allowed = False
        self.freeze = False
        self.pol_same = False
        self.update_lanes = min(8, lanes)
        self.stride = lanes // self.update_lanes
        self.r2 = 16.0 * cfg["cma_radius"]
        self.reseed_all()
        self.blocks = 0
        self.dd = False
        self.over = 0
        self.singular_events = 0
        self.diverged_events = 0
        self.move_events = 0
        self.move_calm = 0
        self.move_ready = False
        self.move_armed = False
        self.move_trial = 0
        self.move_right = True
        self.move_noise = CALM_POWER
        self.block = 1

    def reseed_all(self):
        self.w = np.zeros((4, TAPS), complex)
        self.w[0, CENTRE] = 1.0
        self.w[3, CENTRE] = 1.0
        self.flush()

    def flush(self):
        self.acc = np.zeros((4, TAPS), complex)
        self.err_acc = 0.0
        self.mod_acc = 0.0
        self.count = 0
        self.pending = []
        self.valid_from = self.beat + 1 if hasattr(self, "beat") else 0

    def run(self, x, y):
        n = len(x) // (2 * self.lanes)
        pad = np.zeros(TAPS - 1, complex)
        xs = np.concatenate([pad, x])
        ys = np.concatenate([pad, y])
        out = np.zeros((2, n * self.lanes), complex)
        lanes = np.arange(self.lanes)
        idx = (TAPS - 1) + 2 * lanes[:, None] + 1 - np.arange(TAPS)[None, :]
        for self.beat in range(n):
            while self.events and self.events[0][0] <= self.beat:
                self.event(*self.events.pop(0)[1:])
            while self.pending and self.pending[0][0] <= self.beat:
                _, grad, err_power, shift, dd_errors, mod_power = self.pending.pop(0)
                self.block_end(grad, err_power, shift, dd_errors, mod_power)
            base = 2 * self.lanes * self.beat
            wx = xs[base + idx]
            wy = ys[base + idx]
            ox = 4 * (wx @ self.w[0] + wy @ self.w[1])
            oy = 4 * (wx @ self.w[2] + wy @ self.w[3])
            out[0, base // 2: base // 2 + self.lanes] = ox
            out[1, base // 2: base // 2 + self.lanes] = oy
            if self.beat >= self.valid_from:
                self.gradient(ox, oy, wx, wy)
        return out

    def event(self, kind, value):
        if kind in ("restart", "reset"):
            self.blocks = 0
            self.dd = False
            self.over = 0
            self.pol_same = False
            self.move_calm = 0
            self.move_ready = False
            self.move_armed = False
            self.move_trial = 0
            self.move_noise = CALM_POWER
            self.reseed_all()
        elif kind == "dd":
            self.dd_allowed = bool(value)
        elif kind == "freeze":
            self.freeze = bool(value)
        elif kind == "pol_same":
            self.pol_same = True
        elif kind == "fb_corrupt":
            self.corrupt = bool(value)
        elif kind == "tap_limit":
            self.cfg["tap_limit"] = value
        elif kind == "leak":
            self.cfg["leak_shift"] = value
        elif kind == "block":
            self.cfg["block_shift"] = value
        elif kind == "mu":
            self.cfg["mu_cma_shift"] = value
            self.cfg["mu_dd_shift"] = value

    def cma_error(self, y):
        return y * (np.abs(y) ** 2 - self.r2) / 2 ** 18

    def error(self, y):
        if self.dd:
            d = AMPLITUDE * (np.where(y.real < 0, -1, 1) + 1j * np.where(y.imag < 0, -1, 1))
            if self.corrupt:
                d = d * np.exp(2j * np.pi * self.rng.random(len(y)))
            return y - d
        return y * (np.abs(y) ** 2 - self.r2) / 2 ** 18

    def gradient(self, ox, oy, wx, wy):
        sel = np.arange(self.update_lanes) * self.stride
        ex = self.error(ox[sel])
        ey = self.error(oy[sel])
        vx = np.conj(wx[sel])
        vy = np.conj(wy[sel])
        self.acc[0] += ex @ vx
        self.acc[1] += ex @ vy
        self.acc[2] += ey @ vx
        self.acc[3] += ey @ vy
        if self.count == 0:
            self.block = min(self.cfg["block_shift"], BLOCK_SHIFT_MAX)
        self.err_acc += np.sum(np.abs(ex) ** 2 + np.abs(ey) ** 2)
        self.mod_acc += np.sum(np.abs(self.cma_error(ox[sel])) ** 2 + np.abs(self.cma_error(oy[sel])) ** 2)
        self.count += 1
        b = self.block
        if self.count == 1 << b:
            mu = self.cfg["mu_dd_shift"] if self.dd else self.cfg["mu_cma_shift"]
            shift = mu - 7
            lanes_log = int(np.ceil(np.log2(self.update_lanes))) if self.update_lanes > 1 else 0
            err_power = self.err_acc / 2 ** (b + lanes_log + 1)
            mod_power = self.mod_acc / 2 ** (b + lanes_log + 1)
            self.pending.append((self.beat + MODEL_DELAY, self.acc.copy(), err_power, max(shift, 0),
                                 self.dd, mod_power))
            self.acc[:] = 0
            self.err_acc = 0.0
            self.mod_acc = 0.0
            self.count = 0

    def block_end(self, grad, err_power, shift, dd_errors, mod_power):
        cfg = self.cfg
        if not self.freeze:
            self.w -= grad / 2 ** (shift + 22)
            if cfg["leak_shift"]:
                self.w -= self.w / 2 ** cfg["leak_shift"]
        energy = np.sum(np.abs(self.w) ** 2) * 2 ** 28 / 2 ** 18
        over = energy > cfg["tap_limit"] or min(err_power, 65535) > cfg["err_limit"]
        h = self.w.sum(axis=1)
        det = abs(h[0] * h[3] - h[1] * h[2])
        self.blocks += 1
        if self.freeze:
            self.dd = self.dd_allowed and self.blocks >= cfg["cma_blocks"]
            return
        if over and cfg["div_blocks"] and self.over + 1 >= cfg["div_blocks"]:
            self.diverged_events += 1
            if self.rearm:
                self.dd_allowed = False
                self.events.append((self.beat + self.rearm, "dd", 1))
                self.events.sort()
            self.blocks = 0
            self.dd = False
            self.over = 0
            self.move_calm = 0
            self.move_ready = False
            self.move_armed = False
            self.move_trial = 0
            self.move_noise = CALM_POWER
            self.reseed_all()
            return
        self.over = self.over + 1 if over else 0
        if self.move(err_power, dd_errors, mod_power):
            self.dd = self.dd_allowed and self.blocks >= cfg["cma_blocks"]
            return
        if det < cfg["sing_thresh"] / 2 ** 16 * energy / 2 ** 10 or self.pol_same:
            self.singular_events += 1
            self.pol_same = False
            self.w[3] = np.conj(self.w[0][::-1])
            self.w[2] = -np.conj(self.w[1][::-1])
            self.flush()
        self.dd = self.dd_allowed and self.blocks >= cfg["cma_blocks"]


    def move(self, err_power, dd_errors, mod_power):
        """Moves every filter by whole taps while DD blocks stay far above the noise."""
        err_power = min(err_power, 65535)
        level = max(HIGH_POWER, MOVE_NOISE_GAIN * self.move_noise)
        high = err_power > level and min(mod_power, 65535) > MODULUS_POWER
        if dd_errors and err_power < CALM_POWER:
            self.move_noise += (err_power - self.move_noise) / 16
        if not dd_errors or err_power >= CALM_POWER:
            self.move_calm = 0
        elif self.move_calm < MOVE_CALM - 1:
            self.move_calm += 1
        else:
            self.move_ready = True
        if not dd_errors:
            self.move_ready = False
        if not dd_errors or not high:
            self.move_armed = False
            self.move_trial = 0
            return False
        if not self.move_ready:
            return False
        if not self.move_armed:
            self.move_armed = True
            return False
        if self.move_trial == 0:
            size = np.abs(self.w.real) + np.abs(self.w.imag)
            self.move_right = size[:, CENTRE + 1:].sum() <= size[:, :CENTRE].sum()
        by = MOVE_STEPS[self.move_trial] * (1 if self.move_right else -1)
        moved = np.zeros_like(self.w)
        if by > 0:
            moved[:, by:] = self.w[:, :-by]
        else:
            moved[:, :by] = self.w[:, -by:]
        self.w = moved
        self.move_trial = (self.move_trial + 1) % len(MOVE_STEPS)
        self.move_armed = False
        self.move_events += 1
        self.flush()
        return True


def load_rtl(path, n):
    """RTL symbols by index; symbols of beats lost in a reset stay zero."""
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    out = np.zeros((2, n), complex)
    keep = data[:, 0] < n
    index = data[keep, 0]
    out[0, index] = data[keep, 1] + 1j * data[keep, 2]
    out[1, index] = data[keep, 3] + 1j * data[keep, 4]
    return out


def identify(y, sym, begin, end, max_lag=48):
    """Transmit polarization and lag that best match y[begin:end], with the normalized correlation."""
    best = (0.0, 0, 0, 0j)
    seg = y[begin:end]
    for src in range(2):
        for lag in range(max_lag):
            s = sym[src, begin - lag: end - lag]
            c = np.sum(np.conj(s) * seg) / (np.sqrt(np.sum(np.abs(s) ** 2) * np.sum(np.abs(seg) ** 2)) + 1e-30)
            if abs(c) > best[0]:
                best = (abs(c), src, lag, c)
    return best


def snr_db(y, s):
    gain = np.vdot(s, y) / np.vdot(s, s)
    noise = y - gain * s
    return 10 * np.log10(abs(gain) ** 2 * np.mean(np.abs(s) ** 2) / np.mean(np.abs(noise) ** 2))


def symbol_errors(out, sym, begin, end):
    """Wrong hard decisions of both outputs over [begin, end), after their gain and phase."""
    errors = 0
    for pol in range(2):
        _, src, lag, _ = identify(out[pol], sym, begin, end)
        s = sym[src, begin - lag: end - lag]
        y = out[pol, begin:end] * np.conj(np.vdot(s, out[pol, begin:end]))
        errors += int(np.sum(np.sign(y.real) != s.real) + np.sum(np.sign(y.imag) != s.imag))
    return errors


def score(out, sym, start, seg_start, segment, n):
    """SNR of each output over [start, n), and the source of every segment in [seg_start, n)."""
    result = {"snr": [], "src": [], "lag": [], "segments": []}
    for pol in range(2):
        corr, src, lag, _ = identify(out[pol], sym, start, n)
        s = sym[src, start - lag: n - lag]
        result["snr"].append(float(snr_db(out[pol, start:n], s)))
        result["src"].append(int(src))
        result["lag"].append(int(lag))
    for begin in range(seg_start, n - segment + 1, segment):
        seg = []
        for pol in range(2):
            corr, src, lag, _ = identify(out[pol], sym, begin, begin + segment)
            seg.append((int(src), float(corr)))
        result["segments"].append(seg)
    return result


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("action", choices=["gen", "score"])
    ap.add_argument("--case", required=True)
    ap.add_argument("--lanes", type=int, required=True)
    ap.add_argument("--dir", required=True)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--bound", type=float, default=0.3)
    args = ap.parse_args()
    d = pathlib.Path(args.dir)
    d.mkdir(parents=True, exist_ok=True)
    p = CASES[args.case]
    cfg = dict(CONFIG)
    for key in cfg:
        cfg[key] = p.get(key, cfg[key])
    seg_start = p.get("segment_start", 0.6)
    score_end = p.get("score_end", 1.0)

    if args.action == "gen":
        sym, rx = make_channel(args.case, args.lanes, args.seed)
        beats = p["beats"]
        rx = rx[:, : beats * 2 * args.lanes]
        with open(d / "case.txt", "w") as f:
            f.write(f"{args.lanes} {beats} {len(p['events'])} {p.get('dd_rearm', 0)}\n")
            f.write(" ".join(str(cfg[k]) for k in ["mu_cma_shift", "mu_dd_shift", "block_shift",
                                                    "leak_shift", "cma_radius", "tap_limit",
                                                    "err_limit", "div_blocks", "sing_thresh",
                                                    "cma_blocks"]) + "\n")
            for beat, kind, value in p["events"]:
                f.write(f"{beat} {kind} {value}\n")
        samples = np.stack([rx[0].real, rx[0].imag, rx[1].real, rx[1].imag], axis=1).astype(np.int64)
        np.savetxt(d / "input.txt", samples, fmt="%d")
        np.save(d / "symbols.npy", sym)
        model = Model(args.lanes, cfg, p["events"], p.get("dd_rearm", 0))
        out = model.run(rx[0], rx[1])
        res = score(out, sym, int(out.shape[1] * 0.6), int(out.shape[1] * seg_start), 4096,
                    int(out.shape[1] * score_end))
        res["singular_events"] = model.singular_events
        res["diverged_events"] = model.diverged_events
        res["move_events"] = model.move_events
        if "clean_from" in p:
            res["errors"] = symbol_errors(out, sym, p["clean_from"] * args.lanes, int(out.shape[1] * score_end))
        (d / "model.json").write_text(json.dumps(res))
        print(f"model {args.case}: snr {res['snr'][0]:.2f} {res['snr'][1]:.2f} dB, sources {res['src']}, "
              f"singular {model.singular_events}, diverged {model.diverged_events}, "
              f"moves {model.move_events}, wrong decisions {res.get('errors', '-')}")
        return 0

    sym = np.load(d / "symbols.npy")
    model = json.loads((d / "model.json").read_text())
    n = p["beats"] * args.lanes
    out = load_rtl(d / "rtl_out.txt", n)
    res = score(out, sym, int(n * 0.6), int(n * seg_start), 4096, int(n * score_end))
    ok = True
    print(f"rtl {args.case}: snr {res['snr'][0]:.2f} {res['snr'][1]:.2f} dB, sources {res['src']}, "
          f"lags {res['lag']}")
    print(f"model {args.case}: snr {model['snr'][0]:.2f} {model['snr'][1]:.2f} dB, sources {model['src']}")
    if res["src"][0] == res["src"][1]:
        print("FAIL both outputs carry transmit polarization", res["src"][0])
        ok = False
    for pol in range(2):
        if res["snr"][pol] < model["snr"][pol] - args.bound:
            print(f"FAIL output {pol} SNR {res['snr'][pol]:.2f} dB below model {model['snr'][pol]:.2f} dB "
                  f"less {args.bound} dB")
            ok = False
    if "clean_from" in p:
        errors = symbol_errors(out, sym, p["clean_from"] * args.lanes, int(n * score_end))
        print(f"wrong decisions from beat {p['clean_from']}: rtl {errors}, model {model['errors']}")
        if errors != 0:
            print("FAIL wrong decisions on a clean channel")
            ok = False
    for i, seg in enumerate(res["segments"]):
        if seg[0][0] == seg[1][0] or seg[0][1] < 0.9 or seg[1][1] < 0.9:
            print(f"FAIL segment {i}: sources and correlations {seg}")
            ok = False
    print("score", "pass" if ok else "fail")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
