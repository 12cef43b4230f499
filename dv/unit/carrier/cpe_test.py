# =============================================================================
# cpe_test.py : carrier-phase estimator stimulus files and checks
# =============================================================================

import re
from pathlib import Path

import numpy as np

from gsvmodel import carrier as cm
from gsvmodel import equalizer
from gsvmodel import mimo
from gsvmodel import tx

ROOT = Path(__file__).resolve().parents[3]

AMPLITUDE = 600.0
# Bound on the unwrapped phase against the NumPy estimator, turns (0.7 degree)
PHASE_TOL = 0.002
# Increments may differ only where NumPy's angle difference, or either angle,
# is this close to half a turn
TIE_MARGIN = 0.01
# Bound on radii against the NumPy tracker model, fraction of the radius
RADIUS_TOL = 0.03
# Bound on each DD error component, symbol units, plus a share of the radius
DD_TOL = 4
DD_TOL_FRACTION = 0.02
WARMUP_BEATS = 1600
# Amplitude after the step of the trackerstep case, against AMPLITUDE
STEP_GAIN = 0.7
# Cycles from a mode change at the input to the tracker status
MODE_DELAY = 24

CASES = {
    # name: ratio, qpsk, window, window2, ramp rad/symbol, cycles, snr_db
    "unwrap8p": (2.0, False, 8, 8, 0.16, 3000, None),
    "unwrap8n": (2.0, False, 8, 8, -0.16, 3000, None),
    "unwrap64p": (2.0, False, 64, 64, 0.012, 3000, None),
    "unwrap64n": (2.0, False, 64, 64, -0.02, 3000, None),
    "unwrap64q": (2.0, True, 64, 32, 0.015, 3000, None),
    "reset": (2.0, False, 16, 24, 0.05, 5000, None),
    "tracker15": (1.5, False, 32, 32, 0.0, 3000, 20.0),
    "tracker30": (3.0, False, 32, 32, 0.0, 3000, 20.0),
    "trackerqpsk": (2.0, True, 32, 32, 0.0, 3000, 20.0),
    "collapse": (2.5, False, 32, 32, 0.0, 6000, 20.0),
    "qpskswitch": (2.0, False, 32, 32, 0.0, 6000, 12.0),
    "collapseqpsk": (2.0, False, 32, 32, 0.0, 6000, 20.0),
    "trackerstep": (2.0, False, 32, 32, 0.0, 6000, 20.0),
    "dd": (2.0, False, 32, 32, 0.004, 4000, 25.0),
    "joint8": (2.0, False, 32, 32, 0.012, 3000, None),
    "joint4": (2.0, False, 32, 32, -0.012, 3000, None),
    "slip15": (1.5, False, None, None, 0.0, 8000, 9.0),
    "shortblocks": (3.0, False, 32, 32, 0.0, None, 30.0),
}

# Cases run at the reset value of PS_CPE: linewidth Hz, residual offset Hz
SLIP_CASES = {"slip15": (300e3, 5e6)}
# Averaging block of the slip count, symbols
SLIP_BLOCK = 256

# Y phase against X for the joint option, radians
JOINT_OFFSET = {"joint8": np.pi / 8, "joint4": np.pi / 4}

# Short-block cases: whole blocks to warm up, then short blocks of 1 to 7
# beats behind a gap that keeps the next block start in place, as timing
# recovery makes them, then pairs and bursts of short blocks. Each comes after
# as many whole blocks as the block-end rule needs. The stimulus closes with
# cycles without beats, in which the last updates leave the pipeline.
SHORT_CASES = ("shortblocks",)
SHORT_WARMUP = 10
SHORT_PAIRS = ((1, 1), (1, 2), (2, 3), (3, 3), (1, 6), (5, 2))
SHORT_BURSTS = ((1, 1, 1), (2, 1, 1), (1, 2, 1), (3, 1, 2))
SHORT_TAIL = 100
# Block-end rule of the carrier datasheet, section 10.3: any n cycles hold at
# most RULE_ENDS + (n - 1) // RULE_SPACING block ends
RULE_ENDS = 4
RULE_SPACING = 6
# Block amplitudes after warm-up, against AMPLITUDE
SHORT_GAIN = (0.8, 1.2)
# Per-update bounds against the model step from the RTL state before it, in
# radius LSB (1/8 CORDIC unit): the floor of the update plus a share per
# symbol for the CORDIC magnitudes, and for the collapse radius the floor of
# r_c^2 / 2^16 under the count gain as well
STEP_TOL = 2.0
STEP_TOL_SYMBOL = 1 / 256
COLLAPSE_TOL_SYMBOL = 1 / 64
# Margin around the possible class thresholds, CORDIC units
CLASS_MARGIN = 4
# Updates before an update whose class threshold may come from them
CLASS_LAG = 6


def to_hex(value, width):
    return format(int(value) & ((1 << width) - 1), "x")


def hex_value(text):
    """Value of a hex field; unknown bits read as zero."""
    return int(text.lower().replace("x", "0").replace("z", "0"), 16)


def ramp_phase(k, ramp):
    return 0.1 + ramp * k


def reset_settings():
    """Window, second window, joint, inner and outer weight at the PS_CPE reset value."""
    text = (ROOT / "rtl" / "ctrl" / "gsv_ctrl_pkg.sv").read_text()
    match = re.search(r"PS_CPE_RESET\s*=\s*32'h([0-9A-Fa-f_]+)", text)
    if match is None:
        raise RuntimeError("PS_CPE_RESET not found in the control package")
    word = int(match.group(1).replace("_", ""), 16)
    return (word & 0x7F, (word >> 8) & 0x7F, (word >> 16) & 1, (word >> 20) & 0xF, (word >> 24) & 0xF)


def carrier_walk(rng, symbols, linewidth, offset):
    """Laser phase walk plus a residual frequency ramp, radians per stream symbol."""
    step = np.sqrt(2 * np.pi * linewidth / tx.SYMBOL_RATE) * rng.standard_normal(symbols)
    return np.cumsum(step) + 2 * np.pi * offset / tx.SYMBOL_RATE * np.arange(symbols)


def short_plan(rng, p):
    """Valid and blk_start per cycle, and the amplitude gain of each cycle."""
    whole = 1024 // p
    valid, blk, gain = [False] * 4, [0] * 4, [1.0] * 4

    def add(blocks):
        for beats, gap, level in blocks:
            level = rng.uniform(*SHORT_GAIN) if level is None else level
            valid.extend([False] * gap)
            blk.extend([0] * gap)
            gain.extend([level] * gap)
            for beat in range(beats):
                # whole blocks lose some cycles after their start, short ones none
                while beats == whole and beat > 0 and rng.random() < 0.05:
                    valid.append(False)
                    blk.append(0)
                    gain.append(level)
                valid.append(True)
                blk.append(int(beat == 0))
                gain.append(level)

    def obeys(first_new):
        ends = np.flatnonzero(blk)
        for last in range(first_new, len(ends)):
            for first in range(last):
                if last - first + 1 > RULE_ENDS + (ends[last] - ends[first]) // RULE_SPACING:
                    return False
        return True

    add([(whole, 0, 1.0)] * SHORT_WARMUP)
    events = [[(beats, whole - beats, None)] for beats in range(1, 8)]
    events += [[(pair[0], whole - sum(pair), None), (pair[1], 0, None)] for pair in SHORT_PAIRS]
    events += [[(beats, 0, None) for beats in burst] for burst in SHORT_BURSTS]
    # A whole block ends the last short block of each event. A whole block put
    # in front of an event cannot break the rule, because its start comes at
    # least 6 cycles after the block end before it.
    events = [event + [(whole, 0, None)] for event in events]
    for event in events:
        while True:
            mark = len(blk)
            first_new = int(np.count_nonzero(blk))
            add(event)
            if obeys(first_new):
                break
            del valid[mark:], blk[mark:], gain[mark:]
            add([(whole, 0, None)])
    add([(whole, 0, None)] * 2)
    valid += [False] * SHORT_TAIL
    blk += [0] * SHORT_TAIL
    gain += [gain[-1]] * SHORT_TAIL
    return np.array(valid), np.array(blk), np.array(gain)


def generate(path, p, seed, case):
    rng = np.random.default_rng(seed)
    slots = p + 1
    ratio, qpsk, window, window2, ramp, cycles, snr_db = CASES[case]
    err_slots = equalizer.err_slots(p)
    if case in SHORT_CASES:
        valid, blk_plan, block_gain = short_plan(rng, p)
        cycles = len(valid)
        counts = cm.beat_counts(rng, cycles, p)
    else:
        blk_plan = None
        counts = cm.beat_counts(rng, cycles, p)
        valid = rng.random(cycles) > 0.05
    rst = np.ones(cycles, int)
    rst[:4] = 0
    if case == "reset":
        rst[2400:2406] = 0
    ratio_code = int(round(ratio * 64))
    ring_min = int(round(1.3 * 64))
    recover = 4
    switch = cycles // 2 if case in ("collapse", "qpskswitch", "collapseqpsk") else None
    # Ring 8QAM in 8QAM mode until the switch, QPSK in QPSK mode after it
    qpsk_from = switch if case in ("qpskswitch", "collapseqpsk") else None
    if case == "qpskswitch":
        one_ring = lambda c: c >= switch  # noqa: E731
    elif case == "collapseqpsk":
        one_ring = lambda c: True  # noqa: E731
    elif switch is not None:
        one_ring = lambda c: c < switch  # noqa: E731
    else:
        one_ring = None
    beats_per_block = 1024 // p
    weight_in, weight_out, joint = 6, 10, int(case in JOINT_OFFSET)
    if case in SLIP_CASES:
        window, window2, joint, weight_in, weight_out = reset_settings()

    valid = valid & (rst == 1)
    y_phase = 0.4 - JOINT_OFFSET[case] if case in JOINT_OFFSET else -0.9
    if case == "trackerstep":
        switch = cycles // 2
    if case in SLIP_CASES:
        walk = carrier_walk(rng, cycles * slots, *SLIP_CASES[case])
        carrier_phase = lambda k, pol: walk[k] + (0.4 if pol == 0 else y_phase)  # noqa: E731
    else:
        walk = None
        carrier_phase = lambda k, pol: ramp_phase(k, ramp) + (0.4 if pol == 0 else y_phase)  # noqa: E731
    x, y = cm.carrier_beats(rng, counts, valid, slots, AMPLITUDE, ratio, qpsk, carrier_phase,
                            snr_db, one_ring=one_ring)
    if case == "trackerstep":
        x[switch:] *= STEP_GAIN
        y[switch:] *= STEP_GAIN
    if blk_plan is not None:
        x *= block_gain[:, None]
        y *= block_gain[:, None]

    beat = 0
    lines = []
    for c in range(cycles):
        n = int(counts[c])
        is_valid = bool(valid[c])
        phase = (rng.integers(0, 1 << 16) + np.arange(slots) * 2311) % (1 << 16)
        err = 0
        blk = 0
        if is_valid:
            for slot in rng.choice(n, err_slots, replace=False):
                err |= 1 << int(slot)
            blk = int(beat % beats_per_block == 0) if blk_plan is None else int(blk_plan[c])
            beat += 1
        xr, xi = cm.quantize(x[c])
        yr, yi = cm.quantize(y[c])
        mode = qpsk or (qpsk_from is not None and c >= qpsk_from)
        fields = [rst[c], 1, 0, 1, recover, int(mode), window, window2, weight_in, weight_out,
                  ratio_code, ring_min, int(is_valid), blk, 0, n, c & 0xFF, joint]
        text = " ".join(format(v, "x") for v in fields) + " " + format(err, "x")
        symbols = []
        for i in range(slots):
            symbols += [to_hex(xr[i], 12), to_hex(xi[i], 12), to_hex(yr[i], 12),
                        to_hex(yi[i], 12), format(int(phase[i]), "x")]
        lines.append(text + " " + " ".join(symbols))
    (path / "stim.txt").write_text("\n".join(lines) + "\n")
    (path / "param.txt").write_text(f"{cycles}\n")
    meta = dict(p=p, case=case, ratio=ratio, qpsk=qpsk, window=window, window2=window2,
                ramp=ramp, ring_min=ring_min / 64, recover=recover, switch=switch, qpsk_from=qpsk_from,
                beats_per_block=beats_per_block, joint=joint, weight_in=weight_in,
                weight_out=weight_out, snr_db=snr_db,
                walk=None if walk is None else {0: walk + 0.4, 1: walk + y_phase})
    return cycles, meta


# -----------------------------------------------------------------------------
# Reading the files
# -----------------------------------------------------------------------------
def read_stimulus(path, slots):
    beats = []
    for c, line in enumerate((path / "stim.txt").read_text().split("\n")):
        f = line.split()
        if not f:
            continue
        values = [int(v, 16) for v in f]
        row = dict(cycle=c, rst=values[0], qpsk=values[5], valid=values[12], blk=values[13], count=values[15],
                   seq=values[16], joint=values[17], err=values[18])
        sym = values[19:]
        row["x"] = np.array([cm.signed(sym[5 * i], 12) + 1j * cm.signed(sym[5 * i + 1], 12)
                             for i in range(slots)])
        row["y"] = np.array([cm.signed(sym[5 * i + 2], 12) + 1j * cm.signed(sym[5 * i + 3], 12)
                             for i in range(slots)])
        row["phase"] = np.array([sym[5 * i + 4] for i in range(slots)])
        beats.append(row)
    return beats


def read_output(path, slots, err_slots):
    rows = []
    for line in (path / "out.txt").read_text().split("\n"):
        f = line.split()
        if not f:
            continue
        number = [int(v) if v.isdigit() else 0 for v in f[:9]]
        row = dict(rst=number[0], radii_valid=number[1], radius_in=number[2],
                   radius_out=number[3], thresh=number[4], collapse=number[5],
                   valid=number[6], blk=number[7], count=number[8])
        step_x, step_y = hex_value(f[9]), hex_value(f[10])
        row["step_x"] = np.array([cm.signed((step_x >> (2 * i)) & 3, 2) for i in range(slots)])
        row["step_y"] = np.array([cm.signed((step_y >> (2 * i)) & 3, 2) for i in range(slots)])
        sym = [cm.signed(hex_value(v), 12) for v in f[11:11 + 4 * slots]]
        row["x"] = np.array([sym[4 * i] + 1j * sym[4 * i + 1] for i in range(slots)])
        row["y"] = np.array([sym[4 * i + 2] + 1j * sym[4 * i + 3] for i in range(slots)])
        rest = f[11 + 4 * slots:]
        row["dd_valid"] = hex_value(rest[0])
        row["dd_seq"] = int(rest[1]) if rest[1].isdigit() else 0
        entries = []
        for e in range(err_slots):
            v = rest[2 + 5 * e: 7 + 5 * e]
            entries.append(dict(slot=int(v[0]) if v[0].isdigit() else 0,
                                x=cm.signed(hex_value(v[1]), 12) + 1j * cm.signed(hex_value(v[2]), 12),
                                y=cm.signed(hex_value(v[3]), 12) + 1j * cm.signed(hex_value(v[4]), 12)))
        row["dd"] = entries
        rows.append(row)
    return rows


def read_updates(path):
    """Tracker state after each block update, in RTL units."""
    keys = ("cycle", "count", "inner", "outer", "mean", "collapse_inner", "warm", "collapse", "good")
    rows = []
    for line in (path / "updates.txt").read_text().split("\n"):
        f = line.split()
        if f:
            rows.append(dict(zip(keys, (int(v) for v in f))))
    return rows


def segments(items, key_reset="rst"):
    """Split cycle rows at resets; return lists of valid rows per segment."""
    out = []
    current = []
    for row in items:
        if row[key_reset] == 0:
            if current:
                out.append(current)
            current = []
            continue
        if row["valid"]:
            current.append(row)
    if current:
        out.append(current)
    return out


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def symbols(rows, key):
    return np.concatenate([row[key][:row["count"]] for row in rows])


def check(path, meta):
    p = meta["p"]
    slots = p + 1
    err_slots = equalizer.err_slots(p)
    stim = read_stimulus(path, slots)
    out = read_output(path, slots, err_slots)
    in_segments = segments(stim)
    out_segments = segments(out)
    errors = 0
    checks = 0
    report = []
    if len(out_segments) != len(in_segments):
        return 1, 0, [f"{len(out_segments)} output segments for {len(in_segments)} input segments"]

    case = meta["case"]
    if case.startswith("unwrap") or case in ("reset", "dd") or case in JOINT_OFFSET:
        for number, (seg_in, seg_out) in enumerate(zip(in_segments, out_segments)):
            e, c, r = check_phase(meta, seg_in, seg_out, number)
            errors += e
            checks += c
            report += r
    if case == "dd":
        e, c, r = check_dd(meta, stim, out)
        errors += e
        checks += c
        report += r
    if case in SLIP_CASES:
        for number, (seg_in, seg_out) in enumerate(zip(in_segments, out_segments)):
            e, c, r = check_slips(meta, seg_in, seg_out, number)
            errors += e
            checks += c
            report += r
    if case in SHORT_CASES:
        e, c, r = check_updates(meta, stim, read_updates(path))
        errors += e
        checks += c
        report += r
    if case.startswith("tracker") or case in ("collapse", "qpskswitch", "collapseqpsk"):
        e, c, r = check_tracker(meta, stim, out)
        errors += e
        checks += c
        report += r
    return errors, checks, report


def check_phase(meta, seg_in, seg_out, number):
    errors = checks = 0
    report = []
    inner, outer_radius = tx.ring_radii(meta["ratio"])
    thresh = AMPLITUDE * (inner + outer_radius) / 2
    first = min(WARMUP_BEATS, len(seg_out) // 2)
    inputs = {pol: symbols(seg_in, pol) for pol in ("x", "y")}
    classes = {pol: np.ones(len(z), bool) if meta["qpsk"] else np.abs(z) >= thresh
               for pol, z in inputs.items()}
    if meta["case"] in JOINT_OFFSET:
        joint = cm.cpe_reference_joint(inputs["x"], inputs["y"], classes["x"], classes["y"],
                                       6, 10, meta["window"], meta["window2"])
        references = dict(zip(("x", "y"), joint))
    else:
        references = {pol: cm.cpe_reference(inputs[pol], classes[pol], 6, 10, meta["window"],
                                            meta["window2"]) for pol in ("x", "y")}
    for pol in ("x", "y"):
        z_in = inputs[pol]
        z_out = symbols(seg_out, pol)
        steps = symbols(seg_out, "step_" + pol)
        n = len(z_out)
        phase_ref, increment_ref, angle1 = references[pol]
        start = sum(row["count"] for row in seg_out[:first])
        keep = np.arange(start, n)
        keep = keep[np.abs(z_out[keep]) > 0]
        phase_rtl = np.angle(z_in[keep] * np.conj(z_out[keep])) / (2 * np.pi)
        # The quadrant after reset is arbitrary, so one offset per segment
        offset = np.round(4 * cm.wrap(phase_rtl[0] - phase_ref[keep[0]])) / 4
        diff = cm.wrap(phase_rtl - phase_ref[keep] - offset)
        worst = np.max(np.abs(diff))
        bad = int(np.sum(np.abs(diff) > PHASE_TOL))
        checks += len(keep)
        errors += bad
        report.append(f"segment {number} {pol}: {len(keep)} symbols, quadrant offset "
                      f"{offset:+.2f}, worst phase error {worst:.5f} turns, {bad} over {PHASE_TOL}")

        previous = np.concatenate([[0.0], angle1[:-1]])
        near_tie = ((np.abs(np.abs(previous - angle1) - 0.5) < TIE_MARGIN) |
                    (np.abs(np.abs(angle1) - 0.5) < TIE_MARGIN) |
                    (np.abs(np.abs(previous) - 0.5) < TIE_MARGIN))
        index = np.arange(start, n)
        step_bad = int(np.sum((steps[index] != increment_ref[index]) & ~near_tie[index]))
        flagged = int(np.sum(steps[index] != 0))
        checks += len(index)
        errors += step_bad
        report.append(f"segment {number} {pol}: {flagged} flagged steps, "
                      f"{step_bad} differ from NumPy")

        # A quadrant step in the corrected phase without a flag
        jumps = np.abs(cm.wrap(np.diff(phase_rtl) - np.diff(phase_ref[keep])))
        unflagged = int(np.sum((jumps > 0.125) & (steps[keep[1:]] == 0)))
        checks += len(jumps)
        errors += unflagged
        if unflagged:
            report.append(f"segment {number} {pol}: {unflagged} unflagged quadrant steps")
    return errors, checks, report


def check_slips(meta, seg_in, seg_out, number):
    """Quadrant of the corrected phase against the carrier, in blocks after warm-up."""
    errors = checks = 0
    report = [f"segment {number}: window {meta['window']}, window2 {meta['window2']}, joint "
              f"{meta['joint']}, weights {meta['weight_in']}/{meta['weight_out']}, {meta['snr_db']} dB"]
    first = min(WARMUP_BEATS, len(seg_out) // 2)
    start = sum(row["count"] for row in seg_out[:first])
    for pol, key in enumerate(("x", "y")):
        z_in = symbols(seg_in, key)
        z_out = symbols(seg_out, key)
        n = min(len(z_in), len(z_out))
        offset = np.exp(1j * (np.angle(z_in[start:n] * np.conj(z_out[start:n])) - meta["walk"][pol][start:n]))
        blocks = (n - start) // SLIP_BLOCK
        if blocks < 2:
            errors += 1
            report.append(f"segment {number} {key}: {n - start} symbols after warm-up, too few to count slips")
            continue
        sums = offset[:blocks * SLIP_BLOCK].reshape(blocks, SLIP_BLOCK).sum(axis=1)
        quadrant = np.round(np.angle(sums) / (np.pi / 2)).astype(int) % 4
        slips = int(np.count_nonzero(np.diff(quadrant)))
        checks += blocks
        errors += slips
        report.append(f"segment {number} {key}: {blocks * SLIP_BLOCK} symbols, {slips} quadrant slips "
                      f"against the carrier")
    return errors, checks, report


def programmed_radii(ratio, qpsk):
    """DD decision radii, the equalizer's programmed levels rounded to integers."""
    inner, outer, _ = mimo.ring_levels(round(ratio * 64) / 64, qpsk)
    return round(inner), round(outer)


def check_dd(meta, stim, out):
    errors = checks = 0
    report = []
    inner, outer_radius = tx.ring_radii(meta["ratio"])
    thresh = AMPLITUDE * (inner + outer_radius) / 2
    in_segments = segments(stim)
    reference = {}
    for seg in in_segments:
        for pol in ("x", "y"):
            z_in = symbols(seg, pol)
            outer = np.abs(z_in) >= thresh
            phase_ref, _, _ = cm.cpe_reference(z_in, outer, 6, 10, meta["window"],
                                               meta["window2"])
            position = 0
            for row in seg:
                n = row["count"]
                reference[(row["cycle"], pol)] = (z_in[position:position + n],
                                                  outer[position:position + n],
                                                  phase_ref[position:position + n])
                position += n
    by_seq = {}
    worst = 0.0
    for t, row in enumerate(out):
        for source in stim[max(0, t - 400):t]:
            if source["valid"] and source["rst"]:
                by_seq[source["seq"]] = source
        if row["rst"] == 0 or row["dd_valid"] == 0 or t < WARMUP_BEATS + 400:
            continue
        source = by_seq.get(row["dd_seq"])
        if source is None:
            errors += 1
            report.append(f"DD at cycle {t}: no beat with tag {row['dd_seq']}")
            continue
        for e, entry in enumerate(row["dd"]):
            if not (row["dd_valid"] >> e) & 1:
                continue
            slot = entry["slot"]
            checks += 1
            if not (source["err"] >> slot) & 1:
                errors += 1
                report.append(f"DD at cycle {t}: slot {slot} is not an error slot")
                continue
            for pol in ("x", "y"):
                z_in, outer, phase_ref = reference[(source["cycle"], pol)]
                z = z_in[slot] * np.exp(-2j * np.pi * phase_ref[slot])
                radius_in, radius_out = programmed_radii(meta["ratio"], source["qpsk"])
                expect, d = cm.dd_error(z, outer[slot], radius_in, radius_out,
                                        phase_ref[slot], source["phase"][slot] / 65536.0)
                got = entry[pol]
                tol = DD_TOL + DD_TOL_FRACTION * abs(d)
                miss = max(abs(got.real - expect.real), abs(got.imag - expect.imag))
                worst = max(worst, miss / tol)
                checks += 1
                if miss > tol:
                    errors += 1
                    if errors < 10:
                        report.append(f"DD at cycle {t} slot {slot} {pol}: {got}, NumPy {expect:.1f}")
    report.append(f"DD: {checks} checks, worst error {worst:.2f} of the bound")
    if checks == 0:
        errors += 1
        report.append("DD: no error slot was checked")
    return errors, checks, report


def stimulus_blocks(stim):
    """Blocks of the stimulus, each closed by the next blk_start: (cycle, magnitudes, qpsk)."""
    blocks = []
    block = []
    for row in stim:
        if not row["rst"] or not row["valid"]:
            continue
        if row["blk"]:
            mag = np.abs(np.concatenate([np.concatenate([r["x"][:r["count"]], r["y"][:r["count"]]])
                                         for r in block])) if block else np.zeros(0)
            blocks.append((row["cycle"], mag, bool(block[-1]["qpsk"]) if block else bool(row["qpsk"])))
            block = []
        block.append(row)
    return blocks


def tracker_model(meta, stim):
    """Blocks of the stimulus through the model."""
    blocks = stimulus_blocks(stim)
    states = cm.tracker_blocks(blocks, meta["ratio"], meta["ring_min"], meta["recover"])
    for state in states:
        state["cycle"] = state.pop("tag")
    return states


def check_tracker(meta, stim, out):
    errors = checks = 0
    report = []
    states = tracker_model(meta, stim)
    final_qpsk = meta["qpsk"] or meta["qpsk_from"] is not None
    final = states[-1]
    last = out[-1]
    if final["collapse"]:
        expect_in, expect_out = final["collapse_inner"], final["collapse_outer"]
    elif final_qpsk:
        expect_in = expect_out = final["outer"]
    else:
        expect_in, expect_out = final["inner"], final["outer"]
    for name, got, expect in (("inner", last["radius_in"], expect_in),
                              ("outer", last["radius_out"], expect_out)):
        checks += 1
        miss = abs(got - expect) / max(expect, 1.0)
        report.append(f"radius {name}: {got}, model {expect:.1f} ({miss:.4f})")
        if miss > RADIUS_TOL:
            errors += 1
    inner_true, outer_true = tx.ring_radii(meta["ratio"])
    scale = AMPLITUDE * (STEP_GAIN if meta["case"] == "trackerstep" else 1.0)
    if final_qpsk or meta["case"] == "collapse":
        truth = None
    else:
        truth = (scale * inner_true, scale * outer_true)
    if truth is not None:
        for name, got, expect in (("inner", last["radius_in"], truth[0]),
                                  ("outer", last["radius_out"], truth[1])):
            checks += 1
            miss = abs(got - expect) / expect
            report.append(f"radius {name} against the constellation: {got}, {expect:.1f} ({miss:.4f})")
            if miss > 2 * RADIUS_TOL:
                errors += 1
    expect_thresh = 0 if final_qpsk else (last["radius_in"] + last["radius_out"]) // 2
    checks += 1
    if abs(last["thresh"] - expect_thresh) > 1:
        errors += 1
        report.append(f"threshold {last['thresh']}, expected {expect_thresh}")
    checks += 1
    if last["radii_valid"] != 1:
        errors += 1
        report.append("radii not valid at the end")

    if meta["case"] == "collapse":
        e, c, r = check_collapse(meta, states, out)
        errors += e
        checks += c
        report += r
    elif meta["case"] == "qpskswitch":
        e, c, r = check_qpsk_switch(meta, states, out)
        errors += e
        checks += c
        report += r
    elif meta["case"] == "collapseqpsk":
        e, c, r = check_collapse_qpsk(meta, states, out)
        errors += e
        checks += c
        report += r
    else:
        checks += 1
        if any(row["collapse"] for row in out):
            errors += 1
            report.append("collapse flagged on a clean constellation")
    return errors, checks, report


def check_collapse(meta, states, out):
    errors = checks = 0
    report = []
    switch = meta["switch"]
    model_entry = next((s["cycle"] for s in states if s["collapse"]), None)
    model_exit = next((s["cycle"] for s in states if s["cycle"] > switch and not s["collapse"]), None)
    rtl_entry = next((t for t, row in enumerate(out) if row["collapse"]), None)
    rtl_exit = next((t for t, row in enumerate(out) if t > switch and not row["collapse"]), None)
    block = meta["beats_per_block"] * 1.1 + 40
    report.append(f"collapse entry at cycle {rtl_entry}, model {model_entry}; "
                  f"exit at {rtl_exit}, model {model_exit}")
    for name, got, expect in (("entry", rtl_entry, model_entry), ("exit", rtl_exit, model_exit)):
        checks += 1
        if got is None or expect is None or abs(got - expect) > block:
            errors += 1
            report.append(f"collapse {name} off by more than one block")
    # Radii while collapsed, against the programmed ratio at the measured power
    during = [s for s in states if s["collapse"]]
    if during:
        probe = during[-1]
        row = out[min(probe["cycle"] + 40, len(out) - 1)]
        for name, got, expect in (("inner", row["radius_in"], probe["collapse_inner"]),
                                  ("outer", row["radius_out"], probe["collapse_outer"])):
            checks += 1
            miss = abs(got - expect) / expect
            report.append(f"collapsed radius {name}: {got}, model {expect:.1f} ({miss:.4f})")
            if miss > RADIUS_TOL:
                errors += 1
    # Recovery needs recover_blocks good blocks after the switch
    if rtl_exit is not None:
        checks += 1
        if rtl_exit - switch < meta["recover"] * meta["beats_per_block"] * 0.9:
            errors += 1
            report.append("collapse left before the recovery count")
    return errors, checks, report


def check_qpsk_switch(meta, states, out):
    """No collapse on either side of the switch, radii of the ring 8QAM side."""
    errors = checks = 0
    report = []
    switch = meta["qpsk_from"]
    before = [s for s in states if s["cycle"] < switch]
    probe = out[min(before[-1]["cycle"] + 40, switch - 1)]
    for name, got, expect in (("inner", probe["radius_in"], before[-1]["inner"]),
                              ("outer", probe["radius_out"], before[-1]["outer"])):
        checks += 1
        miss = abs(got - expect) / expect
        report.append(f"radius {name} before the switch: {got}, model {expect:.1f} ({miss:.4f})")
        if miss > RADIUS_TOL:
            errors += 1
    collapsed = [t for t, row in enumerate(out) if row["collapse"]]
    model_collapsed = [s["cycle"] for s in states if s["collapse"]]
    late = [t for t, row in enumerate(out) if t >= switch + MODE_DELAY and row["thresh"] != 0]
    report.append(f"{len(collapsed)} cycles with collapse, model {len(model_collapsed)} blocks; "
                  f"threshold {probe['thresh']} before the switch at {switch}, "
                  f"{len(late)} cycles with a threshold after it")
    checks += 3
    if collapsed:
        errors += 1
        report.append(f"collapse set at cycle {collapsed[0]}")
    if model_collapsed:
        errors += 1
        report.append(f"model collapsed at cycle {model_collapsed[0]}")
    if late:
        errors += 1
        report.append(f"threshold not zero at cycle {late[0]}, QPSK mode since {switch}")
    return errors, checks, report


def check_collapse_qpsk(meta, states, out):
    """Collapse on a single ring in 8QAM mode, cleared at once by QPSK mode."""
    errors = checks = 0
    report = []
    switch = meta["qpsk_from"]
    block = meta["beats_per_block"] * 1.1 + 40
    model_entry = next((s["cycle"] for s in states if s["collapse"]), None)
    rtl_entry = next((t for t, row in enumerate(out) if row["collapse"]), None)
    late = [t for t, row in enumerate(out) if t >= switch + MODE_DELAY and row["collapse"]]
    report.append(f"collapse entry at cycle {rtl_entry}, model {model_entry}; "
                  f"{len(late)} cycles with collapse from {MODE_DELAY} cycles after the switch at {switch}")
    checks += 3
    if rtl_entry is None or model_entry is None or abs(rtl_entry - model_entry) > block:
        errors += 1
        report.append("collapse entry off by more than one block")
    if rtl_entry is not None and rtl_entry >= switch:
        errors += 1
        report.append("collapse not entered in 8QAM mode")
    if late:
        errors += 1
        report.append(f"collapse still set at cycle {late[0]}")
    return errors, checks, report


def check_updates(meta, stim, updates):
    """Every block update against the model step from the RTL state before it."""
    errors = checks = 0
    report = []
    blocks = stimulus_blocks(stim)
    checks += 1
    if len(updates) != len(blocks):
        return 1, checks, [f"{len(updates)} tracker updates for {len(blocks)} ended blocks"]
    scale = 8 * cm.CORDIC_GAIN
    state = cm.tracker_start()
    worst = dict(mean=0.0, inner=0.0, outer=0.0, collapse_inner=0.0)
    classed = 0
    for number, ((cycle, mag, qpsk), row) in enumerate(zip(blocks, updates)):
        expect = cm.tracker_update(state, mag, qpsk, meta["ratio"], meta["ring_min"], meta["recover"])
        n = len(mag)
        misses = []
        checks += 1
        if row["count"] != n:
            misses.append(f"count {row['count']}, block {n}")

        # The beats of a block meet the threshold of one of the updates before it
        earlier = updates[max(0, number - CLASS_LAG):number]
        thresholds = [r["mean"] / 8 for r in earlier] + ([0.0] if number < CLASS_LAG else [])
        low = min(thresholds) - CLASS_MARGIN
        high = max(thresholds) + CLASS_MARGIN
        scaled = mag * cm.CORDIC_GAIN
        names = ["mean", "collapse_inner"]
        if qpsk or not np.any((scaled >= low) & (scaled <= high)):
            names += ["inner", "outer"]
            classed += 1
        for name in names:
            tol = STEP_TOL + n * (COLLAPSE_TOL_SYMBOL if name == "collapse_inner" else STEP_TOL_SYMBOL)
            miss = abs(row[name] - expect[name] * scale)
            worst[name] = max(worst[name], miss / tol)
            checks += 1
            if miss > tol:
                misses.append(f"{name} {row[name]}, model {expect[name] * scale:.1f}")
        for name in ("warm", "collapse", "good"):
            checks += 1
            if row[name] != int(expect[name]):
                misses.append(f"{name} {row[name]}, model {int(expect[name])}")
        if misses:
            errors += 1
            if errors <= 10:
                report.append(f"update {number} (block closed at cycle {cycle}, {n} symbols): "
                              + "; ".join(misses))
        state = dict(inner=row["inner"] / scale, outer=row["outer"] / scale, mean=row["mean"] / scale,
                     collapse_inner=row["collapse_inner"] / scale, warm=row["warm"],
                     collapse=bool(row["collapse"]), good=row["good"])
    starts = [cycle for cycle, _, _ in blocks]
    spacing = np.diff(starts)
    report.append(f"{len(updates)} updates, block starts {min(spacing)} to {max(spacing)} cycles apart, "
                  f"{classed} with unambiguous classes; worst share of the bound: "
                  + ", ".join(f"{name} {value:.2f}" for name, value in worst.items()))
    checks += 1
    if classed < len(updates) // 2:
        errors += 1
        report.append(f"classes checked in only {classed} of {len(updates)} updates")
    return errors, checks, report
