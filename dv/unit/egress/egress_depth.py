#!/usr/bin/env python3
"""Worst-case elastic buffer occupancy of pdsp_egress under the FEC stall contract.

The model follows the egress specification at beat level: input beats at the line
rate with evenly spaced bubbles, payload packed into beats of LANES symbols, the
tlast beat held one clock when two beats fall due, reads into the read register when
it is empty or accepted. The FEC stalls as early as the contract (at most
65 + 0.024 t stalled clocks in any window of t clocks) allows, from a start clock
that is scanned over the superframe. Prints the smallest DEPTH without overflow,
which is the largest occupancy before a data write plus two (one place is kept for
the closing beat of an overflow).

Usage: egress_depth.py LANES [first_start last_start step]
"""

import sys

SF_LEN = 65536
HDR_LEN = 128
RATE_NUM = 305 * 10001  # 30.5 GBaud +100 ppm over 30.72 Gsymbol slots per second
RATE_DEN = 3072 * 1000


def payload(s):
    return s >= HDR_LEN and s % 64 != 63


def worst_occupancy(lanes, start_lane, stall_start, bubble_phase, clocks, count_table, end_table):
    index = (SF_LEN - start_lane) % SF_LEN
    credit = bubble_phase
    fill = 0
    occupancy = 0
    presented = False
    held = False
    stalls_milli = 0  # 1000 * stalls - 24 * clocks since stall_start
    lowest = 0
    need = 0
    for clock in range(clocks):
        credit += RATE_NUM
        valid = credit >= RATE_DEN
        if valid:
            credit -= RATE_DEN
        writes = 0
        if held:
            writes += 1
            held = False
        if valid:
            taken = count_table[index]
            total = fill + taken
            if end_table[index]:
                writes += 1
                held = total > lanes
                fill = 0
            elif total >= lanes:
                writes += 1
                fill = total - lanes
            else:
                fill = total
            index = (index + lanes) % SF_LEN
        assert writes <= 1
        stall = False
        if clock >= stall_start:
            stall = stalls_milli + 1000 - 24 <= 65000 + lowest
            stalls_milli += (1000 if stall else 0) - 24
            lowest = min(lowest, stalls_milli)
        read = occupancy > 0 and (not presented or not stall)
        if read:
            presented = True
        elif not stall:
            presented = False
        if writes:
            need = max(need, occupancy + 2)
        occupancy += writes - (1 if read else 0)
    return need


def main():
    lanes = int(sys.argv[1])
    sf_clocks = SF_LEN // lanes
    if len(sys.argv) > 4:
        starts = range(int(sys.argv[2]), int(sys.argv[3]), int(sys.argv[4]))
    else:
        starts = range(0, sf_clocks, max(1, sf_clocks // 40))
    marks = [1 if payload(s) else 0 for s in range(SF_LEN)] * 2
    prefix = [0]
    for m in marks:
        prefix.append(prefix[-1] + m)
    count_table = [prefix[i + lanes] - prefix[i] for i in range(SF_LEN)]
    end_table = [((SF_LEN - 2 - i) % SF_LEN) < lanes for i in range(SF_LEN)]
    best = (0, None)
    for start_lane in range(lanes):
        for start in starts:
            for phase in (0, RATE_DEN // 2):
                need = worst_occupancy(lanes, start_lane, sf_clocks + start, phase,
                                       int(sf_clocks * 3.2), count_table, end_table)
                if need > best[0]:
                    best = (need, (start_lane, start, phase))
    print(f"LANES {lanes}: smallest DEPTH {best[0]} (start lane, stall start, bubble phase {best[1]})")


if __name__ == "__main__":
    main()
