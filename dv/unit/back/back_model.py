# =============================================================================
# back_model.py : NumPy reference for the demapper and superframe
# =============================================================================

import numpy as np

KIND_NONE = 0
KIND_HEADER = 1
KIND_PILOT = 2
KIND_DATA = 3
HEADER_LEN = 64
LLR_MAX = 31


# -----------------------------------------------------------------------------
# Demapper
# -----------------------------------------------------------------------------
def demap_bits(x, y, radius_in, radius_out, inv_var, shift, qpsk):
    """LLRs (b0, b1, b2) of integer symbols, arrays broadcast together."""
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    ri = np.asarray(radius_in, dtype=np.int64)
    ro = np.asarray(radius_out, dtype=np.int64)
    rh = (ri * 46341 + 8192) >> 14
    u = x + y
    v = y - x
    px, py = ro * x, ro * y
    pu, pv = rh * u, rh * v
    outer = 4 * ro * ro
    inner = 4 * ri * ri
    m = [outer - 8 * px, inner - 2 * pu, outer - 8 * py, inner - 2 * pv,
         outer + 8 * px, inner + 2 * pu, outer + 8 * py, inner + 2 * pv]
    m = np.broadcast_arrays(*m)

    def set_min(points):
        return np.min(np.stack([m[k] for k in points]), axis=0)

    qpsk = np.broadcast_to(np.asarray(qpsk, dtype=bool), m[0].shape)
    d8 = [set_min([1, 2, 5, 6]) - set_min([0, 3, 4, 7]),
          set_min([2, 3, 4, 5]) - set_min([0, 1, 6, 7]),
          set_min([4, 5, 6, 7]) - set_min([0, 1, 2, 3])]
    dq = [set_min([2, 4]) - set_min([0, 6]),
          set_min([4, 6]) - set_min([0, 2])]
    shift = np.asarray(shift, dtype=np.int64)
    inv_var = np.asarray(inv_var, dtype=np.int64)
    out = []
    for b in range(3):
        if b < 2:
            d = np.where(qpsk, dq[b], d8[b])
        else:
            d = d8[b]
        prod = d * inv_var
        t = prod >> (21 + shift)
        llr = np.clip((t + 1) >> 1, -LLR_MAX, LLR_MAX)
        if b == 2:
            llr = np.where(qpsk, 0, llr)
        out.append(llr)
    return out


def llr_slot(bits_x, bits_y):
    """40-bit slot word from six LLRs."""
    word = 0
    for k, value in enumerate(list(bits_x) + list(bits_y)):
        word |= (int(value) & 0x3F) << (6 * k)
    return word


# -----------------------------------------------------------------------------
# Sequences
# -----------------------------------------------------------------------------
def lfsr(length, tap, state, count):
    reg = [(state >> k) & 1 for k in range(length)]
    bits = []
    for _ in range(count):
        new = reg[length - 1] ^ reg[tap - 1]
        bits.append(new)
        reg = [new] + reg[:-1]
    return np.array(bits, dtype=np.int64)


def qpsk_indices(bits):
    return 2 * bits[0::2] + bits[1::2]


def headers():
    return (qpsk_indices(lfsr(7, 6, 0x7F, 2 * HEADER_LEN)),
            qpsk_indices(lfsr(7, 3, 0x7F, 2 * HEADER_LEN)))


def pilots(count):
    return (qpsk_indices(lfsr(9, 5, 0x1FF, 2 * count)),
            qpsk_indices(lfsr(9, 5, 0x0A5, 2 * count)))
