#!/usr/bin/env python3
# =============================================================================
# run.py : equivalence proof of one surviving mutant
# =============================================================================

import argparse
import os
import csv
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
TABLE = HERE.parent / "mutants.tsv"
BUILD = ROOT / "build" / "signoff" / "equiv"

sys.path.insert(0, str(ROOT / "dv" / "formal"))
from run import strip_concurrent  # noqa: E402

# RTL each proof reads, relative to rtl/
SOURCES = {
    "M25": ["common/fakeregfile_128x64.sv", "common/fakeregfile_64x64.sv",
            "common/fakeregfile_32x46.sv", "common/gsv_ram_1r1w.sv"],
    "M14": ["common/gsv_pkg.sv", "common/gsv_cordic_pkg.sv", "common/gsv_cordic.sv",
            "tr/gsv_tr_pkg.sv", "tr/gsv_tr_freq.sv", "tr/gsv_tr_jump.sv", "tr/gsv_tr_lock.sv",
            "tr/gsv_tr_loop.sv"],
    "M08": ["common/gsv_slot_window.sv", "carrier/gsv_cpe_align.sv"],
}


# -----------------------------------------------------------------------------
# Original and mutated copies
# -----------------------------------------------------------------------------
def mutant_row(ident):
    with TABLE.open(newline="") as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if row["id"] == ident:
                return row
    sys.exit(f"no row {ident} in the mutant table")


def mutate(text, row):
    lines = text.split("\n")
    index = int(row["line"]) - 1
    if lines[index].count(row["old"]) != 1:
        sys.exit(f"line {row['line']} of {row['file']} no longer holds the old text")
    lines[index] = lines[index].replace(row["old"], row["new"])
    return "\n".join(lines)


def prepare(ident, work):
    row = mutant_row(ident)
    gold = work / "gold"
    gate = work / "gate"
    gold.mkdir(parents=True)
    gate.mkdir()
    target = Path(row["file"]).relative_to("rtl").as_posix()
    if target not in SOURCES[ident]:
        sys.exit(f"{row['file']} is not read by the {ident} proof")

    for name in SOURCES[ident]:
        text = (ROOT / "rtl" / name).read_text()
        (gold / Path(name).name).write_text(strip_concurrent(text))
        if name != target:
            shutil.copy(gold / Path(name).name, gate / Path(name).name)
            continue
        mutated = mutate(text, row)
        if ident != "M25":
            # both copies sit in one miter, so the mutant module is renamed
            module = Path(name).stem
            mutated = mutated.replace(f"module {module}", f"module {module}_mutant", 1)
        (gate / Path(name).name).write_text(strip_concurrent(mutated))
    return gold, gate


# -----------------------------------------------------------------------------
# Tool runs
# -----------------------------------------------------------------------------
def run(cmd, cwd, log, timeout):
    try:
        proc = subprocess.run(cmd, cwd=cwd, capture_output=True, text=True, timeout=timeout)
        text, code = proc.stdout + proc.stderr, proc.returncode
    except subprocess.TimeoutExpired:
        text, code = f"time-out after {timeout} s", -1
    log.write_text(text)
    return text, code


def prove_set(ident, work, gold, gate, depth, width, timeout):
    template = (HERE / ident / f"{ident}.ys").read_text()
    name = f"d{depth}_w{width}"
    script = work / f"{name}.ys"
    script.write_text(template.format(gold=gold, gate=gate, depth=depth, width=width))
    text, code = run(["yosys", "-q", "-l", str(work / f"{name}.log"), str(script)],
                     work, work / f"{name}.out", timeout)
    log = (work / f"{name}.log").read_text() if (work / f"{name}.log").exists() else ""
    return code == 0 and "Equivalence successfully proven!" in log


def run_equiv(ident, work, gold, gate, timeout):
    sets = []
    for line in (HERE / ident / "params.txt").read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            sets.append((int(fields[0]), int(fields[1])))
    if not sets:
        return False

    with ThreadPoolExecutor(max_workers=min(8, os.cpu_count() or 1)) as pool:
        jobs = {pool.submit(prove_set, ident, work, gold, gate, depth, width, timeout): (depth, width)
                for depth, width in sets}
        results = {jobs[job]: job.result() for job in jobs}
    for (depth, width), ok in results.items():
        print(f"{ident} DEPTH={depth} WIDTH={width}: {'PASS' if ok else 'FAIL'}")
    return all(results.values())


def run_sby(ident, work, gold, gate, timeout):
    source = HERE / ident / f"{ident}.sby"
    text = source.read_text().replace("{gold}", str(gold)).replace("{gate}", str(gate))
    lines = []
    in_files = False
    for line in text.splitlines():
        if line.startswith("["):
            in_files = line.strip() == "[files]"
        elif in_files and line.strip():
            line = str(HERE / ident / line.strip())
        lines.append(line)
    script = work / f"{ident}.sby"
    script.write_text("\n".join(lines) + "\n")

    cmd = ["sby", "-f", "--prefix", str(work / "run"), str(script), "prove"]
    text, code = run(cmd, work, work / "sby.log", timeout)
    for line in text.splitlines():
        if " DONE " in line or "summary" in line or "failed" in line.lower():
            print(line)
    done = [line for line in text.splitlines() if " DONE " in line]
    return code == 0 and len(done) == 1 and "DONE (PASS" in done[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ident", choices=sorted(SOURCES))
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    work = BUILD / args.ident
    if work.exists():
        shutil.rmtree(work)
    gold, gate = prepare(args.ident, work)

    if (HERE / args.ident / f"{args.ident}.ys").exists():
        passed = run_equiv(args.ident, work, gold, gate, args.timeout)
    else:
        passed = run_sby(args.ident, work, gold, gate, args.timeout)

    if passed:
        print(f"TEST PASSED: {args.ident} proved equivalent")
    else:
        print(f"{args.ident} not proved, see {work}")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
