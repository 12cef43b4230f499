#!/usr/bin/env python3
# =============================================================================
# run.py : control unit tests
# =============================================================================

import argparse
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import sim  # noqa: E402

FILELISTS = [ROOT / "rtl/common/common.f", HERE / "tb.f"]

TESTS = ("regs", "windows", "commit", "commit_b2b", "commit_reset", "commit_soft_edge",
         "commit_seq", "commit_empty", "commit_random", "irq",
         "resets", "seq", "seq_timeout", "seq_dd", "los", "los_grid", "commit_ramp", "commit_ramp_break")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=TESTS)
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tail", type=int, default=0, help="tail tag latency, cycles")
    parser.add_argument("--gen", type=int, default=0, help="generation time, cycles")
    parser.add_argument("--cdc", type=int, default=0, help="compensator output latency, cycles")
    args = parser.parse_args()

    plusargs = [f"TEST={args.test}"]
    if args.tail:
        plusargs.append(f"TAIL_LAT={args.tail}")
    if args.gen:
        plusargs.append(f"GEN_LAT={args.gen}")
    if args.cdc:
        plusargs.append(f"CDC_LAT={args.cdc}")
    path = sim.build_dir(f"ctrl/{args.test}_p{args.p}_s{args.seed}")
    ok, output = sim.simulate(FILELISTS, "tb_ctrl", args.seed, plusargs, {"P": args.p},
                              randinit="gsv_ctrl", log=path / "sim.log")
    sim.main_exit(ok, output)


if __name__ == "__main__":
    main()
