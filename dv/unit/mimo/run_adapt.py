#!/usr/bin/env python3
# =============================================================================
# run_adapt.py : adaptation tests around the MIMO filter
# =============================================================================

import argparse
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import sim  # noqa: E402

# channel options, testbench plusargs, checker options
CASES = {
    "cma": (
        ["--cycles", "8000"],
        ["step=6", "acc=8", "center=1", "sing=1"],
        ["--max-dispersion", "0.03", "--no-sing"],
    ),
    "cma_reset": (
        ["--cycles", "12000"],
        ["step=6", "acc=8", "center=1", "sing=1", "reset_at=3000", "reinit_at=7000",
         "hold_from=5000", "hold_to=5600"],
        ["--max-dispersion", "0.06", "--no-sing"],
    ),
    "dd": (
        ["--cycles", "6000", "--angle", "20", "--dgd", "0.4"],
        ["mode=3", "step=8", "acc=8", "dd_lat=100", "dd_radius=600", "center=1", "sing=1"],
        ["--max-dispersion", "0.06", "--no-sing"],
    ),
    "dd_chain": (
        ["--cycles", "6000", "--angle", "20", "--dgd", "0.4"],
        ["mode=3", "step=8", "acc=8", "dd_lat=140", "dd_radius=600", "center=1", "sing=1"],
        ["--max-dispersion", "0.06", "--no-sing"],
    ),
    "sing": (
        ["--cycles", "8000", "--angle", "20", "--dgd", "0"],
        ["mode=3", "step=8", "acc=8", "dd_lat=90", "dd_radius=600", "sing=1", "sing_shift=4",
         "swap_until=2500"],
        ["--max-dispersion", "0.06", "--sing-events", "1", "--collapse"],
    ),
    "rde": (
        ["--cycles", "10000", "--fmt", "8qam"],
        ["step=6", "acc=8", "center=1", "sing=1", "rde_at=4000", "radius_in=555",
         "radius_out=1111"],
        ["--max-dispersion", "0.03", "--rings", "555", "1111", "--no-sing"],
    ),
    "center_limit": (
        ["--cycles", "8000", "--angle", "0", "--dgd", "0", "--delay", "1", "--snr", "20",
         "--rms", "75"],
        ["mode=3", "step=8", "acc=8", "dd_lat=80", "dd_radius=600", "center=1",
         "train_lag=17"],
        ["--max-dispersion", "0.1", "--offset", "-4", "-4", "--limit", "--no-sing"],
    ),
    "cma128": (
        ["--cycles", "800"],
        ["step=8", "acc=8", "center=1", "sing=1"],
        ["--max-dispersion", "0.03", "--no-sing"],
    ),
    "dd128": (
        ["--cycles", "600", "--angle", "20", "--dgd", "0.4"],
        ["mode=3", "step=10", "acc=8", "dd_lat=90", "dd_radius=600", "center=1", "sing=1"],
        ["--max-dispersion", "0.06", "--no-sing"],
    ),
    "tag_overrun": (
        ["--cycles", "2000", "--angle", "20", "--dgd", "0.4"],
        ["mode=3", "step=8", "acc=8", "dd_lat=253", "dd_radius=600"],
        [],
    ),
    "center": (
        ["--cycles", "6000", "--angle", "0", "--dgd", "0", "--delay", "1", "--snr", "20",
         "--rms", "75"],
        ["mode=3", "step=8", "acc=8", "dd_lat=80", "dd_radius=600", "center=1",
         "train_lag=15"],
        ["--max-dispersion", "0.1", "--offset", "-3", "-2", "--no-sing"],
    ),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--randinit", action="store_true")
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--cycles", type=int, default=None, help="override the case length")
    args = parser.parse_args()

    channel, plusargs, checks = CASES[args.case]
    if args.cycles is not None:
        channel = channel + ["--cycles", str(args.cycles)]
    out = sim.build_dir(f"mimo/adapt_{args.case}_p{args.p}_s{args.seed}")
    gen = subprocess.run([sys.executable, str(HERE / "gen_adapt.py"), "--seed", str(args.seed),
                          "--p", str(args.p), "--out", str(out)] + channel,
                         capture_output=True, text=True)
    print(gen.stdout + gen.stderr)
    if gen.returncode != 0:
        sys.exit(1)

    ok, output = sim.simulate([ROOT / "rtl/common/common.f", ROOT / "rtl/mimo/mimo.f",
                               HERE / "tb_adapt.f"], "tb_gsv_adapt", seed=args.seed,
                              plusargs=[f"dir={out}"] + plusargs, params={"P": args.p},
                              randinit="gsv_adapt" if args.randinit else None,
                              log=out / "sim.log")
    print(output[-3000:])
    if args.case == "tag_overrun":
        # The errors come back after their rows were rewritten, which the tag check must catch.
        caught = "a_row_tag" in output and "adapt run:" in output
        print("tag check fired" if caught else "tag check did not fire")
        sys.exit(0 if caught and not ok else 1)
    if not ok:
        print("simulation failed")
        sys.exit(1)

    check = subprocess.run([sys.executable, str(HERE / "check_adapt.py"), "--dir", str(out)]
                           + checks, capture_output=True, text=True)
    print(check.stdout + check.stderr)
    sys.exit(check.returncode)


if __name__ == "__main__":
    main()
