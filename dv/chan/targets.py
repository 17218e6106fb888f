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
    threads = os.environ.get("TOP_BUILD_THREADS", "4")
    command = LAUNCH + ["verilator", "--binary", "--timing", "--assert", "-j", threads, "--output-groups", "0",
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


def limited(command, timeout):
    """The command behind PDSP_LAUNCH, with its wall-clock limit counted from its own start.

    The limit sits inside the launcher, so that time spent waiting in its queue never counts.
    """
    return LAUNCH + (["timeout", str(timeout)] if timeout else []) + command


def simulate(sim, folder, plusargs, timeout):
    os.makedirs(folder, exist_ok=True)
    command = [sim, "+verilator+rand+reset+2", "+verilator+seed+1", "+verilator+error+limit+10000", "+test=target"]
    command += plusargs
    env = dict(os.environ, root=ROOT)
    with open(f"{folder}/run.log", "w") as log:
        code = subprocess.run(limited(command, timeout), cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                              env=env).returncode
    if code == 124 and timeout:
        with open(f"{folder}/run.log", "a") as log:
            log.write(f"targets: simulation ended by the time-out of {timeout} s\n")
    text = open(f"{folder}/run.log").read()
    result = parse_log(text, f"{folder}/run.log")
    result["ok"] = result["ok"] and code == 0
    for kind, symbol, outcome in re.findall(r"scoreboard: event (.+?) at symbol (\d+):\s+(\w[\w ]*)", text):
        result["events"].append((kind, int(symbol), outcome.strip()))
    result["garbled_only"] = re.findall(r"missed on a garbled interval alone, (\w+) without it", text)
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


# Channels of targets 1 and 3, as (CD in ps/nm, IF in MHz).
CHANNELS = [(cd, if_mhz) for cd in (20000, -20000) for if_mhz in (-3500, 0, 3500)]
ALL_CHANNELS = list(CHANNELS)
MIN_ERRORS = 100
SYMBOLS_PER_SUPERFRAME = 2 * 64386  # payload of both polarizations


def counted(errors, bits, erased):
    """Bit errors and bits with every erased symbol taken as one of its two bits wrong."""
    return errors + erased, bits + 2 * erased


def float_run(args, log, folder):
    """Float model on the channel of a finished simulation, from the generator command it printed."""
    result = {}
    line = next((l for l in open(log) if l.startswith("chan: python3")), None)
    if line is None:
        return result
    command = line[len("chan: "):].replace("${root:?}", ROOT).split()
    command[command.index("--out") + 1] = folder
    command += ["--float-model"]
    os.makedirs(folder, exist_ok=True)
    with open(f"{folder}.log", "w") as output:
        code = subprocess.run(limited(command, args.timeout), stdout=output, stderr=subprocess.STDOUT,
                              env=dict(os.environ, CHAN_CACHE="")).returncode
    if code == 0 and os.path.exists(f"{folder}/meta.txt"):
        for entry in open(f"{folder}/meta.txt"):
            key, value = entry.split()
            if key.startswith("float_"):
                result[key] = int(value)
        float_superframes(folder, result)
    return result


def point(args, sim, folder, plusargs, float_model):
    """One SNR point: the RTL run and, on the same channel, the float model."""
    done = os.path.exists(f"{folder}/run.log") and "TEST PASSED" in open(f"{folder}/run.log").read()
    if done and args.reuse:
        r = simulate_reread(folder)
    else:
        r = simulate(sim, folder, plusargs, args.timeout)
    if float_model and not args.rtl_only:
        if done and args.reuse and os.path.exists(f"{folder}/float/meta.txt"):
            r["float"] = float_reread(f"{folder}/float")
        if not r.get("float", {}).get("float_bits"):
            r["float"] = float_run(args, r["log"], f"{folder}/float")
    return r


def float_reread(folder):
    result = {key: int(value) for key, value in map(str.split, open(f"{folder}/meta.txt")) if key.startswith("float_")}
    return float_superframes(folder, result)


def float_superframes(folder, result):
    """Adds the float model's figures per delivered superframe from float_sf.txt."""
    path = f"{folder}/float_sf.txt"
    if os.path.exists(path):
        result["per_superframe"] = {int(v[0]): tuple(map(int, v[1:])) for v in map(str.split, open(path))}
    return result


def simulate_reread(folder):
    return parse_log(open(f"{folder}/run.log").read(), f"{folder}/run.log")


SUPERFRAME_LINE = re.compile(r"scoreboard: superframe (\d+): (\d+) errors in (\d+) bits, (\d+) erased")


def parse_log(text, log):
    """Totals and per-superframe figures of a simulation log."""
    result = {"ok": "TEST PASSED" in text, "log": log, "events": []}
    match = re.search(r"RESULT errors (\d+) bits (\d+) erased (\d+) symbols (\d+) superframes (\d+)", text)
    if match:
        result.update(zip(("errors", "bits", "erased", "symbols", "superframes"), map(int, match.groups())))
    result["per_superframe"] = {int(m[0]): tuple(map(int, m[1:])) for m in SUPERFRAME_LINE.findall(text)}
    return result


def pooled(figures, r):
    """Figures of a point summed over its seeds, or None when a seed has none."""
    parts = [figures(part) for part in r.get("seeds", [r])]
    if not parts or any(part is None for part in parts):
        return None
    superframes = sum(part[3] for part in parts)
    erased = sum(part[2] * part[3] for part in parts) / superframes if superframes else 0.0
    return (sum(part[0] for part in parts), sum(part[1] for part in parts), erased, superframes,
            sum(part[4] for part in parts))


def rtl_figures(r):
    return pooled(rtl_seed_figures, r)


def float_figures(r):
    return pooled(float_seed_figures, r)


def rtl_seed_figures(r):
    """Counted errors, counted bits, erased fraction and superframes of the RTL run, or None.

    When the float model ran on the same channel, both sides are scored over the same
    superframes (see common_span).
    """
    if r.get("float", {}).get("per_superframe") is not None:
        return span_figures(r.get("per_superframe", {}), common_span(r))
    if not r.get("symbols"):
        return None
    errors, bits = counted(r["errors"], r["bits"], r["erased"])
    return errors, bits, r["erased"] / r["symbols"], r["superframes"], 0


def float_seed_figures(r):
    f = r.get("float", {})
    if f.get("per_superframe") is None:
        return None
    return span_figures(f["per_superframe"], common_span(r))


def common_span(r):
    """Superframes from the later first to the earlier last superframe of the two sides.

    The ends differ because each side locks in its own time and stops where its samples
    run out. Inside the span a superframe that one side did not deliver counts as wholly
    erased on that side, so a lost superframe is never left out of the figure.
    A side that finished without delivering anything counts as wholly erased over the
    span of the other.
    """
    if "symbols" not in r or r.get("float", {}).get("per_superframe") is None:
        return None
    rtl = r.get("per_superframe", {})
    flt = r["float"]["per_superframe"]
    if not rtl and not flt:
        return None
    if not rtl or not flt:
        ends = list(rtl or flt)
        return range(min(ends), max(ends) + 1)
    return range(max(min(rtl), min(flt)), min(max(rtl), max(flt)) + 1)


def span_figures(lines, span):
    if not span:
        return None
    errors = bits = erased = missing = 0
    for superframe in span:
        if superframe in lines:
            e, b, x = lines[superframe]
        else:
            e, b, x = 0, 0, SYMBOLS_PER_SUPERFRAME
            missing += 1
        errors, bits, erased = errors + e, bits + b, erased + x
    counted_errors, counted_bits = counted(errors, bits, erased)
    return counted_errors, counted_bits, erased / (len(span) * SYMBOLS_PER_SUPERFRAME), len(span), missing


def curve_crossing(points):
    """SNR of BER 1e-3 by interpolation in log BER between the nearest points on either side.

    Every point is (snr, errors, bits). A point with fewer than MIN_ERRORS errors is not used.
    """
    usable = sorted((s, e / b) for s, e, b in points if e >= MIN_ERRORS)
    for (s0, b0), (s1, b1) in zip(usable, usable[1:]):
        if b0 >= BER_POINT > b1:
            l0, l1, lt = math.log10(b0), math.log10(b1), math.log10(BER_POINT)
            return s0 + (s1 - s0) * (l0 - lt) / (l0 - l1)
    return None


def channel_name(cd, if_mhz):
    return f"cd{cd}_if{if_mhz}"


def run_points(args, sim, jobs):
    """Runs (key, folder, plusargs, float_model) in parallel and returns results by key."""
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {key: pool.submit(point, args, sim, folder, plus, flt) for key, folder, plus, flt in jobs}
    return {key: future.result() for key, future in futures.items()}


def channel_plusargs(seed, args, cd, if_mhz, share, snr):
    return [f"+seed={seed}", f"+lo_share={share}", f"+cd={cd}", f"+if_mhz={if_mhz}",
            f"+snr_centi={int(round(snr * 100))}", f"+superframes={args.superframes}"]


def curves(args, sim, name, extra, float_model, share=0):
    """RTL and float curves per channel. Extends the sweep by one dB on a side that is not reached."""
    results = {}
    snrs = {c: list(args.snrs) for c in CHANNELS}
    float_model = float_model and not args.rtl_only
    for attempt in range(3):
        jobs = []
        for cd, if_mhz in CHANNELS:
            for snr in snrs[(cd, if_mhz)]:
                key = (cd, if_mhz, snr)
                if key in results:
                    continue
                for seed in args.seeds:
                    # the first seed keeps the folder name of a run on one seed, so --reuse finds it
                    folder = (f"{args.build}/lanes{args.lanes}/{name}_{channel_name(cd, if_mhz)}_"
                              f"{int(round(snr * 100))}")
                    folder += "" if seed == args.seeds[0] else f"_seed{seed}"
                    jobs.append((key + (seed,), folder,
                                 channel_plusargs(seed, args, cd, if_mhz, share, snr) + extra, float_model))
        if not jobs:
            break
        runs = run_points(args, sim, jobs)
        for key in {key[:3] for key in runs}:
            parts = [runs[key + (seed,)] for seed in args.seeds]
            results[key] = {"seeds": parts, "ok": all(part["ok"] for part in parts),
                            "log": ", ".join(part["log"] for part in parts)}
        for channel in CHANNELS:
            sides = [rtl_figures] + ([float_figures] if float_model else [])
            run = [s for s in snrs[channel] if channel + (s,) in results]
            added = set()
            for figures in sides:
                sweep = list(run)
                extend(sweep, [(s, figures(results[channel + (s,)])) for s in run])
                added |= set(sweep)
            snrs[channel] = sorted(set(snrs[channel]) | added)
    for (cd, if_mhz, snr), r in sorted(results.items()):
        rtl = rtl_figures(r)
        line = f"  {name} CD {cd:+d} ps/nm IF {if_mhz:+d} MHz SNR {snr:5.2f} dB: RTL {describe(rtl, r)}"
        if float_model:
            line += f", float {describe(float_figures(r), r)}"
        print(line)
    return results


def extend(snrs, figures):
    """Adds an SNR to a curve that has no usable point on one side of BER 1e-3."""
    above = [s for s, f in figures if f and f[0] >= MIN_ERRORS and f[0] / f[1] >= BER_POINT]
    below = [s for s, f in figures if f and f[0] >= MIN_ERRORS and f[0] / f[1] < BER_POINT]
    few = [s for s, f in figures if f and f[0] < MIN_ERRORS]
    if not above:
        snrs.append(min(snrs) - 1.0)
    if not below:
        # A point too clean to count is replaced by one half-way down to the last noisy one.
        snrs.append(max(snrs) + 1.0 if not few else (min(few) + max(above or [min(few) - 1.0])) / 2)


def describe(figures, r):
    if figures is None:
        return f"no figure ({r['log']})"
    errors, bits, erased, superframes, missing = figures
    span = common_span(r)
    scored = f"superframes {span.start} to {span.stop - 1}" if span else f"{superframes} superframes"
    if "seeds" in r:
        scored += f" over {len(r['seeds'])} seeds"
    if missing:
        scored += f", {missing} not delivered"
    text = f"BER {errors / bits:.2e} ({errors} of {bits} bits, {scored}), {erased:.2%} erased"
    return text if r.get("ok", True) or figures is None else f"{text}, run failed ({r['log']})"


def crossing_of(results, channel, figures):
    points = []
    for (cd, if_mhz, snr), r in results.items():
        f = figures(r)
        if (cd, if_mhz) == channel and f:
            points.append((snr, f[0], f[1]))
    return curve_crossing(points)


def fmt(value):
    return "none" if value is None else f"{value:.2e}"


def target1(args, sim):
    results = curves(args, sim, "target1", [], True)
    penalties = []
    for channel in CHANNELS:
        rtl = crossing_of(results, channel, rtl_figures)
        flt = crossing_of(results, channel, float_figures)
        penalty = None if rtl is None or flt is None else rtl - flt
        penalties.append(penalty)
        print(f"  CD {channel[0]:+d} ps/nm IF {channel[1]:+d} MHz: BER 1e-3 at "
              f"{'none' if flt is None else f'{flt:.2f} dB'} float, {'none' if rtl is None else f'{rtl:.2f} dB'} RTL, "
              f"penalty {'none' if penalty is None else f'{penalty:+.2f} dB'}")
    if args.rtl_only:
        print("target 1: float model not run (--rtl-only), no penalty: FAIL")
        ok = False
    elif any(p is None for p in penalties) or set(CHANNELS) != set(ALL_CHANNELS):
        print(f"target 1: fixed-point penalty not measured on every channel, target at most {LIMITS[1]} dB: FAIL")
        ok = False
    else:
        worst = max(penalties)
        ok = worst <= LIMITS[1]
        print(f"target 1: fixed-point penalty {worst:.2f} dB at BER 1e-3, the largest over {len(CHANNELS)} "
              f"channels, target at most {LIMITS[1]} dB: {'PASS' if ok else 'FAIL'}")
    if args.split_share and not args.rtl_only:
        split(args, sim, results)
    return ok


def split(args, sim, results):
    """Float and fixed-point BER with part of the linewidth in the LO, for information only."""
    jobs = []
    for channel in [(cd, 0) for cd in (20000, -20000)]:
        snr = crossing_of(results, channel, float_figures)
        if snr is None:
            print(f"information: split share not run on CD {channel[0]:+d}, no float crossing")
            continue
        snr = round(snr, 2)
        folder = (f"{args.build}/lanes{args.lanes}/split{args.split_share}_{channel_name(*channel)}_"
                  f"{int(round(snr * 100))}")
        jobs.append((channel + (snr,), folder, channel_plusargs(args.seeds[0], args, *channel, args.split_share, snr),
                     True))
    for (cd, if_mhz, snr), r in run_points(args, sim, jobs).items():
        print(f"information: {args.split_share}% of the linewidth in the LO, CD {cd:+d} ps/nm IF {if_mhz:+d} MHz "
              f"at {snr:.2f} dB: float {describe(float_figures(r), r)}, RTL {describe(rtl_figures(r), r)}")


def acquisition_extra(lanes):
    """Superframes beyond two that the carrier measurement of 4,122 clocks adds to acquisition."""
    return max(0, (4122 * lanes + 65535) // 65536 - 2)


def float_only(args, folder, snr, if_mhz):
    """BER of the float model alone, from the generator, for the scenario of the target test.

    The superframes grow with those that the carrier measurement adds at wide lane counts.
    """
    superframes = 8 + acquisition_extra(args.lanes)
    command = [sys.executable, "-B", os.path.join(ROOT, "dv", "chan", "run.py"), "--out", folder,
               "--lanes", str(args.lanes), "--superframes", str(superframes), "--seed", str(args.seed), "--start-symbol", "20000",
               "--snr-db", f"{snr:.2f}", "--tx-mhz", str(if_mhz), "--linewidth-khz", "30500", "--cd", "20000",
               "--lo-share", f"{args.lo_share / 100:.2f}", "--float-model"]
    os.makedirs(folder, exist_ok=True)
    with open(f"{folder}.log", "w") as log:
        code = subprocess.run(limited(command, args.timeout), stdout=log, stderr=subprocess.STDOUT).returncode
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
RECEIVER_LINE = re.compile(r"scoreboard: receiver slips outside every span: (\d+) missed, (\d+) erased stretches")
GARBLED_LINE = re.compile(r"scoreboard: (\d+) garbled intervals")
OUTCOMES = ("corrected", "flagged", "missed", "not delivered")


def target2_shard(args, sim, shard, snr):
    seed = args.seed + shard
    if_mhz = random.Random(seed).randint(-3500, 3500)
    folder = f"{args.build}/target2_lanes{args.lanes}_{shard}"
    r = simulate(sim, folder, [f"+seed={seed}", f"+lo_share={args.lo_share}", f"+snr_centi={int(round(snr * 100))}",
                               f"+if_mhz={if_mhz}", f"+slips={args.slips}", f"+steps={args.steps}",
                               f"+lo_steps={args.lo_steps}"] + ([f"+reg={args.reg}"] if args.reg else []),
                 args.timeout)
    text = open(r["log"]).read() if os.path.exists(r["log"]) else ""
    receiver = RECEIVER_LINE.search(text)
    garbled = GARBLED_LINE.search(text)
    r.update(shard=shard, seed=seed, if_mhz=if_mhz, misses=MISS_LINE.findall(text),
             receiver=[int(v) for v in receiver.groups()] if receiver else None,
             garbled=int(garbled.group(1)) if garbled else None)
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
            jobs = {s: pool.submit(float_only, args, f"{args.build}/lanes{args.lanes}/target2_float_{int(s * 100)}",
                                   s, if_mhz)
                    for s in args.snrs}
        bers = {s: job.result() for s, job in jobs.items()}
        for s, ber in bers.items():
            print(f"  float model at {s:5.2f} dB, IF {if_mhz} MHz: BER {fmt(ber)}")
        snr = crossing(list(bers), list(bers.values()))
        if snr is None:
            print("target 2: operating point not found, float BER 1e-3 not bracketed: FAIL")
            return False

    with concurrent.futures.ThreadPoolExecutor(max_workers=min(args.jobs, args.shards)) as pool:
        shards = [job.result() for job in [pool.submit(target2_shard, args, sim, k, snr) for k in range(args.shards)]]

    # Outcomes, oscillator steps in the figure
    counts = {outcome: 0 for outcome in OUTCOMES}
    slips_and_transmit = {outcome: 0 for outcome in OUTCOMES}
    oscillator = {outcome: 0 for outcome in OUTCOMES}
    placed = {}
    classes = {}
    receiver = [0, 0]
    garbled = 0
    complete = True
    for r in shards:
        seen = {outcome: 0 for outcome in OUTCOMES}
        for kind, symbol, outcome in r["events"]:
            seen[outcome] += 1
            counts[outcome] += 1
            (oscillator if kind.startswith("lo step") else slips_and_transmit)[outcome] += 1
            classes.setdefault(event_class(kind), {o: 0 for o in OUTCOMES})[outcome] += 1
            family = "slip" if event_class(kind).startswith("slip") else event_class(kind)
            placed[family] = placed.get(family, 0) + 1
        if r["receiver"]:
            receiver = [a + b for a, b in zip(receiver, r["receiver"])]
        garbled += r["garbled"] or 0
        # a miss fails the simulation, so only a run without a miss must pass
        finished = "RESULT errors" in open(r["log"]).read() if os.path.exists(r["log"]) else False
        good = bool(finished and r["events"] and r["receiver"] is not None and r["garbled"] is not None
                    and (r["ok"] or seen["missed"] != 0))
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
    print(f"  receiver slips outside every span: {receiver[0]} missed, {receiver[1]} erased stretches; "
          f"slips the receiver corrected leave nothing in the stream and are not counted")
    print(f"  garbled intervals: {garbled}")

    def delivered(tally):
        return tally["corrected"] + tally["flagged"] + tally["missed"]

    def summary(tally):
        share = f" ({100 * tally['corrected'] / delivered(tally):.1f}%)" if delivered(tally) else ""
        return (f"{tally['corrected']} of {delivered(tally)} delivered corrected{share}, {tally['flagged']} flagged, "
                f"{tally['missed']} missed, {tally['not delivered']} not delivered")

    print(f"  slips and transmit laser steps: {summary(slips_and_transmit)}")
    print(f"  oscillator steps: {summary(oscillator)}")
    if not delivered(counts):
        print("target 2: no injected event was delivered: FAIL")
        return False
    families = {"slip": "slip", "tx step": "transmit laser step", "lo step": "oscillator step"}
    absent = [name for family, name in families.items() if not placed.get(family)]
    if absent:
        print(f"target 2: no {' or '.join(absent)} was placed, while the requirement counts slips and frequency "
              f"steps of both lasers: FAIL")
        return False

    fraction = counts["corrected"] / delivered(counts)
    ok = fraction >= LIMITS[2] and not counts["missed"] and complete
    print(f"target 2: {counts['corrected']} of {delivered(counts)} delivered slips and frequency steps, oscillator "
          f"steps included, corrected by the second pilot ({100 * fraction:.1f}%), {counts['flagged']} flagged, "
          f"{counts['missed']} missed, {counts['not delivered']} not delivered, in {args.shards} simulations at "
          f"{args.lanes} lanes and {snr:.2f} dB{f' with {args.reg}' if args.reg else ''}"
          f"{'' if complete else ', a simulation failed'}, target at least 99% and no miss: "
          f"{'PASS' if ok else 'FAIL'}")
    return ok


def target3(args, sim):
    # The static curve is target 1's, and its finished points are taken as they are.
    reuse = args.reuse
    args.reuse = True
    static = curves(args, sim, "target1", [], False)
    args.reuse = reuse
    moving = curves(args, sim, "target3", ["+rot=100", "+dgd=50"], False)
    added = []
    for channel in CHANNELS:
        base = crossing_of(static, channel, rtl_figures)
        turned = crossing_of(moving, channel, rtl_figures)
        added.append(None if base is None or turned is None else turned - base)
        print(f"  CD {channel[0]:+d} ps/nm IF {channel[1]:+d} MHz: BER 1e-3 at "
              f"{'none' if base is None else f'{base:.2f} dB'} static, "
              f"{'none' if turned is None else f'{turned:.2f} dB'} at 100 krad/s and 50 ps, added "
              f"{'none' if added[-1] is None else f'{added[-1]:+.2f} dB'}")
    if any(a is None for a in added) or set(CHANNELS) != set(ALL_CHANNELS):
        print(f"target 3: added penalty not measured on every channel, target at most {LIMITS[3]} dB: FAIL")
        return False
    worst = max(added)
    ok = worst <= LIMITS[3]
    print(f"target 3: {worst:.2f} dB added at 100 krad/s and 50 ps DGD, the largest over {len(CHANNELS)} channels, "
          f"target at most {LIMITS[3]} dB: {'PASS' if ok else 'FAIL'}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("target", type=int, choices=(1, 2, 3))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "targets"))
    parser.add_argument("--lanes", type=int, default=None, help="80 for target 2 and 16 for the others by default")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--seeds", type=lambda t: [int(v) for v in t.split(",")], default=None,
                        help="seeds of targets 1 and 3, whose points are summed over them, --seed by default")
    parser.add_argument("--snrs", type=lambda t: [float(v) for v in t.split(",")], default=None,
                        help="SNR points, 11, 12 and 13 dB for targets 1 and 3 and 9 to 13 dB for target 2")
    parser.add_argument("--snr", type=float, default=None, help="operating point of target 2")
    parser.add_argument("--slips", type=int, default=42, help="slips of each target 2 simulation")
    parser.add_argument("--steps", type=int, default=10, help="transmit laser steps of each target 2 simulation")
    parser.add_argument("--lo-steps", type=int, default=1,
                        help="oscillator steps of each target 2 simulation")
    parser.add_argument("--shards", type=int, default=6, help="target 2 simulations")
    parser.add_argument("--reg", default="",
                        help="registers of the target 2 simulations as NAME:HEX,..., written before the commit")
    parser.add_argument("--lo-share", type=int, default=0, help="percent of the linewidth in the LO")
    parser.add_argument("--split-share", type=int, default=50,
                        help="LO percent of the information point of target 1, 0 to skip it")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--superframes", type=int, default=None,
                        help="superframes per run of targets 1 and 3, 12 plus those that acquisition adds at wide "
                             "lane counts (16 at 80 lanes) by default")
    parser.add_argument("--reuse", action="store_true", help="take the RTL and float results of a point that has already run")
    parser.add_argument("--timeout", type=int, default=0,
                        help="wall-clock seconds of each simulation from its own start, 0 for none, as the "
                             "testbench's cycle watchdog ends a run that hangs")
    parser.add_argument("--channels", type=lambda t: [tuple(int(v) for v in c.split(":")) for c in t.split(",")],
                        default=None, help="channels as CD:IF_MHZ,..., all six of targets 1 and 3 by default")
    parser.add_argument("--rtl-only", action="store_true",
                        help="run the RTL points of target 1 without the float model, so that it can follow later")
    args = parser.parse_args()
    if args.channels:
        CHANNELS[:] = args.channels
    args.build = os.path.abspath(args.build)
    args.seeds = args.seeds or [args.seed]
    if args.lanes is None:
        args.lanes = 80 if args.target == 2 else 16
    if args.superframes is None:
        args.superframes = 12 + acquisition_extra(args.lanes)
    if args.snrs is None:
        args.snrs = [9.0, 10.0, 11.0, 12.0, 13.0] if args.target == 2 else [11.0, 12.0, 13.0]
    sim = build(f"{args.build}/lanes{args.lanes}", args.lanes)
    ok = (target1, target2, target3)[args.target - 1](args, sim)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
