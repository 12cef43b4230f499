#!/usr/bin/env python3
# =============================================================================
# synth.py : gatesyn runs of every synthesis unit and their summary
# =============================================================================
"""Run tools/synth.tcl once per line of the unit list and check its reports.

Every line of every report must be understood; a missing report, a missing
section or a line that no rule reads fails the run of that unit. So does a
run whose estimate misses the clock or whose period is not that of the SDC.
"""

import argparse
import fnmatch
import os
import re
import resource
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
NUM = r"-?[0-9]+(?:\.[0-9]+)?"

# -----------------------------------------------------------------------------
# Report rules
# -----------------------------------------------------------------------------
STAMP = re.compile(r"# generated-by: gatesyn .*")

RESULTS = {
    "cells": re.compile(r"cells ([0-9]+)"),
    "registers": re.compile(r"registers ([0-9]+)"),
    "area": re.compile(rf"area ({NUM})"),
    "worst": re.compile(rf"worst slack ({NUM}|none)"),
    "tns": re.compile(rf"total negative slack ({NUM}|none)"),
    "note": re.compile(r"slacks are by ideal clocks and wires by fan-out alone, .*"),
    "cpu": re.compile(rf"cpu ({NUM}) s"),
    "memory": re.compile(r"peak memory ([0-9]+) MB"),
}

PATH_RULES = [
    ("endpoint", re.compile(rf"Endpoint (\S+), slack ({NUM})")),
    ("startpoint", re.compile(r"Startpoint (\S+), (rising|falling) edge of (\S+)")),
    ("startport", re.compile(r"Startpoint (\S+)(, input port.*)?")),
    ("header", re.compile(r"\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net")),
    ("row", re.compile(rf"\s+{NUM}\s+{NUM} [v^]\s+[0-9]+\s+{NUM}\s+{NUM}\s+\S+ -> \S+ \(\S+\) \S+")),
    ("port_row", re.compile(rf"\s+{NUM}\s+{NUM} [v^]\s+[0-9]+\s+{NUM}\s+{NUM}\s+\S+ .*")),
    ("arrival", re.compile(rf"\s+({NUM})\s+arrival at (\S+)( \(\S+\))?")),
    ("required", re.compile(rf"\s+({NUM})\s+required")),
    ("port_delay", re.compile(rf"\s+{NUM}\s+{NUM}\s+(input|output) delay( and latency)?")),
    ("slack", re.compile(rf"\s+({NUM})\s+slack \((MET|VIOLATED|met|violated)\)")),
    ("blank", re.compile(r"\s*")),
]

ESTIMATE_RULES = [
    ("module", re.compile(rf"Module (\S+): period ({NUM}), of which the aim leaves ({NUM}) unused")),
    ("figures", re.compile(r"Figures \(ps, fF\): .*")),
    ("times", re.compile(r"Times count from the edge at the registers\. .*")),
    ("unnamed", re.compile(r"Cells have no names here: .*")),
    ("path", re.compile(rf"Path from (\S+) to (\S+): starts at ({NUM}), arrives at ({NUM}), "
                        rf"is needed at ({NUM}), slack ({NUM})")),
    ("header", re.compile(r"\s+arrival\s+load\s+slew\s+pins\s+cell")),
    ("cell", re.compile(rf"\s+{NUM}\s+{NUM}\s+{NUM}\s+[0-9]+\s+\S+ \(.*\)")),
    ("operators", re.compile(r"Operators that were built whole, .*")),
    ("operator", re.compile(rf"\s+{NUM}\s+{NUM}\s+{NUM}\s+[0-9]+ bits, .*")),
    ("blank", re.compile(r"\s*")),
]

CELL_RULES = [
    ("module", re.compile(r"=== (\S+) ===")),
    ("ports", re.compile(r"\s+[0-9]+\s+- ports")),
    ("port_bits", re.compile(r"\s+[0-9]+\s+- port bits")),
    ("cells", re.compile(rf"\s+([0-9]+)\s+({NUM})\s+cells")),
    ("cell", re.compile(rf"\s+([0-9]+)\s+({NUM})\s+(\S+)")),
    ("chip", re.compile(rf"\s+Chip area for module '\S+': ({NUM})")),
    ("sequential", re.compile(rf"\s+of which used for sequential elements: ({NUM}) \(({NUM})%\)")),
    ("blank", re.compile(r"\s*")),
]

VERDICT = re.compile(rf"Note: \[FLOW-040\] ([0-9]+) cells, ([0-9]+) of them registers, area ({NUM}); "
                     rf"the clock of ({NUM}) ps is (met with|missed by) ({NUM}) ps")
LATEST = re.compile(r"Note: \[FLOW-046\] the latest path runs from (\S+) to (\S+);")
MEMORY_LIMIT = re.compile(r"ERROR: .*memor.*")


class ReportError(Exception):
    pass


def lines_of(path):
    if not path.exists():
        raise ReportError(f"missing report {path.name}")
    lines = path.read_text().splitlines()
    if lines and STAMP.fullmatch(lines[0]):
        lines = lines[1:]
    return lines


def classify(path, rules):
    """Name every line of a report by the first rule that reads it."""
    found = []
    for number, line in enumerate(lines_of(path), 2):
        for kind, rule in rules:
            match = rule.fullmatch(line)
            if match:
                found.append((kind, match))
                break
        else:
            raise ReportError(f"{path.name}:{number}: unparsed line: {line[:120]}")
    return found


def parse_results(folder):
    values = {}
    for number, line in enumerate(lines_of(folder / "results.rpt"), 2):
        for key, rule in RESULTS.items():
            match = rule.fullmatch(line)
            if match:
                values[key] = match.group(1) if match.groups() else line
                break
        else:
            raise ReportError(f"results.rpt:{number}: unparsed line: {line[:120]}")
    # the note on ideal clocks is printed only where a path misses
    missing = [key for key in RESULTS if key not in values and key != "note"]
    if missing:
        raise ReportError(f"results.rpt lacks {', '.join(missing)}")
    return values


def parse_single(folder, name, rule):
    lines = lines_of(folder / name)
    if len(lines) != 1 or not rule.fullmatch(lines[0]):
        raise ReportError(f"{name}: expected one line, found {lines[:3]}")
    return rule.fullmatch(lines[0]).group(1)


def parse_macros(folder):
    lines = lines_of(folder / "macros.rpt")
    head = re.fullmatch(r"macros ([0-9]+)", lines[0]) if lines else None
    if not head:
        raise ReportError("macros.rpt lacks its count")
    kinds = {}
    for number, line in enumerate(lines[1:], 2):
        match = re.fullmatch(r"(\S+) (fake(?:ram|regfile)\S+)", line)
        if not match:
            raise ReportError(f"macros.rpt:{number}: unparsed line: {line[:120]}")
        kinds[match.group(2)] = kinds.get(match.group(2), 0) + 1
    if sum(kinds.values()) != int(head.group(1)):
        raise ReportError("macros.rpt count differs from its lines")
    return kinds


def parse_boxes(folder, boxes):
    counts = {}
    for number, line in enumerate(lines_of(folder / "boxes.rpt"), 1):
        match = re.fullmatch(r"(\S+) ([0-9]+)", line)
        if not match:
            raise ReportError(f"boxes.rpt:{number}: unparsed line: {line[:120]}")
        counts[match.group(1)] = int(match.group(2))
    wanted = [] if boxes == "-" else boxes.split(",")
    if sorted(counts) != sorted(wanted):
        raise ReportError(f"boxes.rpt names {sorted(counts)}, expected {sorted(wanted)}")
    return counts


def parse_memories(folder):
    """Arrays that synthesis built from registers, each at or under the limit."""
    rows = []
    for number, line in enumerate(lines_of(folder / "memories.rpt"), 2):
        match = re.fullmatch(r"(\S+)\s+(\S+)\s+([0-9]+)\s*x\s*([0-9]+)\b.*", line)
        if not match:
            raise ReportError(f"memories.rpt:{number}: unparsed line: {line[:120]}")
        rows.append((match.group(2), int(match.group(3)) * int(match.group(4))))
    return rows


def parse_paths(folder):
    endpoints = []
    for kind, match in classify(folder / "paths.rpt", PATH_RULES):
        if kind == "endpoint":
            endpoints.append((match.group(1), float(match.group(2))))
    return endpoints


def parse_estimate(folder):
    modules = []
    paths = []
    module = None
    for kind, match in classify(folder / "estimate.rpt", ESTIMATE_RULES):
        if kind == "module":
            module = match.group(1)
            modules.append(module)
        elif kind == "path":
            if module is None:
                raise ReportError("estimate.rpt: a path before any module")
            paths.append((float(match.group(6)), module, match.group(1), match.group(2)))
    if not modules:
        raise ReportError("estimate.rpt names no module")
    return sorted(paths)


def parse_cells(folder):
    total = None
    kinds = {}
    for kind, match in classify(folder / "cells.rpt", CELL_RULES):
        if kind == "cells" and total is None:
            total = int(match.group(1))
        elif kind == "cell":
            kinds[match.group(3)] = kinds.get(match.group(3), 0) + int(match.group(1))
    if total is None:
        raise ReportError("cells.rpt has no cell count")
    return kinds


def parse_log(log):
    text = log.read_text() if log.exists() else ""
    verdicts = [VERDICT.match(line) for line in text.splitlines() if "[FLOW-040]" in line]
    if not verdicts:
        raise ReportError("the log has no result note")
    if any(match is None for match in verdicts):
        raise ReportError("unparsed result note: " +
                          next(line for line in text.splitlines() if "[FLOW-040]" in line)[:200])
    verdict = verdicts[-1]
    met = verdict.group(5) == "met with"
    spare = float(verdict.group(6)) * (1 if met else -1)
    return {"estimate_slack": spare, "estimate_met": met, "period": float(verdict.group(4))}


def clock_period(sdc):
    """Period of the create_clock line on i_clk, with a variable read from its set line."""
    if not sdc.exists():
        sys.exit(f"missing SDC {sdc}")
    text = sdc.read_text()
    clocks = re.findall(r"^\s*create_clock\b(.*\[get_ports \{?i_clk\}?\].*)$", text, re.M)
    if len(clocks) != 1:
        sys.exit(f"{sdc}: expected one create_clock on i_clk, found {len(clocks)}")
    period = re.search(rf"-period\s+(\$\w+|{NUM})\b", clocks[0])
    if not period:
        sys.exit(f"{sdc}: the clock of i_clk has no period that can be read")
    value = period.group(1)
    if value.startswith("$"):
        values = re.findall(rf"^\s*set\s+{re.escape(value[1:])}\s+({NUM})\s*$", text, re.M)
        if len(values) != 1:
            sys.exit(f"{sdc}: {value} is not set once to a number")
        value = values[0]
    return float(value)


def timing_misses(row, period):
    """A run fails where the estimate misses the clock or times another period."""
    misses = []
    if not row["estimate_met"] or row["estimate_slack"] < 0:
        misses.append(f"estimate slack {row['estimate_slack']:.0f} ps")
    if row["period"] != period:
        misses.append(f"period {row['period']:.0f} ps against {period:.0f} ps in the SDC")
    return misses


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def read_units(path):
    units = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != 5:
            sys.exit(f"{path}:{number}: expected name, top, parameters, black boxes, group")
        units.append(dict(zip(["name", "top", "params", "boxes", "group"], fields)))
    return units


def run_unit(unit, args):
    folder = args.out / unit["name"]
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "synth.log"
    if not args.collect:
        for stale in folder.glob("*.rpt"):
            stale.unlink()
    cmd = ["gatesyn", str(ROOT / "tools" / "synth.tcl"), unit["top"], unit["params"],
           str(folder), str(args.sdc), str(args.filelist), str(args.threads), unit["boxes"]]
    cmd += args.libs
    start = time.time()
    if args.collect:
        row = {"name": unit["name"], "top": unit["top"], "params": unit["params"],
               "group": unit["group"], "wall": 0.0, "rss_mb": 0}
        if not log.exists() or "[BASE-009]" not in log.read_text():
            row["error"] = "not run to its end"
            return row
        return read_reports(row, unit, folder, log, args)
    with open(log, "w") as out:
        cap = args.memory_gb << 30
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                preexec_fn=lambda: resource.setrlimit(resource.RLIMIT_AS, (cap, cap)))
        timer = threading.Timer(args.timeout, proc.kill)
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
    wall = time.time() - start
    row = {"name": unit["name"], "top": unit["top"], "params": unit["params"], "group": unit["group"],
           "wall": wall, "rss_mb": usage.ru_maxrss // 1024}
    code = os.waitstatus_to_exitcode(status)
    if wall >= args.timeout:
        row["error"] = f"timed out after {args.timeout} s"
        return row
    if code != 0:
        tail = [line for line in log.read_text().splitlines() if line.startswith("ERROR")][:3]
        row["error"] = f"synthesis exit {code} (address space cap {args.memory_gb} GB): " + " | ".join(tail)
        return row
    return read_reports(row, unit, folder, log, args)


def read_reports(row, unit, folder, log, args):
    try:
        results = parse_results(folder)
        row.update(results)
        row["area_total"] = parse_single(folder, "area.rpt", re.compile(rf"area ({NUM})"))
        row["worst_unrepaired"] = parse_single(folder, "slack.rpt", re.compile(rf"worst slack ({NUM}|none)"))
        row["macros"] = parse_macros(folder)
        row["boxes"] = parse_boxes(folder, unit["boxes"])
        row["memories"] = parse_memories(folder)
        row["endpoints"] = parse_paths(folder)
        row["estimate_paths"] = parse_estimate(folder)
        row["cell_kinds"] = parse_cells(folder)
        row.update(parse_log(log))
        row["misses"] = timing_misses(row, args.period)
    except ReportError as error:
        row["error"] = str(error)
    big = [name for name, bits in row.get("memories", []) if bits > 4096]
    if big:
        row["error"] = f"arrays over 4,096 bits left in registers: {', '.join(big)}"
    return row


def roll_up(rows):
    """Instances of each run in the whole design, and the sums per unit."""
    by_top = {}
    for row in rows:
        by_top.setdefault(row["top"], []).append(row)
    boxed = {box for row in rows for box in row.get("boxes", {})}
    mult = {}

    def instances(row):
        if row["name"] in mult:
            return mult[row["name"]]
        if row["top"] not in boxed:
            mult[row["name"]] = 1
            return 1
        # Variants of one module in different units count the instances of
        # their own unit. Variants within one unit share them evenly.
        variants = by_top[row["top"]]
        if len({variant["group"] for variant in variants}) > 1:
            variants = [variant for variant in variants if variant["group"] == row["group"]]
            parents = [parent for parent in rows if parent["group"] == row["group"]]
        else:
            parents = rows
        total = 0
        for parent in parents:
            count = parent.get("boxes", {}).get(row["top"], 0)
            if count:
                total += count * instances(parent)
        share = total / len(variants)
        mult[row["name"]] = share
        return share

    units = {}
    for row in rows:
        unit = units.setdefault(row["group"], {"cells": 0, "area": 0.0, "macros": {}, "est": None,
                                                "unrep": None, "runs": 0, "failed": [], "missed": [],
                                                "shared": False})
        unit["runs"] += 1
        if row.get("misses"):
            unit["missed"].append(row["name"])
        if "error" in row or any("error" in r for r in rows if r["top"] in row.get("boxes", {})):
            if "error" in row:
                unit["failed"].append(row["name"])
            if "error" in row:
                continue
        count = instances(row)
        if sum(1 for other in by_top[row["top"]] if other["group"] == row["group"]) > 1:
            unit["shared"] = True
        own = int(row["cells"]) - sum(row["boxes"].values())
        unit["cells"] += count * own
        unit["area"] += count * float(row["area"])
        for kind, number in row["macros"].items():
            unit["macros"][kind] = unit["macros"].get(kind, 0) + count * number
        for key, value in (("est", row["estimate_slack"]), ("unrep", float(row["worst_unrepaired"]))):
            unit[key] = value if unit[key] is None else min(unit[key], value)
    return mult, units


def write_summary(rows, path):
    out = []
    mult, units = roll_up(rows)
    out.append(f"{'unit':<10} {'cells':>12} {'area um2':>12} {'macros':>7} {'est ps':>8} {'unrep ps':>9} {'runs':>5}  note")
    for name, unit in units.items():
        macros = int(sum(unit["macros"].values()))
        note = "incomplete, failed: " + ", ".join(unit["failed"]) if unit["failed"] else ""
        if unit["missed"]:
            note = (note + "; " if note else "") + "clock missed: " + ", ".join(unit["missed"])
        if unit["shared"]:
            note = (note + "; " if note else "") + "variant runs share their instances"
        est = f"{unit['est']:8.0f}" if unit["est"] is not None else f"{'-':>8}"
        unrep = f"{unit['unrep']:9.0f}" if unit["unrep"] is not None else f"{'-':>9}"
        out.append(f"{name:<10} {int(unit['cells']):>12} {unit['area']:>12.1f} {macros:>7} {est} {unrep} "
                   f"{unit['runs']:>5}  {note}")
    out.append("")
    out.append(f"{'run':<22} {'top':<22} {'count':>6} {'cells':>10} {'regs':>9} {'area um2':>11} "
               f"{'macros':>6} {'est ps':>8} {'unrep ps':>9} {'cpu s':>7} {'peak MB':>8}")
    for row in rows:
        if "error" in row:
            out.append(f"{row['name']:<22} {row['top']:<22} FAILED: {row['error']}")
            continue
        macros = sum(row["macros"].values())
        out.append(f"{row['name']:<22} {row['top']:<22} {mult.get(row['name'], 1):>6.0f} {int(row['cells']):>10} "
                   f"{int(row['registers']):>9} {float(row['area']):>11.1f} {macros:>6} "
                   f"{row['estimate_slack']:>8.0f} {float(row['worst_unrepaired']):>9.0f} "
                   f"{float(row['cpu']):>7.0f} {int(row['memory']):>8}"
                   + (f"  FAILED: {', '.join(row['misses'])}" if row["misses"] else ""))
    out.append("")
    out.append("est ps: slack by the layout estimate; unrep ps: worst slack of the mapped netlist with")
    out.append("ideal clocks and unbuffered wires, before any repair; cpu s and peak MB: the run's own")
    out.append("figures of processor time and memory. A run fails where its estimate slack is")
    out.append("negative or its period is not that of the SDC.")
    for row in rows:
        if "error" in row:
            continue
        out.append("")
        out.append(f"== {row['name']} ({row['top']} {row['params']})")
        if row["macros"]:
            out.append("macros: " + ", ".join(f"{count} x {kind}" for kind, count in sorted(row["macros"].items())))
        for slack, module, start, end in row["estimate_paths"][:4]:
            out.append(f"  est {slack:9.1f}  {module}: {start} -> {end}")
        for end, slack in row["endpoints"][:3]:
            out.append(f"  unrep {slack:9.1f}  -> {end}")
    path.write_text("\n".join(out) + "\n")
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", type=Path)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--sdc", type=Path, required=True)
    parser.add_argument("--filelist", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--only", default="*", help="comma-separated name patterns of the runs")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--collect", action="store_true", help="read the reports of earlier runs only")
    # A run past this address space fails, so that one unit cannot starve a shared machine
    parser.add_argument("--memory-gb", type=int, default=10)
    parser.add_argument("libs", nargs="+")
    args = parser.parse_args()
    args.out = args.out.resolve()
    args.sdc = args.sdc.resolve()
    args.filelist = args.filelist.resolve()
    missing = [lib for lib in args.libs if not Path(lib).exists()]
    if missing:
        sys.exit("missing library: " + " ".join(missing))
    args.period = clock_period(args.sdc)

    patterns = args.only.split(",")
    units = [u for u in read_units(args.units)
             if any(fnmatch.fnmatch(u["name"], pattern) for pattern in patterns)]
    if not units:
        sys.exit("no unit selected")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(lambda unit: run_unit(unit, args), units))
    name = "summary.txt" if args.only == "*" else "summary_part.txt"
    print("\n".join(write_summary(rows, args.out / name)))
    errors = [row["name"] for row in rows if "error" in row]
    missed = [row["name"] for row in rows if row.get("misses") and "error" not in row]
    failed = len(errors) + len(missed)
    print(f"{len(rows) - failed} passed, {failed} failed ({len(errors)} with errors, "
          f"{len(missed)} off the SDC's clock of {args.period:.0f} ps)")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
