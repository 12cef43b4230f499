# =============================================================================
# genie.py : genie-phase AWGN detector
# =============================================================================

import numpy as np

from . import tx


def ber(frame, snr_db, symbols, seed):
    """Hard-decision BER of random data symbols over AWGN with the phase known."""
    rng = np.random.default_rng(seed)
    points, _ = tx.constellation(frame.qpsk, frame.ring_ratio)
    labels = rng.integers(0, points.size, size=symbols)
    sent = points[labels]
    variance = 10 ** (-snr_db / 10)
    noise = (rng.normal(size=symbols) + 1j * rng.normal(size=symbols)) * np.sqrt(variance / 2)
    got = np.argmin(np.abs((sent + noise)[:, None] - points[None, :]) ** 2, axis=1)
    nbits = tx.bits_per_symbol(frame.qpsk)
    diff = tx.labels_to_bits(got, frame.qpsk) != tx.labels_to_bits(labels, frame.qpsk)
    return np.count_nonzero(diff) / (symbols * nbits)
