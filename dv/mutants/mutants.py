#!/usr/bin/env python3
"""Draws and runs one-line RTL mutants.

draw: tops up each unit to its share with new rows appended to the table.
run:  applies each row of the listed units to a copy of the tree and runs its tests, or
      proves it with eqy when the row is marked equivalent.
equiv: proves the rows marked equivalent with eqy, without running any test.
The mutants are deliberate test bugs and never enter the product.
"""
import argparse
import concurrent.futures
import csv
import pathlib
import re
import os
import shutil
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Share of the 30 rows per unit, and the unit's tests, any of which kills a mutant
SHARES = {
    "csr": (3, "csr_regs"),
    "egress": (3, "egress_lanes_16,egress_stall_limit,egress_overflow,egress_resets"),
    "ingress": (2, "ingress_impair"),
    "cdc": (3, "cdc_transform_16,cdc_coef_16,cdc_unit_16"),
    "tr": (3, "tr_ppm_pos,tr_ppm_neg,tr_dgd,tr_reset"),
    "eq": (3, "eq_adapt"),
    "foe": (2, "carrier_phases,carrier_if,carrier_step,carrier_fast,carrier_aposteriori,carrier_reset"),
    "cpe": (2, "carrier_phases,carrier_if,carrier_step,carrier_fast,carrier_aposteriori,carrier_reset"),
    "unwrap": (2, "carrier_phases,carrier_if,carrier_step,carrier_fast,carrier_aposteriori,carrier_reset"),
    "frame": (3, "frame_slips,frame_events,frame_start_lanes"),
    "acq": (2, "acq_sequence,acq_sequence_nocdc"),
    "mon": (2, "mon_unit"),
}

# Fixed operator list: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r">=", ">"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[A-Za-z_(])", ""),
    (r">>>", ">>"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|count|lock|done|full|empty|ready|restart|mode|stage)\w*|==|!=|&&|\|\|"
)
SKIP = re.compile(
    r"^\s*(//|logic|localparam|parameter|input|output|typedef|function|endfunction|module|"
    r"endmodule|import|assert|cover|a_\w+\s*:|`)"
)


def unit_files(unit):
    files = sorted((ROOT / "rtl").glob(f"pdsp_{unit}.sv"))
    files += sorted((ROOT / "rtl").glob(f"pdsp_{unit}_*.sv"))
    return [f for f in files if not f.name.endswith("_table.sv")]


def candidates(path):
    lines = path.read_text().splitlines()
    end = len(lines)
    for index, text in enumerate(lines):
        if "// ASSERTIONS" in text:
            end = index
            break
    result = []
    for index, text in enumerate(lines[:end]):
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code):
            continue
        ops = [(p, r) for p, r in OPERATORS if re.search(p, code)]
        if ops:
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            result.append((index + 1, code, kind, ops))
    return result


def shuffled(items, seed):
    """Order items by shuf with a fixed random source, so a draw is repeatable."""
    source = ROOT / "build" / "mutants" / f"seed_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items)))
    order = subprocess.run(
        ["shuf", f"--random-source={source}"], input=text, capture_output=True, text=True, check=True
    ).stdout.split()
    return [items[int(i)] for i in order]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        rows = [r for r in csv.DictReader(handle, delimiter="\t") if not r["id"].startswith("#")]
    return rows


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(units, seed):
    rows = read_table()
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    control_turn = sum(1 for r in rows if r["kind"] == "data") >= sum(
        1 for r in rows if r["kind"] == "control"
    )
    for unit in units:
        share, test = SHARES[unit]
        used = {(r["file"], r["line"]) for r in rows}
        need = share - sum(1 for r in rows if r["unit"] == unit)
        if need <= 0:
            continue
        pool = []
        for path in unit_files(unit):
            for line, code, kind, ops in candidates(path):
                if (str(path.relative_to(ROOT)), str(line)) not in used:
                    pool.append((path, line, code, kind, ops))
        if not pool:
            sys.exit(f"no candidate lines for {unit}")
        pool = shuffled(pool, seed + next_id)
        for _ in range(need):
            want = "control" if control_turn else "data"
            pick = next((p for p in pool if p[3] == want), pool[0])
            pool.remove(pick)
            path, line, code, kind, ops = pick
            pattern, replacement = shuffled(ops, seed + line)[0]
            old = code.strip()
            new = re.sub(pattern, replacement, old, count=1)
            rows.append(
                {
                    "id": str(next_id),
                    "unit": unit,
                    "kind": kind,
                    "file": str(path.relative_to(ROOT)),
                    "line": str(line),
                    "old": old,
                    "new": new,
                    "test": test,
                    "waiver": "",
                }
            )
            next_id += 1
            control_turn = not control_turn
    write_table(rows)


def locate(lines, row):
    """Index of the mutated line: the recorded one, else the only line with the old text.

    A text found on several lines but not on the recorded one is not guessed, because the
    nearest copy can be another statement, so the row then needs its line number updated.
    """
    index = int(row["line"]) - 1
    if index < len(lines) and row["old"] in lines[index]:
        return index
    matches = [i for i, text in enumerate(lines) if row["old"] in text]
    if len(matches) > 1:
        return "ambiguous"
    return matches[0] if matches else None


def prove_equivalent(row, build):
    """Proves the mutated module equal to the original with eqy, at the parameters in the waiver."""
    work = build / f"equiv_{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    path = ROOT / row["file"]
    top = re.search(r"^module\s+(\w+)", path.read_text(), re.M).group(1)
    sources = [ROOT / "rtl" / "pdsp_pkg.sv"] + sorted((ROOT / "rtl").glob("pdsp_*_table.sv"))
    sources += [ROOT / "rtl" / "pdsp_ram_1r1w.sv", ROOT / "rtl" / "pdsp_ram_1p.sv"]
    sources += [f for f in unit_files(row["unit"]) if f != path]
    sources += [f for f in sorted((ROOT / "rtl").glob("pdsp_*.sv")) if f not in sources and f != path
                and not f.name.startswith(("pdsp_top", "pdsp_pkg"))]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return "line gone"
    if index == "ambiguous":
        return "line moved, old text on several lines"
    gate = work / "gate.sv"
    gate.write_text("".join(lines[:index] + [lines[index].replace(row["old"], row["new"], 1)]
                            + lines[index + 1:]))
    params = " ".join(f"-G {p}" for p in re.findall(r"\b[A-Z_]+=\d+", row["waiver"]))
    common = " ".join(str(f) for f in sources)
    (work / "equiv.eqy").write_text(f"""[gold]
read_slang --ignore-assertions {common} {path} --top {top} {params}
prep -top {top}

[gate]
read_slang --ignore-assertions {common} {gate} --top {top} {params}
prep -top {top}

[strategy sby]
use sby
depth 2
engine smtbmc yices
""")
    # eqy starts make and sby below it, so a time-out ends the whole process group
    limit = int(os.environ.get("EQUIV_TIMEOUT", "900"))
    try:
        process = subprocess.Popen(["eqy", "-f", "equiv.eqy"], cwd=work, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, start_new_session=True,
                                   env={**os.environ, "TMPDIR": "/tmp"})
    except OSError as error:
        return f"proof could not run ({error.strerror})"
    try:
        output = process.communicate(timeout=limit)[0]
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return f"proof time-out after {limit} s"
    (work / "eqy.log").write_text(output)
    if process.returncode == 0 and "DONE (PASS" in output:
        return "equivalent"
    return f"not proved (eqy exit {process.returncode}, log in {work / 'eqy.log'})"


def run_one(row, build):
    """Runs the row's tests in their listed order and stops at the first kill.

    A row marked equivalent counts only when its eqy proof passes in this run.
    """
    if row["waiver"].startswith("equivalent"):
        outcome = prove_equivalent(row, build)
        return row, "equivalent, proved in this run" if outcome == "equivalent" else outcome
    work = build / f"mutant_{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv", "sw"):
        shutil.copytree(ROOT / folder, work / folder, ignore=shutil.ignore_patterns("__pycache__"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return row, "line gone"
    if index == "ambiguous":
        return row, "line moved, old text on several lines"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    env = {"BUILD": str(work / "build"), "JOBS": "1", "BUILD_THREADS": "1", "KEEP_BUILDS": "1",
           "TEST_CPU_LIMIT": os.environ.get("MUTANT_TIMEOUT", "600"), "PATH": os.environ["PATH"],
           "HOME": "/tmp", "TMPDIR": "/tmp", "COVERAGE": os.environ.get("COVERAGE", ""),
           "CCACHE_DIR": os.environ.get("CCACHE_DIR", "/tmp/pdsp-ccache")}
    outcomes = []
    for test in row["test"].split(","):
        subprocess.run(["bash", "dv/run_tests.sh"], cwd=work, env={**env, "TESTS": test},
                       capture_output=True, text=True)
        status = work / "build" / "tests" / test / "result"
        text = status.read_text() if status.exists() else "FAIL (no result)"
        outcomes.append(text)
        if text.startswith("FAIL") and "(exit" in text:
            return row, f"killed by {test}"
    for word in ("build", "time-out", "no result"):
        if any(word in text for text in outcomes):
            return row, "build error" if word == "build" else word
    return row, "survived"


def run(units, jobs, ids):
    table = read_table()
    waivers = [r["id"] for r in table if r["waiver"].startswith("waived")]
    if len(waivers) > 2:
        sys.exit(f"rows {', '.join(waivers)} are waived, at most two may be")
    rows = [r for r in table if r["unit"] in units and (not ids or r["id"] in ids)]
    if not rows:
        sys.exit("no mutants selected")
    build = ROOT / "build" / "mutants"
    failed = 0
    killed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, outcome in pool.map(lambda r: run_one(r, build), rows):
            waived = outcome == "survived" and row["waiver"].startswith("waived")
            print(f"mutant {row['id']:>3} {row['unit']:<8} {outcome}"
                  + (" (waived)" if waived else ""), flush=True)
            if outcome.startswith(("killed", "equivalent")):
                killed += 1
            elif not waived:
                failed += 1
    print(f"{killed} killed or proved equivalent, {failed} neither of {len(rows)}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run", "equiv"])
    parser.add_argument("--units", default=" ".join(SHARES))
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--ids", default="")
    args = parser.parse_args()
    units = args.units.split()
    if args.command == "draw":
        draw(units, args.seed)
        return 0
    if args.command == "equiv":
        rows = [r for r in read_table() if r["waiver"].startswith("equivalent")
                and (not args.ids or r["id"] in args.ids.split())]
        failed = 0
        for row in rows:
            outcome = prove_equivalent(row, ROOT / "build" / "mutants")
            print(f"mutant {row['id']:>3} {row['unit']:<8} {outcome}")
            failed += outcome != "equivalent"
        return 1 if failed or not rows else 0
    return run(units, args.jobs, args.ids.split())


if __name__ == "__main__":
    sys.exit(main())
