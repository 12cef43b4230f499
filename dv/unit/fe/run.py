#!/usr/bin/env python3
# =============================================================================
# run.py : front-end test against the reference model
# =============================================================================
"""usage: run.py P SEED [CYCLES] [--randinit] [--limits]"""

import argparse
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE.parents[1] / "model"))
import sim  # noqa: E402
from gsvmodel.unit import fe as stimulus  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("p", type=int)
    parser.add_argument("seed", type=int)
    parser.add_argument("cycles", type=int, nargs="?", default=3000)
    parser.add_argument("--randinit", action="store_true")
    parser.add_argument("--limits", action="store_true", help="lanes and settings that reach every clamp")
    args = parser.parse_args()

    work = sim.build_dir(f"fe/fe_p{args.p}_s{args.seed}{'_limits' if args.limits else ''}")
    stimulus.generate(args.p, args.seed, work, args.cycles, limits=args.limits)
    tb_list = work / "tb.f"
    tb_list.write_text(f"{sim.ROOT / 'dv/tb/tb_adc_bfm.sv'}\n{HERE / 'tb_gsv_fe.sv'}\n")
    ok, output = sim.simulate([sim.ROOT / "rtl/common/common.f", sim.ROOT / "rtl/fe/fe.f", tb_list],
                              "tb_gsv_fe", seed=args.seed, params={"P": args.p},
                              plusargs=[f"DIR={work}"],
                              randinit="gsv_fe" if args.randinit else None,
                              log=work / "sim.log")
    sim.main_exit(ok, output)


if __name__ == "__main__":
    main()
