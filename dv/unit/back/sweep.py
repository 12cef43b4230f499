#!/usr/bin/env python3
# =============================================================================
# sweep.py : frame-sync slip case over many seeds
# =============================================================================

import argparse
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPAIR = re.compile(r"^repair output (\d) slip at (\d+): (on time|early|late), span (\d+)$")
PILOT_N = re.compile(r"^N (\d+) K (\d+)")


def run(case, p, seed):
    command = [sys.executable, str(HERE / "run.py"), "fs", "--case", case, "--p", str(p),
               "--seed", str(seed)]
    proc = subprocess.run(command, capture_output=True, text=True)
    output = proc.stdout + proc.stderr
    repairs = []
    pilot_n = None
    for line in output.splitlines():
        match = REPAIR.match(line.strip())
        if match:
            repairs.append((match.group(3), int(match.group(4))))
        match = PILOT_N.match(line.strip())
        if match:
            pilot_n = int(match.group(1))
    return seed, proc.returncode, pilot_n, repairs, output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="slipnf9")
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--first", type=int, default=101)
    parser.add_argument("--seeds", type=int, default=30)
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()

    seeds = range(args.first, args.first + args.seeds)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = sorted(pool.map(lambda s: run(args.case, args.p, s), seeds))

    counts = {"on time": 0, "early": 0, "late": 0}
    longest = 0
    over = 0
    failed = []
    for seed, code, pilot_n, repairs, output in results:
        spans = " ".join(f"{timing} {span}" for timing, span in repairs)
        print(f"seed {seed:5d}  exit {code}  N {pilot_n}  {spans}")
        # Every run must report both slips, or the sweep cannot count them
        if code != 0 or pilot_n is None or len(repairs) != 2:
            failed.append(seed)
            tail = "\n".join(output.splitlines()[-6:])
            print(f"  run failed or incomplete:\n{tail}")
        for timing, span in repairs:
            counts[timing] += 1
            longest = max(longest, span / pilot_n if pilot_n else float("inf"))
            over += int(pilot_n is None or span > pilot_n)

    slips = sum(counts.values())
    print(f"{args.case} at P = {args.p}, seeds {args.first} to {args.first + args.seeds - 1}: "
          f"{slips} slips, {counts['on time']} on time, {counts['early']} early, "
          f"{counts['late']} late, longest span {longest:.2f} pilot intervals, "
          f"{over} over one interval, {len(failed)} runs failed {failed}")
    ok = not failed and over == 0 and slips == 2 * args.seeds
    print("SWEEP PASSED" if ok else "SWEEP FAILED")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
