#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run every listed test and report the totals
# =============================================================================
"""Each dv/**/tests.txt line is: NAME GATE|KNOWN COMMAND...

A KNOWN test is a listed known issue: it runs and is reported, but its
failure does not fail the run. A KNOWN test that passes is reported too.
"""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def collect():
    tests = []
    for listing in sorted(ROOT.glob("dv/**/tests.txt")):
        for number, line in enumerate(listing.read_text().splitlines(), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3 or fields[1] not in ("GATE", "KNOWN"):
                sys.exit(f"{listing}:{number}: cannot parse '{line}'")
            tests.append((fields[0], fields[1], fields[2]))
    return tests


# Start order, longest first, so that a long test does not start last and
# hold the run open on one core. The classes are fixed so that no timing is
# carried from one run to the next.
TOP = re.compile(r"run_top\.py|--verilator|verilator ")
SHIPPED = re.compile(r"(-p 128|P=128|\.py 128\b)")
PROOF = re.compile(r"dv/formal|_proof")


def weight(test):
    command = test[2]
    return 2 * bool(TOP.search(command)) + 2 * bool(SHIPPED.search(command)) + bool(PROOF.search(command))


def run(test, timeout):
    name, kind, command = test
    log = ROOT / "build" / "logs" / f"{name}.log"
    start = time.time()
    try:
        proc = subprocess.run(command, shell=True, cwd=ROOT, capture_output=True,
                              text=True, timeout=timeout)
        output, code = proc.stdout + proc.stderr, proc.returncode
    except subprocess.TimeoutExpired:
        output, code = f"wall-clock time-out after {timeout} s", -1
    log.write_text(output)
    return name, kind, code == 0, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pattern", nargs="?", default="*")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    (ROOT / "build" / "logs").mkdir(parents=True, exist_ok=True)
    tests = [t for t in collect() if fnmatch.fnmatch(t[0], args.pattern)]
    if not tests:
        sys.exit("no test matched")
    tests.sort(key=weight, reverse=True)

    passed = failed = known_failed = known_passed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for name, kind, ok, seconds, log in pool.map(lambda t: run(t, args.timeout), tests):
            if kind == "GATE":
                passed += ok
                failed += not ok
                status = "PASS" if ok else "FAIL"
            else:
                known_passed += ok
                known_failed += not ok
                status = "KNOWN-PASS" if ok else "KNOWN-FAIL"
            print(f"{status:10s} {name:40s} {seconds:7.1f} s  {log.relative_to(ROOT)}", flush=True)

    print(f"known issues: {known_failed} failing, {known_passed} passing")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
