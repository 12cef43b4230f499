#!/usr/bin/env python3
# =============================================================================
# run.py : apply each joined mutant to a copy and run its test
# =============================================================================
"""A mutant is killed only when its test fails on a copy that builds.

A line that moved is found by its text when exactly one line matches it. A
build failure or a line that no longer matches is reported and fails the
run, because the table must then be corrected. A survivor fails the run
unless its row carries a waiver note.
"""

import argparse
import concurrent.futures
import csv
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
WORK = ROOT / "build" / "mutants"
COPY = ["rtl", "dv", "tools", "mk", "Makefile"]


def test_command(copy, name):
    for listing in copy.glob("dv/**/tests.txt"):
        for line in listing.read_text().splitlines():
            fields = line.split(None, 2)
            if len(fields) == 3 and fields[0] == name:
                return fields[2]
    return None


def locate(lines, index, old):
    """The drawn line, at its number or, after edits above it, its one exact match."""
    if index < len(lines) and lines[index].strip() == old:
        return index
    matches = [k for k, line in enumerate(lines) if line.strip() == old]
    return matches[0] if len(matches) == 1 else None


def run(row):
    copy = WORK / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for item in COPY:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, copy / item)

    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return row["id"], "LINE-GONE"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    build = subprocess.run(["slang", "--quiet", "-F", "rtl/gsv.f", "--top", "gsv_top",
                            "-G", "P=16"], cwd=copy, capture_output=True, text=True)
    if build.returncode != 0:
        return row["id"], "NO-BUILD"

    command = test_command(copy, row["test"])
    if command is None:
        return row["id"], "NO-TEST"
    try:
        proc = subprocess.run(command, shell=True, cwd=copy, capture_output=True,
                              text=True, timeout=1800)
        code = proc.returncode
        (copy / "test.log").write_text(proc.stdout + proc.stderr)
    except subprocess.TimeoutExpired:
        return row["id"], "TIME-OUT"
    return row["id"], "KILLED" if code != 0 else "SURVIVED"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--all", action="store_true", help="also rows not joined to CI, not dropped ones")
    parser.add_argument("-j", "--jobs", type=int, default=4)
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = [r for r in csv.DictReader(handle, delimiter="\t")
                if r["joined"] == "yes" or (args.all and r["joined"] != "dropped")]
    if not rows:
        print("no mutant joined")
        return 1
    notes = {r["id"]: r["note"] for r in rows}
    bad = 0
    # A row proved equivalent is not run; its proof stays in dv/mutants/equiv
    for row in rows:
        if row["note"].startswith("equivalent"):
            print(f"{row['id']}  EQUIVALENT  {row['note']}", flush=True)
    rows = [r for r in rows if not r["note"].startswith("equivalent")]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for ident, result in pool.map(run, rows):
            waived = result == "SURVIVED" and notes[ident].startswith("waived")
            bad += result != "KILLED" and not waived
            print(f"{ident}  {result}{'  (waived)' if waived else ''}", flush=True)
    print(f"{len(rows) - bad} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
