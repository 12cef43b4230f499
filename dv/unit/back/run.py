#!/usr/bin/env python3
# =============================================================================
# run.py : back-end unit tests, stimulus from the reference model
# =============================================================================

import argparse
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv/model"))

import sim  # noqa: E402
from gsvmodel.unit import demap as demap_gen, framesync as fs_gen, outport as out_gen  # noqa: E402

FILELISTS = [ROOT / "rtl/common/common.f", ROOT / "rtl/back/back.f", HERE / "tb.f"]


def run_demap(args, path):
    beats, checks = demap_gen.generate(path, args.p + 1, args.seed)
    print(f"{beats} beats, {checks} data slots")
    return sim.simulate(FILELISTS, "tb_demap", args.seed, [f"dir={path}"], {"P": args.p},
                        log=path / "sim.log", randinit="gsv_demap" if args.randinit else None)


def run_out(args, path):
    cycles, beats, checks = out_gen.generate(path, args.p, args.seed, args.case)
    print(f"{cycles} cycles, {beats} packed beats, {checks} symbols")
    plusargs = [f"dir={path}"] + (["nodrop"] if args.case.startswith("nodrop") else [])
    if args.case == "mode":
        plusargs += ["nodrop", "llr", "lossless"]
    return sim.simulate(FILELISTS, "tb_out", args.seed, plusargs, {"P": args.p},
                        log=path / "sim.log", randinit="gsv_out" if args.randinit else None)


def run_fs(args, path):
    truth = fs_gen.generate(path, args.p, args.seed, args.case)
    print(f"N {truth['pilot_n']} K {truth['frame_k']} swap {truth['swap']} "
          f"quadrants {[int(q) for q in truth['quadrant']]} delays {truth['delay']}")
    ok, output = sim.simulate(FILELISTS, "tb_fs", args.seed, [f"dir={path}"], {"P": args.p},
                              log=path / "sim.log",
                              randinit="gsv_fs" if args.randinit else None)
    if not ok:
        return ok, output
    errors, checks = fs_gen.check(path, args.p, truth)
    output += "\n".join(errors) + "\n"
    if errors or checks == 0:
        return False, output + f"output check FAILED: {len(errors)} errors\n"
    return True, output + f"output check passed: {checks} symbols\n"


TESTS = {"demap": run_demap, "out": run_out, "fs": run_fs}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", default="")
    parser.add_argument("--randinit", action="store_true")
    args = parser.parse_args()
    name = f"{args.test}{args.case}_p{args.p}_s{args.seed}"
    path = sim.build_dir(f"back/{name}")
    ok, output = TESTS[args.test](args, path)
    sim.main_exit(ok, output)


if __name__ == "__main__":
    main()
