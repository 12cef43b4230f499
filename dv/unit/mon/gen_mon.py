#!/usr/bin/env python3
# =============================================================================
# gen_mon.py : monitor stimulus and expected results from the datasheet
# =============================================================================
"""usage: gen_mon.py P SEED OUTDIR MODE   (MODE stats or snap)"""

import math
import sys
from pathlib import Path

import numpy as np

KIND_NONE, KIND_HEADER, KIND_PILOT, KIND_DATA = 0, 1, 2, 3
WINDOW = 1024
WORDS = 16384
RECIP_WAIT = 150
MASK32 = (1 << 32) - 1


# -----------------------------------------------------------------------------
# Snapshot sources, the same formula as in the testbench
# -----------------------------------------------------------------------------
def source_value(cycle, slot, field, point):
    value = (cycle * 2654435761 + slot * 40503 + field * 9973 + point * 7919) & MASK32
    return (value >> 7) & 0xFFF


def source_valid(cycle, point):
    return cycle % 5 != 0 if point else cycle % 7 != 3


def signed12(value):
    return value - 4096 if value >= 2048 else value


def snap_word(cycle, slot, point):
    word = 0
    for field in range(4):
        word |= (signed12(source_value(cycle, slot, field, point)) >> 4 & 0xFF) << (8 * field)
    return word


def recip(n0):
    if n0 <= 256:
        return 65535
    return min((2 ** 25 + n0) // (2 * n0), 65535)


def gray(q):
    return q ^ (q >> 1)


def decide(re, im):
    if abs(re) >= abs(im):
        return 0 if re >= 0 else 2
    return 1 if im >= 0 else 3


# -----------------------------------------------------------------------------
# Schedule
# -----------------------------------------------------------------------------
def schedule(p, rng, mode):
    slots = p + 1
    rows = []
    if mode == "stats":
        cycles = 4000
        arms = {2500: (1, 2)}
        resets = set(range(1800, 1802))
        pilot_n = 32
    else:
        cycles = 2000 + int(WORDS * 2 * 1.3) + WORDS + 200
        arms = {50: (0, 0), 900: (1, 1)}
        resets = set()
        pilot_n = 0
    radius = 1000
    symbol = 0
    read_start = cycles - WORDS - 100
    for c in range(cycles):
        row = {"rst_n": c >= 3 and c not in resets}
        count = p + int(rng.integers(-1, 2))
        row["count"] = count
        row["valid"] = pilot_n > 0 and rng.random() > 0.1
        if c % 200 == 0:
            radius = int(rng.integers(600, 1800))
        row["radius"] = radius
        sigma = 80 + 170 * (c % 1000) / 1000
        if not pilot_n:
            row["kinds"] = [KIND_NONE] * slots
            row["refs"] = [[0, 0]] * slots
            row["syms"] = [[(0, 0), (0, 0)]] * slots
        else:
            refs = rng.integers(0, 4, size=(slots, 2)).tolist()
            noise = rng.normal(0, sigma, size=(slots, 2, 2)).tolist()
            odd = rng.random(size=(slots, 4)).tolist()
            corner = rng.choice([-2048, 2047], size=(slots, 2, 2)).tolist()
            kinds, syms = [], []
            for s in range(slots):
                if s < count:
                    index = symbol + s
                    if index % 2000 < 64:
                        kind = KIND_HEADER
                    elif index % pilot_n == 0:
                        kind = KIND_PILOT
                    else:
                        kind = KIND_DATA if odd[s][0] > 0.02 else KIND_NONE
                else:
                    kind = int(odd[s][1] * 4)
                pol_syms = []
                for pol in range(2):
                    angle = refs[s][pol] * math.pi / 2
                    re = radius * math.cos(angle) + noise[s][pol][0]
                    im = radius * math.sin(angle) + noise[s][pol][1]
                    if odd[s][2] < 0.02:
                        re, im = corner[s][pol]
                    if odd[s][3] < 0.02:
                        im = re if pol == 0 else -re
                    pol_syms.append((min(max(int(round(re)), -2048), 2047),
                                     min(max(int(round(im)), -2048), 2047)))
                kinds.append(kind)
                syms.append(pol_syms)
            row["kinds"] = kinds
            row["refs"] = [[int(a), int(b)] for a, b in refs]
            row["syms"] = syms
        if row["valid"]:
            symbol += count
        row["slip"] = rng.random() < 0.03
        row["sing"] = rng.random() < 0.02
        row["hdr_lost"] = rng.random() < 0.02
        row["drop"] = rng.random() < 0.05
        row["latch"] = rng.random() < 0.01 or c == cycles - 30
        row["arm"], row["point"], row["decim"] = False, 0, 0
        if c in arms:
            row["arm"] = True
            row["point"], row["decim"] = arms[c]
        elif rng.random() < 0.01:
            row["point"], row["decim"] = int(rng.integers(0, 2)), int(rng.integers(0, 256))
        first_after_reset = mode == "stats" and c - 1 in resets and c not in resets
        if first_after_reset:
            row["latch"] = True
        if mode == "stats":
            row["req"] = rng.random() < 0.05 or first_after_reset
            row["addr"] = int(rng.integers(0, WORDS))
        else:
            k = c - read_start
            row["req"] = 0 <= k < WORDS or (c % 997 == 0 and c < read_start)
            row["addr"] = k if 0 <= k < WORDS else int(rng.integers(0, WORDS))
        rows.append(row)
    return rows


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
def run_model(p, rows):
    slots = p + 1
    tree = math.ceil(math.log2(2 * slots))
    beat_lag = 5 + tree
    cycles = len(rows)

    # per-beat pilot statistics
    beats = []
    for row in rows:
        n = errors = evm = total = 0
        if row["valid"]:
            for s in range(min(row["count"], slots)):
                if row["kinds"][s] != KIND_PILOT:
                    continue
                for pol in range(2):
                    re, im = row["syms"][s][pol]
                    q = row["refs"][s][pol]
                    r = row["radius"]
                    er, ei = [(re - r, im), (re, im - r), (re + r, im), (re, im + r)][q]
                    d = er * er + ei * ei
                    n += 1
                    errors += bin(gray(decide(re, im)) ^ gray(q)).count("1")
                    evm += d >> 8
                    total += d
        beats.append((n, errors, evm, total))

    expect = []
    windows = []
    counters = [0] * 8
    latched = [0] * 8
    noise_var = 0
    acc = acc_n = 0
    seg_start = 0
    busy = False
    busy_hist = []
    capture = None
    image = {}
    done_cycle = None
    for t in range(cycles):
        # state visible during cycle t, from edges up to the end of t - 1
        if t > 0 and not rows[t - 1]["rst_n"]:
            counters = [0] * 8
            latched = [0] * 8
            noise_var = 0
            acc = acc_n = 0
            seg_start = t
            busy = False
            capture = None
        else:
            if t > 0:
                prev = rows[t - 1]
                if prev["latch"]:
                    latched = list(counters)
                for i, key in enumerate(["slip", "sing", "hdr_lost", "drop"]):
                    if prev[key]:
                        width = 32 if key == "drop" else 16
                        counters[4 + i] = (counters[4 + i] + 1) % (1 << width)
                c = t - beat_lag
                if c >= seg_start and rows[c]["valid"]:
                    n, errors, evm, total = beats[c]
                    counters[0] = (counters[0] + errors) & MASK32
                    counters[1] = (counters[1] + 2 * n) & MASK32
                    counters[2] = (counters[2] + evm) & MASK32
                    counters[3] = (counters[3] + n) & MASK32
                    acc += total
                    acc_n += n
                    if acc_n >= WINDOW:
                        noise_var = min(acc >> 12, 65535)
                        windows.append((t, recip(min(acc >> 10, 2 ** 24 - 1))))
                        acc = acc_n = 0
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
        entry = {"latched": list(latched), "noise_var": noise_var, "busy": busy,
                 "done": done_cycle == t, "ack": False}

        # read port, acknowledged two cycles after the request
        if t >= 2 and rows[t - 2]["req"] and rows[t - 2]["rst_n"] and rows[t - 1]["rst_n"]:
            refused = busy_hist[t - 2] or busy_hist[t - 1]
            entry["ack"] = True
            entry["err"] = refused
            word = image.get(rows[t - 2]["addr"])
            entry["data"] = 0 if refused else word
        expect.append(entry)

    for start, value in windows:
        check = start + RECIP_WAIT
        nxt = [w for w, _ in windows if w > start]
        reset_between = any(not rows[r]["rst_n"] for r in range(start, min(check, cycles)))
        if check < cycles and (not nxt or nxt[0] > check) and not reset_between:
            expect[check]["recip"] = value
    return expect, windows


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def main():
    p = int(sys.argv[1])
    seed = int(sys.argv[2])
    out = Path(sys.argv[3])
    mode = sys.argv[4]
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    rows = schedule(p, rng, mode)
    expect, windows = run_model(p, rows)
    # requests around the end of each capture, where the last write meets the read port
    ends = [t for t, e in enumerate(expect) if e["done"]]
    for t in ends:
        for r in range(t - 3, min(t + 2, len(rows))):
            rows[r]["req"] = True
    if ends:
        expect, windows = run_model(p, rows)

    with open(out / "stim.hex", "w") as f:
        for row in rows:
            word = int(row["rst_n"]) | int(row["valid"]) << 1 | row["count"] << 2
            word |= int(row["slip"]) << 10 | int(row["sing"]) << 11
            word |= int(row["hdr_lost"]) << 12 | int(row["drop"]) << 13
            word |= int(row["latch"]) << 14 | int(row["arm"]) << 15 | row["point"] << 16
            word |= row["decim"] << 17 | int(row["req"]) << 25 | row["addr"] << 26
            word |= row["radius"] << 40
            for s in range(p + 1):
                base = 64 + 56 * s
                (xr, xi), (yr, yi) = row["syms"][s]
                word |= (xr & 0xFFF) << base | (xi & 0xFFF) << (base + 12)
                word |= (yr & 0xFFF) << (base + 24) | (yi & 0xFFF) << (base + 36)
                word |= row["kinds"][s] << (base + 48)
                word |= row["refs"][s][0] << (base + 50) | row["refs"][s][1] << (base + 52)
            f.write(f"{word:x}\n")
    with open(out / "expect.hex", "w") as f:
        for e in expect:
            word = 0
            for i, value in enumerate(e["latched"]):
                word |= value << (32 * i)
            word |= e["noise_var"] << 256 | int(e["busy"]) << 272 | int(e["done"]) << 273
            if e["ack"]:
                word |= 1 << 274 | int(e["err"]) << 275
                if e["data"] is not None:
                    word |= 1 << 276 | e["data"] << 277
            if "recip" in e:
                word |= 1 << 309 | e["recip"] << 310
            f.write(f"{word:x}\n")
    checks_recip = sum(1 for e in expect if "recip" in e)
    (out / "counts.txt").write_text(f"{len(rows)} {len(windows)} {checks_recip}\n")


if __name__ == "__main__":
    main()
