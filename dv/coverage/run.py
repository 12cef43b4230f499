#!/usr/bin/env python3
# =============================================================================
# run.py : line and branch coverage of the unit tests in Verilator
# =============================================================================

import argparse
import concurrent.futures
import fnmatch
import os
import re
import resource
import shutil
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import sim  # noqa: E402
TARGET = 90.0

# Proof lines run no simulation, and P = 128 builds are left to the simulator
# because one Verilator model of them takes longer to compile than the run.
SKIPS = [
    (re.compile(r"dv/formal|run_tr\.py formal"), "proof, no simulation"),
    (re.compile(r"(--p 128|-p 128|P=128|run\.py 128\b)"), "P = 128 build, coverage is taken at P = 16"),
    (re.compile(r"--lint-only"), "lint, no simulation"),
    (re.compile(r"--verilator"), "Verilator build of its own, without coverage"),
    (re.compile(r"run_top\.py (selftest|selfcheck)"), "testbench self-test, no RTL"),
]

# The top-level testbench takes about eight minutes to build in Verilator, so
# only these cases run it. They add the register map and a full acquisition
# to what the unit tests reach.
TOP_CASES = ["top_registers", "top_clean"]

# Tests run in a copy of the tree, so that their build folders do not clash
# with those of the same tests run in the simulator beside this job.
COPY = ["rtl", "dv", "tools", "mk", "Makefile"]

# One numeric thread per test, as in the regression runner
THREAD_LIMITS = {name: "1" for name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS",
                                        "NUMEXPR_NUM_THREADS")}

# Top-level runs start from zeroed state. From a random state, assertions of
# the testbench and the units fire at the first clock edge, before the
# synchronous resets have acted, and the run stops without coverage data.
TOP_START = {"GSV_COVERAGE_START": "zero"}


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
def collect(pattern):
    tests = []
    for listing in sorted(ROOT.glob("dv/unit/**/tests.txt")) + [ROOT / "dv" / "tb" / "tests.txt"]:
        for line in listing.read_text().splitlines():
            fields = line.split(None, 2)
            if len(fields) < 3 or line.lstrip().startswith("#") or fields[1] != "GATE":
                continue
            if fnmatch.fnmatch(fields[0], pattern):
                tests.append((fields[0], fields[2]))
    return tests


def interleave(tests):
    """Order tests so that runs sharing one model are spread apart.

    The first top-level test goes first, because its build is by far the
    longest. The others share its model, so they follow the first round of
    unit tests instead of waiting for that build with a job slot held.
    """
    top = [test for test in tests if "run_top.py" in test[1]]
    groups = defaultdict(list)
    for name, command in tests:
        if "run_top.py" not in command:
            groups[" ".join(command.split()[:3])].append((name, command))
    ordered = top[:1]
    rounds = 0
    while any(groups.values()):
        for key in list(groups):
            if groups[key]:
                ordered.append(groups[key].pop(0))
        rounds += 1
        if rounds == 1:
            ordered += top[1:]
    return ordered + (top[1:] if not rounds else [])


def copy_tree(tree):
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for item in COPY:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, tree / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, tree / item)


def run_test(test, folder, timeout, cores):
    name, command = test
    env = dict(os.environ, GSV_COVERAGE=str(folder), GSV_COVERAGE_TEST=name, GSV_CORES=str(cores),
               **THREAD_LIMITS)
    if "run_top.py" in command:
        env.update(TOP_START)
    log = folder / "logs" / f"{name}.log"
    start = time.time()
    # The processor time of the test and of every process it waited for
    # comes with its reaping, so the test is reaped here and not by Popen.
    with log.open("w") as handle:
        proc = subprocess.Popen(command, shell=True, cwd=folder / "tree", env=env, stdout=handle,
                                stderr=subprocess.STDOUT)
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if time.time() - start > timeout:
                sim.kill_tree(proc.pid)
                pid, status, usage = os.wait4(proc.pid, 0)
                handle.write(f"\nwall-clock time-out after {timeout} s\n")
                code = -1
                break
            time.sleep(0.5)
        proc.returncode = code
    output = log.read_text(errors="replace")
    # Only a passing test counts towards coverage
    if code != 0:
        for data in (folder / "data").glob(f"{name}_{'?' * 12}.dat"):
            data.rename(data.with_suffix(".failed"))
    if code == 0:
        status = "pass"
    elif "verilator build failed" in output:
        status = "no build"
    else:
        status = "fail"
    seconds = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime
    build, run = sheet(folder, name)
    note = build_error(output) if status == "no build" else ""
    line = (f"{status:9s} {name:32s} {seconds:7.1f} s {cpu:7.1f} cpu-s  "
            f"build {build[1]:6.1f} cpu-s  run {run[1]:6.1f} cpu-s  {note}")
    (folder / "status" / name).write_text(line + "\n")
    return line


def sheet(folder, name):
    """Wall and processor seconds of the builds and of the runs of one test."""
    totals = {"build": [0.0, 0.0], "run": [0.0, 0.0]}
    path = folder / "times" / f"{name}.txt"
    for row in (path.read_text().splitlines() if path.exists() else []):
        step, _, wall, cpu = row.split()
        totals[step][0] += float(wall)
        totals[step][1] += float(cpu)
    return totals["build"], totals["run"]


def build_error(output):
    for line in output.splitlines():
        if line.startswith("%Error"):
            return line.strip()[:160]
    return "see log"


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def parse_point(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields


def span_lines(span, default):
    lines = set()
    for part in (span or str(default)).split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(merged, tree):
    lines = defaultdict(int)
    branches = defaultdict(int)
    users = defaultdict(int)
    blocks = defaultdict(int)
    for row in merged.read_text(errors="replace").splitlines():
        if not row.startswith("C '"):
            continue
        text, _, count = row[3:].rpartition("' ")
        point = parse_point(text)
        path = Path(os.path.normpath(point.get("f", "")))
        kind = point.get("t", "")
        # Cover points of the test plan are bound in from dv/coverage
        if not (path.is_relative_to(tree / "rtl")
                or (kind == "user" and path.is_relative_to(tree / "dv" / "coverage"))):
            continue
        rel = str(path.relative_to(tree))
        hits = int(count)
        if kind == "line":
            blocks[(rel, int(point.get("l", 0)), point.get("o", ""))] += hits
            for number in span_lines(point.get("S"), point.get("l")):
                key = (rel, number)
                lines[key] = max(lines[key], hits)
        elif kind == "branch":
            key = (rel, int(point.get("l", 0)), point.get("n", ""), point.get("o", ""))
            branches[key] += hits
        else:
            key = (rel, int(point.get("l", 0)), point.get("o", ""))
            users[key] += hits
    inferred = infer_return_arms(branches, blocks)
    return lines, branches, users, inferred


# Verilator counts no hit for an if arm whose only statement is a return, as
# in the saturation functions. Such an arm is given the executions of its if
# statement less those of its else arm. The first if of a function runs as
# often as the function body, and each later one as often as the else arm of
# the if above it.
IF_RETURN = re.compile(r"^\s*if\s*\(.*\)\s*return\b")
FUNCTION = re.compile(r"^\s*function\b")


def infer_return_arms(branches, blocks):
    sources = {}
    inferred = 0
    else_arm = {(rel, line): hits for (rel, line, _, kind), hits in branches.items() if kind == "else"}
    for key in sorted(branches):
        rel, line, _, kind = key
        if kind != "if" or branches[key] or (rel, line) not in else_arm:
            continue
        if rel not in sources:
            sources[rel] = (ROOT / rel).read_text(errors="replace").splitlines()
        text = sources[rel]
        if line < 2 or line > len(text) or not IF_RETURN.match(text[line - 1]):
            continue
        above = text[line - 2]
        if IF_RETURN.match(above) and (rel, line - 1) in else_arm:
            runs = else_arm[(rel, line - 1)]
        elif FUNCTION.match(above):
            runs = blocks.get((rel, line - 1, "block"), 0)
        else:
            continue
        if runs > else_arm[(rel, line)]:
            branches[key] = runs - else_arm[(rel, line)]
            inferred += 1
    return inferred


def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or len(fields[2].split()) < 3:
            sys.exit(f"{path.name}:{number}: an exclusion needs a file, lines and a reason")
        glob, span, reason = fields
        numbers = None if span == "*" else span_lines(span, 0)
        rules.append((glob, numbers, reason))
    return rules


def cover_points(path):
    return re.findall(r"^\s*(c_\w+)\s*:", path.read_text(), flags=re.M)


def excluded(rules, rel, number):
    for glob, numbers, _ in rules:
        if fnmatch.fnmatch(rel, glob) and (numbers is None or number in numbers):
            return True
    return False


# Units of the datasheet, by RTL folder, with the back end split by file
BACK_END = [("gsv_fs", "fs"), ("gsv_mon", "mon"), ("gsv_", "demap_out")]


def unit_of(rel):
    folder, name = rel.split("/")[1], rel.split("/")[-1]
    if folder == "back":
        return next(unit for prefix, unit in BACK_END if name.startswith(prefix))
    return folder


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def split(folder):
    """Builds and runs of the job, with their wall and processor seconds."""
    builds = {}
    runs = [0, 0.0, 0.0]
    for path in sorted((folder / "times").glob("*.txt")):
        for row in path.read_text().splitlines():
            step, model, wall, cpu = row.split()
            if step == "build":
                builds[model] = (float(wall), float(cpu))
            else:
                runs[0] += 1
                runs[1] += float(wall)
                runs[2] += float(cpu)
    rows = [f"  {model:40s} {wall:7.1f} s {cpu:7.1f} cpu-s" for model, (wall, cpu) in sorted(builds.items())]
    (folder / "builds.txt").write_text("\n".join(rows) + "\n")
    return [f"models built: {len(builds)}, {sum(b[0] for b in builds.values()):.0f} s of build time, "
            f"{sum(b[1] for b in builds.values()):.0f} processor-seconds",
            f"simulation runs: {runs[0]}, {runs[1]:.0f} s, {runs[2]:.0f} processor-seconds"]


# -----------------------------------------------------------------------------
# Memory of the job
# -----------------------------------------------------------------------------
class MemoryWatch(threading.Thread):
    """Samples the resident memory of this process and all its descendants."""

    def __init__(self, period=2.0):
        super().__init__(daemon=True)
        self.period = period
        self.peak_gb = 0.0
        self.done = threading.Event()

    def total_gb(self):
        parents = {}
        resident = {}
        page = os.sysconf("SC_PAGE_SIZE")
        for entry in Path("/proc").iterdir():
            if not entry.name.isdigit():
                continue
            try:
                stat = (entry / "stat").read_text()
                pages = int((entry / "statm").read_text().split()[1])
            except (OSError, ValueError, IndexError):
                continue
            fields = stat[stat.rindex(")") + 2:].split()
            parents[int(entry.name)] = int(fields[1])
            resident[int(entry.name)] = pages * page
        mine = {os.getpid()}
        grown = True
        while grown:
            grown = False
            for pid, parent in parents.items():
                if parent in mine and pid not in mine:
                    mine.add(pid)
                    grown = True
        return sum(resident.get(pid, 0) for pid in mine) / 2**30

    def run(self):
        while not self.done.wait(self.period):
            self.peak_gb = max(self.peak_gb, self.total_gb())


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pattern", nargs="?", default="*")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--out", default=str(ROOT / "build" / "signoff" / "coverage"))
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--report-only", action="store_true")
    parser.add_argument("--keep", action="store_true", help="add to the data of earlier runs")
    parser.add_argument("--skip", action="append", default=[], help="test names to leave out")
    args = parser.parse_args()

    folder = Path(args.out).resolve()
    tree = folder / "tree"
    (folder / "logs").mkdir(parents=True, exist_ok=True)
    (folder / "status").mkdir(parents=True, exist_ok=True)
    report = []
    began = time.time()
    watch = MemoryWatch()
    watch.start()

    # Runs
    tests = collect(args.pattern)
    runnable = []
    for name, command in tests:
        reason = next((why for rule, why in SKIPS if rule.search(command)), None)
        if not reason and "run_top.py" in command and name not in TOP_CASES:
            reason = "top-level case outside the coverage set"
        if any(fnmatch.fnmatch(name, glob) for glob in args.skip):
            reason = "left out of this run"
        if reason:
            report.append(f"skip      {name:32s} {reason}")
        elif args.keep and (folder / "status" / name).exists():
            report.append((folder / "status" / name).read_text().rstrip())
        else:
            runnable.append((name, command))
    runnable = interleave(runnable)
    if not args.report_only:
        stale = []
        if not args.keep:
            # Models are keyed by file names, not contents, so none is kept
            shutil.rmtree(folder / "models", ignore_errors=True)
            stale += list((folder / "data").glob("*.dat")) + list((folder / "data").glob("*.failed"))
            stale += list((folder / "status").iterdir())
        stale += [folder / "times" / f"{name}.txt" for name, _ in runnable]
        for path in stale:
            path.unlink(missing_ok=True)
        # A run that adds to earlier data keeps their tree, as it keeps their models
        if not (args.keep and tree.exists()):
            copy_tree(tree)
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            for line in pool.map(lambda t: run_test(t, folder, args.timeout, args.jobs), runnable):
                print(line, flush=True)
                report.append(line)

    # Merge
    data = sorted((folder / "data").glob("*.dat"))
    if not data:
        sys.exit("no coverage data was written")
    merged = folder / "merged.dat"
    merge = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data],
                           capture_output=True, text=True)
    if merge.returncode != 0:
        sys.exit("verilator_coverage could not merge:\n" + merge.stderr)

    lines, branches, users, inferred = read_points(merged, tree)
    rules = read_exclusions(HERE / "exclusions.txt")

    # Totals per unit and per file
    totals = defaultdict(lambda: [0, 0, 0, 0])
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    missed = defaultdict(list)
    missed_arms = defaultdict(set)
    for (rel, number), hits in lines.items():
        if excluded(rules, rel, number):
            continue
        for table, key in ((totals, unit_of(rel)), (per_file, rel)):
            table[key][1] += 1
            table[key][0] += hits > 0
        if hits == 0:
            missed[rel].append(number)
    for (rel, number, _, _), hits in branches.items():
        if excluded(rules, rel, number):
            continue
        for table, key in ((totals, unit_of(rel)), (per_file, rel)):
            table[key][3] += 1
            table[key][2] += hits > 0
        if hits == 0:
            missed_arms[rel].add(number)

    measured = {key[0] for key in lines} | {key[0] for key in branches}
    unreached = sorted(str(p.relative_to(ROOT)) for p in ROOT.glob("rtl/**/*.sv")
                       if str(p.relative_to(ROOT)) not in measured
                       and not excluded(rules, str(p.relative_to(ROOT)), 0))

    table_start = len(report) + 1
    report.append("")
    report.append(f"{'Unit':10s} {'Lines':>14s} {'Line %':>7s} {'Branches':>14s} {'Branch %':>8s}  Target")
    below = False
    for unit in sorted(totals):
        line_hit, line_total, branch_hit, branch_total = totals[unit]
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        # A file that no passing test reached has no points, so its unit is
        # only partly measured and cannot meet the target.
        absent = [rel for rel in unreached if unit_of(rel) == unit]
        met = line_pct >= TARGET and branch_pct >= TARGET and not absent
        below |= not met
        verdict = "met" if met else "missed"
        if absent:
            verdict += f", {len(absent)} files not reached"
        report.append(f"{unit:10s} {line_hit:6d}/{line_total:<7d} {line_pct:7.1f} "
                      f"{branch_hit:6d}/{branch_total:<7d} {branch_pct:8.1f}  {verdict}")
    every_unit = {unit_of(str(p.relative_to(ROOT))) for p in ROOT.glob("rtl/*/*.sv")
                  if not excluded(rules, str(p.relative_to(ROOT)), 0)}
    for unit in sorted(every_unit - set(totals)):
        below = True
        report.append(f"{unit:10s} not measured, no passing test reached it in Verilator")
    all_total = [sum(v[i] for v in totals.values()) for i in range(4)]
    report.append(f"{'all':10s} {all_total[0]:6d}/{all_total[1]:<7d} "
                  f"{percent(all_total[0], all_total[1]):7.1f} "
                  f"{all_total[2]:6d}/{all_total[3]:<7d} {percent(all_total[2], all_total[3]):8.1f}")
    # Every cover point of the test plan must be hit, so one with no data fails
    planned = cover_points(HERE / "gsv_cover.sv")
    seen = defaultdict(int)
    for (_, _, name), hits in users.items():
        seen[name] += hits
    user_hit = sum(1 for name in planned if seen[name] > 0)
    report.append(f"cover points hit: {user_hit} of {len(planned)}")
    report.append(f"return arms counted from their if and else: {inferred}")
    not_hit = [name for name in planned if seen[name] == 0]
    if not_hit:
        below = True
        report.append("cover points not hit: " + ", ".join(not_hit))
    if unreached:
        below = True
        report.append("RTL files no passing test reached: " + ", ".join(unreached))
    # A test that fails or does not build in Verilator fails the job, even
    # where the rest of the data meets the target.
    failed = [line.split()[2] if line.startswith("no build") else line.split()[1]
              for line in report if line.startswith(("fail", "no build"))]
    if failed:
        below = True
        report.append("tests failed or not built in Verilator: " + ", ".join(failed))
    report += split(folder)
    watch.done.set()
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    report.append(f"wall {time.time() - began:.0f} s, processor {usage.ru_utime + usage.ru_stime:.0f} s, "
                  f"peak memory of the job {watch.peak_gb:.1f} GB")

    detail = [f"{rel:48s} line {percent(v[0], v[1]):5.1f} ({v[0]}/{v[1]})  "
              f"branch {percent(v[2], v[3]):5.1f} ({v[2]}/{v[3]})  "
              f"missed lines {','.join(map(str, sorted(missed[rel])[:40]))}  "
              f"missed branches {','.join(map(str, sorted(missed_arms[rel])[:40]))}"
              for rel, v in sorted(per_file.items())]
    (folder / "files.txt").write_text("\n".join(detail) + "\n")
    (folder / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report[table_start:]))
    print(f"per-file figures in {folder / 'files.txt'}")
    sys.exit(1 if below else 0)


if __name__ == "__main__":
    main()
