# =============================================================================
# taps_fixed.py : fixed-point tap accumulators of the equalizer adaptation
# =============================================================================
"""Bit-exact tap update of the adaptation, written from the update, leakage and
rebuild sections of the equalizer datasheet. Accumulators and gradients are
integer arrays of shape (4, 31) holding one of I or Q, filters in the order
XX, XY, YX, YY.
"""

import numpy as np

MAX_TAPS = 31
CENTRE = 15
TAP_W = 14
FRAC = 16
ACC_MAX = (1 << (TAP_W + FRAC - 1)) - 1
ACC_MIN = -(1 << (TAP_W + FRAC - 1))
DELTA_MAX = (1 << (TAP_W + FRAC)) - 1
DELTA_MIN = -(1 << (TAP_W + FRAC))
TAP_MAX = (1 << (TAP_W - 1)) - 1


def shift_k(mode_step, gear, cma_flag, err_slots):
    """k of one output: 8 + B + step - gear - f."""
    b = (err_slots.bit_length() - 1) // 2
    return 8 + b + mode_step - gear - cma_flag


def scaled_delta(grad, k):
    """G 2^(16 - k) rounded half up, clamped to 31 bits."""
    grad = np.asarray(grad, dtype=np.int64)
    s = k - FRAC
    if s > 0:
        delta = (grad + (1 << (s - 1))) >> s
    else:
        delta = grad << -s
    return np.clip(delta, DELTA_MIN, DELTA_MAX)


def leak(acc, leak_shift):
    acc = np.asarray(acc, dtype=np.int64)
    if leak_shift == 0:
        return np.zeros_like(acc)
    return acc >> leak_shift


def update(acc, grad, k_out, leak_shift, acc_before=None, mask=None):
    """One update. k_out holds k of output X and of output Y. acc_before is the
    accumulator in the cycle before the add, if it differs from acc."""
    acc = np.asarray(acc, dtype=np.int64)
    before = acc if acc_before is None else np.asarray(acc_before, dtype=np.int64)
    delta = np.stack([scaled_delta(grad[f], k_out[f // 2]) for f in range(4)])
    new = np.clip(acc + delta - leak(before, leak_shift), ACC_MIN, ACC_MAX)
    if mask is not None:
        new = np.where(mask, new, 0)
    return new


def rounded_taps(acc):
    """The 14-bit taps the filter reads."""
    acc = np.asarray(acc, dtype=np.int64)
    return np.minimum((acc + (1 << (FRAC - 1))) >> FRAC, TAP_MAX)


def rebuild(acc_re, acc_im, new_re, new_im):
    """X keeps its update, Y is rebuilt from the X accumulators before it."""
    out_re = np.array(new_re, dtype=np.int64)
    out_im = np.array(new_im, dtype=np.int64)
    acc_re = np.asarray(acc_re, dtype=np.int64)
    acc_im = np.asarray(acc_im, dtype=np.int64)
    out_re[3] = acc_re[0, ::-1]
    out_im[3] = np.minimum(-acc_im[0, ::-1], ACC_MAX)
    out_re[2] = np.minimum(-acc_re[1, ::-1], ACC_MAX)
    out_im[2] = acc_im[1, ::-1]
    return out_re, out_im


def level_gain_deficit(k, leak_shift, errors_per_update, input_power):
    """Gain deficit g = 2^(k + 7 - L) / (N Px) that DD settles at with leakage,
    for a white input of power input_power per polarization."""
    if leak_shift == 0:
        return 0.0
    return 2.0 ** (k + 7 - leak_shift) / (errors_per_update * input_power)
