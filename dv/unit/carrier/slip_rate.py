#!/usr/bin/env python3
"""Cycle slips of the carrier unit testbench's decisions against the float receiver.

Reads the file that tb_carrier writes with +dump, runs the float carrier recovery of
dv/chan/receiver.py over the same symbols, and counts for both the changes of the
rotation between decisions and transmitted symbols, taken per 64-symbol interval.
"""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "chan"))
import receiver  # noqa: E402

INTERVAL = 64


def quadrant(b0, b1):
    return np.where(b1 == 0, np.where(b0 == 0, 0, 1), np.where(b0 == 0, 3, 2))


def load(path, lanes):
    rows_in = []
    rows_out = []
    for line in open(path):
        fields = line.split()
        if fields[0] == "i":
            rows_in.append([int(v) for v in fields[1:]])
        elif fields[0] == "o":
            rows_out.append([int(v) for v in fields[1:]])
    rows_in = np.array(rows_in)
    rows_out = np.array(rows_out)
    beats = rows_in[:, 0].max() + 1
    tx = np.zeros((2, beats * lanes), dtype=np.int64)
    y = np.zeros((2, beats * lanes), complex)
    index = rows_in[:, 0] * lanes + rows_in[:, 2]
    tx[rows_in[:, 1], index] = rows_in[:, 3]
    y[rows_in[:, 1], index] = rows_in[:, 4] + 1j * rows_in[:, 5]
    rtl = np.full((2, beats * lanes), -1, dtype=np.int64)
    index = rows_out[:, 0] * lanes + rows_out[:, 2]
    rtl[rows_out[:, 1], index] = rows_out[:, 3]
    return tx, y, rtl


def float_decisions(y, lanes):
    block = 16 * lanes
    blocks = y.shape[1] // block - 1
    carrier = receiver.Carrier()
    decided = np.full(y.shape, -1, dtype=np.int64)
    for b in range(blocks):
        seg = slice(b * block, (b + 1) * block)
        _, z, _, _ = carrier.estimate(y[:, seg], y[:, (b + 1) * block:(b + 1) * block + 5])
        b0, b1 = receiver.decide(z)
        decided[:, seg] = quadrant(b0, b1)
    return decided


def slips(decided, tx, skip):
    """Changes of the majority rotation between intervals, both polarizations."""
    count = 0
    intervals = 0
    for pol in range(2):
        last = None
        for start in range(skip, decided.shape[1] - INTERVAL + 1, INTERVAL):
            d = decided[pol, start:start + INTERVAL]
            if np.any(d < 0):
                continue
            offset = np.bincount(np.mod(d - tx[pol, start:start + INTERVAL], 4), minlength=4)
            intervals += 1
            if offset.max() * 2 <= INTERVAL:
                continue
            rotation = int(np.argmax(offset))
            if last is not None and rotation != last:
                count += 1
            last = rotation
    return count, intervals


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump", nargs="+")
    parser.add_argument("--lanes", type=int, default=16)
    parser.add_argument("--skip", type=int, default=400 * 16, help="symbols left out at the start")
    parser.add_argument("--m", type=int, default=3, help="foe gain shift of the testbench")
    parser.add_argument("--m-fast", type=int, default=1)
    parser.add_argument("--fast-thresh", type=int, default=40, help="in 2*pi/1024 per symbol")
    args = parser.parse_args()
    receiver.FOE_M = args.m
    receiver.FOE_M_FAST = args.m_fast
    receiver.FOE_FAST = args.fast_thresh * 2 * np.pi / 1024
    for path in args.dump:
        tx, y, rtl = load(path, args.lanes)
        flt = float_decisions(y, args.lanes)
        rtl_slips, rtl_intervals = slips(rtl, tx, args.skip)
        flt_slips, flt_intervals = slips(flt, tx, args.skip)
        print(f"{path}: rtl {rtl_slips} slips in {rtl_intervals} intervals, "
              f"float {flt_slips} slips in {flt_intervals} intervals")
    return 0


if __name__ == "__main__":
    sys.exit(main())
