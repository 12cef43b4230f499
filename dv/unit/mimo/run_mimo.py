#!/usr/bin/env python3
# =============================================================================
# run_mimo.py : MIMO filter bit-exact test
# =============================================================================

import argparse
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import sim  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=700)
    parser.add_argument("--randinit", action="store_true")
    parser.add_argument("--p", type=int, default=16)
    args = parser.parse_args()

    out = sim.build_dir(f"mimo/filter_p{args.p}_s{args.seed}")
    gen = subprocess.run([sys.executable, str(HERE / "gen_mimo.py"), "--seed", str(args.seed),
                          "--cycles", str(args.cycles), "--p", str(args.p), "--out", str(out)],
                         capture_output=True, text=True)
    print(gen.stdout + gen.stderr)
    if gen.returncode != 0:
        sys.exit(1)
    ok, output = sim.simulate([ROOT / "rtl/common/common.f", ROOT / "rtl/mimo/mimo.f",
                               HERE / "tb_mimo.f"], "tb_gsv_mimo", seed=args.seed,
                              plusargs=[f"dir={out}"], params={"P": args.p},
                              randinit="gsv_mimo" if args.randinit else None,
                              log=out / "sim.log")
    sim.main_exit(ok, output)


if __name__ == "__main__":
    main()
