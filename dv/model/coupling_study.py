#!/usr/bin/env python3
# =============================================================================
# coupling_study.py : coupling statistics on separated and mixed superframes
# =============================================================================

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from gsvmodel import mimo, tx  # noqa: E402

FRAMES = ((32, 8), (32, 14), (33, 8), (36, 8), (40, 8), (48, 8), (32, 64), (64, 16), (64, 32), (100, 30),
          (256, 8), (256, 64))
RATIOS = (1.5, 2.0, 157 / 64, 3.0)
BEATS = 512  # one window at P = 16


def outputs(pilot_n, frame_k, ratio, qpsk, snr, count, rng, crosstalk=0.0):
    """Filter outputs of a superframe at the CMA level, beats of 16 symbols locked to the frame."""
    frame = tx.Frame(pilot_n, frame_k, qpsk, ratio)
    symbols, *_ = tx.build_symbols(frame, count // frame.length + 2, rng)
    start = int(rng.integers(frame.length))
    symbols = symbols[:, start:start + count]
    if crosstalk:
        cross = crosstalk * np.exp(2j * np.pi * rng.random())
        own = np.sqrt(1 - crosstalk ** 2)
        symbols = np.stack([own * symbols[0] + cross * symbols[1], -np.conj(cross) * symbols[0] + own * symbols[1]])
    _, _, power = mimo.ring_levels(ratio, qpsk)
    out = symbols * np.sqrt(power) * np.exp(2j * np.pi * rng.random((2, 1)))
    if snr is not None:
        sigma = np.sqrt(power / 2 * 10 ** (-snr / 10))
        out = out + sigma * (rng.normal(size=out.shape) + 1j * rng.normal(size=out.shape))
    return out.reshape(2, -1, 16)


# -----------------------------------------------------------------------------
# Statistics per window, coupled above 1/16
# -----------------------------------------------------------------------------
def windows(values):
    return values[:len(values) // BEATS * BEATS].reshape(-1, BEATS, *values.shape[1:])


def covariance(a, b):
    """E(a b) - E(a) E(b) over lags, with its product of means, per window."""
    mean = a.mean(1)[:, None] * b.mean(1)
    return (a[:, :, None] * b).mean(1) - mean, mean


def previous(beats, ratio, qpsk):
    """|E(a b) - E(a) E(b)| / (E(a) E(b)), X at slot 4, Y at slots 0 to 8."""
    power = np.abs(beats) ** 2
    cov, mean = covariance(windows(power[0, :, 4]), windows(power[1, :, 0:9]))
    return np.max(np.abs(cov) / mean, axis=1)


def ring_error(beats, ratio, qpsk):
    """Covariance of the distances of |x|^2 and |y|^2 to the nearer programmed ring."""
    inner, outer, _ = mimo.ring_levels(ratio, qpsk)
    power = np.abs(beats) ** 2
    error = power - np.where(power > ((inner + outer) / 2) ** 2, outer ** 2, inner ** 2)
    cov, _ = covariance(windows(error[0, :, 4]), windows(error[1, :, 0:9]))
    _, mean = covariance(windows(power[0, :, 4]), windows(power[1, :, 0:9]))
    return np.max(np.abs(cov) / mean, axis=1)


def differences(beats, ratio, qpsk):
    """Covariance of the steps of |x|^2 and |y|^2 from the symbol before, blind to runs."""
    power = np.abs(beats) ** 2
    cov, _ = covariance(windows(power[0, :, 4] - power[0, :, 3]), windows(power[1, :, 1:9] - power[1, :, 0:8]))
    _, mean = covariance(windows(power[0, :, 4]), windows(power[1, :, 1:9]))
    return np.max(np.abs(cov) / mean, axis=1)


def phase(beats, ratio, qpsk):
    """|E((x y*)^2)| / (E(a) E(b)), which the frame's independent phases leave at zero."""
    x, y = windows(beats[0, :, 4]), windows(beats[1, :, 0:9])
    _, mean = covariance(np.abs(x) ** 2, np.abs(y) ** 2)
    return np.max(np.abs(((x[:, :, None] * np.conj(y)) ** 2).mean(1)) / mean, axis=1)


def expected_frame(beats, ratio, qpsk, pilot_n, frame_k):
    """Previous statistic less the frame's expected lag-0 covariance for uniform sampling."""
    power = np.abs(beats) ** 2
    cov, mean = covariance(windows(power[0, :, 4]), windows(power[1, :, 0:9]))
    share = (tx.HEADER_LEN + frame_k) / (tx.HEADER_LEN + frame_k * pilot_n)
    inner, outer, level = mimo.ring_levels(ratio, qpsk)
    rise = 0.0 if qpsk else share * (1 - share) * (outer ** 2 / level - 1) ** 2 / (1 + share * (outer ** 2 / level - 1)) ** 2
    return np.max(np.abs(cov / mean - rise), axis=1)


def check(beats, ratio, qpsk):
    """The receiver's own check."""
    coupling = mimo.CouplingCheck(16, ratio, qpsk)
    values = [coupling.beat(beat) for beat in np.moveaxis(beats, 1, 0)]
    return np.array([value for value in values if value is not None])


STATISTICS = {"previous": previous, "ring error": ring_error, "differences": differences, "phase": phase,
              "expected frame": expected_frame, "check": check}


def dump(folder, ratio, qpsk):
    """Every statistic per window of an output dump of the adaptation testbench."""
    data = np.loadtxt(Path(folder) / "adapt_out.txt", dtype=np.int64, ndmin=2)
    out = np.stack([data[:, 0] + 1j * data[:, 1], data[:, 2] + 1j * data[:, 3]])
    beats = out[:, :out.shape[1] // 16 * 16].reshape(2, -1, 16)
    for name, statistic in STATISTICS.items():
        if name != "expected frame":
            values = statistic(beats, ratio, qpsk)
            print(f"{name}: {values.min():+.3f} to {values.max():+.3f} in {values.size} windows")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--windows", type=int, default=12, help="windows per link")
    parser.add_argument("--seed", type=int, default=21)
    parser.add_argument("--dump", default=None, help="folder of an adaptation run to measure instead")
    parser.add_argument("--ratio", type=float, default=2.0)
    parser.add_argument("--qpsk", action="store_true")
    args = parser.parse_args()
    if args.dump:
        dump(args.dump, args.ratio, args.qpsk)
        return
    rng = np.random.default_rng(args.seed)
    count = args.windows * BEATS * 16
    limit = mimo.COUPLING_LIMIT

    print("separated outputs: share of windows coupled, largest value")
    for qpsk, ratios, snrs in ((False, RATIOS, (12.0, 22.0, 25.0, None)), (True, (2.0,), (9.0, 25.0))):
        for ratio in ratios:
            found = {name: [] for name in STATISTICS}
            for pilot_n, frame_k in FRAMES:
                for snr in snrs:
                    beats = outputs(pilot_n, frame_k, ratio, qpsk, snr, count, rng)
                    for name, statistic in STATISTICS.items():
                        if name == "expected frame":
                            found[name].append(statistic(beats, ratio, qpsk, pilot_n, frame_k))
                        else:
                            found[name].append(statistic(beats, ratio, qpsk))
            label = "QPSK" if qpsk else f"ratio {ratio:.3f}"
            row = ", ".join(f"{name} {np.mean(np.concatenate(v) > limit):.3f} {np.concatenate(v).max():+.3f}"
                            for name, v in found.items())
            print(f"{label}: {row}", flush=True)

    print("mixed outputs, crosstalk 0.3, 0.37 and 0.5 at 22 dB: share of windows coupled, lowest value")
    for ratio in RATIOS:
        for crosstalk in (0.3, 0.37, 0.5):
            found = {"previous": [], "check": []}
            for pilot_n, frame_k in ((32, 8), (64, 16), (256, 64)):
                beats = outputs(pilot_n, frame_k, ratio, False, 22.0, count, rng, crosstalk)
                for name in found:
                    found[name].append(STATISTICS[name](beats, ratio, False))
            row = ", ".join(f"{name} {np.mean(np.concatenate(v) > limit):.2f} {np.concatenate(v).min():+.3f}"
                            for name, v in found.items())
            print(f"ratio {ratio:.3f}, crosstalk {crosstalk}: {row}", flush=True)


if __name__ == "__main__":
    main()
