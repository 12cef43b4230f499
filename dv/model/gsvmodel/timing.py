# =============================================================================
# timing.py : clock-offset channel and clock-tone detector reference
# =============================================================================

import numpy as np

from . import channel, tx

SYMBOL_PS = 1e12 / tx.SYMBOL_RATE
SPAN = 24


# -----------------------------------------------------------------------------
# Symbols
# -----------------------------------------------------------------------------
def symbols(rng, count, qpsk=False, ring_ratio=2.0):
    """Random points of the link constellation in label order, unit mean power."""
    points, _ = tx.constellation(qpsk, ring_ratio)
    return points[rng.integers(0, points.size, count)]


# -----------------------------------------------------------------------------
# Jones channel with DGD between principal states, sampled at any time
# -----------------------------------------------------------------------------
class Channel:
    """Two transmitted polarizations through V^H, DGD and U."""

    def __init__(self, sx, sy, dgd_ps=0.0, psp_deg=0.0, out_deg=0.0, phi=0.0):
        self.src = np.vstack([sx, sy])
        self.v = channel.rotation(np.deg2rad(psp_deg), np.exp(1j * phi))
        self.u = channel.rotation(np.deg2rad(out_deg), np.exp(-1j * phi))
        self.half = dgd_ps / SYMBOL_PS / 2
        self.z = self.v.conj().T @ self.src

    def _pulse_sum(self, comp, t):
        k0 = np.floor(t).astype(int)
        acc = np.zeros(t.shape, dtype=complex)
        for d in range(-SPAN, SPAN + 1):
            k = k0 + d
            ok = (k >= 0) & (k < comp.size)
            acc[ok] += comp[k[ok]] * tx.rrc_pulse(t[ok] - k[ok])
        return acc

    def sample(self, t):
        """Received X and Y at times t in symbols, noiseless."""
        z0 = self._pulse_sum(self.z[0], t - self.half)
        z1 = self._pulse_sum(self.z[1], t + self.half)
        out = self.u @ np.vstack([z0, z1])
        return out[0], out[1]

    def sample_noisy(self, t, snr_db, rng):
        """Received X and Y with ASE noise at Es/N0 snr_db per polarization."""
        x, y = self.sample(t)
        noisy = channel.add_noise(np.vstack([x, y]), snr_db, rng)
        return noisy[0], noisy[1]


# -----------------------------------------------------------------------------
# Polarization-diverse clock-tone detector
# -----------------------------------------------------------------------------
def tone_matrix(rx, ry, parity0, gain):
    """Clock-tone matrix of one run of samples, parity0 the running parity of rx[0].

    Terms are centred on samples 1 to n - 2 of the run.
    """
    r = np.vstack([rx, ry])
    n = r.shape[1]
    idx = np.arange(1, n - 1)
    sign = np.where((idx + parity0) % 2 == 0, 1.0, -1.0)
    cen = r[:, 1:-1]
    dif = r[:, :-2] - r[:, 2:]
    m = np.zeros((2, 2), dtype=complex)
    for a in range(2):
        for b in range(2):
            inph = np.sum(sign * cen[a] * np.conj(cen[b]))
            quad = np.sum(sign * 0.5 * (dif[a] * np.conj(cen[b]) + cen[a] * np.conj(dif[b])))
            m[a, b] = inph + 1j * gain * quad
    return m


def det2(m):
    return m[0, 0] * m[1, 1] - m[0, 1] * m[1, 0]


def timing_error(m):
    """Timing offset in T/2 samples, in [-1/2, 1/2), from the determinant."""
    return np.angle(det2(m)) / (2 * np.pi)


def centre_power(m):
    """Even minus odd sample power, positive when the even samples are symbol centres."""
    return float(np.real(m[0, 0] + m[1, 1]))
