#!/usr/bin/env python3
# =============================================================================
# gen_taps.py : known tap sets and their analysis from the reference model
# =============================================================================
"""usage: gen_taps.py SEED OUTDIR"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from gsvmodel import channel, taps  # noqa: E402

DGD_TOL = 30          # 0.01 ps
RESIDUAL_TOL = 3      # ps/nm


def cases(rng):
    yield "identity", taps.equalizer_taps()
    yield "zero", np.zeros((4, taps.MAX_TAPS), complex)
    singular = np.zeros((4, taps.MAX_TAPS), complex)
    singular[:, taps.CENTRE] = taps.SPIKE
    yield "singular", singular
    tiny = np.zeros((4, taps.MAX_TAPS), complex)
    tiny[0, taps.CENTRE] = tiny[3, taps.CENTRE] = 3
    yield "tiny", tiny
    for residual in (-800, -400, -150, -40, 40, 150, 400, 800):
        yield f"cd_{residual}", taps.equalizer_taps(residual=residual)
    for dgd in (2, 10, 25, 40, 45):
        for angle in (0, 22.5, 45, 70, 90):
            yield f"dgd_{dgd}_psp_{angle}", taps.equalizer_taps(
                dgd=dgd, psp_angle=angle, psp_phase=rng.uniform(0, 2 * np.pi))
    for n in range(24):
        residual = float(rng.uniform(-600, 600))
        dgd = float(rng.uniform(0, 44))
        yield f"both_{n}", taps.equalizer_taps(
            residual=residual, dgd=dgd, psp_angle=float(rng.uniform(0, 90)),
            psp_phase=float(rng.uniform(0, 2 * np.pi)), output=channel.random_unitary(rng),
            scale=float(rng.uniform(400, 6000)))
    for n in range(8):
        tap_set = taps.equalizer_taps(
            residual=float(rng.uniform(-300, 300)), dgd=float(rng.uniform(0, 40)),
            psp_angle=float(rng.uniform(0, 90)), output=channel.random_unitary(rng),
            scale=float(rng.uniform(100, 8000)))
        spread = rng.uniform(0, 60)
        tap_set += np.round(rng.normal(0, spread, tap_set.shape) +
                            1j * rng.normal(0, spread, tap_set.shape))
        tap_set.real = np.clip(tap_set.real, -taps.TAP_MAX - 1, taps.TAP_MAX)
        tap_set.imag = np.clip(tap_set.imag, -taps.TAP_MAX - 1, taps.TAP_MAX)
        yield f"noisy_{n}", tap_set


def main():
    seed = int(sys.argv[1])
    out = Path(sys.argv[2])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    lines = []
    for name, tap_set in cases(rng):
        result = taps.analyse(tap_set)
        valid = int(result["valid"])
        dgd = round(result["dgd"] * 100) if valid else 0
        residual = round(result["residual"]) if valid else 0
        lines.append(f"{name} {dgd} {residual} {DGD_TOL} {RESIDUAL_TOL} {valid}")
        for row in tap_set:
            for value in row:
                lines.append(f"{int(value.real)} {int(value.imag)}")
    (out / "cases.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
