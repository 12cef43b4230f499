# =============================================================================
# taps.py : DGD and residual dispersion read from the MIMO taps
# =============================================================================

import numpy as np

from . import channel, tx

MAX_TAPS = 31
CENTRE = 15
TAP_MAX = (1 << 13) - 1
SPIKE = 1 << 12
DELTA = 1.0 / 8             # analysis frequencies 0 and +-DELTA, in symbol rates


# -----------------------------------------------------------------------------
# Ideal equalizer taps for a known channel
# -----------------------------------------------------------------------------
def equalizer_taps(residual=0.0, dgd=0.0, psp_angle=0.0, psp_phase=0.0, output=None,
                   scale=SPIKE, grid=4096):
    """Integer taps [4][31] (xx, xy, yx, yy) that invert a fibre of the channel model.

    residual in ps/nm, dgd in ps, psp_angle in degrees; output is the unitary
    matrix after the DGD (identity if None).
    """
    fs = 2 * tx.SYMBOL_RATE
    f = np.fft.fftfreq(grid) * fs
    theta = np.radians(psp_angle)
    phase = np.exp(1j * psp_phase)
    into = np.array([[np.cos(theta), -np.sin(theta) * np.conj(phase)],
                     [np.sin(theta) * phase, np.cos(theta)]])
    out = np.eye(2) if output is None else np.asarray(output)
    tau = dgd * 1e-12
    cd = np.exp(-1j * channel.dispersion_phase(residual, grid, fs))
    delay = np.zeros((grid, 2, 2), complex)
    delay[:, 0, 0] = np.exp(1j * np.pi * f * tau)
    delay[:, 1, 1] = np.exp(-1j * np.pi * f * tau)
    inverse = cd[:, None, None] * (np.conj(into.T) @ delay @ np.conj(out.T))
    impulse = np.fft.ifft(inverse, axis=0)
    taps = np.zeros((4, MAX_TAPS), complex)
    for i in range(MAX_TAPS):
        m = (i - CENTRE) % grid
        taps[:, i] = impulse[m].reshape(4)
    taps = np.round(taps * scale)
    taps.real = np.clip(taps.real, -TAP_MAX - 1, TAP_MAX)
    taps.imag = np.clip(taps.imag, -TAP_MAX - 1, TAP_MAX)
    return taps


# -----------------------------------------------------------------------------
# Analysis as the datasheet defines it, in double precision
# -----------------------------------------------------------------------------
def response(taps, freq):
    """2x2 response at freq symbol rates; taps are T/2 spaced."""
    i = np.arange(MAX_TAPS)
    w = np.exp(-1j * 2 * np.pi * freq * i / 2)
    h = np.asarray(taps) @ w
    return h.reshape(2, 2)


def analyse(taps):
    """DGD in ps and residual dispersion in ps/nm."""
    plus = response(taps, DELTA)
    minus = response(taps, -DELTA)
    zero = response(taps, 0.0)
    adj = np.array([[minus[1, 1], -minus[0, 1]], [-minus[1, 0], minus[0, 0]]])
    m = plus @ adj
    trace = m[0, 0] + m[1, 1]
    w = ((m[0, 0] - m[1, 1]) / 2) ** 2 + m[0, 1] * m[1, 0]
    phi = np.arctan2(np.sqrt(abs(w)), abs(trace) / 2)
    dgd = phi / (2 * np.pi * DELTA * tx.SYMBOL_RATE) * 1e12

    def wrap(angle):
        return (angle + np.pi) % (2 * np.pi) - np.pi

    a_plus, a_minus, a_zero = (np.angle(np.linalg.det(h)) for h in (plus, minus, zero))
    curvature = wrap(a_plus - a_zero) - wrap(a_zero - a_minus)
    omega = 2 * np.pi * DELTA * tx.SYMBOL_RATE
    beta = -curvature / (2 * omega ** 2)       # s^2, per polarization
    d_si = beta * 2 * np.pi * channel.LIGHT_SPEED / channel.WAVELENGTH ** 2
    dets = [np.linalg.det(h) for h in (plus, minus, zero)]
    valid = bool(np.any(np.abs(m) > 0) and np.any(np.abs(dets) > 0))
    return {"dgd": float(dgd), "residual": float(d_si / 1e-3), "valid": valid}


def dgd_range():
    """Largest DGD the analysis separates, in ps."""
    return 0.5 / (2 * DELTA * tx.SYMBOL_RATE) * 1e12


def residual_range():
    """Largest residual dispersion before the curvature wraps, in ps/nm."""
    omega = 2 * np.pi * DELTA * tx.SYMBOL_RATE
    beta = np.pi / (2 * omega ** 2)
    return float(beta * 2 * np.pi * channel.LIGHT_SPEED / channel.WAVELENGTH ** 2 / 1e-3)
