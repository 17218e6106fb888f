#!/usr/bin/env python3
import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[1]
BEGIN = ".. results table begin"
END = ".. results table end"
WORDS = {"PASS": "pass", "FAIL": "fail", "KNOWN": "known failure"}


def commit():
    """Short hash of HEAD, with a + when the sources differed from it."""
    head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout.strip()
    clean = subprocess.run(["git", "diff", "--quiet", "HEAD", "--", "rtl", "dv", "sw", "Makefile"],
                           cwd=ROOT).returncode == 0
    return head if clean else head + "+"


def outcome(text):
    word = WORDS.get(text.split()[0], "fail")
    if "(build" in text:
        return word + ", build"
    if "time-out" in text:
        return word + ", time-out"
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results", type=pathlib.Path)
    parser.add_argument("plan", type=pathlib.Path)
    parser.add_argument("--commit", help="commit the results ran on, HEAD of this tree by default")
    args = parser.parse_args()
    results, plan = args.results, args.plan
    names = [line.split()[0] for line in (ROOT / "dv" / "tests.list").read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    text = plan.read_text()
    start, end = text.index(BEGIN), text.index(END)

    # last result per test, the new run over the table
    rows = {}
    for line in text[start:end].splitlines():
        match = re.match(r"^(\w+)\s{2,}(.+?)\s{2,}(\w+\+?)\s*$", line)
        if match and match.group(1) in names:
            rows[match.group(1)] = (match.group(2), match.group(3))
    here = args.commit or commit()
    selected = results / "selected"
    ran = [line.split()[0] for line in selected.read_text().splitlines()] if selected.exists() else []
    # a test that was selected but left no result failed to run
    for name in filter(lambda n: n in names, ran):
        result = results / name / "result"
        recorded = result.read_text().strip() if result.exists() else ""
        rows[name] = (outcome(recorded) if recorded else "fail, no result", here)

    width = max(len(n) for n in names + ["test"])
    column = max(len(r[0]) for r in rows.values()) if rows else 6
    rule = f"{'=' * width}  {'=' * column}  {'=' * 8}"
    table = [rule, f"{'test':<{width}}  {'result':<{column}}  commit", rule]
    table += [f"{n:<{width}}  {rows[n][0]:<{column}}  {rows[n][1]}" for n in names if n in rows]
    table.append(rule)
    if not rows:
        table = ["No regression has been recorded."]
    plan.write_text(text[:start] + BEGIN + "\n\n" + "\n".join(table) + "\n\n" + text[end:])
    return 0


if __name__ == "__main__":
    sys.exit(main())
