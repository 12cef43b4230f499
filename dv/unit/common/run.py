#!/usr/bin/env python3
# =============================================================================
# run.py : run one common-cell testbench
# =============================================================================
"""usage: run.py TB [NAME=VALUE ...] [--seed N] [--randinit MODULE]"""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
import sim  # noqa: E402

HERE = Path(__file__).resolve().parent


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tb")
    parser.add_argument("params", nargs="*")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--randinit")
    args = parser.parse_args()

    params = dict(item.split("=", 1) for item in args.params)
    tag = "_".join([args.tb] + [f"{k}{v}" for k, v in params.items()])
    log = sim.build_dir("fe/common") / f"{tag}.log"
    filelist = sim.build_dir("fe/common") / f"{args.tb}.f"
    filelist.write_text(f"{HERE / (args.tb + '.sv')}\n")
    ok, output = sim.simulate([sim.ROOT / "rtl/common/common.f", filelist], args.tb,
                              seed=args.seed, params=params, randinit=args.randinit,
                              log=log)
    sim.main_exit(ok, output)


if __name__ == "__main__":
    main()
