#!/usr/bin/env python3
import argparse
import fcntl
import hashlib
import os
import re
import shutil
import sys
import time

import numpy as np

from scipy.special import erfc

import channel
import frame
import receiver


def events(text, kind=float):
    """Parse SYMBOL:VALUE,SYMBOL:VALUE."""
    out = []
    for item in filter(None, text.split(",")):
        symbol, value = item.split(":")
        out.append((int(symbol), kind(value)))
    return out


def qpsk_ber(snr_db):
    """Bit error ratio of Gray-mapped QPSK at Es/N0."""
    return 0.5 * erfc(np.sqrt(10 ** (snr_db / 10) / 2))


def header_defines(path):
    """Integer #defines of the register header."""
    values = {}
    pattern = re.compile(r"^\s*#define\s+(\w+)\s+\(?\s*((?:0x[0-9A-Fa-f]+|\d+))[uUlL]*\s*\)?\s*(?:/[/*].*)?$")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line)
            if match:
                values[match.group(1)] = int(match.group(2), 0)
    return values


def reuse(out, generate):
    """Generates once per argument list within one test run and hard-links the files after.

    The test runner points CHAN_CACHE at a folder that it empties at the start of every
    run, so an entry never outlives the generator sources it was made with.
    """
    cache = os.environ.get("CHAN_CACHE")
    if not cache:
        return generate()
    argv = [a for i, a in enumerate(sys.argv[1:]) if "--out" not in sys.argv[i:i + 2]]
    key = hashlib.sha1(" ".join(argv).encode()).hexdigest()[:16]
    entry = os.path.join(cache, key)
    os.makedirs(cache, exist_ok=True)
    with open(entry + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.isdir(entry):
            shutil.rmtree(out, ignore_errors=True)
            shutil.copytree(entry, out, copy_function=os.link)
            print(f"chan: files of an earlier call with the same arguments, {entry}")
            return 0
        status = generate()
        if status == 0:
            shutil.copytree(out, entry + ".part", copy_function=os.link)
            os.rename(entry + ".part", entry)
        return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, default=16)
    parser.add_argument("--superframes", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--start-symbol", type=int, default=0)
    parser.add_argument("--rolloff", type=float, default=0.1)
    parser.add_argument("--snr-db", type=float, default=14.0)
    parser.add_argument("--tx-mhz", type=float, default=0.0)
    parser.add_argument("--lo-mhz", type=float, default=0.0)
    parser.add_argument("--linewidth-khz", type=float, default=0.0)
    parser.add_argument("--lo-share", type=float, default=0.5, help="part of the linewidth in the LO")
    parser.add_argument("--cd", type=float, default=0.0, help="ps/nm")
    parser.add_argument("--dgd-ps", type=float, default=0.0)
    parser.add_argument("--rot-krad", type=float, default=0.0)
    parser.add_argument("--rot-angle", type=float, default=None)
    parser.add_argument("--ppm", type=float, default=0.0)
    parser.add_argument("--iq", default="0,0,0,0", help="X gain, X phase deg, Y gain, Y phase deg")
    parser.add_argument("--skew", default="0,0,0,0", help="samples")
    parser.add_argument("--dc", default="0,0,0,0", help="LSB")
    parser.add_argument("--rms", type=float, default=24.0)
    parser.add_argument("--tx-step", default="", help="SYMBOL:MHZ,...")
    parser.add_argument("--lo-step", default="", help="SYMBOL:MHZ,...")
    parser.add_argument("--slip", default="", help="SYMBOL:QUADRANTS,...")
    parser.add_argument("--slip-x", default="", help="SYMBOL:QUADRANTS,... on X only")
    parser.add_argument("--slip-y", default="", help="SYMBOL:QUADRANTS,... on Y only")
    parser.add_argument("--los", default="", help="SYMBOL:SYMBOLS,...")
    parser.add_argument("--y-off-until", type=int, default=0)
    parser.add_argument("--noiseless", action="store_true")
    parser.add_argument("--float-model", action="store_true", help="also run the float receiver")
    parser.add_argument("--penalty-db", type=float, default=2.0, help="SNR allowance of the BER limit")
    parser.add_argument("--regs", default="", help="register header to list as NAME VALUE")
    args = parser.parse_args()
    return reuse(args.out, lambda: generate(args))


def generate(args):
    os.makedirs(args.out, exist_ok=True)
    if args.regs:
        with open(f"{args.out}/regs.txt", "w") as handle:
            for name, value in header_defines(args.regs).items():
                handle.write(f"{name} {value}\n")

    iq = [float(v) for v in args.iq.split(",")]
    scenario = channel.Scenario(
        lanes=args.lanes,
        superframes=args.superframes,
        seed=args.seed,
        start_symbol=args.start_symbol,
        rolloff=args.rolloff,
        snr_db=args.snr_db,
        tx_offset=args.tx_mhz * 1e6,
        lo_offset=args.lo_mhz * 1e6,
        linewidth=args.linewidth_khz * 1e3,
        lo_share=args.lo_share,
        disp=args.cd,
        dgd=args.dgd_ps * 1e-12,
        rotation_rate=args.rot_krad * 1e3,
        rotation_angle=args.rot_angle,
        ppm=args.ppm,
        iq_gain=(iq[0], iq[2]),
        iq_phase=(iq[1] * 3.141592653589793 / 180, iq[3] * 3.141592653589793 / 180),
        skew=tuple(float(v) for v in args.skew.split(",")),
        dc=tuple(float(v) for v in args.dc.split(",")),
        rms=args.rms,
        tx_steps=[(s, v * 1e6) for s, v in events(args.tx_step)],
        lo_steps=[(s, v * 1e6) for s, v in events(args.lo_step)],
        slips=events(args.slip, int),
        pol_slips=[(s, q, 0) for s, q in events(args.slip_x, int)] + [(s, q, 1) for s, q in events(args.slip_y, int)],
        los=events(args.los, int),
        y_off_until=args.y_off_until,
        noiseless=args.noiseless,
    )
    begin = time.time()
    chan = channel.Channel(scenario)
    chan.run()
    chan.write(args.out)
    with open(f"{args.out}/meta.txt", "w") as handle:
        handle.write(f"clocks {chan.clocks}\n")
        handle.write(f"superframes {args.superframes}\n")
        handle.write(f"first_symbol {chan.first_symbol}\n")
        handle.write(f"payload_per_sf {frame.PAYLOAD_PER_SF}\n")
        handle.write(f"clip_ppm {int(chan.clipped * 1e6)}\n")
        handle.write(f"ber_theory {qpsk_ber(args.snr_db):.6e}\n")
        handle.write(f"ber_bound {qpsk_ber(args.snr_db - args.penalty_db):.6e}\n")
        handle.write(f"dgd_state {chan.dgd_state:.6f}\n")
    if args.float_model:
        errors, bits, erased, superframes = receiver.run(chan.codes, scenario, chan, args.lanes,
                                                         f"{args.out}/float_sf.txt")
        with open(f"{args.out}/meta.txt", "a") as handle:
            handle.write(f"float_errors {errors}\nfloat_bits {bits}\nfloat_erased {erased}\n")
            handle.write(f"float_superframes {superframes}\n")
        print(f"float model: {errors} errors in {bits} bits, {erased} erased, {superframes} superframes")
    print(f"chan: {chan.clocks} clocks, first symbol {chan.first_symbol}, "
          f"clipped {chan.clipped:.2e}, {time.time() - begin:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
