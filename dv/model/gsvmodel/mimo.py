# =============================================================================
# mimo.py : bit-exact 2x2 MIMO filter with given taps
# =============================================================================

import numpy as np

MAX_TAPS = 31
CENTRE = 15
FILT_XX, FILT_XY, FILT_YX, FILT_YY = range(4)
OUT_MAX = 2047


def tap_mask(num_taps):
    # an even count acts as the next odd one
    half = int(num_taps) >> 1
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


# -----------------------------------------------------------------------------
# Beat-by-beat filter, bit-exact, as the unit sees it
# -----------------------------------------------------------------------------
HIST = 23      # symbols of history
UNITY = 4096
LATENCY = 12   # cycles from input beat to output beat


def _cmul(h_re, h_im, s_re, s_im):
    return h_re * s_re - h_im * s_im, h_re * s_im + h_im * s_re


class BeatFilter:
    """Filter state: history of HIST symbols, active taps and window offset."""

    def __init__(self):
        self.reset()

    def reset(self):
        # history[k, j, pol]: symbol k (oldest first), sample j, pol 0 = x
        self.hist_re = np.zeros((HIST, 2, 2), dtype=np.int64)
        self.hist_im = np.zeros((HIST, 2, 2), dtype=np.int64)
        self.taps_re = np.zeros((4, MAX_TAPS), dtype=np.int64)
        self.taps_im = np.zeros((4, MAX_TAPS), dtype=np.int64)
        self.taps_re[FILT_XX, CENTRE] = UNITY
        self.taps_re[FILT_YY, CENTRE] = UNITY
        self.offset = 0

    def load(self, taps_re, taps_im, offset):
        self.taps_re = np.array(taps_re, dtype=np.int64).reshape(4, MAX_TAPS)
        self.taps_im = np.array(taps_im, dtype=np.int64).reshape(4, MAX_TAPS)
        self.offset = int(offset)

    def beat(self, count, num_taps, x_re, x_im, y_re, y_im):
        """x_*[s, j]: slot s, sample j. Returns out[slot, pol] re and im for
        slots below count and updates the history."""
        cur_re = np.stack([x_re[:count], y_re[:count]], axis=-1).astype(np.int64)
        cur_im = np.stack([x_im[:count], y_im[:count]], axis=-1).astype(np.int64)
        win_re = np.concatenate([self.hist_re, cur_re]).reshape(-1, 2)
        win_im = np.concatenate([self.hist_im, cur_im]).reshape(-1, 2)
        mask = tap_mask(num_taps)
        t_re = np.where(mask, self.taps_re, 0)
        t_im = np.where(mask, self.taps_im, 0)
        out_re = np.zeros((count, 2), dtype=np.int64)
        out_im = np.zeros((count, 2), dtype=np.int64)
        for s in range(count):
            # flat sample index of sample 2n - 7 + 2c - i within the window
            m = 2 * (HIST + s) - 7 + 2 * self.offset
            idx = m - np.arange(MAX_TAPS)
            for a in range(2):
                acc_re = 0
                acc_im = 0
                for b in range(2):
                    f = 2 * a + b
                    pr, pi = _cmul(t_re[f], t_im[f], win_re[idx, b], win_im[idx, b])
                    acc_re += int(pr.sum())
                    acc_im += int(pi.sum())
                out_re[s, a] = _round(acc_re)
                out_im[s, a] = _round(acc_im)
        self.hist_re = np.concatenate([self.hist_re, cur_re])[-HIST:]
        self.hist_im = np.concatenate([self.hist_im, cur_im])[-HIST:]
        return out_re, out_im


# -----------------------------------------------------------------------------
# Adaptation levels and error power
# -----------------------------------------------------------------------------
CMA_RADIUS = 1024


def ring_levels(ratio, qpsk=False):
    """Inner and outer RDE radii at the CMA level of a ring ratio, and the mean
    symbol power there. The CMA modulus R gives E|y|^4 = R^2 E|y|^2."""
    r = 1.0 if qpsk else max(ratio, 1.0)
    inner2 = CMA_RADIUS ** 2 * (1 + r * r) / (1 + r ** 4)
    power = inner2 * (1 + r * r) / 2
    return np.sqrt(inner2), r * np.sqrt(inner2), power


def error_power(mode, y=None, dd_error=None, ratio=2.0, qpsk=False):
    """ERROR_POWER of a set of error samples, before the smoothing, in units
    of 2^-16. CMA and RDE: (R^2 - |y|^2)^2 / (2 P^2). DD: |d|^2 / P."""
    inner, outer, power = ring_levels(ratio, qpsk)
    if mode == "dd":
        value = np.mean(np.abs(dd_error) ** 2) / power
    else:
        if mode == "cma":
            target = CMA_RADIUS ** 2
        else:
            target = np.where(np.abs(y) > (inner + outer) / 2, outer ** 2, inner ** 2)
        value = np.mean((target - np.abs(y) ** 2) ** 2) / (2 * power ** 2)
    return min(65535.0, 65536.0 * value)


# -----------------------------------------------------------------------------
# Output coupling check
# -----------------------------------------------------------------------------
COUPLING_SPAN = 4
COUPLING_TAKES = 4
COUPLING_SAMPLES = 2048
COUPLING_LIMIT = 1.0 / 16


def rise_cap(ratio, qpsk):
    """Largest rise of the power covariance that headers and pilots can cause,
    relative to E(a) E(b): f (1 - f) d^2 <= 7/32 d^2 with d = (r^2 - 1) / (r^2 + 1)
    for a fraction f of at most 0.3 of the samples on them. The rings of QPSK
    coincide."""
    if qpsk or ratio <= 1.0:
        return 0.0
    return 7 / 32 * ((ratio ** 2 - 1) / (ratio ** 2 + 1)) ** 2


def coupling_excess(mean_xy, mean_x, mean_y, mean_x2, cap):
    """Largest fall or rise of the power covariance over its lags, relative to
    the products of the means, with a = |x|^2 and b = |y|^2 at each lag.

    A mix of the two sub-Gaussian sources lowers E(a b) - E(a) E(b), and a
    source on both outputs raises it by the variance of a. Headers and
    pilots, outer on both outputs at once, raise it by at most cap E(a) E(b)
    and at most a quarter of that variance, so a rise counts only beyond the
    smaller of the two.
    """
    mean = np.maximum(mean_x * np.asarray(mean_y), 1e-30)
    cov = np.asarray(mean_xy) - mean
    allow = np.minimum(max(0.0, mean_x2 - mean_x ** 2) / 4, cap * mean)
    return float(np.max(np.maximum(-cov, cov - allow) / mean))


def output_covariance(x, y, ratio=2.0, qpsk=False, span=COUPLING_SPAN):
    """The coupling excess over lags |k| <= span, every symbol of x taken.
    Separated outputs carry independent sources and read at most zero. A
    mixed pair can be uncorrelated at every lag when the overall response is
    paraunitary, but its powers still covary."""
    power_x = np.abs(np.asarray(x)[span:len(x) - span]) ** 2
    mean_y, mean_xy = [], []
    for k in range(-span, span + 1):
        power_y = np.abs(np.asarray(y)[span + k:len(y) - span + k]) ** 2
        mean_y.append(np.mean(power_y))
        mean_xy.append(np.mean(power_x * power_y))
    return coupling_excess(mean_xy, np.mean(power_x), mean_y, np.mean(power_x ** 2), rise_cap(ratio, qpsk))


class CouplingCheck:
    """Output coupling check on the beats leaving the filter.

    X is taken at every second slot from 16 g + COUPLING_SPAN, COUPLING_TAKES
    times in every group g of 16 slots (once in a beat of fewer slots), and Y
    over the lags of plus or minus COUPLING_SPAN around each take.
    """

    def __init__(self, p, ratio, qpsk):
        self.cap = rise_cap(ratio, qpsk)
        groups = 16 * np.arange(max(1, p // 16))
        takes = COUPLING_TAKES if p >= 16 else 1
        take = (groups[:, None] + COUPLING_SPAN + 2 * np.arange(takes)).ravel()
        self.slot_x = take
        self.slot_y = take[:, None] + np.arange(-COUPLING_SPAN, COUPLING_SPAN + 1)
        self.restart()

    def restart(self):
        lags = 2 * COUPLING_SPAN + 1
        self.count = 0
        self.sum_x = 0.0
        self.sum_x2 = 0.0
        self.sum_y = np.zeros(lags)
        self.sum_xy = np.zeros(lags)

    def beat(self, y):
        """Adds one beat, y [2, slots]. Returns the excess of a window that ends with it, else None."""
        a = np.abs(y[0, self.slot_x]) ** 2
        b = np.abs(y[1, self.slot_y]) ** 2
        self.count += a.size
        self.sum_x += a.sum()
        self.sum_x2 += a @ a
        self.sum_y += b.sum(axis=0)
        self.sum_xy += a @ b
        if self.count < COUPLING_SAMPLES:
            return None
        n = self.count
        excess = coupling_excess(self.sum_xy / n, self.sum_x / n, self.sum_y / n, self.sum_x2 / n, self.cap)
        self.restart()
        return excess


# -----------------------------------------------------------------------------
# Blind reference: the receiver's equalizer in double precision, CMA then RDE
# -----------------------------------------------------------------------------
def blind_reference(samples, fmt, ratio, settings=None):
    """Outputs of the receiver's equalizer on T/2 samples [2, 2n] at their own level.

    CMA runs for CMA_BLOCKS and on while the outputs are coupled, then RDE to
    the end, with the register values of settings (reset values by default).
    """
    from dataclasses import replace

    from . import equalizer

    settings = replace(settings or equalizer.AdaptSettings(), input_rms=None)
    eq = equalizer.AdaptiveEqualizer(ratio, fmt == "qpsk", settings, blind=True)
    return eq.run(np.asarray(samples, complex))
