# =============================================================================
# sim.py : run one simulation with the project simulator
# =============================================================================

import os
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"


def build_dir(name):
    path = ROOT / "build" / name
    path.mkdir(parents=True, exist_ok=True)
    return path


def simulate(filelists, top, seed=1, plusargs=(), params=None, randinit=None,
             cwd=None, log=None, timeout=1800):
    """Compile and run; return (ok, output). ok needs exit 0 and the pass mark."""
    sim = os.environ.get("GSV_SIM")
    if not sim:
        return False, "GSV_SIM is not set; run through make"
    cmd = shlex.split(sim)
    for filelist in filelists:
        cmd += ["-F", str(filelist)]
    cmd += ["--top", top, "--seed", str(seed)]
    for name, value in (params or {}).items():
        cmd.append(f"-G{name}={value}")
    if randinit:
        template = os.environ.get("GSV_SIM_RANDINIT", "")
        if not template:
            return False, "GSV_SIM_RANDINIT is not set"
        cmd += shlex.split(template.format(seed=seed, module=randinit))
    cmd += [f"+{arg}" for arg in plusargs]
    try:
        proc = subprocess.run(cmd, cwd=cwd or ROOT, capture_output=True,
                              text=True, timeout=timeout)
        output = proc.stdout + proc.stderr
        code = proc.returncode
    except subprocess.TimeoutExpired as exc:
        output = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        output += f"\nwall-clock time-out after {timeout} s"
        code = -1
    if log:
        Path(log).write_text(" ".join(cmd) + "\n" + output)
    ok = code == 0 and any(line.startswith(PASS_MARK) for line in output.splitlines())
    return ok, output


def main_exit(ok, output):
    sys.stdout.write(output[-4000:])
    sys.exit(0 if ok else 1)
