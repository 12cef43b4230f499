# =============================================================================
# fe.py : bit-exact front end
# =============================================================================

import math
from dataclasses import dataclass

import numpy as np

PHASES = 64
TAPS = 8
HIST = 11


# -----------------------------------------------------------------------------
# Fractional-delay table
# -----------------------------------------------------------------------------
def fir_table():
    table = np.zeros((PHASES, TAPS), dtype=np.int64)
    for f in range(PHASES):
        for k in range(TAPS):
            tau = k - 3 - f / PHASES
            sinc = 1.0 if tau == 0 else math.sin(math.pi * tau) / (math.pi * tau)
            h = sinc * (1.0 + math.cos(math.pi * tau / 4.5)) / 2.0
            table[f, k] = math.floor(1024 * h + 0.5)
        centre = 3 if abs(table[f, 3]) >= abs(table[f, 4]) else 4
        table[f, centre] += 1024 - table[f].sum()
    return table


def sat(value, width):
    lo = -(1 << (width - 1))
    hi = (1 << (width - 1)) - 1
    return np.clip(value, lo, hi)


# -----------------------------------------------------------------------------
# One beat at a time
# -----------------------------------------------------------------------------
class Beat:
    """One input beat: lanes is int64 [4][2P] (XI, XQ, YI, YQ)."""

    def __init__(self, valid, blk_start, tag, ctrl, lanes, bank):
        self.valid = valid
        self.blk_start = blk_start
        self.set = tag
        self.ctrl = ctrl          # dict: hold dc_en gsop_en agc_en gsop_shift agc_shift
        self.lanes = lanes
        self.bank = bank          # list of two dicts: skew[4], dc_shift, agc_target


class FrontEnd:
    """State of one reset-to-reset segment."""

    def __init__(self, p):
        self.p = p
        self.n = 2 * p
        self.lt = int(math.log2(self.n))
        self.loop_dc = self.lt + 3
        self.loop_gsop = self.lt + 7
        self.loop_agc = self.lt + 6
        self.table = fir_table()
        self.hist = np.zeros((4, HIST), dtype=np.int64)
        # index 0 holds the reset state, index j + 1 the state after beat j
        self.mean = [np.zeros(4, dtype=np.int64)]
        self.rg = [(np.zeros(2, dtype=np.int64), np.full(2, 1 << 24, dtype=np.int64))]
        self.agc = [np.full(2, 1 << 24, dtype=np.int64)]
        self.block_acc = np.zeros(2, dtype=np.int64)
        self.seen_start = False
        self.powers = []
        self.last_gain = [1 << 12, 1 << 12]
        self.beat = 0

    def _state(self, history, lag):
        index = self.beat - lag + 1
        return history[max(index, 0)]

    # -------------------------------------------------------------------------
    # One beat
    # -------------------------------------------------------------------------
    def step(self, beat):
        n = self.n
        x = beat.lanes if beat.valid else np.zeros((4, n), dtype=np.int64)
        params = beat.bank[beat.set]
        ctrl = beat.ctrl
        update = beat.valid and not ctrl["hold"]

        # skew
        s1 = np.zeros((4, n), dtype=np.int64)
        for lane in range(4):
            window = np.concatenate([self.hist[lane], x[lane]])
            skew = int(np.clip(params["skew"][lane], -128, 128))
            u = skew + 128
            m, f = u >> 6, u & 63
            acc = np.zeros(n, dtype=np.int64)
            for k in range(TAPS):
                acc += self.table[f, k] * window[HIST + np.arange(n) - m - k]
            s1[lane] = sat((acc + 128) >> 8, 11)
            self.hist[lane] = window[-HIST:]

        # DC
        mean = self._state(self.mean, self.loop_dc)
        s2 = sat(s1 - ((mean[:, None] + (1 << 15)) >> 16), 11)
        new_mean = self.mean[-1].copy()
        shift = params["dc_shift"]
        for lane in range(4):
            if not ctrl["dc_en"]:
                new_mean[lane] = 0
            elif update:
                total = int(s1[lane].sum())
                step = (total << (16 - self.lt)) >> shift
                new_mean[lane] = new_mean[lane] - (new_mean[lane] >> shift) + step
        self.mean.append(new_mean)

        # Gram-Schmidt
        r_state, g_state = self._state(self.rg, self.loop_gsop)
        new_r, new_g = self.rg[-1][0].copy(), self.rg[-1][1].copy()
        gs_i = np.zeros((2, n), dtype=np.int64)
        gs_q = np.zeros((2, n), dtype=np.int64)
        for pol in range(2):
            i_in = s2[2 * pol]
            q_in = s2[2 * pol + 1]
            rho = r_state[pol] >> 10
            g = g_state[pol] >> 10
            t = sat(((q_in << 14) + (1 << 13) - rho * i_in) >> 14, 11)
            q_out = sat((g * t + (1 << 13)) >> 14, 11)
            gs_i[pol] = i_in
            gs_q[pol] = q_out
            e = ctrl["gsop_shift"] + self.lt - 3
            c = int((i_in * q_out).sum())
            d = int((i_in * i_in).sum()) - int((q_out * q_out).sum())
            if not ctrl["gsop_en"]:
                new_r[pol] = 0
                new_g[pol] = 1 << 24
            elif update:
                new_r[pol] = min(max(new_r[pol] + (c >> e), -(1 << 25)), (1 << 25) - 1)
                new_g[pol] = min(max(new_g[pol] + (d >> e), 0), (1 << 26) - 1)
        self.rg.append((new_r, new_g))

        # AGC
        a_state = self._state(self.agc, self.loop_agc)
        new_a = self.agc[-1].copy()
        out = np.zeros((4, n), dtype=np.int64)
        self.last_gain = [int(v >> 12) for v in a_state]
        for pol in range(2):
            a = a_state[pol] >> 12
            y_i = sat((a * gs_i[pol] + (1 << 11)) >> 12, 10)
            y_q = sat((a * gs_q[pol] + (1 << 11)) >> 12, 10)
            out[2 * pol] = y_i
            out[2 * pol + 1] = y_q
            power = int((y_i * y_i + y_q * y_q).sum()) >> self.lt
            err = 4 * params["agc_target"] - power
            if not ctrl["agc_en"]:
                new_a[pol] = 1 << 24
            elif update:
                new_a[pol] = min(max(new_a[pol] + (err >> ctrl["agc_shift"]), 0), (1 << 28) - 1)
        self.agc.append(new_a)

        # block power
        beat_power = np.array([int((x[0] ** 2 + x[1] ** 2).sum()),
                               int((x[2] ** 2 + x[3] ** 2).sum())], dtype=np.int64)
        if beat.blk_start:
            if self.seen_start:
                self.powers.append((self.beat,) + tuple(int(min(v >> 11, 65535)) for v in self.block_acc))
            self.block_acc = beat_power.copy()
            self.seen_start = True
        else:
            self.block_acc = np.minimum(self.block_acc + beat_power, (1 << 32) - 1)

        self.beat += 1
        return out

    def gain(self):
        """a of both polarizations after every update so far."""
        return [int(v >> 12) for v in self.agc[-1]]


# -----------------------------------------------------------------------------
# A whole stream with fixed settings
# -----------------------------------------------------------------------------
@dataclass
class Settings:
    skew: tuple = (0, 0, 0, 0)    # XI, XQ, YI, YQ in 1/64 sample
    dc_shift: int = 10
    agc_target: int = 0x2000
    hold: bool = False
    dc_en: bool = True
    gsop_en: bool = True
    agc_en: bool = True
    gsop_shift: int = 8
    agc_shift: int = 8

    def bank(self):
        return {"skew": list(self.skew), "dc_shift": self.dc_shift, "agc_target": self.agc_target}

    def ctrl(self):
        return {"hold": self.hold, "dc_en": self.dc_en, "gsop_en": self.gsop_en, "agc_en": self.agc_en,
                "gsop_shift": self.gsop_shift, "agc_shift": self.agc_shift}


@dataclass
class Output:
    x: np.ndarray            # [beats, 2P] complex, 10-bit I and Q
    y: np.ndarray
    valid: np.ndarray
    gain: np.ndarray         # [beats, 2] AGC gain a in force for the beat
    power: list              # (beat, power_x, power_y) per block


def run(lanes, valid, settings, blk_start=None):
    """lanes: [beats, 4, 2P] ADC codes; valid: [beats]; one settings object for every beat."""
    lanes = np.asarray(lanes, dtype=np.int64)
    beats, _, width = lanes.shape
    valid = np.asarray(valid, dtype=bool)
    starts = np.zeros(beats, bool) if blk_start is None else np.asarray(blk_start, dtype=bool)
    bank = [settings.bank(), settings.bank()]
    ctrl = settings.ctrl()
    model = FrontEnd(width // 2)
    out = np.zeros((beats, 4, width), dtype=np.int64)
    gains = np.zeros((beats, 2), dtype=np.int64)
    for j in range(beats):
        out[j] = model.step(Beat(bool(valid[j]), bool(starts[j]), 0, ctrl, lanes[j], bank))
        gains[j] = model.last_gain
    return Output(out[:, 0] + 1j * out[:, 1], out[:, 2] + 1j * out[:, 3], valid, gains, model.powers)
