# =============================================================================
# demap.py : bit-exact soft demapper and output slot packing
# =============================================================================

import numpy as np

LLR_MAX = 31

# Points with bit one and bit zero, by metric index m
SETS_8QAM = (((1, 2, 5, 6), (0, 3, 4, 7)),
             ((2, 3, 4, 5), (0, 1, 6, 7)),
             ((4, 5, 6, 7), (0, 1, 2, 3)))
SETS_QPSK = (((2, 4), (0, 6)),
             ((4, 6), (0, 2)))


def metrics(x, y, radius_in, radius_out):
    """Eight metrics 4 (|z - s_m|^2 - |z|^2) in LSB^2 / 4, last axis m.

    Every argument may be an array, and they broadcast together. The largest
    metric is below 2^31, so int64 holds every product exactly.
    """
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    ro = np.asarray(radius_out, dtype=np.int64)
    ri = np.asarray(radius_in, dtype=np.int64)
    rh = (ri * 46341 + 8192) >> 14
    u = x + y
    v = y - x
    px = ro * x
    py = ro * y
    pu = rh * u
    pv = rh * v
    outer = 4 * ro * ro
    inner = 4 * ri * ri
    return np.stack(np.broadcast_arrays(outer - 8 * px, inner - 2 * pu, outer - 8 * py, inner - 2 * pv,
                                        outer + 8 * px, inner + 2 * pu, outer + 8 * py, inner + 2 * pv),
                    axis=-1)


def _min(values, index):
    return np.min(values[..., list(index)], axis=-1)


def llr(x, y, radius_in, radius_out, inv_var, llr_shift, qpsk):
    """LLRs of one polarization, last axis b0, b1, b2 (b2 zero in QPSK mode).

    Every argument may be an array, and they broadcast together.
    """
    met = metrics(x, y, radius_in, radius_out)
    shape = met.shape[:-1]
    qpsk = np.broadcast_to(np.asarray(qpsk, dtype=bool), shape)
    shift = 21 + np.broadcast_to(np.asarray(llr_shift, dtype=np.int64), shape)
    scale = np.broadcast_to(np.asarray(inv_var, dtype=np.int64), shape)
    out = np.zeros(shape + (3,), dtype=np.int64)
    for bit in range(3):
        ones, zeros = SETS_8QAM[bit]
        d = _min(met, ones) - _min(met, zeros)
        if bit < 2:
            ones, zeros = SETS_QPSK[bit]
            d = np.where(qpsk, _min(met, ones) - _min(met, zeros), d)
        t = (d * scale) >> shift
        value = np.clip((t + 1) >> 1, -LLR_MAX, LLR_MAX)
        out[..., bit] = np.where(qpsk, 0, value) if bit == 2 else value
    return out


def pack_slot(llr_x, llr_y):
    """40-bit slot word {4'b0, Y b2, Y b1, Y b0, X b2, X b1, X b0}."""
    word = 0
    for k, value in enumerate(list(llr_x) + list(llr_y)):
        word |= (int(value) & 0x3F) << (6 * k)
    return word


def unpack_slot(word):
    fields = [(word >> (6 * k)) & 0x3F for k in range(6)]
    signed = [f - 64 if f >= 32 else f for f in fields]
    return signed[:3], signed[3:]


def inv_var(noise_var):
    return min(65535, int(round(2 ** 24 / noise_var)))
