# =============================================================================
# sim.py : run one simulation with the project simulator
# =============================================================================

import fcntl
import hashlib
import os
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"


def build_dir(name):
    path = ROOT / "build" / name
    path.mkdir(parents=True, exist_ok=True)
    return path


def sim_cores():
    """Cores granted by the regression runner, two outside it."""
    return max(1, int(os.environ.get("GSV_CORES", "2")))


def simulate(filelists, top, seed=1, plusargs=(), params=None, randinit=None,
             cwd=None, log=None, timeout=1800, extra=()):
    """Compile and run; return (ok, output). ok needs exit 0 and the pass mark.

    randinit names one module, or a list of modules, that start from a random
    two-state value. extra holds further simulator words.
    """
    if os.environ.get("GSV_COVERAGE"):
        return coverage_run(filelists, top, seed, plusargs, params, randinit, cwd, log, timeout)
    sim = os.environ.get("GSV_SIM")
    if not sim:
        return False, "GSV_SIM is not set; run through make"
    cmd = shlex.split(sim.format(cores=sim_cores()))
    for filelist in filelists:
        cmd += ["-F", str(filelist)]
    cmd += ["--top", top, "--seed", str(seed)]
    for name, value in (params or {}).items():
        cmd.append(f"-G{name}={value}")
    if randinit:
        template = os.environ.get("GSV_SIM_RANDINIT", "")
        if not template:
            return False, "GSV_SIM_RANDINIT is not set"
        modules = [randinit] if isinstance(randinit, str) else list(randinit)
        words = shlex.split(template)
        # the words that name the module, and the option before them, repeat per module
        own = [i for i, word in enumerate(words) if "{module}" in word]
        own += [i - 1 for i in own if i > 0 and words[i - 1].startswith("-")]
        cmd += [word.format(seed=seed) for i, word in enumerate(words) if i not in own]
        for module in modules:
            cmd += [word.format(seed=seed, module=module) for i, word in enumerate(words) if i in own]
    cmd += list(extra)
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


# -----------------------------------------------------------------------------
# Verilator builds
# -----------------------------------------------------------------------------
# Modules are not inlined and the model is compiled at -O0. Inlined, the
# top-level testbench became one class of 300 MB of C++ whose compiler
# processes took over 1 GB each, and -Os compiles about three times slower
# than -O0 for a short run.
VERILATOR_FLAGS = ["--main", "--exe", "--timing", "--assert", "--x-initial", "unique", "--x-assign", "unique",
                   "-Wno-fatal", "-Wno-lint", "-Wno-style", "-fno-inline"]
MAKE_SETTINGS = ["OPT_FAST=-O0"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# The C++ is compiled in files of OUTPUT_GROUPS per build job. Verilator
# would make one per job, and for the top-level testbench that gave
# compiler processes of 100 MB of C++ each, over 2.5 GB and half an hour.
# A model under SINGLE_FILE_BYTES of C++ is compiled as one file instead,
# because loading the 85 MB precompiled header into each of its files cost
# more than its own code (tb_out 44 against 9 processor-seconds, tb_tags with
# 31 MB of C++ 120 against 83, at 1.4 GB).
OUTPUT_GROUPS = 4
SINGLE_FILE_BYTES = 40e6


def measured(cmd, cwd, timeout, kind="wall-clock"):
    """Run cmd; return (code, output, wall, cpu).

    On time-out every process under cmd is killed, because a build left
    running would go on compiling after its test has given up. The processor
    time covers every process that cmd waited for.
    """
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    start = time.time()
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True)
    try:
        out, err = proc.communicate(timeout=timeout)
        output, code = out + err, proc.returncode
    except subprocess.TimeoutExpired:
        kill_tree(proc.pid)
        out, err = proc.communicate()
        output, code = out + err + f"\n{kind} time-out after {timeout:.0f} s", -1
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = after.ru_utime + after.ru_stime - before.ru_utime - before.ru_stime
    return code, output, time.time() - start, cpu


def kill_tree(pid):
    """Kill pid and every process under it.

    The processes stay in the caller's group, so that a runner that kills
    the group of a test still reaches them.
    """
    parents = {}
    for entry in Path("/proc").iterdir():
        if entry.name.isdigit():
            try:
                stat = (entry / "stat").read_text()
            except OSError:
                continue
            parents[int(entry.name)] = int(stat[stat.rindex(")") + 2:].split()[1])
    tree = {pid}
    grown = True
    while grown:
        grown = False
        for child, parent in parents.items():
            if parent in tree and child not in tree:
                tree.add(child)
                grown = True
    for member in tree:
        try:
            os.kill(member, signal.SIGKILL)
        except ProcessLookupError:
            pass


def verilator_build(filelists, top, folder, params=None, extra=(), timeout=3600, jobs=None, runtime=None):
    """Build the model binary folder/vsim; return (ok, output, wall, cpu).

    Verilator and make run one after the other, so that the runtime objects
    of an earlier build in the folder runtime can be put in before make.
    """
    jobs = max(1, min(jobs or sim_cores(), os.cpu_count() or 1))
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator"] + VERILATOR_FLAGS + list(extra)
    cmd += ["--output-groups", str(OUTPUT_GROUPS * jobs)]
    cmd += ["--top-module", top, "-Mdir", str(folder), "-o", "vsim"]
    for filelist in filelists:
        cmd += ["-F", str(filelist)]
    cmd += [f"-G{name}={value}" for name, value in sorted((params or {}).items())]
    start = time.time()
    code, output, _, cpu = measured(cmd, ROOT, timeout, "build")
    log = " ".join(cmd) + "\n" + output
    if code == 0:
        reused = take_runtime(folder, top, runtime) if runtime else []
        make = ["make", "-C", str(folder), "-f", f"V{top}.mk", "-j", str(jobs)] + MAKE_SETTINGS
        if sum(path.stat().st_size for path in folder.glob("*.cpp")) < SINGLE_FILE_BYTES:
            make.append("VM_PARALLEL_BUILDS=0")
        code, output, _, make_cpu = measured(make, ROOT, max(1, timeout - (time.time() - start)), "build")
        cpu += make_cpu
        log += " ".join(make) + "\n" + "".join(f"runtime object {name} reused\n" for name in reused) + output
        if code == 0 and runtime:
            keep_runtime(folder, top, runtime)
    wall = time.time() - start
    (folder / "build.log").write_text(log + f"\nbuild {wall:.1f} s, {cpu:.1f} processor-seconds\n")
    return code == 0 and (folder / "vsim").exists(), log, wall, cpu


# Every model of one job is built with the same options, so the Verilator
# runtime (verilated.cpp and its kin) compiles to the same objects each time.
# They are compiled once and copied into every later model, where make takes
# them as current because they are newer than the makefile.
def runtime_objects(folder, top):
    classes = (folder / f"V{top}_classes.mk").read_text()
    names = re.findall(r"^\s+(verilated\w*) \\$", classes, flags=re.M)
    settings = [line for line in classes.splitlines() if re.match(r"VM_\w+ = \S", line)]
    settings += re.findall(r"^\s+(-D\S+) \\$", (folder / f"V{top}.mk").read_text(), flags=re.M)
    key = hashlib.sha1(" ".join(settings + MAKE_SETTINGS).encode()).hexdigest()[:12]
    return [f"{name}.o" for name in names], key


def take_runtime(folder, top, runtime):
    names, key = runtime_objects(folder, top)
    shelf = Path(runtime) / key
    reused = [name for name in names if (shelf / name).exists()]
    for name in reused:
        shutil.copyfile(shelf / name, folder / name)
    return reused


def keep_runtime(folder, top, runtime):
    names, key = runtime_objects(folder, top)
    shelf = Path(runtime) / key
    shelf.mkdir(parents=True, exist_ok=True)
    for name in names:
        if (folder / name).exists() and not (shelf / name).exists():
            # Written under a private name and renamed, so no build copies half a file
            part = shelf / f"{name}.{os.getpid()}"
            shutil.copyfile(folder / name, part)
            part.rename(shelf / name)


def verilate(filelists, top, folder, seed, plusargs, params, timeout=1800):
    """Build and run in Verilator with assertions and a random start state."""
    ok, output, _, _ = verilator_build(filelists, top, folder, params)
    if not ok:
        return False, "verilator build failed\n" + output[-3000:]
    cmd = [str(Path(folder) / "vsim"), f"+verilator+seed+{max(int(seed), 1)}", "+verilator+rand+reset+2"]
    cmd += [f"+{arg}" for arg in plusargs]
    try:
        run = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        output, code = run.stdout + run.stderr, run.returncode
    except subprocess.TimeoutExpired:
        output, code = f"wall-clock time-out after {timeout} s", -1
    ok = code == 0 and any(line.startswith(PASS_MARK) for line in output.splitlines())
    return ok, output


# -----------------------------------------------------------------------------
# Coverage run in Verilator, selected by GSV_COVERAGE=<folder>
# -----------------------------------------------------------------------------
# One build serves every run with the same sources, top and parameters, so a
# lock keeps two runs from building the same model at once. Two builds may run
# together, so that the long top-level build does not hold up the unit builds.
COVER_POINTS = ROOT / "dv" / "coverage" / "cover.f"
BUILD_SLOTS = 2


def build_slot(models):
    while True:
        for slot in range(BUILD_SLOTS):
            handle = open(models / f"build{slot}.lock", "w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                return handle
            except BlockingIOError:
                handle.close()
        time.sleep(1)


def listed_files(filelist):
    """The words of a file list, with paths made absolute from the list's folder.

    Tests that write the same list into folders of their own thus share one
    model, which the key of the list's own path would not allow.
    """
    words = []
    for word in filelist.read_text().split():
        if word.startswith(("-", "+")):
            words.append(word)
        else:
            words.append(str((filelist.parent / word).resolve()))
    return words


def coverage_run(filelists, top, seed, plusargs, params, randinit, cwd, log, timeout):
    folder = Path(os.environ["GSV_COVERAGE"]).resolve()
    sources = [str(Path(f).resolve()) for f in list(filelists) + [COVER_POINTS]]
    settings = [f"-G{name}={value}" for name, value in sorted((params or {}).items())]
    flags = VERILATOR_FLAGS + COVERAGE_FLAGS
    listed = [entry for source in sources for entry in listed_files(Path(source))]
    key = hashlib.sha1(" ".join(listed + [top] + settings + flags).encode()).hexdigest()[:12]
    model = folder / "models" / f"{top}_{key}"
    model.mkdir(parents=True, exist_ok=True)
    binary = model / "vsim"
    test = os.environ.get("GSV_COVERAGE_TEST", top)

    output = ""
    failed = model / "failed"
    with open(model / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if failed.exists():
            return False, "verilator build failed\n" + failed.read_text()[-3000:]
        if not binary.exists():
            # At most BUILD_SLOTS builds at a time, whatever the number of runs, to bound memory
            with build_slot(folder / "models"):
                ok, output, wall, cpu = verilator_build(sources, top, model, params, COVERAGE_FLAGS, timeout,
                                                        runtime=folder / "models" / "runtime")
            record(folder, test, "build", model.name, wall, cpu)
            if not ok:
                failed.write_text(output)
                if log:
                    Path(log).write_text(output)
                return False, "verilator build failed\n" + output[-3000:]

    run_key = hashlib.sha1(" ".join([key, str(seed)] + list(plusargs) + [str(randinit)])
                           .encode()).hexdigest()[:12]
    data = folder / "data" / f"{test}_{run_key}.dat"
    data.parent.mkdir(parents=True, exist_ok=True)
    cmd = [str(binary), f"+verilator+seed+{max(int(seed), 1)}",
           f"+verilator+coverage+file+{data}"]
    if randinit and os.environ.get("GSV_COVERAGE_START") != "zero":
        cmd.append("+verilator+rand+reset+2")
    cmd += [f"+{arg}" for arg in plusargs]
    code, output, wall, cpu = measured(cmd, cwd or ROOT, timeout)
    record(folder, test, "run", model.name, wall, cpu)
    if log:
        Path(log).write_text(" ".join(cmd) + "\n" + output)
    ok = code == 0 and any(line.startswith(PASS_MARK) for line in output.splitlines())
    return ok, output


def record(folder, test, step, model, wall, cpu):
    """Add one build or run, with its seconds, to the test's time sheet."""
    sheet = folder / "times" / f"{test}.txt"
    sheet.parent.mkdir(parents=True, exist_ok=True)
    with sheet.open("a") as handle:
        handle.write(f"{step} {model} {wall:.1f} {cpu:.1f}\n")


def main_exit(ok, output):
    sys.stdout.write(output[-4000:])
    sys.exit(0 if ok else 1)
