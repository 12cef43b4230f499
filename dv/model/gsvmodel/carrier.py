# =============================================================================
# carrier.py : frequency and phase estimators, bit-level reference
# =============================================================================

import numpy as np

from . import channel, tx

CORDIC_GAIN = 1.6467602581210654
CORDIC_GAIN_Q14 = 26980
PHASE_SCALE = 1 << 16
WORD_SCALE = 1 << 32
BLOCK_LIMIT = 4096
TRACKER_SHIFT = 12
WARM_BLOCKS = 8


# -----------------------------------------------------------------------------
# Symbol streams
# -----------------------------------------------------------------------------
def beat_counts(rng, beats, p, odd_fraction=0.15):
    """Counts P-1, P or P+1 per beat."""
    choice = rng.random(beats)
    counts = np.full(beats, p)
    counts[choice < odd_fraction / 2] = p - 1
    counts[(choice >= odd_fraction / 2) & (choice < odd_fraction)] = p + 1
    return counts


def carrier_beats(rng, counts, valid, slots, amplitude, ratio, qpsk, phase, snr_db=None,
                  one_ring=None):
    """Symbols of both polarizations per cycle, with the carrier phase applied.

    phase(k, pol) gives the carrier phase in radians of stream symbol k, and
    one_ring(cycle) sends QPSK points in ring 8QAM mode where it is true.
    """
    cycles = len(counts)
    x = np.zeros((cycles, slots), complex)
    y = np.zeros((cycles, slots), complex)
    position = 0
    for c in range(cycles):
        if not valid[c]:
            continue
        n = int(counts[c])
        k = position + np.arange(n)
        single = qpsk or (one_ring is not None and one_ring(c))
        for pol, out in ((0, x), (1, y)):
            s, _ = tx.random_points(rng, n, ratio, single)
            out[c, :n] = amplitude * channel.add_noise(s * np.exp(1j * phase(k, pol)), snr_db, rng)
        position += n
    return x, y


def quantize(z, width=12):
    top = (1 << (width - 1)) - 1
    re = np.clip(np.round(z.real), -top - 1, top).astype(np.int64)
    im = np.clip(np.round(z.imag), -top - 1, top).astype(np.int64)
    return re, im


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def wrap(value):
    """Turns into [-1/2, 1/2)."""
    return (value + 0.5) % 1.0 - 0.5


# -----------------------------------------------------------------------------
# Sine-cosine table and rotation
# -----------------------------------------------------------------------------
def sincos(phase16):
    """Cosine and sine as the table gives them, 1.0 = 4096, 10-bit phase."""
    index = ((np.asarray(phase16, dtype=np.int64) >> 5) + 1) >> 1 & 0x3FF
    quarter = index & 0xFF
    base_cos = np.round(4096 * np.cos(2 * np.pi * quarter / 1024.0)).astype(np.int64)
    base_sin = np.round(4096 * np.sin(2 * np.pi * quarter / 1024.0)).astype(np.int64)
    quadrant = index >> 8
    cos_value = np.select([quadrant == 0, quadrant == 1, quadrant == 2],
                          [base_cos, -base_sin, -base_cos], base_sin)
    sin_value = np.select([quadrant == 0, quadrant == 1, quadrant == 2],
                          [base_sin, base_cos, -base_sin], -base_cos)
    return cos_value, sin_value


def rotate(re, im, phase16, inverse=False, out_w=12):
    """Multiply by exp(-j 2 pi phase), or exp(+j ...) if inverse; round, saturate."""
    c, s = sincos(phase16)
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    if inverse:
        out_re = re * c - im * s
        out_im = im * c + re * s
    else:
        out_re = re * c + im * s
        out_im = im * c - re * s
    top = (1 << (out_w - 1)) - 1
    out_re = np.clip((out_re + 2048) >> 12, -top - 1, top)
    out_im = np.clip((out_im + 2048) >> 12, -top - 1, top)
    return out_re, out_im


# -----------------------------------------------------------------------------
# Frequency estimator
# -----------------------------------------------------------------------------
def scaled_thresh(thresh):
    """Threshold in CORDIC scale, truncated as the estimators form it."""
    return (int(thresh) * CORDIC_GAIN_Q14) >> 14


def outer_class(magnitude, thresh):
    """Ring class as the estimators compare it, in CORDIC scale."""
    return np.floor(CORDIC_GAIN * magnitude) >= scaled_thresh(thresh)


def foe_sum(z, prev, thresh, qpsk=False, lag=1):
    """Amplitude-weighted fourth-power differential sum of one polarization.

    z holds the symbols of the group in stream order, prev the lag symbols
    before it (a scalar for lag 1), and each term pairs a symbol with the one
    lag symbols earlier.
    """
    chain = np.concatenate([np.atleast_1d(prev)[-lag:], z])
    magnitude = np.abs(chain)
    outer = np.ones(len(chain), bool) if qpsk else outer_class(magnitude, thresh)
    angle4 = 4 * np.angle(chain) + np.pi * outer
    delta = angle4[lag:] - angle4[:-lag]
    weight = magnitude[lag:] + magnitude[:-lag]
    return np.sum(weight * np.exp(1j * delta))


def foe_next_lag(lag, residual):
    """Differential lag of the next estimate, from the lag and the residual of the last."""
    if lag > 1 and -(1 << 24) <= residual < (1 << 24):
        return 8
    if -(1 << 25) <= residual < (1 << 25):
        return 4
    return 1


def foe_range_bits(lag):
    """Bits of the residual range at a lag: the angle fixes 4 lag f modulo one turn."""
    return 32 - 2 - {1: 0, 4: 2, 8: 3}[lag]


def foe_angle(residual, freq, lag):
    """16-bit estimate angle behind a residual, and whether the low bits are clear."""
    bits = foe_range_bits(lag)
    word = (int(residual) + int(freq)) % (1 << bits)
    low = word & ((1 << (bits - 16)) - 1)
    return word >> (bits - 16), low == 0


def foe_word(word):
    """Frequency word as the loop stores it, within plus or minus Rs / 8."""
    return signed(word, foe_range_bits(1))


def residual_word(angle_turns, lag=1):
    """Residual of an estimate in NCO units, from the angle of its sum."""
    return angle_turns / (4 * lag) * WORD_SCALE


def gain_shifts(updates, shift):
    """Loop gain exponent of each update after ctrl.first: gear g holds 2^g updates."""
    out = []
    gear = 0
    left = 0
    for _ in range(updates):
        out.append(min(gear, shift))
        if gear < shift:
            if left == 0:
                left = (2 << gear) - 1
                gear += 1
            else:
                left -= 1
    return out


def nco_phases(base, freq, slots):
    """Slot phases of one beat as 16-bit turns, from the 32-bit base."""
    full = (base + np.arange(slots, dtype=np.int64) * freq) % WORD_SCALE
    return full >> 16


# -----------------------------------------------------------------------------
# Carrier-phase estimator
# -----------------------------------------------------------------------------
def window_sum(terms, length):
    """Sum over [k - length // 2, k + length - 1 - length // 2], zeros outside."""
    back = length // 2
    ahead = length - 1 - back
    padded = np.concatenate([np.zeros(back + 1, complex), terms, np.zeros(ahead, complex)])
    running = np.cumsum(padded)
    n = len(terms)
    end = np.arange(n) + back + 1 + ahead
    start = np.arange(n)
    return running[end] - running[start]


def decide_product(y, outer):
    """z d* against the ring-aware decision, inner ring scaled by sqrt(2)."""
    re, im = y.real, y.imag
    sx, sy = np.where(re < 0, -1.0, 1.0), np.where(im < 0, -1.0, 1.0)
    horizontal = np.abs(re) >= np.abs(im)
    outer_product = np.where(horizontal, sx * y, sy * (im - 1j * re))
    inner_product = (re * sx + im * sy) + 1j * (im * sx - re * sy)
    return np.where(outer, outer_product, inner_product)


def stage1_sum(z, outer, weight_in, weight_out, length):
    weight = np.where(outer, weight_out, weight_in)
    power_angle = 4 * np.angle(z) + np.pi * (~outer)
    terms = np.where(np.abs(z) > 0, weight * np.exp(1j * power_angle), 0)
    return window_sum(terms, length)


def unwrap_refine(z, outer, angle1, length2):
    """Unwrapping and stage 2 from the stage 1 angle (turns)."""
    previous = np.concatenate([[0.0], angle1[:-1]])
    diff = previous - angle1
    increment = np.where(diff >= 0.5, 1, np.where(diff < -0.5, -1, 0))
    quadrant = np.cumsum(increment)
    phase1 = (quadrant + angle1) / 4
    y = z * np.exp(-2j * np.pi * phase1)
    refine = np.angle(window_sum(decide_product(y, outer), length2)) / (2 * np.pi)
    return phase1 + refine, increment


def cpe_reference(z, outer, weight_in, weight_out, length, length2):
    """Return (phase in turns, quadrant increments, stage 1 angle) per symbol."""
    angle1 = np.angle(stage1_sum(z, outer, weight_in, weight_out, length)) / (2 * np.pi)
    phase, increment = unwrap_refine(z, outer, angle1, length2)
    return phase, increment, angle1


def cpe_reference_joint(z_x, z_y, outer_x, outer_y, weight_in, weight_out, length, length2):
    """Joint option: Y's sum turned by the mean inter-polarization offset."""
    sum_x = stage1_sum(z_x, outer_x, weight_in, weight_out, length)
    sum_y = stage1_sum(z_y, outer_y, weight_in, weight_out, length)
    offset = np.angle(np.sum(sum_x * np.conj(sum_y)))
    joint = np.angle(sum_x + sum_y * np.exp(1j * offset)) / (2 * np.pi)
    results = []
    for z, outer, angle1 in ((z_x, outer_x, joint),
                             (z_y, outer_y, wrap(joint - offset / (2 * np.pi)))):
        phase, increment = unwrap_refine(z, outer, angle1, length2)
        results.append((phase, increment, angle1))
    return results


def dd_error(z, outer, radius_in, radius_out, phase, nco_phase):
    """Decision error of a corrected symbol, turned back to the equalizer output."""
    if outer:
        horizontal = abs(z.real) >= abs(z.imag)
        d = (np.sign(z.real) if horizontal else 1j * np.sign(z.imag)) * radius_out
    else:
        d = (np.sign(z.real) + 1j * np.sign(z.imag)) * radius_in / np.sqrt(2)
    return (d - z) * np.exp(2j * np.pi * (phase + nco_phase)), d


# -----------------------------------------------------------------------------
# Ring tracker
# -----------------------------------------------------------------------------
def tracker_start():
    """Tracker state after reset, radii in symbol scale."""
    return dict(inner=0.0, outer=0.0, mean=0.0, collapse_inner=256.0 / CORDIC_GAIN,
                warm=0, collapse=False, good=0)


def tracker_update(state, mag, qpsk, ratio, ring_min, recover):
    """State after one block update, from the magnitudes mag of that block."""
    ratio = round(ratio * 64) / 64
    gain_ratio = (1 + ratio * ratio) / 2
    gain = 2.0 ** -TRACKER_SHIFT
    inner, outer, mean = state["inner"], state["outer"], state["mean"]
    collapse_inner = state["collapse_inner"]
    warm, collapse, good = state["warm"], state["collapse"], state["good"]
    thresh = 0.0 if qpsk else mean
    is_outer = mag >= thresh
    n_in, n_out = np.sum(~is_outer), np.sum(is_outer)
    s_in, s_out = np.sum(mag[~is_outer]), np.sum(mag[is_outer])
    power = np.sum(mag * mag)
    mean += (s_in + s_out - (n_in + n_out) * mean) * gain
    if not qpsk:
        inner += (s_in - n_in * inner) * gain
    outer += (s_out - n_out * outer) * gain
    collapse_inner += CORDIC_GAIN * (power - len(mag) * gain_ratio * collapse_inner ** 2) / 2 ** 25
    ratio_ok = outer >= ring_min * inner
    if warm < WARM_BLOCKS:
        warm += 1
    elif qpsk:
        collapse = False
    elif not collapse and not ratio_ok:
        collapse, good = True, 0
    elif collapse and ratio_ok:
        good += 1
        if good >= max(recover, 1):
            collapse, good = False, 0
    elif collapse:
        good = 0
    return dict(inner=inner, outer=outer, mean=mean, collapse_inner=collapse_inner,
                warm=warm, collapse=collapse, good=good)


def tracker_blocks(blocks, ratio, ring_min, recover):
    """Block-by-block float model of the tracker.

    blocks is a list of (tag, magnitudes, qpsk), one entry per block end, with
    the magnitudes of both polarizations in symbol scale and the mode of the
    block. Returns one state per block: measured and collapse radii, and the
    collapse flag.
    """
    ratio_code = round(ratio * 64) / 64
    state = tracker_start()
    states = []
    for tag, mag, qpsk in blocks:
        state = tracker_update(state, mag, qpsk, ratio, ring_min, recover)
        states.append(dict(tag=tag, inner=state["inner"], outer=state["outer"],
                           collapse=state["collapse"], collapse_inner=state["collapse_inner"],
                           collapse_outer=ratio_code * state["collapse_inner"]))
    return states
