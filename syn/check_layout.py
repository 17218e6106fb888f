#!/usr/bin/env python3
"""Fails unless a finished layout is routed, free of DRC faults and meets setup and hold at both corners."""
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACK_LINE = re.compile(r"^(\w+) (setup|hold) (-?\d+\.\d+)$")
ROUTED_LINE = re.compile(r"^routed ([01])$")
VIOLATIONS_LINE = re.compile(r"Number of violations = (\d+)")
NO_PATH_SLACK = 1.0e6  # the tool returns about 1e30 when a corner has no path


def read(path, faults):
    if not path.is_file():
        faults.append(f"missing {path}")
        return None
    return path.read_text()


def check_corners(reports, faults):
    text = read(reports / "6_corner_slack.rpt", faults)
    if text is None:
        return
    slack = {}
    routed = None
    for line in text.splitlines():
        line = line.strip()
        if not line:
            continue
        match = SLACK_LINE.match(line)
        if match:
            slack[(match[1], match[2])] = float(match[3])
            continue
        match = ROUTED_LINE.match(line)
        if match:
            routed = match[1] == "1"
            continue
        faults.append(f"unparsed line in 6_corner_slack.rpt: {line}")

    for corner in CORNERS:
        for check in CHECKS:
            value = slack.get((corner, check))
            if value is None:
                faults.append(f"no {check} slack for {corner}")
            elif abs(value) >= NO_PATH_SLACK:
                faults.append(f"no timed path for {check} at {corner}")
            else:
                print(f"{corner} {check} worst slack {value:.2f} ps")
                if value < 0:
                    faults.append(f"{check} slack {value:.2f} ps at {corner}")

    if routed is None:
        faults.append("no routing status")
    elif not routed:
        faults.append("unrouted nets")
    else:
        print("every net routed")


def check_drc(reports, logs, faults):
    # An empty marker file and a last iteration with no violations are both required.
    text = read(reports / "5_route_drc.rpt", faults)
    if text is not None:
        markers = sum(1 for line in text.splitlines() if line.startswith("violation type"))
        if text.strip():
            faults.append(f"5_route_drc.rpt is not empty ({markers} violation markers)")

    text = read(logs / "5_2_route.log", faults)
    if text is not None:
        counts = VIOLATIONS_LINE.findall(text)
        if not counts:
            faults.append("no violation count in 5_2_route.log")
        else:
            print(f"router violations {counts[-1]}")
            if int(counts[-1]) != 0:
                faults.append(f"{counts[-1]} router violations")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_layout.py REPORTS_DIR LOGS_DIR")
    reports, logs = pathlib.Path(sys.argv[1]), pathlib.Path(sys.argv[2])
    faults = []
    check_corners(reports, faults)
    check_drc(reports, logs, faults)
    for fault in faults:
        print(f"FAIL: {fault}")
    if faults:
        sys.exit(1)
    print("layout check passed")


if __name__ == "__main__":
    main()
