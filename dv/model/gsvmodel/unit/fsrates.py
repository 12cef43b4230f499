#!/usr/bin/env python3
# =============================================================================
# fsrates.py : false, late and early repair rates of the slip rule
# =============================================================================

import argparse
import math

import numpy as np

STEP_SHIFT = 5
TOP = 63
SYMBOLS = 4_000_000
PILOT_N, FRAME_K, HDR_LEN = 32, 13, 64

# Pilot SNR over the link SNR: QPSK pilots are the constellation, ring 8QAM
# pilots sit on the outer ring
LINKS = [("QPSK, 9 dB", 9.0, 0.0, (700, 900, 1100)),
         ("8QAM 1.5, 12 dB", 12.0, 1.4, (700,)),
         ("8QAM 3.0, 12 dB", 12.0, 2.6, (700,))]


def tail(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


# -----------------------------------------------------------------------------
# Quantized pilots, as the boundary distances and the queue form them
# -----------------------------------------------------------------------------
def pilots(rng, n, amplitude, snr_db, quarter):
    """Projections x, y in steps and the distance sum of n pilots turned by quarter."""
    sigma = amplitude / math.sqrt(2.0 * 10 ** (snr_db / 10.0))
    z = amplitude * 1j ** quarter + sigma * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    re = np.clip(np.round(z.real), -2047, 2047).astype(np.int64)
    im = np.clip(np.round(z.imag), -2047, 2047).astype(np.int64)
    decision = np.where(np.abs(re) >= np.abs(im), np.where(re >= 0, 0, 2), np.where(im >= 0, 1, 3))

    # Ones' complement magnitudes, truncated and saturated
    magnitude = np.stack([re - im, re + im])
    magnitude = np.where(magnitude < 0, ~magnitude, magnitude)
    index = np.arange(n)
    first = np.minimum(magnitude[decision & 1, index] >> STEP_SHIFT, TOP)
    second = np.minimum(magnitude[1 ^ (decision & 1), index] >> STEP_SHIFT, TOP)

    # Turned by the quadrant error, the reference being quadrant 0
    x = np.select([decision == 0, decision == 1, decision == 2, decision == 3],
                  [first, -second, -first, second])
    y = np.select([decision == 0, decision == 1, decision == 2, decision == 3],
                  [second, first, -second, -first])
    return x, y, first + second


def margin_of(rng, amplitude, snr_db):
    """Settled margin in half steps: the leaky sum holds 16 times the distance sum."""
    _, _, total = pilots(rng, 100_000, amplitude, snr_db, 0)
    return int(16 * total.mean()) >> 5


# -----------------------------------------------------------------------------
# Rule at applied quadrant 0, toward quadrant 1
# -----------------------------------------------------------------------------
def calls_up(margin, x, y):
    up = 2 * x.sum(axis=0) + margin < 0
    down = 2 * y.sum(axis=0) + margin < 0
    return up & ~down


def leans_up(margin, x_first):
    return 4 * x_first < margin


def false_rate(rng, n, amplitude, snr_db, margin):
    x, y, _ = pilots(rng, 3 * n, amplitude, snr_db, 0)
    x, y = x.reshape(3, n), y.reshape(3, n)
    return np.mean(calls_up(margin, x, y) & leans_up(margin, x[0]))


def slip_rates(rng, n, amplitude, snr_db, margin, flagged):
    """Early and late shares of n slips between pilot j - 1 and pilot j."""
    x_before, y_before, _ = pilots(rng, n, amplitude, snr_db, 0)
    x_after, y_after, _ = pilots(rng, 3 * n, amplitude, snr_db, 1)
    x_after, y_after = x_after.reshape(3, n), y_after.reshape(3, n)

    # Window at j - 1; a flag in the interval before j holds it back
    x = np.stack([x_before, x_after[0], x_after[1]])
    y = np.stack([y_before, y_after[0], y_after[1]])
    early = calls_up(margin, x, y) & leans_up(margin, x_before) & (not flagged)

    # Window at j, placed by the flag or by pilot j itself
    on_time = calls_up(margin, x_after, y_after) & (leans_up(margin, x_after[0]) | flagged)
    return np.mean(early), np.mean(~early & ~on_time)


def gaussian_false(amplitude, snr_db, margin):
    """Tail of the window sum of three pilots at quadrant 0 past the margin, in steps."""
    spread = amplitude / math.sqrt(10 ** (snr_db / 10.0)) / 2 ** STEP_SHIFT
    mean = 3 * amplitude / 2 ** STEP_SHIFT
    return tail((margin / 2 + mean) / (math.sqrt(3) * spread))


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--slips", type=int, default=400_000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Excess of the quantized count over the Gaussian tail, where both can be counted
    excess = []
    for snr_db in (5.0, 6.0):
        margin = margin_of(rng, 700, snr_db)
        counted = false_rate(rng, 3_000_000, 700, snr_db, margin)
        excess.append(counted / gaussian_false(700, snr_db, margin))
        print(f"QPSK {snr_db} dB: false {counted:.2e} counted, "
              f"{gaussian_false(700, snr_db, margin):.2e} Gaussian")
    scale = max(excess)

    windows = 2 * 2 * SYMBOLS * FRAME_K / (HDR_LEN + PILOT_N * FRAME_K)
    print(f"{'link':18s}{'a':>6s}{'margin':>8s}{'false':>10s}{'per 4M':>10s}"
          f"{'late fl':>10s}{'late':>10s}{'early':>10s}")
    for name, snr_db, pilot_gain, amplitudes in LINKS:
        pilot_snr = snr_db + pilot_gain
        for amplitude in amplitudes:
            margin = margin_of(rng, amplitude, pilot_snr)
            false = scale * gaussian_false(amplitude, pilot_snr, margin)
            _, late_flagged = slip_rates(rng, args.slips, amplitude, pilot_snr, margin, True)
            early, late = slip_rates(rng, args.slips, amplitude, pilot_snr, margin, False)
            print(f"{name:18s}{amplitude:6d}{margin:8d}{false:10.1e}{false * windows:10.1e}"
                  f"{late_flagged:10.1e}{late:10.1e}{early:10.1e}")


if __name__ == "__main__":
    main()
