#!/usr/bin/env python3
"""Erasure cost of a rule that erases a pilot interval holding a jump and its return.

Runs the channel generator and the float receiver of the same algorithms on clean
traffic (no injected slip or step) and counts, per polarization and pilot interval
of the locked stream, the jump decisions of the biased unwrap with their sign. Prints
the share of intervals holding two jumps, and holding jumps of both signs, in all
and at most GAP symbols apart, which is the share of intervals such a rule erases.

Usage: jump_pairs.py [snr_db cd_ps_nm if_mhz superframes seed]
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "chan"))

import channel  # noqa: E402
import frame  # noqa: E402
import receiver  # noqa: E402

GAPS = (4, 8, 16, 32, 63)


def main():
    snr = float(sys.argv[1]) if len(sys.argv) > 1 else 11.0
    disp = float(sys.argv[2]) if len(sys.argv) > 2 else 20000.0
    if_mhz = float(sys.argv[3]) if len(sys.argv) > 3 else 1000.0
    superframes = int(sys.argv[4]) if len(sys.argv) > 4 else 3
    seed = int(sys.argv[5]) if len(sys.argv) > 5 else 1
    scenario = channel.Scenario(superframes=superframes, seed=seed, start_symbol=20000, snr_db=snr,
                                tx_offset=if_mhz * 1e6, linewidth=30.5e6, lo_share=0.0, disp=disp)
    # The float receiver keeps only whether a jump was taken, so the sign is read back
    # from the quadrant of each returned phase.
    signed = []
    original = receiver.Carrier.estimate

    def estimate(self, y, ahead):
        before = self.quadrant.copy()
        theta, z, rel, jump = original(self, y, ahead)
        quadrant = np.floor(np.mod(theta, 2 * np.pi) / (np.pi / 2)).astype(np.int64) % 4
        steps = np.diff(np.concatenate([before[:, None], quadrant], axis=1), axis=1) % 4
        signed.append(np.where(steps == 1, 1, np.where(steps == 3, -1, 0)))
        return theta, z, rel, jump

    receiver.Carrier.estimate = estimate
    chan = channel.Channel(scenario)
    chan.run()
    pols = receiver.ingress(chan.codes)
    if disp != 0:
        response = receiver.cd_filter(disp)
        pols = np.array([receiver.overlap_save(p, response) for p in pols])
    samples = receiver.timing(pols)
    z, rel, jumps = receiver.equalize(samples, 16)
    locks = receiver.find_lock(z)
    jumps = np.concatenate(signed, axis=1)

    intervals = 0
    two = 0
    both = 0
    close = {gap: 0 for gap in GAPS}
    total_jumps = 0
    for out in range(2):
        if locks[out] is None:
            print(f"output {out}: no lock")
            continue
        start = locks[out][0]
        first = start
        last = (z.shape[1] - first) // 64 * 64 + first
        block = jumps[out, first:last].reshape(-1, 64)
        for row in block:
            up = np.flatnonzero(row > 0)
            down = np.flatnonzero(row < 0)
            intervals += 1
            total_jumps += up.size + down.size
            two += int(up.size + down.size >= 2)
            if up.size and down.size:
                both += 1
                spacing = np.abs(up[:, None] - down[None, :]).min()
                for gap in GAPS:
                    if spacing <= gap:
                        close[gap] += 1
    print(f"SNR {snr} dB, CD {disp} ps/nm, IF {if_mhz} MHz, seed {seed}: {intervals} intervals, "
          f"{total_jumps / max(intervals, 1) / 64:.4f} jumps per symbol")
    print(f"intervals with two or more jumps: {two} ({100 * two / max(intervals, 1):.2f}%)")
    print(f"intervals with jumps of both signs: {both} ({100 * both / max(intervals, 1):.2f}%)")
    for gap in GAPS:
        print(f"  opposite jumps at most {gap} symbols apart: {close[gap]} "
              f"({100 * close[gap] / max(intervals, 1):.2f}%)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
