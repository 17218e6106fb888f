#!/usr/bin/env python3
"""Line, branch and cover point figures of the RTL from Verilator coverage data."""
import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "cover" / "exclusions.tsv"
LIMIT = 90.0
SHARED = {"pkg", "ram", "cordic", "adder", "sincos", "cos"}


def parse(path):
    """Yields the fields and count of every point in a coverage data file."""
    for text in path.read_text(errors="replace").splitlines():
        if text.startswith("#") or not text.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match:
            sys.exit(f"unparsed line in {path}: {text[:80]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        yield fields, int(match.group(2))


def unit_of(file):
    word = pathlib.Path(file).stem.split("_")[1]
    return "shared" if word in SHARED else word


def read_exclusions():
    """File, line and kind of each excluded point, each with its reason."""
    rows = {}
    if not EXCLUSIONS.exists():
        return rows
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith(("#", "file\t")):
            continue
        parts = text.split("\t")
        if len(parts) != 4 or not parts[3].strip():
            sys.exit(f"{EXCLUSIONS.name} line {number}: want file, line, kind and reason")
        rows[(parts[0], int(parts[1]), parts[2])] = parts[3]
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="+", help="folders holding one folder per test run")
    parser.add_argument("--merged", help="merged data file to write")
    args = parser.parse_args()

    files = sorted(f for folder in args.tests for f in pathlib.Path(folder).glob("*/coverage.dat"))
    if not files:
        sys.exit("no coverage data found")
    merged = pathlib.Path(args.merged or pathlib.Path(args.tests[0]).parent / "coverage.dat")
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True, stdout=subprocess.DEVNULL)

    # Hits per source point, summed over the instances
    points = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    for fields, count in parse(merged):
        kind = fields.get("t")
        if kind == "covergroup":
            bins[fields["h"]] += count
            continue
        file = fields.get("f", "")
        if kind not in ("line", "branch") or not re.search(r"(^|/)rtl/pdsp_\w+\.sv$", file):
            continue
        file = file[file.index("rtl/"):]
        points[(file, int(fields["l"]), kind, fields.get("n"), fields.get("o"))] += count

    exclusions = read_exclusions()
    used = set()
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])  # lines hit, lines, branches hit, branches
    missed = []
    for (file, line, kind, _, leg), count in sorted(points.items()):
        key = (file, line, kind)
        if key in exclusions:
            used.add(key)
            continue
        entry = totals[unit_of(file)]
        index = 0 if kind == "line" else 2
        entry[index + 1] += 1
        if count:
            entry[index] += 1
        else:
            missed.append(f"{file}:{line} {kind}{' ' + leg if kind == 'branch' else ''}")

    status = 0
    print(f"{'unit':<10} {'lines':>16} {'branches':>16}")
    all_lines = [0, 0, 0, 0]
    for unit, entry in sorted(totals.items()):
        all_lines = [a + b for a, b in zip(all_lines, entry)]
        print(f"{unit:<10} {entry[0]:>6}/{entry[1]:<5} {100 * entry[0] / max(entry[1], 1):5.1f}% "
              f"{entry[2]:>6}/{entry[3]:<5} {100 * entry[2] / max(entry[3], 1):5.1f}%")
    line_share = 100 * all_lines[0] / max(all_lines[1], 1)
    branch_share = 100 * all_lines[2] / max(all_lines[3], 1)
    print(f"{'total':<10} {all_lines[0]:>6}/{all_lines[1]:<5} {line_share:5.1f}% "
          f"{all_lines[2]:>6}/{all_lines[3]:<5} {branch_share:5.1f}%")
    if line_share < LIMIT or branch_share < LIMIT:
        print(f"coverage: lines {line_share:.1f}%, branches {branch_share:.1f}%, below {LIMIT:.0f}%")
        status = 1

    for key in sorted(set(exclusions) - used):
        print(f"coverage: exclusion {key[0]}:{key[1]} {key[2]} matches no point")
        status = 1

    unhit = sorted(name for name, count in bins.items() if count == 0)
    print(f"cover points: {len(bins) - len(unhit)} of {len(bins)} bins hit")
    for name in unhit:
        print(f"coverage: bin never hit: {name}")
    if unhit or not bins:
        status = 1

    report = merged.with_suffix(".missed")
    report.write_text("\n".join(missed) + "\n")
    print(f"points not hit are listed in {report}")
    return status


if __name__ == "__main__":
    sys.exit(main())
