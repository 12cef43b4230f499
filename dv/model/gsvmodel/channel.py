# =============================================================================
# channel.py : fibre, receiver front-end and ADC impairments
# =============================================================================

import json
from dataclasses import dataclass, field, asdict
from pathlib import Path

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from . import tx

LIGHT_SPEED = 299792458.0
WAVELENGTH = 1550e-9


@dataclass
class Link:
    dispersion: float = 0.0        # ps/nm
    dgd: float = 0.0               # ps
    psp_angle: float | None = None  # degrees, random if None
    mixing: bool = True            # random output rotation
    rotation_rate: float = 0.0     # rad per microsecond, time-varying rotation
    rotation_steps: list = field(default_factory=list)  # [symbol, rad per microsecond from there on]
    dispersion_drift: list = field(default_factory=list)  # [symbol, ps/nm added], linear between points
    linewidth: float = 0.0         # Hz, combined
    freq_offset: float = 0.0       # Hz
    snr: float | None = None       # dB, Es/N0 per polarization, noiseless if None
    clock_ppm: float = 0.0
    clock_steps: list = field(default_factory=list)  # [ADC sample, ppm from there on]
    jitter_ui: float = 0.0         # sinusoidal sampling jitter, peak, in symbols
    jitter_hz: float = 0.0
    adc_rms: float = 32.0          # LSB per real lane at the ADC
    adc_bits: int = 8
    phase_steps: list = field(default_factory=list)  # symbols where the transmit phase steps by pi/2
    fade: list = field(default_factory=list)  # [first, last) symbol with the second input extinguished
    iq_gain: tuple = (1.0, 1.0)    # Q over I amplitude, X and Y
    iq_phase: tuple = (0.0, 0.0)   # Q axis error, degrees, X and Y
    lane_skew: tuple = (0.0, 0.0, 0.0, 0.0)  # XI, XQ, YI, YQ delay, samples
    lane_dc: tuple = (0.0, 0.0, 0.0, 0.0)    # XI, XQ, YI, YQ offset, LSB
    transients: list = field(default_factory=list)  # [first sample, samples, amplitude gain]


@dataclass
class Case:
    name: str
    seed: int = 1
    frames: int = 4
    frame: tx.Frame = field(default_factory=tx.Frame)
    link: Link = field(default_factory=Link)
    extra: dict = field(default_factory=dict)

    @staticmethod
    def load(path):
        raw = json.loads(Path(path).read_text())
        frame = tx.Frame(**raw.pop("frame", {}))
        link = Link(**raw.pop("link", {}))
        known = {"name", "seed", "frames"}
        extra = {k: raw.pop(k) for k in list(raw) if k not in known}
        return Case(frame=frame, link=link, extra=extra, **raw)

    def to_dict(self):
        return {"name": self.name, "seed": self.seed, "frames": self.frames,
                "frame": asdict(self.frame), "link": asdict(self.link), **self.extra}


# -----------------------------------------------------------------------------
# Linear fibre response
# -----------------------------------------------------------------------------
def dispersion_phase(dispersion, nfft, fs=tx.SAMPLE_RATE):
    """Phase of the fibre response at each FFT bin, radians."""
    f = np.fft.fftfreq(nfft) * fs
    d_si = dispersion * 1e-3   # ps/nm to s/m^2
    return np.pi * WAVELENGTH ** 2 * d_si * f * f / LIGHT_SPEED


def random_unitary(rng):
    a = rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2))
    q, r = np.linalg.qr(a)
    return q * (np.diag(r) / np.abs(np.diag(r)))


def rotation(theta, phase=None):
    """Rotation by theta, with the unit phase factor phase between the axes if given."""
    c, s = np.cos(theta), np.sin(theta)
    if phase is None:
        return np.array([[c, -s], [s, c]])
    return np.array([[c, -s * np.conj(phase)], [s * phase, c]])


def psp_rotation(angle_deg, rng):
    """Input to principal states: real rotation by angle with a random phase."""
    return rotation(np.radians(angle_deg), np.exp(1j * rng.uniform(0, 2 * np.pi)))


def dgd_response(freq, delay):
    """Delays of minus and plus half the DGD on the two principal axes, per frequency."""
    return np.stack([np.exp(-1j * np.pi * freq * delay), np.exp(1j * np.pi * freq * delay)])


def fibre(samples, link, rng, fs=tx.SAMPLE_RATE):
    n = samples.shape[-1]
    spec = np.fft.fft(samples, axis=-1)
    f = np.fft.fftfreq(n) * fs

    spec = spec * np.exp(1j * dispersion_phase(link.dispersion, n, fs))[None, :]

    if link.psp_angle is None:
        into = random_unitary(rng)
    else:
        into = psp_rotation(link.psp_angle, rng)
    # Without mixing the receiver sees the launch axes, so only the DGD couples
    # the polarizations.
    out = random_unitary(rng) if link.mixing else into.conj().T
    spec = np.einsum("ij,jn->in", into, spec)
    spec = dgd_response(f, link.dgd * 1e-12) * spec
    spec = np.einsum("ij,jn->in", out, spec)
    result = np.fft.ifft(spec, axis=-1)

    if link.rotation_rate or link.rotation_steps:
        angle = rotation_angle(n, link, fs)
        c, s = np.cos(angle), np.sin(angle)
        x, y = result
        result = np.stack([c * x - s * y, s * x + c * y])
    return result


def rotation_angle(n, link, fs=tx.SAMPLE_RATE):
    """Rotation angle at every line sample, continuous across the rate steps."""
    rate = np.full(n, link.rotation_rate * 1e6 / fs)
    for symbol, value in sorted(link.rotation_steps):
        rate[2 * int(symbol):] = value * 1e6 / fs
    return np.concatenate([[0.0], np.cumsum(rate[:-1])])


# -----------------------------------------------------------------------------
# Dispersion that changes with time
# -----------------------------------------------------------------------------
DRIFT_BLOCK = 2048


def drift_values(count, points, block=DRIFT_BLOCK):
    """Added dispersion of each block, taken at its middle symbol."""
    symbols = (np.arange(count) * block + block // 2) / 2
    first, values = zip(*sorted((float(a), float(b)) for a, b in points))
    return np.interp(symbols, first, values)


def drifting_dispersion(samples, points, block=DRIFT_BLOCK, fs=tx.SAMPLE_RATE):
    """Overlap-save with one dispersion value per block of line samples.

    The guard on each side covers half the delay spread of the largest value
    over the whole sampled band, so every kept sample sees its block's
    response alone. The input wraps, as the fixed dispersion's FFT does.
    """
    n = samples.shape[-1]
    count = -(-n // block)
    values = drift_values(count, points, block)
    largest = np.max(np.abs(values))
    spread = WAVELENGTH ** 2 * largest * 1e-3 * fs * fs / LIGHT_SPEED
    guard = 1 << int(np.ceil(np.log2(spread / 2 + 64)))
    size = block + 2 * guard
    unit = dispersion_phase(1.0, size, fs)
    index = np.arange(-guard, count * block + guard) % n
    out = np.empty((2, count * block), complex)
    chunk = max(1, (1 << 22) // size)
    for first in range(0, count, chunk):
        last = min(first + chunk, count)
        starts = np.arange(first, last) * block
        rows = samples[:, index[starts[:, None] + np.arange(size)]]
        spectrum = np.fft.fft(rows, axis=-1) * np.exp(1j * values[first:last, None] * unit)[None]
        out[:, first * block:last * block] = np.fft.ifft(spectrum, axis=-1)[..., guard:guard + block].reshape(2, -1)
    return out[:, :n]


def polarization_fade(samples, first, last, ramp=256):
    """Extinguish the second receiver input between two symbols.

    Both equalizer outputs can then only lock to the first input, which is the
    case the singularity test exists for. The edges ramp over a few hundred
    samples so that no step reaches the front end.
    """
    gain = np.ones(samples.shape[-1])
    a, b = 2 * first, min(2 * last, gain.size)
    gain[a:b] = 0.0
    edge = 0.5 + 0.5 * np.cos(np.linspace(0, np.pi, ramp))
    gain[max(a - ramp, 0):a] = edge[ramp - (a - max(a - ramp, 0)):]
    gain[b:b + ramp] = edge[::-1][:gain[b:b + ramp].size]
    out = samples.copy()
    out[1] = out[1] * gain
    return out


# -----------------------------------------------------------------------------
# Clock offset
# -----------------------------------------------------------------------------
KERNEL_PHASES = 16384
INTERPOLATE_CHUNK = 4096
_kernel_tables = {}


def kernel_table(taps):
    """Windowed-sinc taps on a grid of fractional delays from 0 to 1, one row per step."""
    if taps not in _kernel_tables:
        half = taps // 2
        frac = np.arange(KERNEL_PHASES + 1) / KERNEL_PHASES
        arg = np.arange(-half + 1, half + 1)[None, :] - frac[:, None]
        _kernel_tables[taps] = np.sinc(arg) * _kaiser(arg, half)
    return _kernel_tables[taps]


def kernel_rows(frac, taps):
    """Taps for each fractional delay, cubic through four table rows.

    The four rows stay inside the table at both ends, because the window is
    clipped just outside it and a stencil across the clip loses accuracy.
    """
    table = kernel_table(taps)
    scaled = frac * KERNEL_PHASES
    first = np.clip(np.floor(scaled).astype(np.int64) - 1, 0, KERNEL_PHASES - 3)
    u = scaled - first
    weights = np.stack([-(u - 1) * (u - 2) * (u - 3) / 6, u * (u - 2) * (u - 3) / 2,
                        -u * (u - 1) * (u - 3) / 2, u * (u - 1) * (u - 2) / 6], axis=1)
    return np.einsum("cr,crk->ck", weights, table[first[:, None] + np.arange(4)])


def interpolate(samples, positions, taps=64):
    """Windowed-sinc values at fractional positions; indices wrap.

    The kernel comes from a table of fractional delays rather than a Bessel
    function per tap and sample. The table step keeps the cubic error below
    the rounding of the taps themselves.
    """
    n = samples.shape[-1]
    half = taps // 2
    lead = samples.shape[:-1]
    rows = samples.reshape(-1, n)
    parts = np.concatenate([rows.real, rows.imag]) if np.iscomplexobj(rows) else rows.astype(float)
    padded = parts[:, np.arange(-half + 1, n + half) % n]
    windows = sliding_window_view(padded, taps, axis=-1)

    base = np.floor(positions).astype(np.int64)
    frac = positions - base
    base %= n
    out = np.empty((parts.shape[0], positions.size))
    for first in range(0, positions.size, INTERPOLATE_CHUNK):
        span = slice(first, first + INTERPOLATE_CHUNK)
        kernel = kernel_rows(frac[span], taps)
        out[:, span] = np.einsum("rck,ck->rc", windows[:, base[span], :], kernel)

    if np.iscomplexobj(rows):
        count = rows.shape[0]
        out = out[:count] + 1j * out[count:]
    return out.astype(complex).reshape(lead + (positions.size,))


def resample(samples, ppm, taps=64):
    """ADC clock (1 + ppm) times slower than the line grid; the tail is cut."""
    n = samples.shape[-1]
    ratio = 1.0 + ppm * 1e-6
    count = int(np.floor((n - taps) / ratio))
    return interpolate(samples, np.arange(count) * ratio, taps)


def clock_positions(n, link, taps=64):
    """Line-grid time of every ADC sample under offset steps and sinusoidal jitter.

    Each step changes the offset from its ADC sample on without a phase jump.
    The jitter is given in symbols, two line samples each.
    """
    rates = [link.clock_ppm] + [ppm for _, ppm in link.clock_steps]
    count = int(np.floor((n - taps - 4 * link.jitter_ui) / (1.0 + max(rates) * 1e-6)))
    index = np.arange(count)
    step = np.full(count, 1.0 + link.clock_ppm * 1e-6)
    for first, ppm in sorted(link.clock_steps):
        step[int(first):] = 1.0 + ppm * 1e-6
    positions = np.concatenate([[0.0], np.cumsum(step[:-1])])
    if link.jitter_ui:
        positions += 2 * link.jitter_ui * np.sin(2 * np.pi * link.jitter_hz / tx.SAMPLE_RATE * index)
    return positions[positions < n - taps]


def _kaiser(arg, half, beta=8.0):
    x = np.clip(arg / half, -1, 1)
    return np.i0(beta * np.sqrt(1 - x * x)) / np.i0(beta)


# -----------------------------------------------------------------------------
# Carrier, noise and ADC
# -----------------------------------------------------------------------------
def carrier(samples, link, rng, fs=tx.SAMPLE_RATE):
    n = samples.shape[-1]
    t = np.arange(n) / fs
    phase = 2 * np.pi * link.freq_offset * t
    if link.linewidth:
        steps = rng.normal(scale=np.sqrt(2 * np.pi * link.linewidth / fs), size=n)
        phase = phase + np.cumsum(steps)
    phase = phase + rng.uniform(0, 2 * np.pi)
    return samples * np.exp(1j * phase)[None, :], phase


def add_noise(samples, snr_db, rng):
    """Es/N0 per polarization for unit symbol energy at two samples per symbol."""
    if snr_db is None:
        return samples
    variance = 10 ** (-snr_db / 10)
    noise = rng.normal(size=samples.shape) + 1j * rng.normal(size=samples.shape)
    return samples + noise * np.sqrt(variance / 2)


def receiver_lanes(samples, link):
    """Real lanes of the coherent receiver: IQ imbalance and lane skew."""
    lanes = []
    for pol in range(2):
        phase = np.radians(link.iq_phase[pol])
        i_part = samples[pol].real
        q_part = link.iq_gain[pol] * (np.cos(phase) * samples[pol].imag + np.sin(phase) * samples[pol].real)
        lanes += [i_part, q_part]
    lanes = np.stack(lanes)
    f = np.fft.fftfreq(lanes.shape[-1])
    for lane, skew in enumerate(link.lane_skew):
        if skew:
            lanes[lane] = np.fft.ifft(np.fft.fft(lanes[lane]) * np.exp(-2j * np.pi * f * skew)).real
    return lanes


def quantize(samples, link):
    """Scale to adc_rms LSB per real lane, add the lane offsets, round, clip."""
    top = 2 ** (link.adc_bits - 1)
    rms = np.sqrt(np.mean(np.abs(samples) ** 2) / 2)
    lanes = receiver_lanes(samples * (link.adc_rms / rms), link)
    lanes = lanes + np.asarray(link.lane_dc, dtype=float)[:, None]
    for first, count, gain in link.transients:
        lanes[:, first:first + count] *= gain
    return np.clip(np.round(lanes), -top, top - 1).astype(np.int64)


# -----------------------------------------------------------------------------
# ADC gaps
# -----------------------------------------------------------------------------
def gap_pattern(period, shortest, longest, beats):
    """(stimulus beat, cycles) of each gap that comes before stimulus beat beats.

    A gap opens every period cycles of the ADC stream, gap cycles included,
    the first one ahead of stimulus beat 0. Its length steps from shortest to
    longest and round again. The stimulus pauses in a gap, so the beat is the
    one sent in the first valid cycle after it.
    """
    gaps = []
    beat = 0
    while beat < beats:
        length = shortest + len(gaps) % (longest - shortest + 1)
        gaps.append((beat, length))
        beat += period - length
    return gaps


def write_gaps(gaps, folder):
    """One gap a line: the stimulus beat it comes before, then its length in cycles."""
    (Path(folder) / "adc_gaps.txt").write_text("".join(f"{beat} {length}\n" for beat, length in gaps))


def insert_gaps(lanes, gaps, p):
    """The lanes as the front end takes them, a zero beat in every gap cycle, and the valid flag of each sample."""
    per_cycle = 2 * p
    beats = lanes.shape[-1] // per_cycle
    kept = [(beat, length) for beat, length in gaps if beat < beats]
    valid = np.ones(beats + sum(length for _, length in kept), bool)
    for index, (beat, length) in enumerate(kept):
        first = beat + sum(length for _, length in kept[:index])
        valid[first:first + length] = False
    stream = np.zeros((lanes.shape[0], valid.size, per_cycle), lanes.dtype)
    stream[:, valid] = lanes[:, :beats * per_cycle].reshape(lanes.shape[0], beats, per_cycle)
    return stream.reshape(lanes.shape[0], -1), np.repeat(valid, per_cycle)


# -----------------------------------------------------------------------------
# Symbol-rate channel at the frame-sync input
# -----------------------------------------------------------------------------
def symbol_channel(symbols, swap, quarters, wander, snr_db, delay, rng):
    """What the equalizer and carrier loops may leave for frame sync.

    symbols: [2, n] transmitted points. swap exchanges the polarizations,
    quarters [2, n] is the quarter-turn count of each received polarization
    (its quadrant and any slip), wander a residual phase in radians, and
    delay [2] whole symbols of noise ahead of each polarization.
    """
    sent = symbols[::-1] if swap else symbols
    n = symbols.shape[-1]
    out = np.zeros((2, n), complex)
    for pol in range(2):
        z = sent[pol] * 1j ** (np.asarray(quarters[pol]) % 4) * np.exp(1j * np.asarray(wander))
        z = add_noise(z, snr_db, rng)
        out[pol] = np.concatenate([rng.normal(size=delay[pol]) * 0.5 + 0j, z])[:n]
    return out


# -----------------------------------------------------------------------------
# Whole channel
# -----------------------------------------------------------------------------
@dataclass
class Capture:
    burst: tx.Burst
    analog: np.ndarray        # [2, n] before quantization
    lanes: np.ndarray         # [4, n] ADC codes
    phase: np.ndarray         # carrier phase per output sample
    clean: np.ndarray = None  # [2, n] before the noise
    noise_state: dict = None  # generator state at the noise draw


def run(case):
    rng = np.random.default_rng(case.seed + 1000003)
    burst = tx.transmit(case.frame, case.frames, case.seed)
    link = case.link
    signal = burst.samples.copy()

    # Steps go on the transmit laser, ahead of the fibre, so that dispersion
    # compensation leaves them sharp and a step lands on one symbol.
    for symbol in link.phase_steps:
        signal[:, 2 * symbol:] *= 1j
    signal = fibre(signal, link, rng)
    if link.dispersion_drift:
        signal = drifting_dispersion(signal, link.dispersion_drift)
    if link.fade:
        signal = polarization_fade(signal, *link.fade)
    if link.clock_steps or link.jitter_ui:
        signal = interpolate(signal, clock_positions(signal.shape[-1], link))
    elif link.clock_ppm:
        signal = resample(signal, link.clock_ppm)
    clean, phase = carrier(signal, link, rng)
    state = rng.bit_generator.state
    signal = add_noise(clean, link.snr, rng)
    return Capture(burst, signal, quantize(signal, link), phase, clean, state)


def with_snr(capture, link, snr):
    """The capture again at another SNR, with the same noise draw scaled.

    This is what run gives for the link with only its SNR changed, without
    repeating the fibre and clock steps.
    """
    rng = np.random.Generator(np.random.PCG64())
    rng.bit_generator.state = capture.noise_state
    signal = add_noise(capture.clean, snr, rng)
    return Capture(capture.burst, signal, quantize(signal, link), capture.phase, capture.clean,
                   capture.noise_state)


# -----------------------------------------------------------------------------
# Files for the testbench
# -----------------------------------------------------------------------------
LANE_NAMES = ("xi", "xq", "yi", "yq")


def write_lanes(lanes, folder, p):
    """One line per cycle per lane: 2P bytes as one hex word, sample 0 lowest."""
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    per_cycle = 2 * p
    cycles = lanes.shape[1] // per_cycle
    codes = (lanes[:, :cycles * per_cycle] & 0xFF).astype(np.uint8)
    for lane, name in enumerate(LANE_NAMES):
        rows = codes[lane].reshape(cycles, per_cycle)[:, ::-1]
        text = "\n".join(row.tobytes().hex() for row in rows)
        (folder / f"adc_{name}.hex").write_text(text + "\n")
    return cycles


def write_bits(burst, folder):
    """Data-symbol labels of both polarizations, one symbol a line, in stream order."""
    folder = Path(folder)
    labels = burst.data_labels()
    lines = [f"{x:x} {y:x}" for x, y in labels.T]
    (folder / "tx_labels.txt").write_text("\n".join(lines) + "\n")
    return labels.shape[1]


# -----------------------------------------------------------------------------
# Equalizer channel: symbols, pulse, polarization mixing, DGD and noise at T/2
# -----------------------------------------------------------------------------
EQ_ROLL_OFF = 0.2


def eq_symbols(rng, fmt, count, ratio=2.0):
    """QPSK or ring 8QAM at unit mean power, and the symbol labels."""
    return tx.random_points(rng, (2, count), ratio, fmt == "qpsk")


def raised_cosine(span, roll_off=EQ_ROLL_OFF):
    t = np.arange(-2 * span, 2 * span + 1) / 2.0
    with np.errstate(divide="ignore", invalid="ignore"):
        pulse = np.sinc(t) * np.cos(np.pi * roll_off * t) / (1 - (2 * roll_off * t) ** 2)
    edge = np.isclose(np.abs(2 * roll_off * t), 1.0)
    pulse[edge] = np.pi / 4 * np.sinc(1 / (2 * roll_off))
    return pulse


def unit_rotation(rng):
    """Random 2x2 unitary from one complex unit vector."""
    a = rng.normal(size=2) + 1j * rng.normal(size=2)
    a /= np.linalg.norm(a)
    return np.array([[a[0], -np.conj(a[1])], [a[1], np.conj(a[0])]])


def real_rotation(angle):
    return rotation(angle)


def eq_channel(symbols, rng, u_in, u_out, dgd, snr_db, rms):
    """symbols: (2, n). Returns (2, 2n) received T/2 samples, symbol n at 2n.
    dgd is in T/2 samples, split over the two principal axes."""
    count = symbols.shape[1]
    up = np.zeros((2, 2 * count), dtype=complex)
    up[:, ::2] = symbols
    pulse = raised_cosine(16)
    shaped = np.array([np.convolve(up[p], pulse)[len(pulse) // 2:len(pulse) // 2 + 2 * count]
                       for p in range(2)])
    mixed = u_in @ shaped
    spectrum = np.fft.fft(mixed, axis=1) * dgd_response(np.fft.fftfreq(2 * count), dgd)
    received = u_out @ np.fft.ifft(spectrum, axis=1)
    power = np.mean(np.abs(received) ** 2)
    noise = np.sqrt(power / 2 * 10 ** (-snr_db / 10))
    received = received + noise * (rng.normal(size=received.shape)
                                   + 1j * rng.normal(size=received.shape))
    received *= rms / np.sqrt(np.mean(np.abs(received) ** 2))
    return received
