# =============================================================================
# mimo_model.py : bit-exact MIMO filter model
# =============================================================================

import numpy as np

MAX_TAPS = 31
CENTRE = 15
SLACK = 4
HIST = 23
UNITY = 4096
LATENCY = 12


def tap_mask(num_taps):
    half = num_taps >> 1
    return np.array([abs(i - CENTRE) <= half for i in range(MAX_TAPS)])


def cmul_exact(h_re, h_im, s_re, s_im):
    return h_re * s_re - h_im * s_im, h_re * s_im + h_im * s_re


def round_sat(acc):
    v = (acc + 512) >> 10
    return np.clip(v, -2048, 2047)


class MimoModel:
    """Filter state: history of 23 symbols, active taps and window offset."""

    def __init__(self):
        self.reset()

    def reset(self):
        # history[k, j, pol]: symbol k (oldest first), sample j, pol 0 = x
        self.hist_re = np.zeros((HIST, 2, 2), dtype=np.int64)
        self.hist_im = np.zeros((HIST, 2, 2), dtype=np.int64)
        self.taps_re = np.zeros((4, MAX_TAPS), dtype=np.int64)
        self.taps_im = np.zeros((4, MAX_TAPS), dtype=np.int64)
        self.taps_re[0, CENTRE] = UNITY
        self.taps_re[3, CENTRE] = UNITY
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
                    pr, pi = cmul_exact(t_re[f], t_im[f], win_re[idx, b], win_im[idx, b])
                    acc_re += int(pr.sum())
                    acc_im += int(pi.sum())
                out_re[s, a] = round_sat(acc_re)
                out_im[s, a] = round_sat(acc_im)
        self.hist_re = np.concatenate([self.hist_re, cur_re])[-HIST:]
        self.hist_im = np.concatenate([self.hist_im, cur_im])[-HIST:]
        return out_re, out_im
