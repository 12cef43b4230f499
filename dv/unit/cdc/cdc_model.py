# =============================================================================
# cdc_model.py : overlap-save reference and stimulus for the compensator
# =============================================================================

import numpy as np

NFFT = 4096
NNEW = 2048
SMP_MAX = 511
SCALE_DEFAULT = None  # filled in below
FS = 85.33e9
WAVELENGTH = 1550e-9
LIGHT = 299792458.0


def scale_default():
    """Scale register for 1550 nm at 85.33 GS/s, LSB 2^-40 turn per ps/nm bin^2."""
    bin_hz = FS / NFFT
    radians = np.pi * WAVELENGTH ** 2 * bin_hz ** 2 * 1e-3 / LIGHT
    return int(round(radians / (2 * np.pi) * 2 ** 40))


SCALE_DEFAULT = scale_default()


def radians_per_unit(scale):
    return 2 * np.pi * scale * 2.0 ** -40


def coefficients(disp, scale):
    k = np.arange(NFFT)
    ks = np.where(k < NFFT // 2, k, k - NFFT).astype(float)
    return np.exp(-1j * radians_per_unit(scale) * disp * ks ** 2) * (-1j) ** (k % 4)


def fft_latency(p):
    fft_w = 4 * p
    fft_t = NFFT // fft_w
    temporal = 0
    delay = 1
    while delay < fft_t:
        temporal += delay + 1 + (2 if delay > 1 else 0)
        delay *= 2
    spatial = 0
    span = 1
    while span < fft_w:
        spatial += 1 + (2 if span > 1 else 0)
        span *= 2
    return temporal + 2 + spatial


def gen_latency(p):
    """Cycles from gen_start to gen_done, from the latency table of the specification."""
    return {16: 278, 128: 44}[p]


def unit_latency(p):
    fft_t = NFFT // (4 * p)
    return fft_t + 8 + 2 * fft_latency(p)


def rrc_taps(rolloff, sps, span):
    t = np.arange(-span * sps, span * sps + 1) / sps
    taps = np.zeros_like(t)
    for i, x in enumerate(t):
        if abs(x) < 1e-12:
            taps[i] = 1 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(x) - 1 / (4 * rolloff)) < 1e-9:
            taps[i] = rolloff / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                                              + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            taps[i] = (np.sin(np.pi * x * (1 - rolloff)) + 4 * rolloff * x * np.cos(np.pi * x * (1 + rolloff))) \
                / (np.pi * x * (1 - (4 * rolloff * x) ** 2))
    return taps / np.sqrt(np.sum(taps ** 2))


def line_signal(rng, samples, disp, offset_hz, scale, rms=120.0, angle=0.0, dgd=0.0):
    """Two polarizations of 2 samples per symbol RRC 0.2, offset and dispersed.

    angle and dgd (in samples) give a polarization rotation with differential
    group delay between its principal states.
    """
    taps = rrc_taps(0.2, 2, 32)
    symbols = samples // 2 + 64
    spectra = []
    for _ in range(2):
        points = np.exp(1j * np.pi / 4 * rng.integers(0, 8, symbols)) * np.where(
            rng.integers(0, 2, symbols) == 1, 1.0, 0.5)
        upsampled = np.zeros(2 * symbols, dtype=complex)
        upsampled[::2] = points
        shaped = np.convolve(upsampled, taps, mode="same")[:samples]
        shaped = shaped * np.exp(2j * np.pi * offset_hz / FS * np.arange(samples))
        spectra.append(np.fft.fft(shaped))
    m = np.fft.fftfreq(samples) * samples
    omega = 2 * np.pi * m / samples
    c, s = np.cos(angle), np.sin(angle)
    first = c * spectra[0] + s * spectra[1]
    second = -s * spectra[0] + c * spectra[1]
    first = first * np.exp(-0.5j * omega * dgd)
    second = second * np.exp(0.5j * omega * dgd)
    spectra = [c * first - s * second, s * first + c * second]
    out = []
    for spectrum in spectra:
        bins = m * NFFT / samples
        shaped = np.fft.ifft(spectrum * np.exp(1j * radians_per_unit(scale) * disp * bins ** 2))
        shaped *= rms / np.sqrt(np.mean(np.abs(shaped) ** 2) / 2)
        quantized = np.clip(np.round(shaped.real), -SMP_MAX - 1, SMP_MAX) \
            + 1j * np.clip(np.round(shaped.imag), -SMP_MAX - 1, SMP_MAX)
        out.append(quantized)
    return out


def overlap_save_block(record, start, taps_spectrum):
    """Block starting at sample start, window from NNEW/2 before it."""
    window = record[start - NNEW // 2:start - NNEW // 2 + NFFT]
    return np.fft.ifft(np.fft.fft(window) * taps_spectrum)[NFFT // 2:]


class Framer:
    """Block phase and primed state of the input stream, per the specification."""

    def __init__(self, p):
        self.fft_t = NFFT // (4 * p)
        self.reset()

    def reset(self):
        self.phase = 0
        self.parity = 0
        self.synced = False
        self.primed = [False, False]
        self.ready = [False, False]
        self.scan_hold = False

    def step(self, blk_start, scan_en, bank_ready=True):
        """Returns whether this beat may be valid, then advances one cycle.

        A block begins at a start, or where the phase wraps without one. A block
        passes only if it is primed, not scanned and its bank was ready at its start.
        """
        if blk_start:
            primed = self.synced and self.phase == 0
            self.parity ^= 1
            self.primed[self.parity] = primed
            self.ready[self.parity] = bank_ready
            self.synced = True
            self.phase = 1 % self.fft_t
            self.scan_hold = scan_en
            scanning = scan_en
        else:
            if self.synced and self.phase == 0:
                self.primed[self.parity ^ 1] = self.primed[self.parity]
                self.ready[self.parity ^ 1] = self.ready[self.parity]
                self.parity ^= 1
            primed = self.primed[self.parity]
            self.phase = (self.phase + 1) % self.fft_t
            scanning = self.scan_hold
        return primed and self.ready[self.parity] and not scanning


def scan_metric(records, starts, transform_shift=6, in_shift=4, product_frac=12, metric_shift=8,
                pool=8):
    """Pooled clock-tone metric over the given blocks, in the unit's own scaling.

    Blocks alternate between the xx, yy products and the xy, yx products, each
    formed as conj(X_a[k]) X_b[k + NFFT/2] so that the candidate grows with
    the dispersion.
    """
    metric = np.zeros(NFFT // pool)
    half = NFFT // 2
    for index, start in enumerate(starts):
        spectra = [np.fft.fft(r[start - NNEW // 2:start - NNEW // 2 + NFFT] * 2 ** in_shift)
                   / 2 ** transform_shift for r in records]
        pairs = [(0, 0), (1, 1)] if index % 2 == 0 else [(0, 1), (1, 0)]
        for a, b in pairs:
            product = np.zeros(NFFT, dtype=complex)
            product[:half] = np.conj(spectra[a][:half]) * spectra[b][half:] / 2 ** product_frac
            times = np.fft.ifft(product) * NFFT / 2 ** transform_shift
            power = np.abs(times) ** 2 / 2 ** metric_shift
            metric += power.reshape(-1, pool).sum(axis=1)
    return metric


def scan_candidate(disp, scale, pool=8):
    """Candidate where the metric of a channel with this dispersion peaks."""
    n = (scale * disp * 2.0 ** -16) % NFFT
    return int(n // pool)
