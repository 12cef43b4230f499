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
    """Eight metrics 4 (|z - s_m|^2 - |z|^2) in LSB^2 / 4, last axis m."""
    x = np.asarray(x, dtype=object)
    y = np.asarray(y, dtype=object)
    ro = int(radius_out)
    ri = int(radius_in)
    rh = (ri * 46341 + 8192) >> 14
    u = x + y
    v = y - x
    px = ro * x
    py = ro * y
    pu = rh * u
    pv = rh * v
    outer = 4 * ro * ro
    inner = 4 * ri * ri
    return np.stack([outer - 8 * px, inner - 2 * pu, outer - 8 * py, inner - 2 * pv,
                     outer + 8 * px, inner + 2 * pu, outer + 8 * py, inner + 2 * pv], axis=-1)


def _min(values, index):
    return np.min(np.stack([values[..., m] for m in index], axis=-1), axis=-1)


def llr(x, y, radius_in, radius_out, inv_var, llr_shift, qpsk):
    """LLRs of one polarization, last axis b0, b1, b2 (b2 zero in QPSK mode)."""
    met = metrics(x, y, radius_in, radius_out)
    sets = SETS_QPSK if qpsk else SETS_8QAM
    out = np.zeros(met.shape[:-1] + (3,), dtype=np.int64)
    for bit, (ones, zeros) in enumerate(sets):
        d = _min(met, ones) - _min(met, zeros)
        t = (d * int(inv_var)) >> (21 + int(llr_shift))
        value = np.vectorize(lambda a: max(-LLR_MAX, min(LLR_MAX, (a + 1) >> 1)), otypes=[object])(t)
        out[..., bit] = value.astype(np.int64)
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
