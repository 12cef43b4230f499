# =============================================================================
# foe_test.py : frequency estimator stimulus files and checks
# =============================================================================

import numpy as np

from gsvmodel import carrier as cm
from gsvmodel import tx

AMPLITUDE = 600.0
SINCOS_LAT = 2
ROTATE_LAT = SINCOS_LAT + 4
# Bound on the frequency word, 20 MHz at 42.67 GBd
FREQ_TOL_HZ = 20e6
# Bound on each estimate's fourth-power angle against NumPy, turns
ANGLE_TOL = 2.0 ** -11
# CORDIC magnitude error at the class threshold, CORDIC-scale LSB
CLASS_TIE = 2
# Estimates left out of the residual spread after each first update
SPREAD_SKIP = 4
# SEQ_FREQ_TOL at reset. The FREQ window holds two estimates at P = 16, so a
# residual spread of half the tolerance lets a window pass at 2.8 sigma.
FREQ_TOL_RESET = 0x400000
SPREAD_BOUND = FREQ_TOL_RESET / 2
# Estimate groups of at least 4 beats, and the wait after a new lag or
# ctrl.first, in cycles beyond the adder tree
MIN_BEATS = 4
FLUSH_BASE = 6 + SINCOS_LAT

# The word is checked from PULL cycles after each ctrl.first on. The stage
# cases hold the word to its bound from the end of the frequency and phase
# allowance of the acquisition budget at P = 128 (96 cycles) on, at the reset
# LENGTH and SHIFT. The spread cases start once the gear has reached 2^-3.
STAGE_CYCLES = 96
SETTLE = 2500

# name: offset Hz, SNR dB, ratio, QPSK, linewidth Hz, length, shift, cycles, pull
CASES = {
    "pos": (3e9, 18.0, 2.0, False, 0.0, 32, 3, 5000, 200),
    "neg": (-3e9, 18.0, 2.0, False, 0.0, 32, 3, 5000, 200),
    "reset": (-3e9, 18.0, 2.0, False, 0.0, 32, 3, 8000, 200),
    "stagep": (3e9, 16.0, 2.0, False, 300e3, 64, 6, 1500, STAGE_CYCLES),
    "stagen": (-3e9, 16.0, 2.0, False, 300e3, 64, 6, 1500, STAGE_CYCLES),
    "edge12p": (3e9, 12.0, 2.0, False, 300e3, 64, 6, 12000, SETTLE),
    "edge12n": (-3e9, 12.0, 2.0, False, 300e3, 64, 6, 12000, SETTLE),
    "zero20": (0.0, 20.0, 2.0, False, 0.0, 64, 6, 12000, SETTLE),
    "ratio30": (1e9, 18.0, 3.0, False, 300e3, 64, 6, 12000, SETTLE),
    "ratio15": (1e9, 16.0, 1.5, False, 300e3, 64, 6, 12000, SETTLE),
    "qpsk12": (3e9, 12.0, 2.0, True, 300e3, 64, 6, 12000, SETTLE),
    "edge9p": (3e9, 9.0, 2.0, False, 300e3, 64, 6, 12000, SETTLE),
    "edge9n": (-3e9, 9.0, 2.0, False, 300e3, 64, 6, 12000, SETTLE),
    "wrap": (tx.SYMBOL_RATE / 8, 12.0, 2.0, False, 300e3, 64, 6, 12000, SETTLE),
}
# Cases at the SNR seen at the equalizer output on the edge links, whose
# residual spread must let the sequencer's FREQ window pass
SPREAD_CASES = {"edge9p", "edge9n"}
# Cases at Rs / 8, the end of the word's range, where the word must wrap to
# the other end at least once
WRAP_CASES = {"wrap"}


def to_hex(value, width):
    return format(int(value) & ((1 << width) - 1), "x")


def hex_value(text):
    """Value of a hex field; unknown bits read as zero."""
    return int(text.lower().replace("x", "0").replace("z", "0"), 16)


def nco_latency(p):
    return int(np.ceil(np.log2(int(np.ceil(np.log2(p + 1))) + 1)))


def tree_latency(p):
    return int(np.ceil(np.log2(2 * (p + 1))))


def est_latency(p):
    return 17 + 5 + SINCOS_LAT + tree_latency(p)


def generate(path, p, seed, case):
    rng = np.random.default_rng(seed)
    slots = p + 1
    offset_hz, snr_db, ratio, qpsk, linewidth, length, shift, cycles, pull_in = CASES[case]
    reset_at = 2500 if case == "reset" else None

    counts = cm.beat_counts(rng, cycles, p)
    valid = rng.random(cycles) > 0.05
    rst = np.ones(cycles, int)
    rst[:4] = 0
    first = np.zeros(cycles, int)
    first[8] = 1
    if reset_at is not None:
        rst[reset_at:reset_at + 5] = 0
        first[reset_at + 10] = 1
    valid = valid & (rst == 1)

    inner, outer = tx.ring_radii(ratio)
    thresh = int(round(AMPLITUDE * (inner + outer) / 2))
    delta = offset_hz / tx.SYMBOL_RATE
    total = int(np.sum(counts[valid]))
    walk = np.cumsum(rng.standard_normal(total) * np.sqrt(2 * np.pi * linewidth / tx.SYMBOL_RATE))
    x, y = cm.carrier_beats(rng, counts, valid, slots, AMPLITUDE, ratio, qpsk,
                            lambda k, pol: 2 * np.pi * delta * k + 0.3 + walk[k], snr_db)

    lines = []
    for c in range(cycles):
        n = int(counts[c])
        xr, xi = cm.quantize(x[c])
        yr, yi = cm.quantize(y[c])
        err = 1 << int(rng.integers(0, n))
        fields = [rst[c], 1, first[c], 0, shift, length, thresh, int(qpsk),
                  int(valid[c]), int(c % 64 == 0), 0, n, c & 0xFF]
        text = " ".join(format(v, "x") for v in fields) + " " + format(err, "x")
        symbols = []
        for i in range(slots):
            symbols += [to_hex(xr[i], 12), to_hex(xi[i], 12), to_hex(yr[i], 12), to_hex(yi[i], 12)]
        lines.append(text + " " + " ".join(symbols))
    (path / "stim.txt").write_text("\n".join(lines) + "\n")

    freq_expect = cm.foe_word(int(round(delta * cm.WORD_SCALE)))
    freq_tol = int(round(FREQ_TOL_HZ / tx.SYMBOL_RATE * cm.WORD_SCALE))
    starts = np.nonzero(first)[0] + pull_in
    ends = list(starts[1:] - pull_in - 10) + [cycles]
    windows = " ".join(f"{s} {e}" for s, e in zip(starts, ends))
    (path / "param.txt").write_text(f"{cycles} {freq_expect} {freq_tol} {len(starts)} {windows}\n")
    meta = dict(p=p, thresh=thresh, first=np.nonzero(first)[0].tolist(), qpsk=qpsk,
                rst=rst.tolist(), shift=shift, length=length, delta=delta,
                spread_check=case in SPREAD_CASES, wrap_check=case in WRAP_CASES)
    return cycles, meta


def read_output(path, slots):
    rows = []
    for line in (path / "out.txt").read_text().split("\n"):
        if not line.strip():
            continue
        f = line.split()
        row = dict(rst=int(f[0]), update=int(f[1]), freq=cm.signed(hex_value(f[2]), 32),
                   residual=cm.signed(hex_value(f[3]), 32), valid=int(f[4]), count=int(f[6]),
                   x=np.zeros(slots, complex), y=np.zeros(slots, complex),
                   phase=np.zeros(slots, np.int64))
        for i in range(slots):
            base = 9 + 5 * i
            xr, xi, yr, yi = (cm.signed(hex_value(f[base + j]), 12) for j in range(4))
            row["x"][i] = xr + 1j * xi
            row["y"][i] = yr + 1j * yi
            row["phase"][i] = hex_value(f[base + 4])
        rows.append(row)
    return rows


def check_rotator(rows, stim, p):
    """Rotator against the table model, and the NCO phase recurrence."""
    slots = p + 1
    lat_nco = nco_latency(p)
    latency = 1 + lat_nco + ROTATE_LAT
    errors = checks = 0
    report = []
    by_cycle = {}
    for c, f in enumerate(stim):
        if int(f[8], 16) and int(f[0], 16):
            parts = [np.array([cm.signed(int(f[14 + 4 * i + j], 16), 12) for i in range(slots)])
                     for j in range(4)]
            by_cycle[c] = (int(f[11], 16), *parts)

    base = 0
    rot_bad = nco_bad = 0
    for t, row in enumerate(rows):
        if row["rst"] == 0:
            base = 0
        if not row["valid"]:
            continue
        source = by_cycle.get(t - latency + 1)
        if source is None:
            errors += 1
            report.append(f"output at cycle {t} has no input")
            continue
        n, xr, xi, yr, yi = source
        ref_x = cm.rotate(xr, xi, row["phase"])
        ref_y = cm.rotate(yr, yi, row["phase"])
        got = (row["x"].real.astype(np.int64), row["x"].imag.astype(np.int64),
               row["y"].real.astype(np.int64), row["y"].imag.astype(np.int64))
        for i in range(n):
            checks += 1
            if (ref_x[0][i], ref_x[1][i], ref_y[0][i], ref_y[1][i]) != tuple(g[i] for g in got):
                rot_bad += 1
        back = lat_nco + ROTATE_LAT + 1
        freq = rows[t - back]["freq"] if t - back >= 0 else 0
        checks += 1
        if not np.array_equal(cm.nco_phases(base, freq % cm.WORD_SCALE, slots), row["phase"]):
            nco_bad += 1
        base = (base + n * freq) % cm.WORD_SCALE
    if rot_bad:
        errors += rot_bad
        report.append(f"rotator: {rot_bad} symbols differ from the table model")
    if nco_bad:
        errors += nco_bad
        report.append(f"NCO: {nco_bad} beats with slot phases off the recurrence")
    return errors, checks, report


def check(path, meta):
    """Return (errors, checks, report lines)."""
    p = meta["p"]
    rows = read_output(path, p + 1)
    stim = [line.split() for line in (path / "stim.txt").read_text().split("\n") if line.strip()]
    errors, checks, report = check_rotator(rows, stim, p)

    # Input beats as the estimator takes them, one row after the line
    slots = p + 1
    inputs = {}
    for c, f in enumerate(stim):
        if int(f[8], 16) and int(f[0], 16):
            n = int(f[11], 16)
            sym = [np.array([cm.signed(int(f[14 + 4 * i + j], 16), 12) for i in range(slots)])
                   for j in range(4)]
            inputs[c] = ((sym[0] + 1j * sym[1])[:n], (sym[2] + 1j * sym[3])[:n])
    # beats still in the estimator at a reset never reach the sum
    est_lat = est_latency(p)
    for c, f in enumerate(stim):
        if not int(f[0], 16):
            for t in range(c - est_lat, c):
                inputs.pop(t, None)

    # Each estimate against the NumPy estimator on the input beats of its
    # group, and each word change against the residual and the gear
    k_lat = est_lat + 21
    flush = FLUSH_BASE + tree_latency(p)
    target = 16 * meta["length"]
    first_lines = set(meta["first"])
    worst = 0.0
    estimates = 0
    gain_bad = 0
    group_bad = 0
    word_bad = 0
    wraps = 0
    spread = []
    prev_freq = 0
    since_first = 0
    lag = next_lag = widest = 1
    settled = 0
    resume = 0
    last_end = None
    for u, row in enumerate(rows):
        if row["rst"] == 0:
            prev_freq = 0
            since_first = settled = 0
            next_lag = widest = 1
            last_end = None
            resume = u + 1 + flush + 1 - est_lat
            continue
        if u in first_lines:
            since_first = settled = 0
            next_lag = widest = 1
            last_end = None
            resume = u + flush + 1 - est_lat
        if not row["update"]:
            prev_freq = row["freq"]
            continue
        word = rows[u - 1]["freq"] % cm.WORD_SCALE
        shift = cm.gain_shifts(since_first + 1, meta["shift"])[-1]
        unwrapped = cm.signed(prev_freq, 32) + (row["residual"] >> shift)
        prev_freq = row["freq"]
        checks += 1
        if cm.signed(row["freq"], 32) != cm.foe_word(unwrapped):
            gain_bad += 1
        if cm.foe_word(unwrapped) != unwrapped:
            wraps += 1
        if settled >= SPREAD_SKIP:
            spread.append(row["residual"])
        since_first += 1
        settled += 1

        # a lag wider than any since the first update restarts the gear
        lag = next_lag
        next_lag = cm.foe_next_lag(lag, row["residual"])
        if next_lag > widest:
            widest = next_lag
            since_first = 0

        # the residual is the estimate less the word, within the lag's range
        angle16, exact = cm.foe_angle(row["residual"], word, lag)
        checks += 1
        if not exact:
            word_bad += 1
        angle_rtl = cm.signed(angle16, 16) / cm.PHASE_SCALE

        # group from the beat after the last one, or after the flush
        end = u - k_lat
        begin = resume if last_end is None else max(resume, last_end + 1)
        group = [t for t in range(begin, end + 1) if t in inputs]
        last_end = end
        if next_lag != lag:
            resume = u + flush + 1 - est_lat
            last_end = None
        counts = [len(inputs[t][0]) for t in group]
        checks += 1
        if (end not in inputs or len(group) < MIN_BEATS or sum(counts) < target
                or (len(group) > MIN_BEATS and sum(counts[:-1]) >= target)):
            group_bad += 1
            continue
        before = [t for t in range(group[0] - 1, -1, -1) if t in inputs][:lag][::-1]
        zx = np.concatenate([inputs[t][0] for t in group])
        zy = np.concatenate([inputs[t][1] for t in group])
        prev_x = np.concatenate([np.zeros(lag)] + [inputs[t][0] for t in before])
        prev_y = np.concatenate([np.zeros(lag)] + [inputs[t][1] for t in before])
        total = (cm.foe_sum(zx, prev_x, meta["thresh"], meta["qpsk"], lag)
                 + cm.foe_sum(zy, prev_y, meta["thresh"], meta["qpsk"], lag))
        angle_ref = np.angle(total) / (2 * np.pi)
        diff = cm.wrap(angle_rtl - angle_ref)
        # A symbol within the CORDIC magnitude error of the threshold may take
        # either class, which turns its two terms by half a turn.
        ambiguous = 0.0
        if not meta["qpsk"]:
            for z, prev in ((zx, prev_x), (zy, prev_y)):
                chain = np.abs(np.concatenate([prev[-lag:], z]))
                near = np.abs(np.floor(cm.CORDIC_GAIN * chain) - cm.scaled_thresh(meta["thresh"])) <= CLASS_TIE
                weight = chain[lag:] + chain[:-lag]
                touched = near[lag:] | near[:-lag]
                ambiguous += 2 * np.sum(weight[touched])
        tol = ANGLE_TOL + ambiguous / abs(total) / (2 * np.pi)
        worst = max(worst, abs(diff))
        estimates += 1
        checks += 1
        if abs(diff) > tol:
            errors += 1
            report.append(f"estimate at cycle {u}: angle {angle_rtl:.5f} turns, NumPy {angle_ref:.5f}")
    if group_bad:
        errors += group_bad
        report.append(f"{group_bad} estimates whose group breaks the length rule")
    if word_bad:
        errors += word_bad
        report.append(f"{word_bad} residuals not taken against the word in force")
    if gain_bad:
        errors += gain_bad
        report.append(f"{gain_bad} word changes differ from the residual at the loop gain")
    report.append(f"{estimates} estimates, worst angle difference {worst:.6f} turns")
    if spread:
        hz = np.array(spread) / cm.WORD_SCALE * tx.SYMBOL_RATE
        report.append(f"residual after {SPREAD_SKIP} updates: {len(spread)} estimates, mean "
                      f"{np.mean(hz) / 1e6:+.2f} MHz, std {np.std(hz) / 1e6:.2f} MHz "
                      f"({np.std(spread):.0f} LSB), largest {np.max(np.abs(hz)) / 1e6:.2f} MHz")
    if meta["spread_check"]:
        checks += 1
        if not spread or np.std(spread) > SPREAD_BOUND:
            errors += 1
            report.append(f"residual spread above {SPREAD_BOUND:.0f} LSB, half of FREQ_TOL at reset")
    report.append(f"{wraps} word updates wrapped to the other end of the range")
    if meta["wrap_check"]:
        checks += 1
        if wraps == 0:
            errors += 1
            report.append("the word never wrapped")
    if estimates == 0:
        errors += 1
        report.append("no estimate was checked")
    return errors, checks, report
