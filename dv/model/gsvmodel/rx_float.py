# =============================================================================
# rx_float.py : double-precision receiver chain
# =============================================================================

from dataclasses import dataclass, field

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from . import carrier, channel, equalizer, tx


@dataclass
class Settings:
    dispersion: float = 0.0       # ps/nm, programmed
    matched: bool = False         # receive filter after the compensation
    aligned: bool = False         # the receiver's own adaptation instead of the block equalizer
    tone_block: int = 512         # samples per clock-tone estimate
    tone_smooth: int = 33         # blocks in the timing smoother
    taps: int = 15
    block: int = 16               # symbols per tap update
    cma_step: float = 2e-3
    rde_step: float = 1e-3
    dd_step: float = 1e-3
    cma_symbols: int = 16384
    adapt: equalizer.AdaptSettings = field(default_factory=equalizer.AdaptSettings)
    foe_window: int = 4096
    cpe_window: int = 64          # PS_CPE reset values
    cpe_window2: int = 32
    header_thresh: float = 40.0


@dataclass
class Result:
    symbols: np.ndarray = None    # [2, n] carrier-recovered, polarization and quadrant resolved
    kinds: np.ndarray = None      # [n]
    frame_start: np.ndarray = None  # received index of each header start
    llr: np.ndarray = None        # [2, n, bits]
    noise_var: float = 0.0
    freq_offset: float = 0.0      # Hz
    clock_ppm: float = 0.0
    slips: int = 0
    info: dict = field(default_factory=dict)
    stages: dict = field(default_factory=dict)  # [2, n] output of each unit, by name


# -----------------------------------------------------------------------------
# Input conditioning and dispersion
# -----------------------------------------------------------------------------
def lanes_to_complex(lanes, valid=None):
    """Complex samples of both polarizations at unit power, zero where valid is low."""
    x = lanes.astype(float)
    if valid is None:
        x = x - x.mean(axis=1, keepdims=True)
        sig = np.stack([x[0] + 1j * x[1], x[2] + 1j * x[3]])
        return sig / np.sqrt(np.mean(np.abs(sig) ** 2) * 2)
    x = np.where(valid, x - x[:, valid].mean(axis=1, keepdims=True), 0.0)
    sig = np.stack([x[0] + 1j * x[1], x[2] + 1j * x[3]])
    return sig / np.sqrt(np.mean(np.abs(sig[:, valid]) ** 2) * 2)


def compensate_dispersion(sig, dispersion):
    if dispersion == 0:
        return sig.astype(complex)
    n = sig.shape[-1]
    h = np.exp(-1j * channel.dispersion_phase(dispersion, n))
    return np.fft.ifft(np.fft.fft(sig, axis=-1) * h[None, :], axis=-1)


def matched_filter(sig):
    n = sig.shape[-1]
    return np.fft.ifft(np.fft.fft(sig, axis=-1) * tx.rrc_response(n)[None, :], axis=-1) * np.sqrt(2)


# -----------------------------------------------------------------------------
# Timing recovery, feed-forward on the clock-tone determinant
# -----------------------------------------------------------------------------
def tone_determinant(sig, block):
    """Determinant of the 2x2 clock-tone matrix per block, positive tone only."""
    nblocks = sig.shape[-1] // block
    seg = sig[:, :nblocks * block].reshape(2, nblocks, block)
    spec = np.fft.fft(seg, axis=-1)
    upper = spec[:, :, 1:block // 2]
    lower = spec[:, :, block // 2 + 1:]
    tone = np.einsum("akn,bkn->abk", upper, np.conj(lower))
    return tone[0, 0] * tone[1, 1] - tone[0, 1] * tone[1, 0]


TIMING_SIGN = -1.0


def recover_timing(sig, settings):
    """Drift from smoothed block-to-block rotations of the tone determinant.

    Increments are averaged as unit phasors rather than unwrapped, so one
    block spoilt by a carrier phase step cannot add a whole sample of drift.
    """
    block = settings.tone_block
    det = tone_determinant(sig, block)
    unit = det / np.maximum(np.abs(det), 1e-300)
    turn = unit[1:] * np.conj(unit[:-1])
    k = min(settings.tone_smooth, turn.size)
    step = np.angle(moving_sum(turn[None, :], k)[0])
    phase = np.concatenate([[0.0], np.cumsum(step)])

    centres = (np.arange(phase.size) + 0.5) * block
    offset = TIMING_SIGN * np.interp(np.arange(sig.shape[-1]), centres, phase) / (2 * np.pi)
    offset -= offset[0]
    count = sig.shape[-1] - int(np.ceil(np.max(offset))) - 32
    positions = np.arange(count) + offset[:count]
    ppm = -TIMING_SIGN * np.polyfit(centres, phase, 1)[0] / (2 * np.pi) * 1e6
    return channel.interpolate(sig, positions, 32), ppm, phase


# -----------------------------------------------------------------------------
# 2x2 equalizer, block updates
# -----------------------------------------------------------------------------
EQ_CHUNK_BLOCKS = 256


class Equalizer:
    def __init__(self, taps):
        self.taps = taps
        self.h = np.zeros((2, 2, taps), complex)
        self.h[0, 0, taps // 2] = 1
        self.h[1, 1, taps // 2] = 1

    def windows(self, sig):
        return sliding_window_view(sig, self.taps, axis=-1)[:, ::2, :]

    def filter(self, win):
        return np.einsum("abj,bkj->ak", self.h, win)

    def fix_singular(self):
        sums = self.h.sum(axis=-1)
        det = sums[0, 0] * sums[1, 1] - sums[0, 1] * sums[1, 0]
        energy = np.sum(np.abs(self.h) ** 2)
        if np.abs(det) ** 2 < 0.05 * energy ** 2:
            self.h[1, 1] = np.conj(self.h[0, 0, ::-1])
            self.h[1, 0] = -np.conj(self.h[0, 1, ::-1])
            return True
        return False

    def run(self, win, error_fn, step, block, start=0, stop=None, adapt=True):
        """Filter and adapt block by block.

        The windows of a few hundred blocks are flattened at a time into rows
        of both inputs' taps, so that each block costs two small products.
        The taps are updated through a flat view of self.h.
        """
        stop = win.shape[1] if stop is None else stop
        out = np.zeros((2, stop - start), complex)
        self.h = np.ascontiguousarray(self.h)
        flat = self.h.reshape(2, 2 * self.taps)
        chunk = EQ_CHUNK_BLOCKS * block
        for c0 in range(start, stop, chunk):
            c1 = min(c0 + chunk, stop)
            rows = np.ascontiguousarray(win[:, c0:c1, :].transpose(1, 0, 2)).reshape(c1 - c0, 2 * self.taps)
            columns = rows.T
            conj_rows = rows.conj()
            for k0 in range(c0, c1, block):
                k1 = min(k0 + block, c1)
                y = np.dot(flat, columns[:, k0 - c0:k1 - c0])
                out[:, k0 - start:k1 - start] = y
                if adapt:
                    e = error_fn(y, k0, k1)
                    flat += step * np.dot(e, conj_rows[k0 - c0:k1 - c0])
        return out




def block_equalize(sig, frame, settings, res, points, radii, threshold):
    """Block equalizer output: blind passes, then a DD pass with the phase of the blind pass."""
    eq = Equalizer(settings.taps)
    win = eq.windows(sig)
    nsym = win.shape[1]

    # blind convergence
    r2 = np.mean(np.abs(points) ** 4) / np.mean(np.abs(points) ** 2)

    target_inner, target_outer = np.square(radii)

    def cma(y, k0, k1):
        return y * (r2 - np.abs(y) ** 2)

    def rde(y, k0, k1):
        if frame.qpsk:
            return y * (1 - np.abs(y) ** 2)
        mag = np.abs(y)
        return y * (np.where(mag >= threshold, target_outer, target_inner) - mag ** 2)

    stop = min(settings.cma_symbols, nsym)
    eq.run(win, cma, settings.cma_step, settings.block, 0, stop)
    res.info["singular"] = eq.fix_singular()
    if res.info["singular"]:
        eq.run(win, cma, settings.cma_step, settings.block, 0, stop)
    eq.run(win, rde, settings.rde_step, settings.block, 0, stop)
    y = eq.run(win, rde, settings.rde_step, settings.block)

    # frequency and phase
    inner, outer = ring_tracker(y, radii)
    thr = (inner + outer) / 2 if not frame.qpsk else 0.0
    dphi = estimate_frequency(y, thr, frame.qpsk)
    res.freq_offset = dphi / (2 * np.pi) * tx.SYMBOL_RATE
    ramp = np.exp(-1j * dphi * np.arange(nsym))
    z = y * ramp
    theta, _ = carrier_phase(z, thr, frame.qpsk, settings.cpe_window, settings.cpe_window2)

    # decision-directed pass with the phase of the blind pass
    rot = ramp[None, :] * np.exp(-1j * theta)
    back = np.conj(rot)
    scale = radii[1] / outer

    def dd(yk, k0, k1):
        zk = yk * rot[:, k0:k1] * scale
        d = points[(np.abs(zk[..., None] - points) ** 2).argmin(axis=-1)]
        return (d - zk) * back[:, k0:k1] / scale

    eq.run(win, dd, settings.dd_step, settings.block, 0, stop)
    y = eq.run(win, dd, settings.dd_step, settings.block)
    return y


# -----------------------------------------------------------------------------
# 2x2 equalizer, the receiver's adaptation and mode sequence
# -----------------------------------------------------------------------------
ACQ_SYMBOLS = 1 << 19
MIN_FRAMES_AFTER_LOCK = 16


def equalize(sig, frame, settings, res):
    """Equalizer output over one pass of the burst, and its first symbol after LOCKED.

    A burst too short to hold the acquisition and a few superframes after it
    (sixteen superframes, or half the burst) is run as its periodic
    extension, and the pass that follows LOCKED is returned whole. Note that the timing and carrier phase jump at every wrap.
    """
    nsym = sig.shape[1] // 2
    passes = int(np.ceil(ACQ_SYMBOLS / nsym)) + 2
    stream = np.tile(sig[:, :2 * nsym], passes)
    eq = equalizer.AdaptiveEqualizer(frame.ring_ratio, frame.qpsk, settings.adapt, frame_length=frame.length)
    p = eq.p
    need = min(MIN_FRAMES_AFTER_LOCK * frame.length, nsym // 2)

    def pass_after_lock(locked):
        k = locked // nsym
        return (k, locked - k * nsym) if (k + 1) * nsym - locked >= need else (k + 1, 0)

    def done(eq, t):
        if eq.trace.locked_cycle is None:
            return eq.trace.stages[-1][1] == equalizer.FAILED
        k, _ = pass_after_lock(eq.trace.locked_cycle * p)
        return (t + 1) * p >= (k + 1) * nsym

    out = eq.run(stream, stop_after=done)
    trace = eq.trace
    locked = None if trace.locked_cycle is None else trace.locked_cycle * p
    res.info["eq_stages"] = [(c * p, name) for c, name in trace.stages]
    res.info["eq_locked_symbols"] = locked
    res.info["eq_rebuilds"] = len(trace.rebuilds)
    res.info["eq_moves"] = len(trace.moves)
    res.info["eq_trace"] = trace
    res.info["eq_taps"] = eq.final_taps
    if locked is None:
        k, first = max(0, out.shape[1] // nsym - 1), 0
    else:
        k, first = pass_after_lock(locked)
    res.info["eq_pass"] = k
    y = np.zeros((2, nsym), complex)
    seg = out[:, k * nsym:(k + 1) * nsym]
    y[:, :seg.shape[1]] = seg
    return y, first


# -----------------------------------------------------------------------------
# Carrier recovery
# -----------------------------------------------------------------------------
def classify_outer(z, threshold, qpsk):
    if qpsk:
        return np.ones(z.shape, bool)
    return np.abs(z) >= threshold


def ring_tracker(z, radii):
    """Two-means radii, starting from the given pair."""
    inner, outer = radii
    mag = np.abs(z).ravel()
    for _ in range(8):
        thr = (inner + outer) / 2
        hi = mag >= thr
        if not hi.any() or hi.all():
            break
        inner, outer = mag[~hi].mean(), mag[hi].mean()
    return inner, outer


def estimate_frequency(z, threshold, qpsk):
    outer = classify_outer(z, threshold, qpsk)
    zr = z * np.where(outer, np.exp(1j * np.pi / 4), 1)
    diff = zr[:, 1:] * np.conj(zr[:, :-1])
    total = np.sum(diff ** 4 / np.maximum(np.abs(diff) ** 2, 1e-12))
    return np.angle(total) / 4


def moving_sum(v, window):
    c = np.cumsum(np.concatenate([np.zeros(v.shape[:-1] + (1,), v.dtype), v], axis=-1), axis=-1)
    half = window // 2
    n = v.shape[-1]
    hi = np.minimum(np.arange(n) + window - half, n)
    lo = np.maximum(np.arange(n) - half, 0)
    return c[..., hi] - c[..., lo]


def decide(z, points):
    dist = np.abs(z[..., None] - points) ** 2
    return np.argmin(dist, axis=-1)


def carrier_phase(z, threshold, qpsk, window1, window2, weights=(2, 8), joint=True):
    """Phase and quadrant steps per symbol of [2, n], as the phase estimator forms them.

    Stage 2 decides on the ring of the threshold class, not at the nearest
    point, which at close ring ratios is a different decision.
    """
    outer = classify_outer(z, threshold, qpsk)
    weight_in, weight_out = weights
    if joint:
        results = carrier.cpe_reference_joint(z[0], z[1], outer[0], outer[1], weight_in, weight_out, window1,
                                              window2)
    else:
        results = [carrier.cpe_reference(z[k], outer[k], weight_in, weight_out, window1, window2)
                   for k in range(z.shape[0])]
    theta = 2 * np.pi * np.stack([r[0] for r in results])
    jump = np.stack([r[1] for r in results])
    return theta, jump


# -----------------------------------------------------------------------------
# Frame sync
# -----------------------------------------------------------------------------
def quadrant(z):
    return np.mod(np.round(np.angle(z) / (np.pi / 2)), 4).astype(np.int64)


def header_correlation(q, header):
    """Circular correlation of the quadrant phasors with a header.

    Every term is a unit step along one axis, so the sums are taken in
    integers, one shift of the received quadrants per header symbol.
    """
    n = q.size
    axis = (np.array([1, 0, -1, 0]), np.array([0, 1, 0, -1]))
    ext = np.concatenate([q, q[:header.size - 1]]) % 4
    real, imag = axis[0][ext], axis[1][ext]
    corr_real = np.zeros(n, np.int64)
    corr_imag = np.zeros(n, np.int64)
    for i, symbol in enumerate(np.asarray(header) % 4):
        # multiply by the conjugate of 1j ** symbol
        if symbol == 0:
            corr_real += real[i:i + n]
            corr_imag += imag[i:i + n]
        elif symbol == 1:
            corr_real += imag[i:i + n]
            corr_imag -= real[i:i + n]
        elif symbol == 2:
            corr_real -= real[i:i + n]
            corr_imag -= imag[i:i + n]
        else:
            corr_real -= imag[i:i + n]
            corr_imag += real[i:i + n]
    return corr_real + 1j * corr_imag


def find_headers(z, frame, thresh):
    """Per output: header identity, start positions and quadrant."""
    hx, hy = tx.header_indices()
    found = []
    for out in range(2):
        q = quadrant(z[out])
        best = None
        for ident, header in enumerate((hx, hy)):
            corr = header_correlation(q, header)
            peaks = np.nonzero(np.abs(corr) > thresh)[0]
            if peaks.size and (best is None or peaks.size > best[1].size):
                best = (ident, peaks, corr)
        if best is None:
            found.append(None)
            continue
        ident, peaks, corr = best
        first = peaks[0] % frame.length
        quad = int(np.mod(np.round(np.angle(corr[peaks[0]]) / (np.pi / 2)), 4))
        found.append((ident, first, quad))
    return found


def repair_slips(q_err):
    """Quadrant correction per pilot; two equal non-zero errors in a row repair from the first."""
    correction = np.zeros(q_err.size, dtype=np.int64)
    current = 0
    repairs = 0
    for j in range(q_err.size):
        err = (q_err[j] - current) % 4
        nxt = (q_err[j + 1] - current) % 4 if j + 1 < q_err.size else None
        if err != 0 and nxt == err:
            current = (current + err) % 4
            repairs += 1
        correction[j] = current
    return correction, repairs


# -----------------------------------------------------------------------------
# Demapper
# -----------------------------------------------------------------------------
def max_log_llr(z, points, noise_var, qpsk):
    nbits = tx.bits_per_symbol(qpsk)
    labels = np.arange(points.size)
    dist = np.abs(z[..., None] - points) ** 2
    llr = np.zeros(z.shape + (nbits,))
    for b in range(nbits):
        one = ((labels >> b) & 1) == 1
        llr[..., b] = (dist[..., one].min(axis=-1) - dist[..., ~one].min(axis=-1)) / noise_var
    return llr


# -----------------------------------------------------------------------------
# Whole chain
# -----------------------------------------------------------------------------
def receive(lanes, frame, settings, valid=None):
    """The whole chain on the ADC lanes.

    Samples whose valid flag is low are zeros through the dispersion
    compensator, as in the front end, and timing recovery skips them, as it
    skips the invalid beats of an ADC gap.
    """
    res = Result()
    sig = lanes_to_complex(lanes, valid)
    sig = compensate_dispersion(sig, settings.dispersion)
    if settings.matched:
        sig = matched_filter(sig)
    if valid is not None:
        sig = sig[:, valid]
    sig, res.clock_ppm, _ = recover_timing(sig, settings)
    return receive_timed(sig, frame, settings, res)


def receive_timed(sig, frame, settings, res=None):
    """The chain from the equalizer on, for samples at two per symbol."""
    res = Result() if res is None else res
    points, outer_radius = tx.constellation(frame.qpsk, frame.ring_ratio)
    radii = (outer_radius, outer_radius) if frame.qpsk else tx.ring_radii(frame.ring_ratio)
    threshold = (radii[0] + radii[1]) / 2

    sig = sig / np.sqrt(np.mean(np.abs(sig) ** 2) * 2)
    res.stages["tr"] = sig

    # With the receiver's adaptation, frame sync sees only the equalizer output
    # after LOCKED. The carrier stages run over the whole pass, so that each
    # stage keeps its length.
    if settings.aligned:
        full, eq_first = equalize(sig, frame, settings, res)
        res.freq_offset = res.info["eq_trace"].freq / (2 * np.pi) * tx.SYMBOL_RATE
    else:
        full, eq_first = block_equalize(sig, frame, settings, res, points, radii, threshold), 0
    res.info["eq_first"] = eq_first
    full = full / np.sqrt(np.mean(np.abs(full[:, eq_first:]) ** 2))
    res.stages["mimo"] = full
    inner, outer = ring_tracker(full[:, eq_first:], radii)
    thr = (inner + outer) / 2 if not frame.qpsk else 0.0
    # The DD taps rotate to follow a residual offset, so the estimate of the
    # equalizer's FREQ stage is the one reported.
    dphi = estimate_frequency(full[:, eq_first:], thr, frame.qpsk)
    z = full * np.exp(-1j * dphi * np.arange(full.shape[1]))
    res.stages["foe"] = z
    theta, jumps = carrier_phase(z, thr, frame.qpsk, settings.cpe_window, settings.cpe_window2)
    z = z * np.exp(-1j * theta) * radii[1] / outer
    res.stages["cpe"] = z
    res.info["cpe_steps"] = int(np.count_nonzero(jumps[:, eq_first:]))
    z = z[:, eq_first:]
    nsym = z.shape[1]

    # frame sync
    found = find_headers(z, frame, settings.header_thresh)
    if any(f is None for f in found) or found[0][0] == found[1][0]:
        res.info["frame_lock"] = False
        return res
    res.info["frame_lock"] = True
    order = [0, 1] if found[0][0] == 0 else [1, 0]
    res.info["swap"] = order[0] == 1
    start = found[order[0]][1]
    if found[order[1]][1] != start:
        res.info["skew"] = int(found[order[1]][1] - start)
    nframes = (nsym - start) // frame.length
    length = nframes * frame.length
    zs = np.zeros((2, length), complex)
    for pol in range(2):
        ident, first, quad = found[order[pol]]
        seg = z[order[pol], first:first + length]
        zs[pol, :seg.size] = seg * np.exp(-1j * np.pi / 2 * quad)
    kinds = np.tile(frame.kinds(), nframes)

    # pilots and slips
    px, py = tx.pilot_indices(frame.frame_k)
    pilots = np.stack([px, py])
    slips = 0
    pilot_pos = np.nonzero(kinds == tx.KIND_PILOT)[0].reshape(nframes, frame.frame_k)
    hx, hy = tx.header_indices()
    for pol in range(2):
        header = (hx, hy)[pol]
        for f in range(nframes):
            base = f * frame.length
            hq = quadrant(zs[pol, base:base + tx.HEADER_LEN])
            head_err = int(np.argmax(np.bincount((hq - header) % 4, minlength=4)))
            zs[pol, base:base + frame.length] *= np.exp(-1j * np.pi / 2 * head_err)
            pq = quadrant(zs[pol, pilot_pos[f]])
            corr, n = repair_slips((pq - pilots[pol]) % 4)
            slips += n
            ends = np.append(pilot_pos[f], base + frame.length)
            for j in range(frame.frame_k):
                zs[pol, ends[j]:ends[j + 1]] *= np.exp(-1j * np.pi / 2 * corr[j])
    res.slips = slips

    # noise from pilots
    ref = np.stack([radii[1] * np.exp(1j * np.pi / 2 * np.tile(pilots[p], nframes)) for p in range(2)])
    res.noise_var = float(np.mean(np.abs(zs[:, kinds == tx.KIND_PILOT] - ref) ** 2))
    res.symbols = zs
    res.stages["fs"] = zs
    res.kinds = kinds
    res.frame_start = eq_first + start + np.arange(nframes) * frame.length
    res.llr = max_log_llr(zs, points, res.noise_var, frame.qpsk)
    return res


# -----------------------------------------------------------------------------
# Bit error rate against the transmitted labels
# -----------------------------------------------------------------------------
def count_errors(res, burst, skip_frames=1):
    """Align by superframe and count hard-decision errors of the data symbols."""
    frame = burst.frame
    per = frame.data_per_frame
    rx_frames = res.symbols.shape[1] // frame.length
    data = res.kinds == tx.KIND_DATA
    rx_bits = (res.llr[:, data, :] < 0).astype(np.int8)
    rx_bits = rx_bits.reshape(2, rx_frames, per, -1)
    tx_labels = burst.data_labels().reshape(2, -1, per)
    tx_frames = tx_labels.shape[1]
    tx_bits = tx.labels_to_bits(tx_labels.ravel(), frame.qpsk).reshape(2, tx_frames, per, -1)
    best = None
    for shift in range(-tx_frames + 1, tx_frames):
        pairs = [(r, r + shift) for r in range(skip_frames, rx_frames - skip_frames)
                 if 0 <= r + shift < tx_frames]
        if not pairs:
            continue
        r_idx = [p[0] for p in pairs][:2]
        t_idx = [p[1] for p in pairs][:2]
        err = np.count_nonzero(rx_bits[:, r_idx] != tx_bits[:, t_idx])
        if best is None or err < best[0]:
            best = (err, shift)
    shift = best[1]
    pairs = [(r, r + shift) for r in range(skip_frames, rx_frames - skip_frames) if 0 <= r + shift < tx_frames]
    r_idx = [p[0] for p in pairs]
    t_idx = [p[1] for p in pairs]
    diff = rx_bits[:, r_idx] != tx_bits[:, t_idx]
    return int(np.count_nonzero(diff)), int(diff.size), shift
