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
    """Rows of the exclusion table: file, kind, scope, text and reason."""
    rows = []
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith(("#", "file\t")):
            continue
        parts = text.split("\t")
        if len(parts) != 5 or not parts[1] or not parts[3].strip() or not parts[4].strip():
            sys.exit(f"{EXCLUSIONS.name} line {number}: want file, kind, scope, text and reason")
        file, kind, scope, anchor, reason = parts
        if kind not in ("line", "branch", "bin", "module"):
            sys.exit(f"{EXCLUSIONS.name} line {number}: unknown kind {kind}")
        rows.append({"row": number, "file": file, "kind": kind, "scope": scope,
                     "text": anchor.strip(), "reason": reason})
    return rows


def scope_range(lines, name):
    """First and last index of the function called name, or None when it is not unique."""
    starts = [i for i, text in enumerate(lines)
              if re.match(rf"\s*function\b.*\b{re.escape(name)}\s*\(", text)]
    if len(starts) != 1:
        return None
    for end in range(starts[0], len(lines)):
        if re.match(r"\s*endfunction\b", lines[end]):
            return starts[0], end
    return None


def locate(row):
    """Source line of a line, branch or module row, or the reason it has none."""
    path = ROOT / row["file"]
    if not path.exists():
        return None, f"{row['file']} not found"
    lines = path.read_text().splitlines()
    first, last = 0, len(lines) - 1
    if row["scope"]:
        found = scope_range(lines, row["scope"])
        if found is None:
            return None, f"no single function {row['scope']} in {row['file']}"
        first, last = found
    matches = [i + 1 for i in range(first, last + 1) if lines[i].strip() == row["text"]]
    if len(matches) != 1:
        where = f" of {row['scope']}" if row["scope"] else ""
        return None, f"text matches {len(matches)} lines{where}: {row['text']}"
    return matches[0], None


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
    parser.add_argument("--partial", action="store_true",
                        help="judge only the units that the data measured, for a subset of tests")
    args = parser.parse_args()

    files, missing = data_files(args.tests)
    merged = pathlib.Path(args.merged or pathlib.Path(args.tests[0]).parent / "coverage.dat")
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True, stdout=subprocess.DEVNULL)
    print(f"coverage: read {len(files)} data files: "
          + " ".join(sorted(f.parent.name for f in files)))

    # Hits per source point and per bin, summed over the instances
    points = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    bin_files = {}
    for fields, count in parse(merged):
        kind = fields.get("t")
        file = fields.get("f", "")
        if kind == "covergroup":
            file = file[file.index("dv/"):] if "dv/" in file else file
            key = (unit_of(file), bin_name(fields))
            bins[key] += count
            bin_files[key] = file
            continue
        if kind not in ("line", "branch") or not re.search(r"(^|/)rtl/pdsp_\w+\.sv$", file):
            continue
        file = file[file.index("rtl/"):]
        points[(file, int(fields["l"]), kind, fields.get("n"), fields.get("o"))] += count
    measured = {file for file, *_ in points}
    status = 1 if missing else 0

    # Rows are found in the RTL as it stands, so the data must come from that RTL
    oldest = min(data.stat().st_mtime for data in files)
    for file in sorted(measured):
        if (ROOT / file).stat().st_mtime > oldest:
            print(f"coverage: {file} changed after the coverage runs, so its lines may not match")
            status = 1

    # EXCLUSIONS
    # A row names its line by text, so a row whose text is gone, ambiguous or on a line
    # without a point of its kind fails here rather than excluding whatever moved under it.
    excluded = set()
    excluded_bins = set()
    unchecked = []
    for row in read_exclusions():
        label = f"{EXCLUSIONS.name} line {row['row']} ({row['file']} {row['kind']})"
        if row["kind"] == "bin":
            names = [key for key, file in bin_files.items() if file == row["file"]
                     and key[1].split(".", 1)[-1] == row["text"]
                     and (not row["scope"] or key[1].split(".", 1)[0] == row["scope"])]
            if len(names) == 1:
                excluded_bins.add(names[0])
                if bins[names[0]]:
                    print(f"coverage: {label}: bin {row['text']} is excluded but was hit")
                    status = 1
            elif not names and args.partial and row["file"] not in bin_files.values():
                unchecked.append(label)
            else:
                print(f"coverage: {label}: bin {row['text']} matches {len(names)} bins")
                status = 1
            continue
        line, problem = locate(row)
        if problem:
            print(f"coverage: {label}: {problem}")
            status = 1
            continue
        if row["kind"] == "module":
            if row["file"] in measured:
                print(f"coverage: {label}: listed as having no point, but has points")
                status = 1
            continue
        if args.partial and row["file"] not in measured:
            unchecked.append(f"{label} at line {line}")
            continue
        keys = [key for key in points if key[:3] == (row["file"], line, row["kind"])]
        if not keys:
            print(f"coverage: {label}: line {line} has no {row['kind']} point")
            status = 1
        for key in keys:
            excluded.add(key)
            if points[key]:
                print(f"coverage: note: excluded point {row['file']}:{line} {row['kind']} "
                      f"was hit {points[key]} times")

    totals = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    missed = []
    for key, count in sorted(points.items()):
        if key in excluded:
            continue
        file, line, kind, _, leg = key
        entry = totals[unit_of(file)]
        index = 0 if kind == "line" else 2
        entry[index + 1] += 1
        if count:
            entry[index] += 1
        else:
            missed.append(f"{file}:{line} {kind}{' ' + leg if kind == 'branch' else ''}")
    for key in excluded_bins:
        del bins[key]
    for key, count in bins.items():
        totals[key[0]][5] += 1
        totals[key[0]][4] += count > 0

    # FIGURES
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
    structural = {row["file"] for row in read_exclusions() if row["kind"] == "module"}
    unmeasured = []
    for path in sorted((ROOT / "rtl").glob("pdsp_*.sv")):
        name = f"rtl/{path.name}"
        if not re.search(r"^\s*module\b", path.read_text(), re.M):
            continue
        if name not in measured and name not in structural:
            unmeasured.append(name)
    if args.partial and unmeasured:
        print(f"coverage: not measured: {' '.join(name[4:-3] for name in unmeasured)}")
    elif unmeasured:
        for name in unmeasured:
            print(f"coverage: no point of {name} in any run")
        status = 1

    sampled = {(unit, name.split(".")[0]) for unit, name in bins}
    measured_units = {unit_of(file) for file in measured} | {unit for unit, _ in bins}
    for unit, groups in sorted(GROUPS.items()):
        if args.partial and unit not in measured_units:
            continue
        for group in sorted(groups - {name for u, name in sampled if u == unit}):
            print(f"coverage: covergroup {unit} {group} is in no data file")
            status = 1

    unhit = sorted(key for key, count in bins.items() if count == 0)
    for unit, name in unhit:
        print(f"coverage: bin never hit: {unit} {name}")
    if unhit or (not bins and not args.partial):
        status = 1

    report = merged.with_suffix(".missed")
    report.write_text("".join(f"{text}\n" for text in missed))
    print(f"{len(missed)} points not hit, listed in {report}")
    if args.partial:
        for label in unchecked:
            print(f"coverage: not checked against data, file not measured: {label}")
        print(f"coverage: partial report of {len(measured)} measured RTL files, with "
              f"{len(unmeasured)} modules and {len(unchecked)} exclusions left out. "
              "It is not the coverage step.")
    return status


if __name__ == "__main__":
    sys.exit(main())
