# =============================================================================
# tx.py : superframe, constellations and pulse shaping
# =============================================================================

from dataclasses import dataclass

import numpy as np

SYMBOL_RATE = 85.333e9 / 2
SAMPLE_RATE = 85.333e9
HEADER_LEN = 64
ROLL_OFF = 0.2

KIND_NONE = 0
KIND_HEADER = 1
KIND_PILOT = 2
KIND_DATA = 3


# -----------------------------------------------------------------------------
# Sequence generators
# -----------------------------------------------------------------------------
def lfsr_bits(length, tap, state, count):
    """Fibonacci register, s[1] is bit 0 of state."""
    reg = [(state >> k) & 1 for k in range(length)]
    bits = np.zeros(count, dtype=np.int64)
    for n in range(count):
        new = reg[length - 1] ^ reg[tap - 1]
        bits[n] = new
        reg = [new] + reg[:-1]
    return bits


def pairs_to_index(bits):
    return 2 * bits[0::2] + bits[1::2]


def header_indices():
    x = pairs_to_index(lfsr_bits(7, 6, 0x7F, 2 * HEADER_LEN))
    y = pairs_to_index(lfsr_bits(7, 3, 0x7F, 2 * HEADER_LEN))
    return x, y


def pilot_indices(count):
    x = pairs_to_index(lfsr_bits(9, 5, 0x1FF, 2 * count))
    y = pairs_to_index(lfsr_bits(9, 5, 0x0A5, 2 * count))
    return x, y


# -----------------------------------------------------------------------------
# Constellations
# -----------------------------------------------------------------------------
def ring_radii(ratio):
    inner = np.sqrt(2.0 / (1.0 + ratio * ratio))
    return inner, ratio * inner


def ring_points(qpsk, ratio):
    """Points in angle order (m pi/4, or q pi/2 in QPSK), and the outer radius."""
    if qpsk:
        return np.exp(1j * np.pi / 2 * np.arange(4)), 1.0
    inner, outer = ring_radii(ratio)
    m = np.arange(8)
    radius = np.where(m % 2 == 0, outer, inner)
    return radius * np.exp(1j * np.pi / 4 * m), outer


def random_points(rng, shape, ratio, qpsk=False):
    """Random constellation points at unit mean power and their angle index.

    The index counts quarter turns in QPSK and eighths of a turn in ring
    8QAM, where even indices are on the outer ring.
    """
    if qpsk:
        index = rng.integers(0, 4, size=shape)
        return np.exp(1j * np.pi / 2 * index), index
    inner, outer = ring_radii(ratio)
    index = rng.integers(0, 8, size=shape)
    radius = np.where(index % 2 == 0, outer, inner)
    return radius * np.exp(1j * np.pi / 4 * index), index


def constellation(qpsk, ratio):
    """Points indexed by label, and the outer radius used for header and pilots."""
    points, outer = ring_points(qpsk, ratio)
    index = np.arange(points.size)
    by_label = np.zeros(points.size, complex)
    by_label[index ^ (index >> 1)] = points
    return by_label, outer


def bits_per_symbol(qpsk):
    return 2 if qpsk else 3


def labels_to_bits(labels, qpsk):
    """Bit b0 first."""
    nbits = bits_per_symbol(qpsk)
    return ((labels[:, None] >> np.arange(nbits)[None, :]) & 1).astype(np.int8)


# -----------------------------------------------------------------------------
# Superframe layout
# -----------------------------------------------------------------------------
@dataclass
class Frame:
    pilot_n: int = 64
    frame_k: int = 16
    qpsk: bool = False
    ring_ratio: float = 2.0

    @property
    def length(self):
        return HEADER_LEN + self.frame_k * self.pilot_n

    @property
    def data_per_frame(self):
        return self.frame_k * (self.pilot_n - 1)

    def kinds(self):
        kind = np.full(self.length, KIND_DATA, dtype=np.int8)
        kind[:HEADER_LEN] = KIND_HEADER
        kind[HEADER_LEN::self.pilot_n] = KIND_PILOT
        return kind

    def references(self):
        """QPSK index of header and pilot symbols by position, [2, length], 0 on data."""
        ref = np.zeros((2, self.length), dtype=np.int64)
        hx, hy = header_indices()
        px, py = pilot_indices(self.frame_k)
        ref[0, :HEADER_LEN], ref[1, :HEADER_LEN] = hx, hy
        ref[0, HEADER_LEN::self.pilot_n], ref[1, HEADER_LEN::self.pilot_n] = px, py
        return ref


@dataclass
class Burst:
    frame: Frame
    symbols: np.ndarray      # [2, n] transmitted points
    kinds: np.ndarray        # [n]
    labels: np.ndarray       # [2, n], -1 outside data
    qidx: np.ndarray         # [2, n], QPSK index of header and pilot symbols, -1 elsewhere
    samples: np.ndarray      # [2, 2n] at two samples per symbol

    def data_labels(self):
        mask = self.kinds == KIND_DATA
        return self.labels[:, mask]


def data_index(frame, symbol):
    """Data symbols of the stream ahead of a symbol index."""
    whole, position = divmod(int(symbol), frame.length)
    return whole * frame.data_per_frame + int(np.count_nonzero(frame.kinds()[:position] == KIND_DATA))


def build_symbols(frame, nframes, rng):
    points, outer = constellation(frame.qpsk, frame.ring_ratio)
    nlabel = len(points)
    hx, hy = header_indices()
    px, py = pilot_indices(frame.frame_k)
    kind1 = frame.kinds()
    kinds = np.tile(kind1, nframes)
    n = kinds.size

    qidx = np.full((2, n), -1, dtype=np.int64)
    head = np.tile(np.concatenate([np.ones(HEADER_LEN, bool), np.zeros(frame.length - HEADER_LEN, bool)]), nframes)
    qidx[0, head] = np.tile(hx, nframes)
    qidx[1, head] = np.tile(hy, nframes)
    pil = kinds == KIND_PILOT
    qidx[0, pil] = np.tile(px, nframes)
    qidx[1, pil] = np.tile(py, nframes)

    labels = np.full((2, n), -1, dtype=np.int64)
    data = kinds == KIND_DATA
    labels[:, data] = rng.integers(0, nlabel, size=(2, int(data.sum())))

    symbols = np.zeros((2, n), complex)
    symbols[:, data] = points[labels[:, data]]
    known = qidx >= 0
    symbols[known] = outer * np.exp(1j * np.pi / 2 * qidx[known])
    return symbols, kinds, labels, qidx


# -----------------------------------------------------------------------------
# Pulse shaping
# -----------------------------------------------------------------------------
def rrc_response(nfft, sps=2, beta=ROLL_OFF):
    """Root-raised-cosine amplitude on an nfft grid of the sample rate."""
    f = np.fft.fftfreq(nfft) * sps          # in units of symbol rate
    af = np.abs(f)
    lo = (1 - beta) / 2
    hi = (1 + beta) / 2
    h = np.zeros(nfft)
    h[af <= lo] = 1.0
    band = (af > lo) & (af < hi)
    h[band] = np.sqrt(0.5 * (1 + np.cos(np.pi / beta * (af[band] - lo))))
    return h


def rrc_pulse(t, beta=ROLL_OFF):
    """Unit-energy root-raised-cosine pulse, t in symbols."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    near0 = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * beta * t) - 1) < 1e-9
    rest = ~(near0 | edge)
    out[near0] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    tr = t[rest]
    out[rest] = (np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))) \
        / (np.pi * tr * (1 - (4 * beta * tr) ** 2))
    return out


def shape(symbols, sps=2):
    """Circular RRC shaping over the whole burst; unit energy per symbol."""
    n = symbols.shape[-1] * sps
    up = np.zeros(symbols.shape[:-1] + (n,), complex)
    up[..., ::sps] = symbols
    h = rrc_response(n, sps)
    out = np.fft.ifft(np.fft.fft(up, axis=-1) * h, axis=-1)
    return out * np.sqrt(sps)


def transmit(frame, nframes, seed):
    rng = np.random.default_rng(seed)
    symbols, kinds, labels, qidx = build_symbols(frame, nframes, rng)
    return Burst(frame, symbols, kinds, labels, qidx, shape(symbols))
