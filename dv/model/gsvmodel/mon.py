# =============================================================================
# mon.py : monitor counters, noise variance and snapshot
# =============================================================================

import math

KIND_NONE, KIND_HEADER, KIND_PILOT, KIND_DATA = 0, 1, 2, 3
WINDOW = 1024
WINDOW_FIRST = 256
BLIND_SYMBOLS = 4096
NOISE_DROP = 6
N0_MAX = (1 << 24) - 1
WORDS = 16384
MASK32 = (1 << 32) - 1
INV_SQRT2 = 46341
EVENTS = ["slip", "sing", "hdr_lost", "drop", "step", "slip_detect", "slip_unrepaired"]
EVENT_WIDTH = {"drop": 32}


# -----------------------------------------------------------------------------
# Per-symbol arithmetic
# -----------------------------------------------------------------------------
def recip(n0):
    """round(2^24 / N0), halves up, saturated to 16 bits."""
    if n0 <= 256:
        return 65535
    return min((2 ** 25 + n0) // (2 * n0), 65535)


def gray(q):
    return q ^ (q >> 1)


def decide(re, im):
    if abs(re) >= abs(im):
        return 0 if re >= 0 else 2
    return 1 if im >= 0 else 3


def pilot_error(re, im, q, radius):
    er, ei = [(re - radius, im), (re, im - radius), (re + radius, im), (re, im + radius)][q]
    return er * er + ei * ei


def blind_distance(re, im, radius_in, radius_out, qpsk):
    """Squared distance to the nearest ring point."""
    ax, ay = abs(re), abs(im)
    high, low = max(ax, ay), min(ax, ay)
    outer = (high - radius_out) ** 2 + low * low
    if qpsk:
        return outer
    inner_coord = (radius_in * INV_SQRT2 + 32768) >> 16
    inner = (ax - inner_coord) ** 2 + (ay - inner_coord) ** 2
    return min(outer, inner)


def pilot_beat(row, slots):
    """Pilots, bit errors, EVM sum and noise sum of one beat."""
    n = errors = evm = noise = 0
    if not row["valid"]:
        return 0, 0, 0, 0
    for s in range(min(row["count"], slots)):
        if row["kinds"][s] != KIND_PILOT:
            continue
        for pol in range(2):
            re, im = row["syms"][s][pol]
            q = row["refs"][s][pol]
            d = pilot_error(re, im, q, row["radius"])
            n += 1
            errors += bin(gray(decide(re, im)) ^ gray(q)).count("1")
            evm += d >> 8
            noise += d >> NOISE_DROP
    return n, errors, evm, noise


def blind_slots(p):
    """Slots 16g and 16g + 1 of every group of 16 slots."""
    return [16 * g + k for g in range(max(1, p // 16)) for k in range(2)]


def blind_latency(p):
    """Cycles from a blind beat to its sum at the window: the pipeline and the slot tree."""
    return 6 + int(math.log2(2 * len(blind_slots(p))))


def blind_window(p):
    """Valid beats per blind window and log2 of its number of terms."""
    beats = BLIND_SYMBOLS // p
    terms = beats * 2 * len(blind_slots(p))
    return beats, terms.bit_length() - 1


def blind_beat(row, p):
    """Sum over the blind slots of both polarizations."""
    total = 0
    for s in blind_slots(p):
        for pol in range(2):
            re, im = row["syms"][s][pol]
            total += blind_distance(re, im, row["radius_in"], row["radius"],
                                    row["qpsk"]) >> NOISE_DROP
    return total


# -----------------------------------------------------------------------------
# Noise variance, one clock edge
# -----------------------------------------------------------------------------
class NoiseState:
    def __init__(self, p):
        self.blind_window_beats, self.blind_log2 = blind_window(p)
        self.reset()

    def reset(self):
        self.pilot_ok = False
        self.pilot_acc = self.pilot_count = 0
        self.pilot_done = False
        self.pilot_short = False
        self.pilot_sum = 0
        self.blind_acc = self.blind_beats = 0
        self.blind_done = False
        self.blind_total = 0
        self.n0 = 0
        self.noise_var = 0

    def edge(self, pilot, blind, hdr_lost):
        """pilot is (count, noise sum) or None, blind a sum or None; True when N0 loads."""
        load = self.pilot_done or (self.blind_done and not self.pilot_ok)
        if load:
            if self.pilot_done:
                mean = self.pilot_sum >> ((8 if self.pilot_short else 10) - NOISE_DROP)
            else:
                mean = self.blind_total >> (self.blind_log2 - NOISE_DROP)
            self.n0 = min(mean, N0_MAX)
            self.noise_var = min(mean >> 2, 65535)

        pilot_end = False
        if pilot is not None:
            n, noise = pilot
            acc = self.pilot_acc + noise
            count = self.pilot_count + n
            window = WINDOW if self.pilot_ok else WINDOW_FIRST
            pilot_end = not hdr_lost and count >= window
        self.pilot_done = pilot_end
        if hdr_lost:
            self.pilot_ok = False
            self.pilot_acc = self.pilot_count = 0
        elif pilot_end:
            self.pilot_short = not self.pilot_ok
            self.pilot_ok = True
            self.pilot_acc = self.pilot_count = 0
            self.pilot_sum = acc
        elif pilot is not None:
            self.pilot_acc, self.pilot_count = acc, count

        blind_end = blind is not None and self.blind_beats == self.blind_window_beats - 1
        self.blind_done = blind_end
        if blind is not None:
            if blind_end:
                self.blind_total = self.blind_acc + blind
            self.blind_acc = 0 if blind_end else self.blind_acc + blind
            self.blind_beats = (self.blind_beats + 1) % self.blind_window_beats
        return load


# -----------------------------------------------------------------------------
# Whole monitor over a stimulus schedule
# -----------------------------------------------------------------------------
def run(p, rows, snap_word, source_valid, recip_wait):
    """Expected outputs per cycle, as the datasheet defines them.

    rows holds the inputs of each cycle; snap_word(cycle, slot, point) and
    source_valid(cycle, point) describe the snapshot sources.
    """
    slots = p + 1
    tree = math.ceil(math.log2(2 * slots))
    beat_lag = 5 + tree
    cycles = len(rows)
    beats = [pilot_beat(row, slots) for row in rows]
    blinds = [blind_beat(row, p) if row["valid"] else 0 for row in rows]

    expect = []
    loads = []
    ncount = 4 + len(EVENTS)
    counters = [0] * ncount
    latched = [0] * ncount
    noise = NoiseState(p)
    seg_start = 0
    busy = False
    busy_hist = []
    capture = None
    image = {}
    done_cycle = None
    for t in range(cycles):
        # state visible during cycle t, from edges up to the end of t - 1
        if t > 0 and not rows[t - 1]["rst_n"]:
            counters = [0] * ncount
            latched = [0] * ncount
            noise.reset()
            seg_start = t
            busy = False
            capture = None
        elif t > 0:
            prev = rows[t - 1]
            if prev["latch"]:
                latched = list(counters)
            for i, key in enumerate(EVENTS):
                if prev[key]:
                    width = EVENT_WIDTH.get(key, 16)
                    counters[4 + i] = (counters[4 + i] + 1) % (1 << width)
            c = t - beat_lag
            pilot = None
            if c >= seg_start and rows[c]["valid"]:
                n, errors, evm, noise_sum = beats[c]
                counters[0] = (counters[0] + errors) & MASK32
                counters[1] = (counters[1] + 2 * n) & MASK32
                counters[2] = (counters[2] + evm) & MASK32
                counters[3] = (counters[3] + n) & MASK32
                pilot = (n, noise_sum)
            cb = t - 1 - blind_latency(p)
            blind = blinds[cb] if cb >= seg_start and rows[cb]["valid"] else None
            if noise.edge(pilot, blind, prev["hdr_lost"]):
                loads.append((t, recip(noise.n0)))
            # snapshot decisions in cycle t - 1
            prev_busy = busy
            if prev["arm"]:
                busy = True
                capture = {"point": prev["point"], "decim": prev["decim"], "skip": 0,
                           "slot": 0, "word": 0}
            elif prev_busy and capture is not None and source_valid(t - 1, capture["point"]):
                if capture["skip"] == 0:
                    image[capture["word"]] = snap_word(t - 1, capture["slot"], capture["point"])
                    capture["skip"] = capture["decim"]
                    capture["slot"] = 0 if capture["slot"] == p - 2 else capture["slot"] + 1
                    capture["word"] += 1
                    if capture["word"] == WORDS:
                        busy = False
                        done_cycle = t
                else:
                    capture["skip"] -= 1
        busy_hist.append(busy)
        entry = {"latched": list(latched), "noise_var": noise.noise_var, "busy": busy,
                 "done": done_cycle == t, "ack": False}

        # read port, acknowledged two cycles after the request
        if t >= 2 and rows[t - 2]["req"] and rows[t - 2]["rst_n"] and rows[t - 1]["rst_n"]:
            refused = busy_hist[t - 2] or busy_hist[t - 1]
            entry["ack"] = True
            entry["err"] = refused
            word = image.get(rows[t - 2]["addr"])
            entry["data"] = 0 if refused else word
        expect.append(entry)

    # from the first reciprocal after reset on, inv_var is never 0 again
    first = None
    for t in range(cycles):
        if t > 0 and not rows[t - 1]["rst_n"]:
            first = None
        elif first is None:
            done = [w for w, _ in loads if w <= t - recip_wait]
            if done and all(rows[r]["rst_n"] for r in range(done[-1] - 1, t)):
                first = t
        expect[t]["scaled"] = first is not None

    # the reciprocal of a load is checked when no later load or reset can reach it
    for start, value in loads:
        check = start + recip_wait
        nxt = [w for w, _ in loads if w > start]
        reset_between = any(not rows[r]["rst_n"] for r in range(start, min(check, cycles)))
        if check < cycles and (not nxt or nxt[0] > check) and not reset_between:
            expect[check]["recip"] = value
    return expect, loads


# -----------------------------------------------------------------------------
# Operator estimates
# -----------------------------------------------------------------------------
def freq_khz(word, symbol_rate):
    """Frequency offset of an NCO word (2^-32 turn per symbol), kHz."""
    signed = word - (1 << 32) if word >= 1 << 31 else word
    return signed * symbol_rate / 2 ** 32 / 1e3


def snr_db(noise, radius_in, radius_out, qpsk):
    """Es / N0 in dB, Es the mean energy of the constellation."""
    energy = radius_out ** 2 if qpsk else (radius_in ** 2 + radius_out ** 2) / 2
    return 10 * math.log10(energy / noise)


KHZ_PER_WORD = 41667          # symbol rate / 1 kHz / 2^32, in units of 2^-22


def freq_register(word):
    """MON_FREQ for an NCO word: round(|word| K / 2^22), halves away from zero."""
    signed = word - (1 << 32) if word >= 1 << 31 else word
    value = (abs(signed) * KHZ_PER_WORD + (1 << 21)) >> 22
    return -value if signed < 0 else value
