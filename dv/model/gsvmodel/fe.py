# =============================================================================
# fe.py : bit-exact front end
# =============================================================================

from dataclasses import dataclass

import numpy as np

TAPS = 8
PHASES = 64


# -----------------------------------------------------------------------------
# Fractional-delay table
# -----------------------------------------------------------------------------
def fir_table():
    table = np.zeros((PHASES, TAPS), dtype=np.int64)
    for f in range(PHASES):
        for k in range(TAPS):
            tau = k - 3 - f / 64
            h = np.sinc(tau) * (1 + np.cos(np.pi * tau / 4.5)) / 2
            table[f, k] = int(np.floor(1024 * h + 0.5))
        fix = 3 if abs(table[f, 3]) >= abs(table[f, 4]) else 4
        table[f, fix] += 1024 - table[f].sum()
    return table


def sat(v, width):
    top = 1 << (width - 1)
    return np.clip(v, -top, top - 1)


def floor_shift(v, s):
    return np.floor_divide(v, 1 << s) if s >= 0 else v * (1 << -s)


# -----------------------------------------------------------------------------
# Settings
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
    lt = int(np.log2(width))
    valid = np.asarray(valid, dtype=bool)
    x = lanes * valid[:, None, None]
    table = fir_table()

    # skew filter over the whole stream, zeros before the first beat
    stream = x.transpose(1, 0, 2).reshape(4, -1)
    pad = 8
    padded = np.concatenate([np.zeros((4, pad), np.int64), stream], axis=1)
    s1 = np.zeros_like(stream)
    n = np.arange(stream.shape[1]) + pad
    for lane in range(4):
        s = int(np.clip(settings.skew[lane], -128, 128))
        u = s + 128
        m, f = u // 64, u % 64
        acc = sum(table[f, k] * padded[lane, n - m - k] for k in range(TAPS))
        s1[lane] = sat(floor_shift(acc + 128, 8), 11)
    s1 = s1.reshape(4, beats, width).transpose(1, 0, 2)

    l_dc, l_gsop, l_agc = lt + 3, lt + 7, lt + 6
    mean = np.zeros((beats, 4), dtype=object)
    r_state = np.zeros((beats, 2), dtype=object)
    g_state = np.zeros((beats, 2), dtype=object)
    a_state = np.zeros((beats, 2), dtype=object)
    out_x = np.zeros((beats, width), complex)
    out_y = np.zeros((beats, width), complex)
    gains = np.zeros((beats, 2), dtype=np.int64)
    updates = valid & (not settings.hold)

    def past(states, j, latency, reset):
        return states[j - latency] if j - latency >= 0 else reset

    m_now = [0] * 4
    r_now = [0, 0]
    g_now = [1 << 24] * 2
    a_now = [1 << 24] * 2
    for j in range(beats):
        # DC removal with the mean of beat j - L
        s2 = np.zeros((4, width), dtype=np.int64)
        for lane in range(4):
            mj = int(past(mean[:, lane], j, l_dc, 0))
            s2[lane] = sat(s1[j, lane] - floor_shift(mj + (1 << 15), 16), 11)
            total = int(s1[j, lane].sum())
            if not settings.dc_en:
                m_now[lane] = 0
            elif updates[j]:
                k = settings.dc_shift
                m_now[lane] = m_now[lane] - (m_now[lane] >> k) + ((total << (16 - lt)) >> k)
            mean[j, lane] = m_now[lane]

        for pol in range(2):
            i_val = s2[2 * pol]
            q_val = s2[2 * pol + 1]

            # Gram-Schmidt
            rj = int(past(r_state[:, pol], j, l_gsop, 0))
            gj = int(past(g_state[:, pol], j, l_gsop, 1 << 24))
            rho = rj >> 10
            g = gj >> 10
            t = sat(floor_shift(q_val * (1 << 14) + (1 << 13) - rho * i_val, 14), 11)
            q_out = sat(floor_shift(g * t + (1 << 13), 14), 11)
            i_out = i_val
            if not settings.gsop_en:
                r_now[pol], g_now[pol] = 0, 1 << 24
            elif updates[j]:
                e = settings.gsop_shift + lt - 3
                c = int(np.sum(i_out * q_out))
                d = int(np.sum(i_out * i_out) - np.sum(q_out * q_out))
                r_now[pol] = int(np.clip(r_now[pol] + (c >> e), -(1 << 25), (1 << 25) - 1))
                g_now[pol] = int(np.clip(g_now[pol] + (d >> e), 0, (1 << 26) - 1))
            r_state[j, pol] = r_now[pol]
            g_state[j, pol] = g_now[pol]

            # AGC
            aj = int(past(a_state[:, pol], j, l_agc, 1 << 24))
            a = aj >> 12
            yi = sat(floor_shift(a * i_out + (1 << 11), 12), 10)
            yq = sat(floor_shift(a * q_out + (1 << 11), 12), 10)
            gains[j, pol] = a
            if not settings.agc_en:
                a_now[pol] = 1 << 24
            elif updates[j]:
                energy = int(np.sum(yi * yi + yq * yq)) >> lt
                err = 4 * settings.agc_target - energy
                a_now[pol] = int(np.clip(a_now[pol] + (err >> settings.agc_shift), 0, (1 << 28) - 1))
            a_state[j, pol] = a_now[pol]
            (out_x if pol == 0 else out_y)[j] = yi + 1j * yq

    # block power from the ADC samples
    power = []
    if blk_start is not None:
        acc = None
        for j in range(beats):
            if blk_start[j]:
                if acc is not None:
                    power.append((j, acc[0] >> 11, acc[1] >> 11))
                acc = [0, 0]
            if acc is not None:
                acc[0] += int(np.sum(x[j, 0] ** 2 + x[j, 1] ** 2))
                acc[1] += int(np.sum(x[j, 2] ** 2 + x[j, 3] ** 2))
    return Output(out_x, out_y, valid, gains, power)
