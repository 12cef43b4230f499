#!/usr/bin/env python3
# =============================================================================
# gen_taps.py : known tap sets and their analysis from the reference model
# =============================================================================
"""usage: gen_taps.py SEED OUTDIR [--moving | --publish]"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from gsvmodel import channel, taps  # noqa: E402

DGD_TOL = 30          # 0.01 ps
RESIDUAL_TOL = 3      # ps/nm

# Taps turning with the polarization during the read, against the taps at its
# middle. The engine reads step n of 992 about n cycles after its start.
CYCLE = 3e-9
ROTATION_RATE = 0.5e6           # rad/s, that of the rotation link
READ_STEPS = 2 * 4 * 4 * taps.MAX_TAPS
UPDATE_CYCLES = 16              # tap set held for this many cycles
SNAPSHOTS = READ_STEPS // UPDATE_CYCLES + 2
MOVING_CASES = 12
MOVING_DGD_TOL = 60             # 0.01 ps
MOVING_RESIDUAL_TOL = 8         # ps/nm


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


# Runs back to back whose results differ by more than twice the tolerances,
# so that outputs taken from two runs match neither
PUBLISH_ORDER = "LHLZHLSHLHZZLHSLHLHZLSHL"


def publish_cases(rng):
    for n, kind in enumerate(PUBLISH_ORDER):
        if kind == "Z":
            yield f"publish_{n}_zero", np.zeros((4, taps.MAX_TAPS), complex)
            continue
        if kind == "S":
            singular = np.zeros((4, taps.MAX_TAPS), complex)
            singular[:, taps.CENTRE] = taps.SPIKE
            yield f"publish_{n}_singular", singular
            continue
        low = kind == "L"
        dgd = float(rng.uniform(2, 12) if low else rng.uniform(25, 42))
        residual = float(rng.uniform(-600, -200) if low else rng.uniform(200, 600))
        yield f"publish_{n}_{'low' if low else 'high'}", taps.equalizer_taps(
            residual=residual, dgd=dgd, psp_angle=float(rng.uniform(0, 90)),
            psp_phase=float(rng.uniform(0, 2 * np.pi)), output=channel.random_unitary(rng),
            scale=float(rng.uniform(1000, 6000)))


def apart(first, second):
    """Whether two results differ in every field by more than twice the tolerances."""
    if first["valid"] != second["valid"]:
        return True
    return (abs(first["dgd"] - second["dgd"]) * 100 > 2 * DGD_TOL and
            abs(first["residual"] - second["residual"]) > 2 * RESIDUAL_TOL)


def rotation(angle):
    return np.array([[np.cos(angle), -np.sin(angle)], [np.sin(angle), np.cos(angle)]])


def read_order():
    """(filter, index) of every read step, index by index, then in reverse."""
    forward = [(f, i) for i in range(taps.MAX_TAPS) for f in range(4) for _ in range(4)]
    return forward + forward[::-1]


def moving_cases(rng):
    """Snapshots of links whose output polarization turns, one per UPDATE_CYCLES."""
    for n in range(MOVING_CASES):
        residual = float(rng.uniform(-600, 600))
        dgd = float(rng.uniform(0, 44))
        angle = float(rng.uniform(0, 90))
        phase = float(rng.uniform(0, 2 * np.pi))
        start = channel.random_unitary(rng)
        turn = float(rng.uniform(0, 2 * np.pi))
        snapshots = []
        for k in range(SNAPSHOTS):
            spin = rotation(turn + ROTATION_RATE * k * UPDATE_CYCLES * CYCLE)
            snapshots.append(taps.equalizer_taps(residual=residual, dgd=dgd, psp_angle=angle,
                                                 psp_phase=phase, output=spin @ start))
        yield f"moving_{n}", snapshots


def as_read(snapshots):
    """Sum of the two passes, each tap taken from the snapshot in force when read."""
    total = np.zeros((4, taps.MAX_TAPS), complex)
    for step, (f, i) in enumerate(read_order()):
        if step % 4 == 0:
            total[f, i] += snapshots[min(step // UPDATE_CYCLES, SNAPSHOTS - 1)][f, i]
    return total


def tap_lines(tap_set):
    return [f"{int(value.real)} {int(value.imag)}" for row in tap_set for value in row]


def main():
    seed = int(sys.argv[1])
    out = Path(sys.argv[2])
    moving = "--moving" in sys.argv[3:]
    publish = "--publish" in sys.argv[3:]
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    lines = []
    if publish:
        previous = {"valid": False, "dgd": 0.0, "residual": 0.0}
        for name, tap_set in publish_cases(rng):
            result = taps.analyse(tap_set)
            if result["valid"] and previous["valid"] and not apart(result, previous):
                sys.exit(f"{name}: result too close to the run before to tell them apart")
            previous = result
            valid = int(result["valid"])
            dgd = round(result["dgd"] * 100) if valid else 0
            residual = round(result["residual"]) if valid else 0
            lines.append(f"{name} {dgd} {residual} {DGD_TOL} {RESIDUAL_TOL} {valid} 1")
            lines += tap_lines(tap_set)
    elif not moving:
        for name, tap_set in cases(rng):
            result = taps.analyse(tap_set)
            valid = int(result["valid"])
            dgd = round(result["dgd"] * 100) if valid else 0
            residual = round(result["residual"]) if valid else 0
            lines.append(f"{name} {dgd} {residual} {DGD_TOL} {RESIDUAL_TOL} {valid} 1")
            lines += tap_lines(tap_set)
    else:
        worst_dgd = worst_residual = 0.0
        for name, snapshots in moving_cases(rng):
            middle = taps.analyse(snapshots[READ_STEPS // 2 // UPDATE_CYCLES])
            mixed = taps.analyse(as_read(snapshots))
            worst_dgd = max(worst_dgd, abs(mixed["dgd"] - middle["dgd"]))
            worst_residual = max(worst_residual, abs(mixed["residual"] - middle["residual"]))
            lines.append(f"{name} {round(middle['dgd'] * 100)} {round(middle['residual'])} "
                         f"{MOVING_DGD_TOL} {MOVING_RESIDUAL_TOL} 1 {SNAPSHOTS}")
            for tap_set in snapshots:
                lines += tap_lines(tap_set)
        print(f"model, read as the engine reads against the middle snapshot: worst DGD "
              f"{worst_dgd:.3f} ps, residual {worst_residual:.2f} ps/nm")
    (out / "cases.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
