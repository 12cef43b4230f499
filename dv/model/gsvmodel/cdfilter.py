# =============================================================================
# cdfilter.py : double-precision overlap-save dispersion filter
# =============================================================================

import numpy as np

NFFT = 4096
NNEW = 2048
CD_SCALE_RESET = 0x0778


def coefficients(dispersion, cd_scale=CD_SCALE_RESET, nfft=NFFT):
    """H[k] = exp(-j a D ks^2) (-j)^k, a in units of 2^-40 turn."""
    k = np.arange(nfft)
    ks = np.where(k < nfft // 2, k, k - nfft)
    turns = cd_scale * 2.0 ** -40 * dispersion * ks.astype(float) ** 2
    return np.exp(-2j * np.pi * turns) * (-1j) ** (k % 4)


def overlap_save(samples, dispersion, cd_scale=CD_SCALE_RESET):
    """Filter one polarization block by block.

    The window of block b starts NNEW/2 samples before the block, and with the
    NFFT/4 delay of the coefficients the upper half of the inverse transform
    is block b itself. Samples before the stream are zero.
    """
    h = coefficients(dispersion, cd_scale)
    nblocks = samples.size // NNEW
    padded = np.concatenate([np.zeros(NNEW // 2, complex), samples, np.zeros(NNEW, complex)])
    out = np.zeros(nblocks * NNEW, complex)
    for b in range(nblocks):
        window = padded[b * NNEW:b * NNEW + NFFT]
        result = np.fft.ifft(np.fft.fft(window) * h)
        out[b * NNEW:(b + 1) * NNEW] = result[NFFT - NNEW:]
    return out


def sqnr_db(got, reference):
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(got - reference) ** 2))
