#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout results of one unit from laypnr reports
# =============================================================================
"""usage: pnr_report.py REPORTS_DIR LOG_DIR NETLIST

Every figure must be found. A missing file, a missing figure or a report
section without a path fails the layout, and so do route DRC violations,
nets without wire and negative setup or hold slack at any corner.
"""

import json
import re
import sys
from pathlib import Path

NUM = r"-?[0-9]+(?:\.[0-9]+)?"
VERDICT = re.compile(rf"Note: \[FLOW-040\] ([0-9]+) cells, ([0-9]+) of them registers, area ({NUM});")
SECTION = re.compile(r"== (setup|hold) (\S+)")
SLACK = re.compile(rf"\s*({NUM})\s+slack \((MET|VIOLATED)\)")
POINT = re.compile(r"(Startpoint|Endpoint): (\S+)")


class LayoutError(Exception):
    pass


def read(path):
    if not path.exists():
        raise LayoutError(f"missing file {path}")
    return path.read_text()


def netlist_figures(log_dir):
    match = VERDICT.search(read(log_dir / "gatesyn.log"))
    if not match:
        raise LayoutError("the synthesis log has no result note")
    return int(match.group(1)), int(match.group(2)), float(match.group(3))


def route_figures(log_dir):
    metrics = json.loads(read(log_dir / "5_2_route.json"))
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise LayoutError(f"5_2_route.json lacks {key}")
    return int(metrics[key])


def corner_figures(reports_dir):
    text = read(reports_dir / "corners.rpt")
    counts = {}
    for name in ("signal nets", "nets without wire"):
        match = re.search(rf"^{name}: ([0-9]+)$", text, re.M)
        if not match:
            raise LayoutError(f"corners.rpt lacks '{name}'")
        counts[name] = int(match.group(1))
    parasitics = re.search(r"^parasitics: (.*)$", text, re.M)
    if not parasitics:
        raise LayoutError("corners.rpt does not say how wires were timed")

    checks = {}
    section = None
    for line in text.splitlines():
        match = SECTION.fullmatch(line)
        if match:
            section = (match.group(1), match.group(2))
            checks[section] = {"slack": None, "points": []}
            continue
        if section is None:
            continue
        point = POINT.match(line)
        if point:
            checks[section]["points"].append(point.group(2))
        slack = SLACK.fullmatch(line)
        if slack:
            checks[section]["slack"] = float(slack.group(1))
    if not checks:
        raise LayoutError("corners.rpt has no timing section")
    for (check, corner), found in checks.items():
        if found["slack"] is None:
            raise LayoutError(f"corners.rpt: no {check} path at corner {corner}")
    return counts, parasitics.group(1), checks


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    reports_dir, log_dir, netlist = (Path(arg) for arg in sys.argv[1:])
    problems = []
    try:
        cells, registers, area = netlist_figures(log_dir)
        drc = route_figures(log_dir)
        counts, parasitics, checks = corner_figures(reports_dir)
    except (LayoutError, json.JSONDecodeError) as error:
        print(f"FAIL: {error}")
        sys.exit(1)

    print(f"netlist {netlist.name}: {cells} cells, {registers} registers, area {area} um2")
    print(f"route DRC violations: {drc}")
    print(f"signal nets: {counts['signal nets']}, without wire: {counts['nets without wire']}")
    print(f"wires timed: {parasitics}")
    for (check, corner), found in sorted(checks.items()):
        points = " -> ".join(found["points"][:2])
        print(f"{check:<5} {corner:<3} {found['slack']:10.1f} ps  {points}")
        if found["slack"] < 0:
            problems.append(f"{check} slack at {corner}")
    if drc:
        problems.append("route DRC violations")
    if counts["nets without wire"]:
        problems.append("nets without wire")
    if problems:
        print("FAIL: " + ", ".join(problems))
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
