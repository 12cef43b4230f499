# =============================================================================
# carrier_model.py : NumPy reference for the carrier estimators
# =============================================================================

import numpy as np

SYMBOL_RATE = 42.67e9
CORDIC_GAIN = 1.6467602581210654
PHASE_SCALE = 1 << 16
WORD_SCALE = 1 << 32


# -----------------------------------------------------------------------------
# Constellations and stream packing
# -----------------------------------------------------------------------------
def ring_radii(ratio):
    """Inner and outer radius of unit-power ring 8QAM."""
    inner = np.sqrt(2.0 / (1.0 + ratio * ratio))
    return inner, ratio * inner


def ring_symbols(rng, n, ratio, qpsk=False):
    """Return (symbols, m) with m the angle index 0..7 (even m outer)."""
    if qpsk:
        q = rng.integers(0, 4, n)
        return np.exp(1j * np.pi / 2 * q), 2 * q
    m = rng.integers(0, 8, n)
    inner, outer = ring_radii(ratio)
    radius = np.where(m % 2 == 0, outer, inner)
    return radius * np.exp(1j * np.pi / 4 * m), m


def beat_counts(rng, beats, p, odd_fraction=0.15):
    """Counts P-1, P or P+1 per beat."""
    choice = rng.random(beats)
    counts = np.full(beats, p)
    counts[choice < odd_fraction / 2] = p - 1
    counts[(choice >= odd_fraction / 2) & (choice < odd_fraction)] = p + 1
    return counts


def quantize(z, width=12):
    top = (1 << (width - 1)) - 1
    re = np.clip(np.round(z.real), -top - 1, top).astype(np.int64)
    im = np.clip(np.round(z.imag), -top - 1, top).astype(np.int64)
    return re, im


def to_hex(value, width):
    return format(int(value) & ((1 << width) - 1), "x")


def hex_value(text):
    """Value of a hex field; unknown bits read as zero."""
    return int(text.lower().replace("x", "0").replace("z", "0"), 16)


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


# -----------------------------------------------------------------------------
# Sine-cosine table and exact rotation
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
def outer_class(magnitude, thresh):
    """Ring class as the estimators compare it, in CORDIC scale."""
    return np.floor(CORDIC_GAIN * magnitude) >= (int(thresh) * 26980) >> 14


def foe_sum(z, prev, thresh, qpsk=False):
    """Amplitude-weighted fourth-power differential sum of one polarization.

    z holds the symbols of the group in stream order, prev the symbol before.
    """
    chain = np.concatenate([[prev], z])
    magnitude = np.abs(chain)
    outer = np.ones(len(chain), bool) if qpsk else outer_class(magnitude, thresh)
    angle4 = 4 * np.angle(chain) + np.pi * outer
    delta = angle4[1:] - angle4[:-1]
    weight = magnitude[1:] + magnitude[:-1]
    return np.sum(weight * np.exp(1j * delta))


def nco_phases(base, freq, slots):
    """Slot phases of one beat as 16-bit turns, and the 32-bit base."""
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
                             (z_y, outer_y, (joint - offset / (2 * np.pi) + 0.5) % 1.0 - 0.5)):
        phase, increment = unwrap_refine(z, outer, angle1, length2)
        results.append((phase, increment, angle1))
    return results
