#!/usr/bin/env python3
# =============================================================================
# gen_mon.py : monitor stimulus, expected results from the reference model
# =============================================================================
"""usage: gen_mon.py P SEED OUTDIR MODE   (MODE stats, blind or snap)"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from gsvmodel import mon, taps  # noqa: E402
from gsvmodel.mon import KIND_NONE, KIND_HEADER, KIND_PILOT, KIND_DATA, WORDS  # noqa: E402

RECIP_WAIT = 150
LOCK_CYCLE = 900           # slots are labelled from here on, as after frame lock
BLIND_SPAN = 4096          # symbols per polarization in a blind window
BLIND_MIN_WINDOWS = 8
MASK32 = (1 << 32) - 1
HEAD_W = 128
SLOT_W = 56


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
    elif mode == "blind":
        cycles = 2600
        arms = {}
        resets = set(range(1200, 1202))
        pilot_n = 32
    else:
        cycles = 2000 + int(WORDS * 2 * 1.3) + WORDS + 200
        arms = {50: (0, 0), 900: (1, 1)}
        resets = set()
        pilot_n = 0
    radius = 1000
    radius_in = 500
    qpsk = False
    nco_word = 0
    disp = 0
    symbol = 0
    read_start = cycles - WORDS - 100
    for c in range(cycles):
        row = {"rst_n": c >= 3 and c not in resets}
        count = p + int(rng.integers(-1, 2))
        row["count"] = count
        row["valid"] = pilot_n > 0 and rng.random() > 0.1
        if c % 200 == 0:
            radius = int(rng.integers(600, 1800))
            radius_in = int(radius / rng.uniform(1.5, 3.0))
        if c % 1300 == 0:
            qpsk = bool(rng.random() < 0.4)
        row["radius"] = radius
        row["radius_in"] = radius_in
        row["qpsk"] = qpsk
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
                    if mode == "blind":
                        kind = KIND_DATA if odd[s][0] > 0.02 else KIND_NONE
                    elif c < LOCK_CYCLE:
                        kind = KIND_NONE
                    elif index % 2000 < 64:
                        kind = KIND_HEADER
                    elif index % pilot_n == 0:
                        kind = KIND_PILOT
                    else:
                        kind = KIND_DATA if odd[s][0] > 0.02 else KIND_NONE
                else:
                    kind = int(odd[s][1] * 4)
                pol_syms = []
                inner = kind == KIND_DATA and not qpsk and odd[s][1] < 0.5
                for pol in range(2):
                    angle = refs[s][pol] * math.pi / 2 + (math.pi / 4 if inner else 0)
                    ring = radius_in if inner else radius
                    re = ring * math.cos(angle) + noise[s][pol][0]
                    im = ring * math.sin(angle) + noise[s][pol][1]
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
        if c % 700 == 0 and c < cycles - 1000:
            nco_word = int(rng.integers(0, 1 << 32))
        if c % 1500 == 0 and c < cycles - 1000:
            disp = int(rng.integers(-(1 << 17), 1 << 17))
        row["blk_start"] = c % 64 == 5
        row["nco_word"] = nco_word
        row["disp"] = disp
        row["hdr_lost"] = rng.random() < 0.002
        row["drop"] = rng.random() < 0.05
        row["step"] = rng.random() < 0.02
        row["slip_detect"] = rng.random() < 0.03
        row["slip_unrepaired"] = rng.random() < 0.01
        row["latch"] = rng.random() < 0.01 or c == cycles - 30
        row["arm"], row["point"], row["decim"] = False, 0, 0
        if c in arms:
            row["arm"] = True
            row["point"], row["decim"] = arms[c]
        elif rng.random() < 0.01:
            row["point"], row["decim"] = int(rng.integers(0, 2)), int(rng.integers(0, 256))
        first_after_reset = mode != "snap" and c - 1 in resets and c not in resets
        if first_after_reset:
            row["latch"] = True
        if mode != "snap":
            row["req"] = rng.random() < 0.05 or first_after_reset
            row["addr"] = int(rng.integers(0, WORDS))
        else:
            k = c - read_start
            row["req"] = 0 <= k < WORDS or (c % 997 == 0 and c < read_start)
            row["addr"] = k if 0 <= k < WORDS else int(rng.integers(0, WORDS))
        rows.append(row)
    return rows


def model(p, rows):
    return mon.run(p, rows, snap_word, source_valid, RECIP_WAIT)


# -----------------------------------------------------------------------------
# Blind windows by the monitors datasheet, section 13.4
# -----------------------------------------------------------------------------
def blind_loads(p, rows):
    """Cycles from which each blind window sets N0, with no pilot window closed.

    A window holds BLIND_SPAN / P valid beats, and N0 follows the beat that ends
    it by 8 + log2(T) cycles, T = 4 max(1, P / 16) terms per beat.
    """
    terms = 4 * max(1, p // 16)
    beats = BLIND_SPAN // p
    lag = 8 + terms.bit_length() - 1
    loads = []
    count = 0
    for c, row in enumerate(rows):
        if not row["rst_n"]:
            count = 0
            continue
        if not row["valid"]:
            continue
        count += 1
        end = c + lag
        if count % beats == 0 and end < len(rows) and all(r["rst_n"] for r in rows[c:end]):
            loads.append(end)
    return loads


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
    expect, windows = model(p, rows)
    # requests around the end of each capture, where the last write meets the read port
    ends = [t for t, e in enumerate(expect) if e["done"]]
    for t in ends:
        for r in range(t - 3, min(t + 2, len(rows))):
            rows[r]["req"] = True
    if ends:
        expect, windows = model(p, rows)
    if mode == "blind":
        rule = blind_loads(p, rows)
        loads = [t for t, _ in windows]
        if loads != rule:
            sys.exit(f"N0 loads of the model {loads[:6]} differ from the window rule {rule[:6]}")
        if len(rule) < BLIND_MIN_WINDOWS:
            sys.exit(f"only {len(rule)} blind windows")
        print(f"{len(rule)} blind windows of {BLIND_SPAN // p} beats, as the model sets N0")

    with open(out / "stim.hex", "w") as f:
        for row in rows:
            word = int(row["rst_n"]) | int(row["valid"]) << 1 | row["count"] << 2
            word |= int(row["slip"]) << 10 | int(row["sing"]) << 11
            word |= int(row["hdr_lost"]) << 12 | int(row["drop"]) << 13
            word |= int(row["latch"]) << 14 | int(row["arm"]) << 15 | row["point"] << 16
            word |= row["decim"] << 17 | int(row["req"]) << 25 | row["addr"] << 26
            word |= row["radius"] << 40 | row["radius_in"] << 52 | int(row["qpsk"]) << 64
            word |= int(row["step"]) << 65 | int(row["slip_detect"]) << 66
            word |= int(row["slip_unrepaired"]) << 67 | int(row["blk_start"]) << 68
            word |= row["nco_word"] << 69 | (row["disp"] & 0x3FFFF) << 101
            for s in range(p + 1):
                base = HEAD_W + SLOT_W * s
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
            word |= e["noise_var"] << 352 | int(e["busy"]) << 368 | int(e["done"]) << 369
            if e["ack"]:
                word |= 1 << 370 | int(e["err"]) << 371
                if e["data"] is not None:
                    word |= 1 << 372 | e["data"] << 373
            if "recip" in e:
                word |= 1 << 405 | e["recip"] << 406
            word |= int(e.get("scaled", False)) << 422
            f.write(f"{word:x}\n")
    checks_recip = sum(1 for e in expect if "recip" in e)
    # one tap set for the whole run, analysed by the model
    tap_set = taps.equalizer_taps(residual=120.0, dgd=18.0, psp_angle=30.0, psp_phase=0.4)
    analysis = taps.analyse(tap_set)
    with open(out / "taps.txt", "w") as f:
        for row in tap_set:
            for value in row:
                f.write(f"{int(value.real)} {int(value.imag)}\n")
    dgd = round(analysis["dgd"] * 100)
    residual = round(analysis["residual"])
    khz = mon.freq_register(rows[-1]["nco_word"])
    (out / "counts.txt").write_text(
        f"{len(rows)} {len(windows)} {checks_recip} {khz} {rows[-1]['disp']} {dgd} {residual}\n")


if __name__ == "__main__":
    main()
