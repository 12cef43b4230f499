#!/usr/bin/env python3
# =============================================================================
# run_levels.py : ring-level table against the model equalizer
# =============================================================================

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import sim  # noqa: E402
from gsvmodel import equalizer  # noqa: E402

FIELDS = ("inner2", "outer2", "thresh2", "rde_norm", "dd_norm", "cma_fast", "inner", "outer")


def expected(code):
    """Table entry of a RING_RATIO code from the model's own levels and flag."""
    ratio = code / 64
    inner, outer, thresh, power = equalizer.levels(ratio, False)
    scale = power / equalizer.mimo.CMA_RADIUS ** 2
    return (round(inner ** 2), round(outer ** 2), round(thresh ** 2),
            round(2 ** 16 / (4 * 2 ** 0.5 * scale)), round(2 ** 14 / scale ** 0.5),
            equalizer.cma_flag(ratio, False), round(inner), round(outer))


def main():
    out = sim.build_dir("mimo/levels")
    ok, output = sim.simulate([ROOT / "rtl/common/common.f", ROOT / "rtl/mimo/levels.f", HERE / "tb_levels.f"],
                              "tb_gsv_adapt_levels", plusargs=[f"dir={out}"], log=out / "sim.log")
    print(output[-1000:])
    if not ok:
        print("simulation failed")
        sys.exit(1)

    rows = [[int(v) for v in line.split()] for line in (out / "levels.txt").read_text().splitlines()]
    errors = 0
    fast = 0
    for row in rows:
        code, got = row[0], tuple(row[1:])
        want = expected(code)
        fast += got[5]
        for name, g, w in zip(FIELDS, got, want):
            if g != w:
                if errors < 10:
                    print(f"ERROR: code {code} {name} {g}, model {w}")
                errors += 1

    # QPSK takes the flag of code 64 in the table
    if equalizer.cma_flag(2.0, True) != rows[64][6]:
        print("ERROR: QPSK flag differs from the model")
        errors += 1
    print(f"{len(rows)} entries checked, {fast} with the CMA step doubled")
    if len(rows) != 256:
        print(f"ERROR: {len(rows)} entries, expected 256")
        errors += 1
    print("CHECK PASSED" if errors == 0 else "CHECK FAILED")
    sys.exit(0 if errors == 0 else 1)


if __name__ == "__main__":
    main()
