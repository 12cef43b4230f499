# =============================================================================
# outport.py : output port unit stimulus and expected packed beats
# =============================================================================

import math

import numpy as np

from .. import outport, tx


class Labeler:
    """Slot kinds of a superframe stream, symbol by symbol, from a random position."""

    def __init__(self, pilot_n, frame_k, rng):
        frame = tx.Frame(pilot_n, frame_k)
        self.kinds = frame.kinds()
        self.length = frame.length
        self.pos = int(rng.integers(self.length))

    def next(self):
        pos = self.pos
        self.pos = (self.pos + 1) % self.length
        return int(self.kinds[pos]), pos == self.length - 1


# -----------------------------------------------------------------------------
# Mode changes
# -----------------------------------------------------------------------------
# Each entry names a mode change and the beats it needs: whether the staging
# beat holds symbols, the data count of the changing beat (full is SLOTS) and
# of the beat after it, and whether that beat changes the mode back.
MODE_CHANGES = [
    # name            staged  count   next      back
    ("full",          True,   "full", "short",  False),
    ("full_full",     True,   "full", "full",   False),
    ("full_gap",      True,   "full", "gap",    False),
    ("full_back",     True,   "full", "some",   True),
    ("short",         True,   "some", "some",   False),
    ("short_back",    True,   "some", "some",   True),
    ("empty_stage",   False,  "some", "some",   False),
    ("no_data",       True,   "none", "some",   False),
]
MODE_SPACING = 60


def mode_plan(p, pilot_n, take, counts):
    """Mode of every beat, with each change of MODE_CHANGES that the build allows.

    The staging beat is followed with the packing rule of the model. A beat of
    SLOTS data symbols needs as many data positions between two pilots, two
    in a row need twice as many, and a beat without data must fit in the
    header. The changes are taken in any order, as the beats come.
    """
    slots = p + 1
    cycles = len(counts)
    runs = (pilot_n - 1) // slots
    none_ok = p + 1 <= tx.HEADER_LEN

    def kind(c):
        if c >= cycles or not take[c]:
            return "gap"
        if counts[c] == 0:
            return "none"
        return "full" if counts[c] == slots else "short"

    def fits(want, c):
        return kind(c) == want or (want == "some" and kind(c) in ("short", "full"))

    wanted = [m for m in MODE_CHANGES
              if [m[2], m[3]].count("full") <= runs and (none_ok or m[2] != "none")]
    qpsk = np.zeros(cycles, dtype=int)
    mode = 0
    fill = 0
    after = 100
    flip_next = False
    for c in range(cycles):
        if flip_next:
            mode ^= 1
            flip_next = False
        elif c >= after:
            for change in wanted:
                _, staged, count, following, back = change
                if staged == (fill > 0) and fits(count, c) and fits(following, c + 1):
                    mode ^= 1
                    flip_next = back
                    wanted.remove(change)
                    after = c + MODE_SPACING
                    break
        qpsk[c] = mode
        if not take[c]:
            fill = 0
            continue
        if fill and c > 0 and qpsk[c - 1] != mode:
            fill = 0
        fill = (fill + counts[c]) % slots
    if wanted:
        raise ValueError(f"no beats for the mode changes {[m[0] for m in wanted]}")
    return qpsk


def llr_words(tags, qpsk, rng):
    """Payload of data slots: the tag in the b0 and b1 fields, b2 zero in QPSK, +31 or -31 in ring 8QAM."""
    words = np.zeros(len(tags), dtype=np.int64)
    for s, tag in enumerate(tags):
        b2 = 0 if qpsk else int(rng.choice([31, 64 - 31]))
        fields = [tag & 63, (tag >> 6) & 63, b2, (tag >> 12) & 63, (tag >> 18) & 63, b2]
        words[s] = sum(int(f) << (6 * k) for k, f in enumerate(fields))
    return words


def generate(path, p, seed, case):
    rng = np.random.default_rng(seed)
    slots = p + 1
    stages = math.ceil(math.log2(slots))
    pipe = 1 + 3 * stages + 6
    cycles = {"nodrop": 6000, "nodrop128": 2500}.get(case, 3000)
    pilot_n = int(rng.choice([32, 48, 64]))
    frame_k = int(rng.choice([8, 9]))
    if case.startswith("nodrop"):
        pilot_n, frame_k = 32, 8
    labeler = Labeler(pilot_n, frame_k, rng)

    # Control waveforms
    valid = np.ones(cycles, dtype=int)
    locked = np.ones(cycles, dtype=int)
    en = np.ones(cycles, dtype=int)
    dp_rst_n = np.ones(cycles, dtype=int)
    rst_n = np.ones(cycles, dtype=int)
    depth = np.full(cycles, 8, dtype=int)
    locked[:40] = 0
    rst_n[:4] = 0
    dp_rst_n[:4] = 0
    if case == "random" or case == "tlast128":
        tready = (rng.random(cycles) < 0.8).astype(int)
        for start in rng.integers(200, cycles - 200, size=4):
            valid[start:start + rng.integers(1, 30)] = 0
        start = int(rng.integers(1000, 2000))
        locked[start:start + 100] = 0
    elif case == "full":
        tready = np.ones(cycles, dtype=int)
        for start in range(300, cycles - 300, 500):
            tready[start:start + int(rng.integers(20, 120))] = 0
        tready &= (rng.random(cycles) < 0.9).astype(int)
        depth[:] = 4
        depth[1000:] = 0
        depth[2000:] = 13
    elif case == "dr11":
        tready = np.ones(cycles, dtype=int)
        tready[500:900] = 0
        dp_rst_n[600:640] = 0
        tready[1400:1800] = 0
        en[1500:1600] = 0
        tready[2200:2600] = 0
        locked[2300:2400] = 0
    elif case == "reset":
        tready = (rng.random(cycles) < 0.85).astype(int)
        dp_rst_n[900:910] = 0
        en[1500:1520] = 0
        rst_n[2200:2203] = 0
        dp_rst_n[2200:2210] = 0
    elif case.startswith("nodrop"):
        tready = np.ones(cycles, dtype=int)
        tready[::6] = 0
        depth[:] = 8
    elif case == "mode":
        tready = (rng.random(cycles) < 0.95).astype(int)
        depth[:] = 0
        for start in range(150, cycles - 100, 140):
            valid[start:start + int(rng.integers(1, 4))] = 0
    else:
        raise ValueError(case)

    # Data slots and symbol tags
    tag = 1
    first_qpsk = int(rng.integers(2))
    slot_data = []
    for c in range(cycles):
        count = int(rng.integers(p - 1, p + 2))
        # a long beat before each gap of the mode case, for a full change there
        if case == "mode" and valid[c] and c + 1 < cycles and not valid[c + 1]:
            count = p + 1
        data = np.zeros(slots, dtype=int)
        last = np.zeros(slots, dtype=int)
        tags = np.zeros(slots, dtype=np.int64)
        if valid[c]:
            for s in range(count):
                kind, end = labeler.next()
                if kind == tx.KIND_DATA:
                    data[s] = 1
                    last[s] = int(end)
                    tags[s] = tag
                    tag += 1
        junk = rng.integers(0, 1 << 40, size=slots)
        slot_data.append((data, last, tags, junk))

    take = (valid & locked & en & dp_rst_n & rst_n).astype(bool)
    if case == "mode":
        qpsk = mode_plan(p, pilot_n, take, [int(d.sum()) for d, _, _, _ in slot_data])
    else:
        qpsk = np.full(cycles, first_qpsk, dtype=int)
        qpsk[cycles // 2:] ^= 1

    # Beats and stimulus lines
    beats = []
    stim = []
    for c, (data, last, tags, junk) in enumerate(slot_data):
        # Junk in empty slots and the padding nibble must never reach TDATA
        if case == "mode":
            tags = np.where(data == 1, llr_words(tags, qpsk[c], rng), 0)
        words = np.where(data == 1, tags | (junk & (0xF << 36)), junk)
        cause = "" if take[c] else ("reset" if not (dp_rst_n[c] and rst_n[c] and en[c]) else "stream")
        syms = [(int(tags[s]), int(last[s])) for s in range(slots) if data[s]] if take[c] else []
        beats.append(dict(take=bool(take[c]), syms=syms, qpsk=int(qpsk[c]), cycle=c, cause=cause))
        stim.append((rst_n[c], dp_rst_n[c], valid[c], locked[c], en[c], depth[c], tready[c], qpsk[c],
                     data, last, words))

    # Cycles near a soft reset, an enable drop or a block reset may lose beats in flight
    risky = np.zeros(cycles + 1, dtype=bool)
    cut = (dp_rst_n == 0) | (en == 0) | (rst_n == 0)
    for c in np.nonzero(cut)[0]:
        risky[max(0, c - pipe):c + 1] = True
    for c in np.nonzero(rst_n == 0)[0]:
        if c > 10:
            risky[max(0, c - 400):c + 1] = True

    beats.append(dict(take=False, syms=[], qpsk=int(qpsk[-1]), cycle=cycles, cause="stream"))
    expected = outport.pack(beats, slots)
    with open(path / "stim.txt", "w") as f:
        for r, dr, v, lk, e, d, t, q, data, last, words in stim:
            dmask = sum(int(b) << s for s, b in enumerate(data))
            lmask = sum(int(b) << s for s, b in enumerate(last))
            f.write(f"{r} {dr} {v} {lk} {e} {d} {t} {q} {dmask:x} {lmask:x} "
                    + " ".join(f"{int(w):x}" for w in words) + "\n")
    checks = 0
    with open(path / "expect.txt", "w") as f:
        for beat in expected:
            syms = beat["syms"]
            n = len(syms)
            ends = [s for s, (_, last, _) in enumerate(syms) if last]
            split = ends[0] + 1 if ends else n
            lose = int(beat["flush"] and beat["cause"] == "reset" or any(risky[c] for c in beat["cycles"]))
            f.write(f"{int(beat['disc'])} {beat['qpsk']} {int(bool(ends))} {split} {n} {lose} "
                    + " ".join(f"{t:x}" for t, _, _ in syms) + "\n")
            checks += n
    return cycles, len(expected), checks
