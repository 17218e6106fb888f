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
# Covergroups of the test plan, by unit. A group that no run sampled fails the step, so
# that a testbench left out of the run cannot pass for want of bins.
GROUPS = {
    "top": {"cg_channel", "cg_event", "cg_stream"},
    "frame": {"cg_decision", "cg_move"},
    "unwrap": {"cg_jump"},
    "egress": {"cg_fill"},
    "acq": {"cg_transition", "cg_watchdog", "cg_escalation"},
    "csr": {"cg_access", "cg_control"},
}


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
    """Unit of an RTL file, of a bind module in dv/cover, or top for the top-level testbench."""
    path = pathlib.Path(file)
    if path.parts[-2:-1] == ("top",):
        return "top"
    word = path.stem.split("_")[1]
    return "shared" if word in SHARED else word


def read_exclusions():
    """File, line and kind of each excluded point, each with its reason."""
    rows = {}
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith(("#", "file\t")):
            continue
        parts = text.split("\t")
        if len(parts) != 4 or not parts[3].strip():
            sys.exit(f"{EXCLUSIONS.name} line {number}: want file, line, kind and reason")
        rows[(parts[0], int(parts[1]), parts[2])] = parts[3]
    return rows


def bin_name(fields):
    """Covergroup, point and bin of a covergroup point, without Verilator's prefix."""
    return fields["h"].split("__vlAnonCG_", 1)[-1]


def data_files(folders):
    """The data file of every test that the last run of each folder selected."""
    files = []
    missing = []
    for folder in map(pathlib.Path, folders):
        selected = folder / "selected"
        if not selected.exists():
            sys.exit(f"{selected} not found, so the tests of that run are not known")
        for text in selected.read_text().splitlines():
            name = text.split()[0]
            data = folder / name / "coverage.dat"
            (files if data.exists() else missing).append(data)
    for data in missing:
        print(f"coverage: no data from {data.parent.name} (not built with COVERAGE=1, or it failed)")
    if not files:
        sys.exit("no coverage data found")
    return files, missing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="+", help="folders holding one folder per test run")
    parser.add_argument("--merged", help="merged data file to write")
    args = parser.parse_args()

    files, missing = data_files(args.tests)
    merged = pathlib.Path(args.merged or pathlib.Path(args.tests[0]).parent / "coverage.dat")
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True, stdout=subprocess.DEVNULL)

    # Hits per source point and per bin, summed over the instances
    points = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    bin_lines = {}
    for fields, count in parse(merged):
        kind = fields.get("t")
        file = fields.get("f", "")
        if kind == "covergroup":
            file = file[file.index("dv/"):] if "dv/" in file else file
            key = (unit_of(file), bin_name(fields))
            bins[key] += count
            bin_lines[key] = (file, int(fields["l"]), f"bin {key[1].split('.', 1)[-1]}")
            continue
        if kind not in ("line", "branch") or not re.search(r"(^|/)rtl/pdsp_\w+\.sv$", file):
            continue
        file = file[file.index("rtl/"):]
        points[(file, int(fields["l"]), kind, fields.get("n"), fields.get("o"))] += count

    exclusions = read_exclusions()
    used = set()
    totals = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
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
    # A bin is matched by its file and name alone, because its line moves with every edit
    # of the testbench above its covergroup.
    excluded_bins = {(key[0], key[2]): key for key in exclusions if key[2].startswith("bin ")}
    for key, count in list(bins.items()):
        file, _, kind = bin_lines[key]
        if (file, kind) in excluded_bins:
            used.add(excluded_bins[(file, kind)])
            del bins[key]
            continue
        totals[key[0]][5] += 1
        totals[key[0]][4] += count > 0

    # FIGURES
    status = 1 if missing else 0
    share = lambda hit, all: f"{hit:>6}/{all:<6}{100 * hit / all:5.1f}%" if all else f"{'-':>19}"
    print(f"{'unit':<8} {'lines':>19} {'branches':>19} {'bins':>19}")
    overall = [0] * 6
    for unit, entry in sorted(totals.items()):
        overall = [a + b for a, b in zip(overall, entry)]
        print(f"{unit:<8} {share(entry[0], entry[1])} {share(entry[2], entry[3])} "
              f"{share(entry[4], entry[5])}")
    print(f"{'total':<8} {share(overall[0], overall[1])} {share(overall[2], overall[3])} "
          f"{share(overall[4], overall[5])}")
    line_share = 100 * overall[0] / max(overall[1], 1)
    branch_share = 100 * overall[2] / max(overall[3], 1)
    if line_share < LIMIT or branch_share < LIMIT:
        print(f"coverage: lines {line_share:.1f}%, branches {branch_share:.1f}%, below {LIMIT:.0f}%")
        status = 1

    # Every module of rtl/ must have been measured, so that a file left out of every build
    # cannot raise the figure.
    # A module that only instantiates others has no point, and is listed as such.
    measured = {file for file, *_ in points}
    structural = {key[0]: key for key in exclusions if key[2] == "module"}
    for path in sorted((ROOT / "rtl").glob("pdsp_*.sv")):
        name = f"rtl/{path.name}"
        if not re.search(r"^\s*module\b", path.read_text(), re.M):
            continue
        if name in structural and name not in measured:
            used.add(structural[name])
        elif name not in measured:
            print(f"coverage: no point of {name} in any run")
            status = 1

    for key in sorted(set(exclusions) - used):
        print(f"coverage: exclusion {key[0]}:{key[1]} {key[2]} matches no point")
        status = 1

    sampled = {(unit, name.split(".")[0]) for unit, name in bins}
    for unit, groups in sorted(GROUPS.items()):
        for group in sorted(groups - {name for u, name in sampled if u == unit}):
            print(f"coverage: covergroup {unit} {group} is in no data file")
            status = 1

    unhit = sorted(key for key, count in bins.items() if count == 0)
    for unit, name in unhit:
        print(f"coverage: bin never hit: {unit} {name}")
    if unhit or not bins:
        status = 1

    report = merged.with_suffix(".missed")
    report.write_text("".join(f"{text}\n" for text in missed))
    print(f"{len(missed)} points not hit, listed in {report}")
    return status


if __name__ == "__main__":
    sys.exit(main())
