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
def calls(margin, total):
    return 2 * total + margin < 0


def repairs_up(margin, x, y, k, net, next_net):
    """Whether the window at pilot k moves A to 1; net flags as in the design."""
    sum_x = x[k] + x[k + 1] + x[k + 2]
    sum_y = y[k] + y[k + 1] + y[k + 2]
    down = calls(margin, sum_y)

    # A matching flag before pilot k needs only the sign of the window sum
    flagged = net & (sum_x < 0) & ~down

    # Otherwise the pair of pilots k and k + 1 places the slip, unless a
    # matching flag before pilot k + 1 holds the window back
    up = calls(margin, sum_x) & ~down
    placed = x[k] + x[k + 1] < 0
    return flagged | (~net & ~next_net & up & placed)


def false_rate(rng, n, amplitude, snr_db, margin):
    x, y, _ = pilots(rng, 3 * n, amplitude, snr_db, 0)
    x, y = x.reshape(3, n), y.reshape(3, n)
    none = np.zeros(n, dtype=bool)
    return np.mean(repairs_up(margin, x, y, 0, none, none))


def lone_rate(rng, n, amplitude, snr_db, margin):
    """Share of flags without a slip that move A, the flag matching the change."""
    x, y, _ = pilots(rng, 3 * n, amplitude, snr_db, 0)
    x, y = x.reshape(3, n), y.reshape(3, n)
    return np.mean(repairs_up(margin, x, y, 0, np.ones(n, dtype=bool), np.zeros(n, dtype=bool)))


def slip_rates(rng, n, amplitude, snr_db, margin, flagged):
    """Shares of n slips between pilots s - 1 and s repaired two or more pilots
    early, one pilot early, and late.

    The windows at pilots s - 3 to s + 2 are applied in stream order and the
    first repair ends the count. A slip that none of them repairs counts as late.
    """
    before, after = 3, 5
    xb, yb, _ = pilots(rng, before * n, amplitude, snr_db, 0)
    xa, ya, _ = pilots(rng, after * n, amplitude, snr_db, 1)
    x = np.concatenate([xb.reshape(before, n), xa.reshape(after, n)])
    y = np.concatenate([yb.reshape(before, n), ya.reshape(after, n)])
    done = np.zeros(n, dtype=bool)
    at = np.full(n, after, dtype=int)
    for k in range(before + after - 2):
        net = np.full(n, flagged and k == before)
        next_net = np.full(n, flagged and k + 1 == before)
        hit = ~done & repairs_up(margin, x, y, k, net, next_net)
        at[hit] = k - before
        done |= hit
    return np.mean(at <= -2), np.mean(at == -1), np.mean(at >= 1)


def placement_floor(rng, n, amplitude, snr_db):
    """Share of n unflagged slips that the best placement from the pilots alone
    puts two or more pilots early or late.

    Each slip lies between pilots s - 1 and s, and every placement between them
    keeps its span within one interval. The placement takes the pair of
    neighbouring boundaries with the largest posterior, from the x projections of
    eight pilots around the slip and a uniform prior on its position.
    """
    before, after = 4, 4
    xb, _, _ = pilots(rng, before * n, amplitude, snr_db, 0)
    xa, _, _ = pilots(rng, after * n, amplitude, snr_db, 1)
    x = np.concatenate([xb.reshape(before, n), xa.reshape(after, n)]).astype(float)

    # Log-likelihood of the first turned pilot at k, from the x statistics at A
    mean, spread = xb.mean(), xb.std()
    scale = 2.0 * mean / spread ** 2
    cumulative = np.concatenate([np.zeros((1, n)), np.cumsum(x, axis=0)])
    loglike = scale * (2.0 * cumulative - cumulative[-1])
    weight = np.exp(loglike - loglike.max(axis=0))
    placed = np.argmax(weight[:-1] + weight[1:], axis=0)
    return np.mean((placed <= before - 2) | (placed >= before + 1))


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
    print(f"{'link':18s}{'a':>6s}{'margin':>8s}{'false':>10s}{'per 4M':>10s}{'lone fl':>10s}"
          f"{'late fl':>10s}{'2 early':>10s}{'late':>10s}{'1 early':>10s}")
    for name, snr_db, pilot_gain, amplitudes in LINKS:
        pilot_snr = snr_db + pilot_gain
        for amplitude in amplitudes:
            margin = margin_of(rng, amplitude, pilot_snr)
            false = scale * gaussian_false(amplitude, pilot_snr, margin)
            lone = lone_rate(rng, args.slips, amplitude, pilot_snr, margin)
            _, _, late_flagged = slip_rates(rng, args.slips, amplitude, pilot_snr, margin, True)
            two, one, late = slip_rates(rng, args.slips, amplitude, pilot_snr, margin, False)
            print(f"{name:18s}{amplitude:6d}{margin:8d}{false:10.1e}{false * windows:10.1e}"
                  f"{lone:10.1e}{late_flagged:10.1e}{two:10.1e}{late:10.1e}{one:10.1e}")

    # Best placement from the pilots alone, on a generator of its own so that
    # the table above keeps its draws
    rng = np.random.default_rng(args.seed + 1)
    print(f"{'link':18s}{'a':>6s}{'best placement, two early or late':>36s}")
    for name, snr_db, pilot_gain, amplitudes in LINKS:
        for amplitude in amplitudes:
            floor = placement_floor(rng, args.slips, amplitude, snr_db + pilot_gain)
            print(f"{name:18s}{amplitude:6d}{floor:36.1e}")

if __name__ == "__main__":
    main()
