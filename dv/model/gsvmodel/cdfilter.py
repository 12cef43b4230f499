# =============================================================================
# cdfilter.py : dispersion compensator, overlap-save, framing and scan
# =============================================================================

import numpy as np

from . import tx

NFFT = 4096
NNEW = 2048
CD_SCALE_RESET = 0x0778


# -----------------------------------------------------------------------------
# Coefficients and overlap-save in double precision
# -----------------------------------------------------------------------------
def coefficients(dispersion, cd_scale=CD_SCALE_RESET, nfft=NFFT, matched=True):
    """H[k] = M[k] exp(-j a D ks^2) (-j)^k, a in units of 2^-40 turn.

    M is the receive matched filter, a root-raised cosine of unit gain in
    its flat passband. matched=False leaves it out.
    """
    k = np.arange(nfft)
    ks = np.where(k < nfft // 2, k, k - nfft)
    turns = cd_scale * 2.0 ** -40 * dispersion * ks.astype(float) ** 2
    gain = tx.rrc_response(nfft) if matched else np.ones(nfft)
    return gain * np.exp(-2j * np.pi * turns) * (-1j) ** (k % 4)


def matched_filter(samples):
    """The matched filter of the compensator over a whole record, circularly."""
    n = samples.shape[-1]
    return np.fft.ifft(np.fft.fft(samples, axis=-1) * tx.rrc_response(n), axis=-1)


def block(record, start, spectrum):
    """Block starting at sample start, its window from NNEW/2 samples before it.

    With the NFFT/4 delay of the coefficients the upper half of the inverse
    transform is the block itself.
    """
    window = record[start - NNEW // 2:start - NNEW // 2 + NFFT]
    return np.fft.ifft(np.fft.fft(window) * spectrum)[NFFT - NNEW:]


def overlap_save(samples, dispersion, cd_scale=CD_SCALE_RESET, matched=True):
    """Filter one polarization block by block, zeros before the stream."""
    h = coefficients(dispersion, cd_scale, matched=matched)
    nblocks = samples.size // NNEW
    padded = np.concatenate([np.zeros(NNEW // 2, complex), samples, np.zeros(NNEW, complex)])
    out = np.zeros(nblocks * NNEW, complex)
    for b in range(nblocks):
        out[b * NNEW:(b + 1) * NNEW] = block(padded, b * NNEW + NNEW // 2, h)
    return out


def sqnr_db(got, reference):
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(got - reference) ** 2))


# -----------------------------------------------------------------------------
# Latency
# -----------------------------------------------------------------------------
def fft_latency(p):
    fft_w = 4 * p
    fft_t = NFFT // fft_w
    temporal = 0
    delay = 1
    while delay < fft_t:
        temporal += delay + 1 + (2 if delay > 2 else 1 if delay == 2 else 0)
        delay *= 2
    spatial = 0
    span = 1
    while span < fft_w:
        spatial += 1 + (2 if span > 2 else 0)
        span *= 2
    return temporal + 2 + spatial


def gen_latency(p):
    """Cycles from gen_start to gen_done, from the latency table."""
    return {16: 91, 128: 49}[p]


def unit_latency(p):
    fft_t = NFFT // (4 * p)
    return fft_t + 9 + 2 * fft_latency(p)


# -----------------------------------------------------------------------------
# Block framing and sideband
# -----------------------------------------------------------------------------
class Framer:
    """Block phase, set and primed state of the input stream."""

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


# -----------------------------------------------------------------------------
# Blind scan
# -----------------------------------------------------------------------------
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


# -----------------------------------------------------------------------------
# Transform core data order and rounding noise
# -----------------------------------------------------------------------------
def bit_reverse(value, width):
    return int(f"{value:0{width}b}"[::-1], 2) if width else 0


def permuted_rows(spectrum, fft_w, fft_t):
    """Row j holds bins bitrev(j) + fft_t k2, k2 = 0 .. fft_w - 1."""
    width = fft_t.bit_length() - 1
    rows = np.empty((fft_t, fft_w), dtype=complex)
    for j in range(fft_t):
        rows[j] = spectrum[bit_reverse(j, width) + fft_t * np.arange(fft_w)]
    return rows


def noise_bound(p, inverse):
    """Output noise power per component predicted from the rounding points.

    A shifted butterfly rounds to half an LSB (variance 1/8), a twiddle
    multiply to one LSB (variance 1/12). Later stages double the power, and a
    shifted one then quarters it.
    """
    fft_w = 4 * p
    fft_t = NFFT // fft_w
    t_bits = fft_t.bit_length() - 1
    w_bits = fft_w.bit_length() - 1
    stages = []  # (twiddle after the stage) in processing order
    temporal = [d > 2 for d in (fft_t >> (s + 1) for s in range(t_bits))]
    spatial = [(fft_w >> (s + 1)) > 2 for s in range(w_bits)]
    if not inverse:
        stages = temporal[:-1] + [True] + spatial
    else:
        # the inverse multiplies ahead of a stage: fold it onto the stage before
        dit = [(1 << s) > 2 for s in range(t_bits)]
        stages = spatial[:-1] + [True] + dit[1:] + [False]
    power = 0.0
    for index, twiddle_after in enumerate(stages):
        gain = 0.5 if index % 2 == 1 else 2.0
        power = power * gain + (0.125 if index % 2 == 1 else 0.0)
        if twiddle_after:
            power += 1.0 / 12.0
    return power
