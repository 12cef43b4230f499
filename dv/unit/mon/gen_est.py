#!/usr/bin/env python3
# =============================================================================
# gen_est.py : frequency and SNR cases from the reference model
# =============================================================================
"""usage: gen_est.py SEED OUTDIR"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from gsvmodel import mon, tx  # noqa: E402

FREQ_TOL_KHZ = 1.0            # plus FREQ_TOL_REL of the offset
FREQ_TOL_REL = 1.5e-5      # the conversion constant is rounded to 1.2e-5
SNR_TOL = 5                   # 1/256 dB


def cases(rng):
    words = [0, 1, -1, 1 << 30, -(1 << 31), (1 << 31) - 1, 302_000_000, -302_000_000]
    words += [int(w) for w in rng.integers(-(1 << 31), 1 << 31, size=40)]
    for n, word in enumerate(words):
        radius_out = int(rng.integers(300, 4096))
        radius_in = int(radius_out / rng.uniform(1.5, 3.0))
        qpsk = bool(rng.random() < 0.3)
        snr = rng.uniform(-3, 35)
        energy = radius_out ** 2 if qpsk else (radius_in ** 2 + radius_out ** 2) / 2
        noise = int(min(max(energy / 10 ** (snr / 10), 1), (1 << 24) - 1))
        yield word & 0xFFFFFFFF, noise, radius_in, radius_out, qpsk


def main():
    seed = int(sys.argv[1])
    out = Path(sys.argv[2])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    lines = []
    for word, noise, radius_in, radius_out, qpsk in cases(rng):
        freq = mon.freq_khz(word, tx.SYMBOL_RATE)
        snr = mon.snr_db(noise, radius_in, radius_out, qpsk) * 256
        freq_tol = FREQ_TOL_KHZ + FREQ_TOL_REL * abs(freq)
        lines.append(f"{word} {noise} {radius_in} {radius_out} {int(qpsk)} "
                     f"{freq:.3f} {freq_tol:.3f} {snr:.3f} {SNR_TOL}")
    (out / "cases.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
