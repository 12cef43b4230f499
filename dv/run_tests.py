#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run every listed test and report the totals
# =============================================================================
"""Each dv/**/tests.txt line is: NAME GATE|KNOWN COMMAND...

A KNOWN test is a listed known issue: it runs and is reported, but its
failure does not fail the run. A KNOWN test that passes is reported too.
"""

import argparse
import fnmatch
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def collect(extra=()):
    tests = []
    for listing in sorted(ROOT.glob("dv/**/tests.txt")) + [Path(p).resolve() for p in extra]:
        for number, line in enumerate(listing.read_text().splitlines(), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3 or fields[1] not in ("GATE", "KNOWN"):
                sys.exit(f"{listing}:{number}: cannot parse '{line}'")
            tests.append((fields[0], fields[1], fields[2]))
    names = [t[0] for t in tests]
    twice = sorted({n for n in names if names.count(n) > 1})
    if twice:
        sys.exit(f"listed twice: {' '.join(twice)}")
    return tests


# -----------------------------------------------------------------------------
# Cost classes
# -----------------------------------------------------------------------------
# Each class gives a start priority, the cores and the memory in GB that one
# run takes. The priority is about the run time in seconds on a loaded
# 8-core machine, but the P = 128 top-level tests rank below the P = 16 ones
# because each grows to 6 GB and would otherwise wait beside the P = 128
# lint with cores idle. The figures are fixed here from measured runs, so no
# timing is carried from one run to the next. The coverage job reached
# 9.4 GB with four tests at once, and its four cores match its share of the
# queue's processor time (about 5,600 of 11,400 s). The first matching
# pattern wins.
CLASSES = [
    # pattern on the command                   seconds  cores   GB  time-out
    (r"make -s coverage",                         1500,     4, 9.5,     5400),
    (r"registers .*--verilator",                   700,     2, 3.5,     None),
    (r"lint-verilator-128",                        560,     1, 7.5,     3600),
    (r"make -s mutants",                           300,     4, 2.5,     None),
    (r"verilator --lint-only .*tb\.f",             280,     1, 2.0,     None),
    (r"run_top\.py case .*-p 128",                 145,     1, 6.0,     None),
    # 234,000 cycles, and the model over 3.7 million symbols after them
    (r"top_commit_ramp_2000_link",                300,     1, 4.5,     None),
    (r"run_top\.py case .*--verilator",            600,     2, 3.5,     None),
    (r"lint-verilator-",                           130,     1, 2.0,     None),
    (r"run_top\.py case",                          150,     1, 1.8,     None),
    (r"run_top\.py .*--verilator",                  60,     2, 2.0,     None),
    (r"elab-128|lint-slang-128",                    50,     1, 1.8,     None),
    (r"(-p|--p) 128|P=128|\.py 128\b",              40,     1, 1.0,     None),
    (r"check_model\.py edges",                     180,     1, 1.5,     None),
    (r"dv/formal|_proof|check_model\.py",           30,     1, 1.0,     None),
    (r"",                                           10,     1, 0.5,     None),
]
CLASSES = [(re.compile(p), s, c, g, t) for p, s, c, g, t in CLASSES]


def cost(test):
    for pattern, seconds, cores, gigabytes, _ in CLASSES:
        if pattern.search(test[2]):
            return seconds, cores, gigabytes
    raise AssertionError("the last class matches every command")


def time_limit(test, default):
    """The P = 128 Verilator lint had no time-out as a make target, and takes
    25 minutes on a loaded machine, and the coverage job runs every unit test
    again, so their classes set longer ones."""
    for pattern, _, _, _, limit in CLASSES:
        if pattern.search(test[2]):
            return limit or default
    return default


def meminfo_gb():
    info = {}
    for line in Path("/proc/meminfo").read_text().splitlines():
        key, value = line.split(":", 1)
        info[key] = int(value.split()[0]) / 1048576
    return info


def memory_budget_gb():
    """Memory the running tests may plan with together: most of the machine."""
    return max(4.0, 0.9 * meminfo_gb()["MemTotal"])


def memory_free_gb():
    info = meminfo_gb()
    return info.get("MemAvailable", info["MemFree"])


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# One thread per test for the numeric libraries, because the runner already
# fills every core with tests.
THREAD_LIMITS = {name: "1" for name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS",
                                        "NUMEXPR_NUM_THREADS")}


class Run:
    def __init__(self, test, log, cores=1):
        self.test = test
        self.log = log
        self.start = time.time()
        self.handle = log.open("w")
        env = {**os.environ, **THREAD_LIMITS, "GSV_CORES": str(cores)}
        self.proc = subprocess.Popen(test[2], shell=True, cwd=ROOT, stdout=self.handle,
                                     stderr=subprocess.STDOUT, env=env, start_new_session=True)
        self.cpu = 0.0

    def poll(self, block=False):
        """Exit code once ended, else None. The processor time of the test and
        every process it waited for is taken from the same reaping."""
        pid, status, usage = os.wait4(self.proc.pid, 0 if block else os.WNOHANG)
        if pid == 0:
            return None
        self.cpu = usage.ru_utime + usage.ru_stime
        self.proc.returncode = os.waitstatus_to_exitcode(status)
        return self.proc.returncode

    def kill(self):
        try:
            os.killpg(self.proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        if self.proc.returncode is None:
            self.poll(block=True)


def schedule(tests, jobs, memory_gb, timeout, report):
    """Start the longest tests first within the cores and memory; report each as it ends.

    A test that waits for cores or for memory lets smaller ones pass it for
    at most BACKFILL_WAIT seconds, then the queue stops behind it until it
    starts, so that a job of several cores (mutants) neither holds every core
    idle behind it nor waits for the end of the queue. A test also waits while the
    machine has less memory free than it needs, which matters where other
    work shares the machine. A test larger than the whole budget runs alone.
    """
    pending = sorted(tests, key=lambda t: cost(t)[0], reverse=True)
    running = []
    try:
        fill(pending, running, jobs, memory_gb, timeout, report)
    finally:
        for run in running:
            run.kill()


BACKFILL_WAIT = 300


def fill(pending, running, jobs, memory_gb, timeout, report):
    waiting = {}
    while pending or running:
        used_cores = sum(min(cost(r.test)[1], jobs) for r in running)
        used_memory = sum(cost(r.test)[2] for r in running)
        free_memory = memory_free_gb()
        for test in list(pending):
            _, cores, gigabytes = cost(test)
            cores = min(cores, jobs)
            if running and used_cores + cores > jobs:
                if time.time() - waiting.setdefault(test[0], time.time()) > BACKFILL_WAIT:
                    break
                continue
            if running and (used_memory + gigabytes > memory_gb or free_memory < gigabytes):
                if time.time() - waiting.setdefault(test[0], time.time()) > BACKFILL_WAIT:
                    break
                continue
            running.append(Run(test, ROOT / "build" / "logs" / f"{test[0]}.log", cores))
            pending.remove(test)
            used_cores += cores
            used_memory += gigabytes
            free_memory -= gigabytes

        time.sleep(0.2)
        for run in list(running):
            code = run.poll()
            limit = time_limit(run.test, timeout)
            if code is None and time.time() - run.start > limit:
                run.kill()
                code = -1
                run.handle.write(f"\nwall-clock time-out after {limit} s\n")
            if code is None:
                continue
            run.handle.close()
            running.remove(run)
            report(run.test, code == 0, run.start, time.time(), run.log, run.cpu)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pattern", nargs="?", default="*")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--memory-gb", type=float, default=None,
                        help="memory the running tests may plan with together (default 90 %% of the machine)")
    parser.add_argument("--list", action="append", default=[], help="a further list in the tests.txt form")
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    (ROOT / "build" / "logs").mkdir(parents=True, exist_ok=True)
    tests = [t for t in collect(args.list) if fnmatch.fnmatch(t[0], args.pattern)]
    if not tests:
        sys.exit("no test matched")
    jobs = max(1, args.jobs)
    memory_gb = args.memory_gb or memory_budget_gb()
    print(f"{len(tests)} tests on {jobs} cores within {memory_gb:.1f} GB", flush=True)

    counts = {"PASS": 0, "FAIL": 0, "KNOWN-PASS": 0, "KNOWN-FAIL": 0}
    spans = []
    began = time.time()

    def report(test, ok, start, end, log, cpu):
        name, kind, _ = test
        if kind == "GATE":
            status = "PASS" if ok else "FAIL"
        else:
            status = "KNOWN-PASS" if ok else "KNOWN-FAIL"
        counts[status] += 1
        spans.append((name, start - began, end - began, cpu))
        print(f"{status:10s} {name:40s} {end - start:7.1f} s {cpu:7.1f} cpu-s  {log.relative_to(ROOT)}", flush=True)

    try:
        schedule(tests, jobs, memory_gb, args.timeout, report)
    except KeyboardInterrupt:
        sys.exit("interrupted")

    # Summary of the run's own timing
    wall = time.time() - began
    busy = sum(end - start for _, start, end, _ in spans)
    cpu = sum(span[3] for span in spans)
    print(f"wall {wall:.0f} s, {busy:.0f} test-seconds, {busy / max(wall, 1e-9):.1f} tests running on average, "
          f"{cpu:.0f} processor-seconds, {cpu / max(wall, 1e-9):.1f} cores busy on average")
    for name, start, end, used in sorted(spans, key=lambda s: s[2] - s[1], reverse=True)[:5]:
        print(f"  longest: {name} {end - start:.0f} s, from {start:.0f} s to {end:.0f} s, {used:.0f} processor-seconds")
    for name, _, _, used in sorted(spans, key=lambda s: s[3], reverse=True)[:5]:
        print(f"  most processor time: {name} {used:.0f} s")
    print(f"known issues: {counts['KNOWN-FAIL']} failing, {counts['KNOWN-PASS']} passing")
    print(f"{counts['PASS']} passed, {counts['FAIL']} failed")
    sys.exit(1 if counts["FAIL"] else 0)


if __name__ == "__main__":
    main()
