#!/usr/bin/env python3
import argparse
import re
import sys
import tempfile

import numpy as np

import receiver

SCOREBOARD = re.compile(r"scoreboard: superframe (\d+): (\d+) errors in (\d+) bits, (\d+) erased")


class Bits:
    pass


class Dispersion:
    def __init__(self, disp):
        self.disp = disp


def figures(lines, superframes):
    errors = sum(lines[k][0] for k in superframes)
    bits = sum(lines[k][1] for k in superframes)
    erased = sum(lines[k][2] for k in superframes)
    return f"BER {(errors + erased) / (bits + 2 * erased):.3e} ({erased / (erased + bits / 2):.2%} erased)"


def main():
    parser = argparse.ArgumentParser(description="float model against the RTL on the samples of a top-level run")
    parser.add_argument("folder", help="simulation folder with run.log and chan/")
    parser.add_argument("--clocks", type=int, required=True, help="clocks of samples.bin to use")
    parser.add_argument("--before", type=int, default=7, help="superframes compared are those below this one")
    parser.add_argument("--lanes", type=int, default=16)
    args = parser.parse_args()

    log = open(f"{args.folder}/run.log").read()
    command = re.search(r"chan: python3 .*", log).group(0)
    disp = float(re.search(r"--cd (\S+)", command).group(1))
    superframes = int(re.search(r"--superframes (\d+)", command).group(1))
    rtl = {int(m[0]): tuple(map(int, m[1:])) for m in SCOREBOARD.findall(log)}

    codes = np.fromfile(f"{args.folder}/chan/samples.bin", dtype=np.int8).reshape(-1, 4, 2 * args.lanes)
    codes = codes[:args.clocks].transpose(1, 0, 2).reshape(4, -1)
    payload = np.fromfile(f"{args.folder}/chan/payload.bin", dtype=np.uint8).reshape(superframes, 2, -1)
    chan = Bits()
    chan.bits = np.stack([payload.transpose(1, 0, 2) & 1, payload.transpose(1, 0, 2) >> 1], axis=1)

    with tempfile.TemporaryDirectory() as folder:
        receiver.run(codes, Dispersion(disp), chan, args.lanes, f"{folder}/float_sf.txt")
        flt = {int(v[0]): tuple(map(int, v[1:])) for v in map(str.split, open(f"{folder}/float_sf.txt"))}
    common = sorted(k for k in set(rtl) & set(flt) if k < args.before)
    if not common:
        sys.exit("compare: no superframe delivered by both")
    print(f"superframes {common}: RTL {figures(rtl, common)}, float model {figures(flt, common)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
