#!/usr/bin/env python3
# =============================================================================
# run_sim.py : run a proof harness under random traffic in the simulator
# =============================================================================

import argparse
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import sim  # noqa: E402

HARNESSES = {
    "out": (["rtl/common/common.f", "rtl/back/back.f", "dv/formal/out/tb.f"], "tb_out_props"),
    "commit": (["rtl/common/common.f", "dv/formal/commit/tb.f"], "tb_commit_props"),
    "elastic": (["rtl/common/common.f", "rtl/tr/tr.f", "dv/formal/elastic/tb.f"], "tb_elastic_props"),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name", choices=sorted(HARNESSES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("params", nargs="*", help="NAME=VALUE parameter overrides")
    args = parser.parse_intermixed_args()

    filelists, top = HARNESSES[args.name]
    params = dict(item.split("=", 1) for item in args.params)
    tag = "_".join([args.name] + [f"{k}{v}" for k, v in params.items()] + [f"s{args.seed}"])
    path = sim.build_dir(f"signoff/sim/{tag}")
    ok, output = sim.simulate([ROOT / f for f in filelists], top, args.seed, params=params,
                              log=path / "sim.log")
    sim.main_exit(ok, output)


if __name__ == "__main__":
    main()
