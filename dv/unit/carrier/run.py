#!/usr/bin/env python3
# =============================================================================
# run.py : carrier unit tests against the reference model
# =============================================================================

import argparse
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import sim  # noqa: E402

FILELISTS = [ROOT / "rtl/common/common.f", ROOT / "rtl/mimo/levels.f", ROOT / "rtl/carrier/carrier.f",
             HERE / "tb.f"]


def run_foe(args, path):
    import foe_test
    cycles, meta = foe_test.generate(path, args.p, args.seed, args.case)
    print(f"{cycles} cycles, offset {meta['delta'] * foe_test.tx.SYMBOL_RATE / 1e9:+.2f} GHz")
    ok, output = sim.simulate(FILELISTS, "tb_foe", args.seed, [f"dir={path}"], {"P": args.p},
                              log=path / "sim.log",
                              randinit="gsv_foe" if args.randinit else None)
    if not ok:
        return False, output
    errors, checks, report = foe_test.check(path, meta)
    output += "\n".join(["", "NumPy checks:"] + report + [f"{checks} checks, {errors} errors", ""])
    return errors == 0 and checks > 0, output


def run_cpe(args, path):
    import cpe_test
    cycles, meta = cpe_test.generate(path, args.p, args.seed, args.case)
    print(f"{cycles} cycles, case {args.case}")
    ok, output = sim.simulate(FILELISTS, "tb_cpe", args.seed, [f"dir={path}"], {"P": args.p},
                              log=path / "sim.log",
                              randinit="gsv_cpe" if args.randinit else None)
    if not ok:
        return False, output
    errors, checks, report = cpe_test.check(path, meta)
    output += "\n".join(["", "NumPy checks:"] + report + [f"{checks} checks, {errors} errors", ""])
    return errors == 0 and checks > 0, output


def run_tags(args, path):
    randinit = args.randinit_module if args.randinit else None
    return sim.simulate(FILELISTS, "tb_tags", args.seed, [], {"P": args.p},
                        log=path / "sim.log", randinit=randinit)


TESTS = {"foe": run_foe, "cpe": run_cpe, "tags": run_tags}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", default="")
    parser.add_argument("--randinit", action="store_true")
    parser.add_argument("--randinit-module", default="gsv_cpe")
    args = parser.parse_args()
    name = f"{args.test}_{args.case}_p{args.p}_s{args.seed}"
    path = sim.build_dir(f"carrier/{name}")
    ok, output = TESTS[args.test](args, path)
    sim.main_exit(ok, output)


if __name__ == "__main__":
    main()
