# =============================================================================
# mimo.py : bit-exact 2x2 MIMO filter with given taps
# =============================================================================

import numpy as np

MAX_TAPS = 31
CENTRE = 15
FILT_XX, FILT_XY, FILT_YX, FILT_YY = range(4)
OUT_MAX = 2047


def tap_mask(num_taps):
    half = (int(num_taps) - 1) // 2 if num_taps % 2 else (int(num_taps) - 2) // 2
    return np.abs(np.arange(MAX_TAPS) - CENTRE) <= half


def centre_spike():
    taps = np.zeros((4, MAX_TAPS), dtype=complex)
    taps[FILT_XX, CENTRE] = 4096
    taps[FILT_YY, CENTRE] = 4096
    return taps


def _round(acc):
    v = (acc + 512) >> 10
    return np.clip(v, -OUT_MAX - 1, OUT_MAX)


def filter_stream(x, y, taps, offsets, num_taps):
    """Outputs for every symbol n of the valid stream.

    x, y: complex integer samples x[0 .. 2N-1] (two per symbol).
    taps: per symbol, an index into a list of tap sets, or one tap set [4][31].
    offsets, num_taps: per symbol.
    """
    nsym = x.size // 2
    taps = np.asarray(taps)
    if taps.ndim == 2:
        taps = np.broadcast_to(taps, (nsym,) + taps.shape)
    offsets = np.broadcast_to(np.asarray(offsets), (nsym,))
    num_taps = np.broadcast_to(np.asarray(num_taps), (nsym,))
    pad = 64
    xr = np.concatenate([np.zeros(pad, np.int64), np.real(x).astype(np.int64), np.zeros(pad, np.int64)])
    xi = np.concatenate([np.zeros(pad, np.int64), np.imag(x).astype(np.int64), np.zeros(pad, np.int64)])
    yr = np.concatenate([np.zeros(pad, np.int64), np.real(y).astype(np.int64), np.zeros(pad, np.int64)])
    yi = np.concatenate([np.zeros(pad, np.int64), np.imag(y).astype(np.int64), np.zeros(pad, np.int64)])

    n = np.arange(nsym)
    m = 2 * n - 7 + 2 * offsets.astype(np.int64)
    idx = m[:, None] - np.arange(MAX_TAPS)[None, :] + pad
    mask = np.stack([tap_mask(int(k)) for k in num_taps])
    hr = np.real(taps).astype(np.int64) * mask[:, None, :]
    hi = np.imag(taps).astype(np.int64) * mask[:, None, :]

    def branch(f, sr, si):
        re = np.sum(hr[:, f] * sr[idx] - hi[:, f] * si[idx], axis=1)
        im = np.sum(hr[:, f] * si[idx] + hi[:, f] * sr[idx], axis=1)
        return re, im

    xxr, xxi = branch(FILT_XX, xr, xi)
    xyr, xyi = branch(FILT_XY, yr, yi)
    yxr, yxi = branch(FILT_YX, xr, xi)
    yyr, yyi = branch(FILT_YY, yr, yi)
    out_x = _round(xxr + xyr) + 1j * _round(xxi + xyi)
    out_y = _round(yxr + yyr) + 1j * _round(yxi + yyi)
    return out_x, out_y
