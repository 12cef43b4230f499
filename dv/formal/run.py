#!/usr/bin/env python3
# =============================================================================
# run.py : run one proof and pass only if every task is proved
# =============================================================================

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
BUILD = ROOT / "build" / "signoff" / "formal"

CONCURRENT = re.compile(r"\b(assert|assume|cover)\s+property\b")
LABEL = re.compile(r"(\w+)\s*:\s*$")


# -----------------------------------------------------------------------------
# Concurrent assertions out of the RTL
# -----------------------------------------------------------------------------
# The proof front end rejects concurrent SVA, so each RTL file is read from a
# copy with those statements blanked. Newlines are kept so that line numbers in
# the proof log still match the source.
def strip_concurrent(text):
    out = []
    pos = 0
    for match in CONCURRENT.finditer(text):
        if match.start() < pos:
            continue
        start = match.start()
        label = LABEL.search(text[pos:start])
        if label:
            start = pos + label.start()
        depth = 0
        end = match.end()
        while end < len(text):
            char = text[end]
            if char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
            elif char == ";" and depth == 0:
                break
            end += 1
        out.append(text[pos:start])
        out.append(re.sub(r"[^\n]", " ", text[start:end + 1]))
        pos = end + 1
    out.append(text[pos:])
    return "".join(out)


def prepare(name, tasks):
    source = HERE / name / f"{name}.sby"
    work = BUILD / "_".join([name] + tasks)
    if work.exists():
        shutil.rmtree(work)
    (work / "src").mkdir(parents=True)

    lines = []
    in_files = False
    for line in source.read_text().splitlines():
        if line.startswith("["):
            in_files = line.strip() == "[files]"
            lines.append(line)
            continue
        if in_files and line.strip():
            path = (source.parent / line.strip()).resolve()
            target = work / "src" / path.name
            if path.is_relative_to(ROOT / "rtl"):
                target.write_text(strip_concurrent(path.read_text()))
            else:
                shutil.copy(path, target)
            lines.append(str(target))
            continue
        lines.append(line)
    script = work / f"{name}.sby"
    script.write_text("\n".join(lines) + "\n")
    return work, script, listed_tasks(lines)


def listed_tasks(lines):
    tasks = []
    in_tasks = False
    for line in lines:
        if line.startswith("["):
            in_tasks = line.strip() == "[tasks]"
        elif in_tasks and line.strip():
            tasks.append(line.split()[0])
    return tasks


# -----------------------------------------------------------------------------
# Run and judge
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name")
    parser.add_argument("tasks", nargs="*")
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    work, script, known = prepare(args.name, args.tasks)
    unknown = [task for task in args.tasks if task not in known]
    if unknown:
        sys.exit(f"no task {' '.join(unknown)} in {args.name}.sby")
    cmd = ["sby", "-f", "--prefix", str(work / "run"), str(script)] + args.tasks
    try:
        proc = subprocess.run(cmd, cwd=work, capture_output=True, text=True,
                              timeout=args.timeout)
        text, code = proc.stdout + proc.stderr, proc.returncode
    except subprocess.TimeoutExpired:
        text, code = f"time-out after {args.timeout} s", -1
    (work / "sby.log").write_text(text)

    done = [line for line in text.splitlines() if " DONE " in line]
    for line in text.splitlines():
        if " DONE " in line or "summary" in line or "Assert failed" in line:
            print(line)
    expected = len(args.tasks or known) or 1
    passed = (code == 0 and len(done) >= expected
              and all("DONE (PASS" in line for line in done))
    if passed:
        print(f"TEST PASSED: {len(done)} proof tasks of {args.name}")
    else:
        print(f"proof {args.name} not passed, see {work / 'sby.log'}")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
