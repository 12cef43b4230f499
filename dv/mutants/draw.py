#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and faults into the mutant table
# =============================================================================
"""Draws RTL lines with shuf and picks a one-line fault for each.

Lines are drawn once. A later draw only appends rows (--add N); rows already in
the table are never redrawn or replaced.
"""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
FIELDS = ["id", "unit", "class", "file", "line", "old", "new", "test", "joined", "note"]
SEED = "geyserville-mutants"

UNITS = ["ctrl", "fe", "cdc", "tr", "mimo", "carrier", "back", "common"]

# Fixed operator list, tried in order from a per-row starting point
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " | "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'0", "'1"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r" > ", " >= "),
    (r" >= ", " > "),
]

CONTROL = re.compile(
    r"state|valid|ready|count|pend|flight|fill|lock|enable|_en\b|start|done|busy|"
    r"req|ack|wr|rd|sel|set|hold|flag|irq|timeout|err|sticky|arm|swap|load|phase_r\b")
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|import|package|endpackage|module|endmodule|parameter|localparam|"
    r"input|output|typedef|logic|wire|genvar|assert|assume|cover|property|endproperty|"
    r"function|endfunction|task|endtask|case|endcase|default|begin|end\b|else\s*$)")


def candidates():
    rows = []
    for unit in UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_pkg.sv"):
                continue
            in_assert = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if re.search(r"\b(assert|assume|cover)\b\s+property|^\s*property\b", text):
                    in_assert = True
                if in_assert:
                    if text.rstrip().endswith(";"):
                        in_assert = False
                    continue
                if SKIP.search(text) or "//" in text.split(";")[0][:2]:
                    continue
                if not any(re.search(op, text) for op, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(text) else "datapath"
                rows.append(f"{unit}\t{kind}\t{path.relative_to(ROOT)}\t{number}")
    return rows


def shuffled(lines):
    proc = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {SEED})"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def mutate(text, start):
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def main():
    """Rows that did not build stay in the table as dropped, so no draw takes their line again."""
    parser = argparse.ArgumentParser()
    parser.add_argument("--add", type=int, default=30, help="rows to add")
    args = parser.parse_args()

    table = []
    if TABLE.exists():
        with TABLE.open() as handle:
            table = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in table}

    quota = {"control": args.add // 2, "datapath": args.add - args.add // 2}
    per_unit = -(-args.add // len(UNITS)) + 1
    units_used = {unit: 0 for unit in UNITS}
    next_id = max((int(row["id"][1:]) for row in table), default=0) + 1
    added = 0
    for entry in shuffled(candidates()):
        unit, kind, file, line = entry.split("\t")
        if (file, line) in taken or quota[kind] == 0 or units_used[unit] >= per_unit:
            continue
        old = (ROOT / file).read_text().splitlines()[int(line) - 1]
        new = mutate(old, next_id)
        if new is None or new == old:
            continue
        table.append({"id": f"M{next_id:02d}", "unit": unit, "class": kind, "file": file,
                      "line": line, "old": old.strip(), "new": new.strip(), "test": "",
                      "joined": "no", "note": ""})
        taken.add((file, line))
        quota[kind] -= 1
        units_used[unit] += 1
        next_id += 1
        added += 1
        if added == args.add:
            break

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(table)
    print(f"{added} rows added, {len(table)} in the table")
    return 0 if added == args.add else 1


if __name__ == "__main__":
    sys.exit(main())
