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
    else:
        raise ValueError(case)

    # Beats and symbol tags
    beats = []
    tag = 1
    stim = []
    qpsk = int(rng.integers(2))
    for c in range(cycles):
        if c == cycles // 2:
            qpsk ^= 1
        count = int(rng.integers(p - 1, p + 2))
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
        # Junk in empty slots and the padding nibble must never reach TDATA
        junk = rng.integers(0, 1 << 40, size=slots)
        words = np.where(data == 1, tags | (junk & (0xF << 36)), junk)
        take = bool(valid[c] and locked[c] and en[c] and dp_rst_n[c] and rst_n[c])
        cause = "" if take else ("reset" if not (dp_rst_n[c] and rst_n[c] and en[c]) else "stream")
        syms = [(int(tags[s]), int(last[s])) for s in range(slots) if data[s]] if take else []
        beats.append(dict(take=take, syms=syms, qpsk=qpsk, cycle=c, cause=cause))
        stim.append((rst_n[c], dp_rst_n[c], valid[c], locked[c], en[c], depth[c], tready[c], qpsk,
                     data, last, words))

    # Cycles near a soft reset, an enable drop or a block reset may lose beats in flight
    risky = np.zeros(cycles + 1, dtype=bool)
    cut = (dp_rst_n == 0) | (en == 0) | (rst_n == 0)
    for c in np.nonzero(cut)[0]:
        risky[max(0, c - pipe):c + 1] = True
    for c in np.nonzero(rst_n == 0)[0]:
        if c > 10:
            risky[max(0, c - 400):c + 1] = True

    beats.append(dict(take=False, syms=[], qpsk=qpsk, cycle=cycles, cause="stream"))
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
