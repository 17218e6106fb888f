#!/usr/bin/env python3
import argparse
import concurrent.futures
import math
import os
import random
import re
import shlex
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BER_POINT = 1e-3
LIMITS = {1: 0.3, 2: 0.99, 3: 0.5}
LAUNCH = shlex.split(os.environ.get("PDSP_LAUNCH", ""))


def build(folder, lanes):
    sim = f"{folder}/obj/sim"
    if os.path.exists(sim):
        return sim
    os.makedirs(folder, exist_ok=True)
    # the compiler options and object cache of the test runner, so unchanged files come from the cache
    command = LAUNCH + ["verilator", "--binary", "--timing", "--assert", "-j", "4", "--output-groups", "0",
               "-MAKEFLAGS", "OPT_FAST=-O1", "-O2", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "-Irtl", "-f", "dv/top/tb.f",
               "--top-module", "tb_top", f"-GLANES={lanes}", "--Mdir", f"{folder}/obj", "-o", "sim"]
    env = dict(os.environ)
    if shutil.which("ccache"):
        command[command.index("-O2"):command.index("-O2")] = ["-MAKEFLAGS", "OBJCACHE=ccache"]
        env.setdefault("CCACHE_DIR", os.path.join(env.get("TMPDIR", "/tmp"), "pdsp-ccache"))
        env.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,locale")
    with open(f"{folder}/build.log", "w") as log:
        if subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, env=env).returncode != 0:
            sys.exit(f"targets: testbench build failed, see {folder}/build.log")
    return sim


def simulate(sim, folder, plusargs, timeout):
    os.makedirs(folder, exist_ok=True)
    command = LAUNCH + [sim, "+verilator+rand+reset+2", "+verilator+seed+1", "+verilator+error+limit+10000", "+test=target"]
    command += plusargs
    env = dict(os.environ, root=ROOT)
    try:
        with open(f"{folder}/run.log", "w") as log:
            code = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT, env=env,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        code = -1
    text = open(f"{folder}/run.log").read()
    result = {"ok": code == 0 and "TEST PASSED" in text, "log": f"{folder}/run.log", "events": []}
    match = re.search(r"RESULT errors (\d+) bits (\d+) erased (\d+) symbols (\d+) superframes (\d+)", text)
    if match:
        result.update(zip(("errors", "bits", "erased", "symbols", "superframes"), map(int, match.groups())))
    for kind, symbol, outcome in re.findall(r"scoreboard: event (.+?) at symbol (\d+):\s+(\w[\w ]*)", text):
        result["events"].append((kind, int(symbol), outcome.strip()))
    meta = f"{folder}/chan/meta.txt"
    if os.path.exists(meta):
        for line in open(meta):
            key, value = line.split()
            if key.startswith("float_"):
                result[key] = int(value)
    return result


def crossing(snrs, bers):
    """SNR where the BER curve crosses 1e-3, interpolated in log BER."""
    points = sorted((s, b) for s, b in zip(snrs, bers) if b is not None)
    for (s0, b0), (s1, b1) in zip(points, points[1:]):
        if b0 >= BER_POINT >= b1 and b0 > 0 and b1 > 0:
            l0, l1, lt = math.log10(b0), math.log10(b1), math.log10(BER_POINT)
            return s0 + (s1 - s0) * (l0 - lt) / (l0 - l1)
        if b0 >= BER_POINT and b1 == 0:
            return s1
    return None


def sweep(args, sim, name, snrs, extra, float_model, lo_share=None):
    share = args.lo_share if lo_share is None else lo_share
    plus = [f"+seed={args.seed}", "+need=2", f"+lo_share={share}"] + extra + (["+float"] if float_model else [])
    jobs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for snr in snrs:
            folder = f"{args.build}/{name}_{int(snr * 100)}"
            jobs[snr] = pool.submit(simulate, sim, folder, plus + [f"+snr_centi={int(round(snr * 100))}"],
                                    args.timeout)
    results = {snr: job.result() for snr, job in jobs.items()}
    for snr, r in results.items():
        rtl = r["errors"] / r["bits"] if r.get("bits") else None
        flt = r["float_errors"] / r["float_bits"] if r.get("float_bits") else None
        rtl_erased = r["erased"] / r["symbols"] if r.get("symbols") else None
        flt_erased = r["float_erased"] / (r["float_erased"] + r["float_bits"] // 2) if r.get("float_bits") else None
        line = (f"  {name} SNR {snr:5.2f} dB: RTL BER {fmt(rtl)} over {r.get('superframes', 0)} superframes, "
                f"{fmt(rtl_erased)} erased ({'ok' if r['ok'] else 'run failed, ' + r['log']})")
        if float_model:
            line += (f", float BER {fmt(flt)} over {r.get('float_superframes', 0)} superframes of one polarization, "
                     f"{fmt(flt_erased)} erased")
        print(line)
    return results


def fmt(value):
    return "none" if value is None else f"{value:.2e}"


def rtl_curve(results):
    return crossing(list(results), [r["errors"] / r["bits"] if r.get("bits") and r["ok"] else None
                                    for r in results.values()])


def float_curve(results):
    return crossing(list(results), [r["float_errors"] / r["float_bits"] if r.get("float_bits") else None
                                    for r in results.values()])


def target1(args, sim):
    results = sweep(args, sim, "target1", args.snrs, [], True)
    rtl = rtl_curve(results)
    flt = float_curve(results)
    if rtl is None or flt is None:
        print(f"target 1: fixed-point penalty not measured, BER 1e-3 not bracketed (RTL {rtl}, float {flt}), "
              f"target at most {LIMITS[1]} dB: FAIL")
        return False
    penalty = rtl - flt
    ok = penalty <= LIMITS[1]
    print(f"target 1: fixed-point penalty {penalty:.2f} dB at BER 1e-3 (float {flt:.2f} dB, RTL {rtl:.2f} dB), "
          f"target at most {LIMITS[1]} dB: {'PASS' if ok else 'FAIL'}")
    if args.split_share:
        split(args, sim, flt)
    return ok


def split(args, sim, snr):
    """Float and fixed-point BER with part of the linewidth in the LO, for information only."""
    results = sweep(args, sim, f"split{args.split_share}", [round(snr, 2)], [], True, args.split_share)
    r = results[round(snr, 2)]
    rtl = r["errors"] / r["bits"] if r.get("bits") and r["ok"] else None
    flt = r["float_errors"] / r["float_bits"] if r.get("float_bits") else None
    print(f"information: {args.split_share}% of the linewidth in the LO at {snr:.2f} dB: float BER {fmt(flt)}, "
          f"RTL BER {fmt(rtl)}")


def float_only(args, folder, snr, if_mhz):
    """BER of the float model alone, from the generator, for the scenario of the target test."""
    command = [sys.executable, "-B", os.path.join(ROOT, "dv", "chan", "run.py"), "--out", folder,
               "--lanes", str(args.lanes), "--superframes", "8", "--seed", str(args.seed), "--start-symbol", "20000",
               "--snr-db", f"{snr:.2f}", "--tx-mhz", str(if_mhz), "--linewidth-khz", "30500", "--cd", "20000",
               "--lo-share", f"{args.lo_share / 100:.2f}", "--float-model"]
    os.makedirs(folder, exist_ok=True)
    with open(f"{folder}.log", "w") as log:
        code = subprocess.run(LAUNCH + command, stdout=log, stderr=subprocess.STDOUT, timeout=args.timeout).returncode
    values = {}
    if code == 0 and os.path.exists(f"{folder}/meta.txt"):
        for line in open(f"{folder}/meta.txt"):
            key, value = line.split()
            if key.startswith("float_"):
                values[key] = int(value)
    if not values.get("float_bits"):
        return None
    return values["float_errors"] / values["float_bits"]


# TARGET 2
# The events are split over several simulations that run side by side, each with its own
# seed and IF. Every simulation gets the same number of slips and steps.
MISS_LINE = re.compile(r"MISS (.+?) at symbol (\d+) \(superframe (\d+) symbol (\d+)\): (.*)")
SLIP_LINE = re.compile(r"scoreboard: (\d+) receiver slips, (\d+) flagged, (\d+) unflagged, (\d+) charged")
OUTCOMES = ("corrected", "flagged", "missed", "not delivered")


def target2_shard(args, sim, shard, snr):
    seed = args.seed + shard
    if_mhz = random.Random(seed).randint(-3500, 3500)
    folder = f"{args.build}/target2_{shard}"
    r = simulate(sim, folder, [f"+seed={seed}", f"+lo_share={args.lo_share}", f"+snr_centi={int(round(snr * 100))}",
                               f"+if_mhz={if_mhz}", f"+slips={args.slips}", f"+steps={args.steps}"], args.timeout)
    text = open(r["log"]).read() if os.path.exists(r["log"]) else ""
    r.update(shard=shard, seed=seed, if_mhz=if_mhz, misses=MISS_LINE.findall(text),
             slips=[int(v) for v in SLIP_LINE.search(text).groups()] if SLIP_LINE.search(text) else None)
    return r


def event_class(kind):
    """Class of an event for the summary: the slip's place, or the step's laser."""
    for place in ("on a pilot", "on a beat boundary", "inside an interval"):
        if kind.endswith(place):
            return f"slip {place}"
    return " ".join(kind.split()[:2])


def target2(args, sim):
    # The operating point needs the float model alone, so the generator runs without the
    # RTL, at the IF of the first simulation.
    if_mhz = random.Random(args.seed).randint(-3500, 3500)
    snr = args.snr
    if snr is None:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            jobs = {s: pool.submit(float_only, args, f"{args.build}/target2_float_{int(s * 100)}", s, if_mhz)
                    for s in args.snrs}
        bers = {s: job.result() for s, job in jobs.items()}
        for s, ber in bers.items():
            print(f"  float model at {s:5.2f} dB, IF {if_mhz} MHz: BER {fmt(ber)}")
        snr = crossing(list(bers), list(bers.values()))
        if snr is None:
            print("target 2: operating point not found, float BER 1e-3 not bracketed: FAIL")
            return False

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.shards) as pool:
        shards = [job.result() for job in [pool.submit(target2_shard, args, sim, k, snr) for k in range(args.shards)]]

    counts = {outcome: 0 for outcome in OUTCOMES}
    classes = {}
    slips = [0, 0, 0, 0]
    complete = True
    for r in shards:
        seen = {outcome: 0 for outcome in OUTCOMES}
        for kind, symbol, outcome in r["events"]:
            seen[outcome] += 1
            counts[outcome] += 1
            classes.setdefault(event_class(kind), {o: 0 for o in OUTCOMES})[outcome] += 1
        if r["slips"]:
            slips = [a + b for a, b in zip(slips, r["slips"])]
        # a miss fails the simulation, so only a run without a miss must pass
        finished = "RESULT errors" in open(r["log"]).read() if os.path.exists(r["log"]) else False
        good = finished and r["events"] and (r["ok"] or seen["missed"] != 0)
        complete = complete and good
        print(f"  seed {r['seed']}, IF {r['if_mhz']} MHz, {r.get('superframes', 0)} superframes scored: "
              f"{len(r['events'])} events, {seen['corrected']} corrected, {seen['flagged']} flagged, "
              f"{seen['missed']} missed, {seen['not delivered']} not delivered, "
              f"BER {fmt(r['errors'] / r['bits'] if r.get('bits') else None)}, "
              f"{fmt(r['erased'] / r['symbols'] if r.get('symbols') else None)} erased "
              f"({'ok' if good else 'run failed'}, {r['log']})")
    for r in shards:
        for kind, symbol, superframe, position, detail in r["misses"]:
            print(f"  miss: seed {r['seed']}, {kind} at symbol {symbol} (superframe {superframe} symbol {position}): "
                  f"{detail}")
    for name in sorted(classes):
        c = classes[name]
        print(f"  {name}: " + ", ".join(f"{c[o]} {o}" for o in OUTCOMES))
    print(f"  receiver slips: {slips[0]}, {slips[1]} flagged, {slips[2]} unflagged, {slips[3]} charged to events")

    delivered = counts["corrected"] + counts["flagged"] + counts["missed"]
    if not delivered:
        print("target 2: no injected event was delivered: FAIL")
        return False
    fraction = counts["corrected"] / delivered
    ok = fraction >= LIMITS[2] and not counts["missed"] and complete
    print(f"target 2: {counts['corrected']} of {delivered} delivered slips and steps corrected by the second pilot "
          f"({100 * fraction:.1f}%), {counts['flagged']} flagged, {counts['missed']} missed, "
          f"{counts['not delivered']} not delivered, in {args.shards} simulations at {snr:.2f} dB"
          f"{'' if complete else ', a simulation failed'}, target at least 99% and no miss: "
          f"{'PASS' if ok else 'FAIL'}")
    return ok


def target3(args, sim):
    base = rtl_curve(sweep(args, sim, "target3_static", args.snrs, ["+rot=0", "+dgd=0"], False))
    moving = rtl_curve(sweep(args, sim, "target3_moving", args.snrs, ["+rot=100", "+dgd=50"], False))
    if base is None or moving is None:
        print(f"target 3: penalty not measured, BER 1e-3 not bracketed (static {base}, moving {moving}), "
              f"target at most {LIMITS[3]} dB: FAIL")
        return False
    penalty = moving - base
    ok = penalty <= LIMITS[3]
    print(f"target 3: {penalty:.2f} dB added at 100 krad/s and 50 ps DGD (static {base:.2f} dB, moving "
          f"{moving:.2f} dB), target at most {LIMITS[3]} dB: {'PASS' if ok else 'FAIL'}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("target", type=int, choices=(1, 2, 3))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "targets"))
    parser.add_argument("--lanes", type=int, default=16)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--snrs", type=lambda t: [float(v) for v in t.split(",")], default=[9.0, 10.0, 11.0, 12.0, 13.0])
    parser.add_argument("--snr", type=float, default=None, help="operating point of target 2")
    parser.add_argument("--slips", type=int, default=42, help="slips of each target 2 simulation")
    parser.add_argument("--steps", type=int, default=10, help="laser steps of each target 2 simulation")
    parser.add_argument("--shards", type=int, default=6, help="target 2 simulations")
    parser.add_argument("--lo-share", type=int, default=0, help="percent of the linewidth in the LO")
    parser.add_argument("--split-share", type=int, default=50,
                        help="LO percent of the information point of target 1, 0 to skip it")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    sim = build(f"{args.build}/lanes{args.lanes}", args.lanes)
    ok = (target1, target2, target3)[args.target - 1](args, sim)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
