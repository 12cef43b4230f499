#!/usr/bin/env python3
# =============================================================================
# run.py : monitor test against the NumPy model
# =============================================================================
"""usage: run.py P SEED MODE [--randinit]

MODE is stats, blind, snap, recip, taps, moving, publish or est.
"""

import argparse
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
import sim  # noqa: E402

TAPS_FILES = ["gsv_mon_taps_pkg.sv", "gsv_mon_taps_resp.sv", "gsv_mon_taps.sv"]
MON_FILES = ["gsv_back_pkg.sv", "gsv_mon_pilot.sv", "gsv_mon_blind.sv", *TAPS_FILES,
             "gsv_mon_est.sv", "gsv_mon_recip.sv", "gsv_mon_snap.sv", "gsv_mon.sv"]
UNIT_FILES = {"taps": TAPS_FILES, "est": ["gsv_mon_est.sv"]}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("p", type=int)
    parser.add_argument("seed", type=int)
    parser.add_argument("mode", choices=["stats", "blind", "snap", "recip", "taps", "moving",
                                         "publish", "est"])
    parser.add_argument("--randinit", action="store_true")
    args = parser.parse_args()

    work = sim.build_dir(f"fe/mon_{args.mode}_p{args.p}_s{args.seed}")
    if args.mode == "recip":
        tb_list = work / "tb.f"
        tb_list.write_text(f"{sim.ROOT / 'rtl/back/gsv_mon_recip.sv'}\n"
                           f"{HERE / 'tb_gsv_mon_recip.sv'}\n")
        ok, output = sim.simulate([sim.ROOT / "rtl/common/common.f", tb_list], "tb_gsv_mon_recip",
                                  seed=args.seed, log=work / "sim.log")
        sim.main_exit(ok, output)
    if args.mode in ("taps", "moving", "publish", "est"):
        unit = "est" if args.mode == "est" else "taps"
        options = [f"--{args.mode}"] if args.mode in ("moving", "publish") else []
        gen = subprocess.run([sys.executable, str(HERE / f"gen_{unit}.py"), str(args.seed), str(work),
                              *options], capture_output=True, text=True)
        if gen.returncode != 0:
            sim.main_exit(False, gen.stdout + gen.stderr)
        tb_list = work / "tb.f"
        units = [sim.ROOT / "rtl/back" / name for name in ["gsv_back_pkg.sv", *UNIT_FILES[unit]]]
        tb_list.write_text("".join(f"{path}\n" for path in [*units, HERE / f"tb_gsv_mon_{unit}.sv"]))
        ok, output = sim.simulate([sim.ROOT / "rtl/common/common.f", tb_list],
                                  f"tb_gsv_mon_{unit}", seed=args.seed,
                                  plusargs=[f"DIR={work}"], log=work / "sim.log")
        sim.main_exit(ok, gen.stdout + output)
    gen = subprocess.run([sys.executable, str(HERE / "gen_mon.py"), str(args.p), str(args.seed),
                          str(work), args.mode], capture_output=True, text=True)
    if gen.returncode != 0:
        sim.main_exit(False, gen.stdout + gen.stderr)
    files = [sim.ROOT / "rtl/back" / name for name in MON_FILES] + [HERE / "tb_gsv_mon.sv"]
    tb_list = work / "tb.f"
    tb_list.write_text("".join(f"{path}\n" for path in files))
    ok, output = sim.simulate([sim.ROOT / "rtl/common/common.f", tb_list], "tb_gsv_mon",
                              seed=args.seed, params={"P": args.p}, plusargs=[f"DIR={work}"],
                              randinit="gsv_mon" if args.randinit else None,
                              log=work / "sim.log")
    sim.main_exit(ok, gen.stdout + output)


if __name__ == "__main__":
    main()
