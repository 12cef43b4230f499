# =============================================================================
# foe_gen.py : frequency estimator stimulus and checks
# =============================================================================

import numpy as np

import carrier_model as cm

AMPLITUDE = 600.0
SNR_DB = 18.0
RATIO = 2.0
BEATS_PER_ESTIMATE = 32
SHIFT = 3
# Bound on the frequency word from PULL_IN cycles after the first update
# request on: 20 MHz at 42.67 GBd
FREQ_TOL_HZ = 20e6
PULL_IN = 200
# Bound on each estimate's fourth-power angle against NumPy, turns
ANGLE_TOL = 2.0 ** -11
# CORDIC magnitude error at the class threshold, CORDIC-scale LSB
CLASS_TIE = 2


def nco_latency(p):
    return int(np.ceil(np.log2(int(np.ceil(np.log2(p + 1))) + 1)))


def est_latency(p):
    return 17 + 5 + int(np.ceil(np.log2(2 * (p + 1))))


def generate(path, p, seed, case):
    rng = np.random.default_rng(seed)
    slots = p + 1
    offset_hz = {"pos": 3e9, "neg": -3e9, "reset": -3e9}[case]
    cycles = 5000 if case != "reset" else 8000
    reset_at = 2500 if case == "reset" else None

    counts = cm.beat_counts(rng, cycles, p)
    valid = rng.random(cycles) > 0.05
    inner, outer = cm.ring_radii(RATIO)
    thresh = int(round(AMPLITUDE * (inner + outer) / 2))
    delta = offset_hz / cm.SYMBOL_RATE
    noise = AMPLITUDE / np.sqrt(2) * 10 ** (-SNR_DB / 20)

    rst = np.ones(cycles, int)
    rst[:4] = 0
    first = np.zeros(cycles, int)
    first[8] = 1
    if reset_at is not None:
        rst[reset_at:reset_at + 5] = 0
        first[reset_at + 10] = 1

    position = 0
    lines = []
    for c in range(cycles):
        n = int(counts[c])
        x = np.zeros(slots, complex)
        y = np.zeros(slots, complex)
        is_valid = valid[c] and rst[c]
        if is_valid:
            k = position + np.arange(n)
            carrier = np.exp(2j * np.pi * delta * k + 0.3j)
            sx, _ = cm.ring_symbols(rng, n, RATIO)
            sy, _ = cm.ring_symbols(rng, n, RATIO)
            x[:n] = AMPLITUDE * sx * carrier + noise * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
            y[:n] = AMPLITUDE * sy * carrier + noise * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
            position += n
        xr, xi = cm.quantize(x)
        yr, yi = cm.quantize(y)
        err = 1 << int(rng.integers(0, n))
        fields = [rst[c], 1, first[c], 0, SHIFT, BEATS_PER_ESTIMATE, thresh, 0,
                  int(is_valid), int(c % 64 == 0), 0, n, c & 0xFF]
        text = " ".join(format(v, "x") for v in fields) + " " + format(err, "x")
        symbols = []
        for i in range(slots):
            symbols += [cm.to_hex(xr[i], 12), cm.to_hex(xi[i], 12),
                        cm.to_hex(yr[i], 12), cm.to_hex(yi[i], 12)]
        lines.append(text + " " + " ".join(symbols))
    (path / "stim.txt").write_text("\n".join(lines) + "\n")

    freq_expect = int(round(delta * cm.WORD_SCALE))
    freq_tol = int(round(FREQ_TOL_HZ / cm.SYMBOL_RATE * cm.WORD_SCALE))
    starts = np.nonzero(first)[0] + PULL_IN
    ends = list(starts[1:] - PULL_IN - 10) + [cycles]
    windows = " ".join(f"{s} {e}" for s, e in zip(starts, ends))
    (path / "param.txt").write_text(f"{cycles} {freq_expect} {freq_tol} {len(starts)} {windows}\n")
    meta = dict(p=p, thresh=thresh, first=np.nonzero(first)[0].tolist(),
                rst=rst.tolist(), shift=SHIFT, beats=BEATS_PER_ESTIMATE,
                delta=delta)
    return cycles, meta


def read_output(path, slots):
    rows = []
    for line in (path / "out.txt").read_text().split("\n"):
        if not line.strip():
            continue
        f = line.split()
        row = dict(rst=int(f[0]), update=int(f[1]), freq=cm.signed(cm.hex_value(f[2]), 32),
                   valid=int(f[3]), count=int(f[5]), x=np.zeros(slots, complex),
                   y=np.zeros(slots, complex), phase=np.zeros(slots, np.int64))
        for i in range(slots):
            base = 8 + 5 * i
            xr, xi, yr, yi = (cm.signed(cm.hex_value(f[base + j]), 12) for j in range(4))
            row["x"][i] = xr + 1j * xi
            row["y"][i] = yr + 1j * yi
            row["phase"][i] = cm.hex_value(f[base + 4])
        rows.append(row)
    return rows


def check(path, meta):
    """Return (errors, checks, report lines)."""
    p = meta["p"]
    slots = p + 1
    rows = read_output(path, slots)
    stim = [line.split() for line in (path / "stim.txt").read_text().split("\n") if line.strip()]
    lat_nco = nco_latency(p)
    latency = 1 + lat_nco + 4
    errors = 0
    checks = 0
    report = []

    # Rotator against the table model, and NCO phase recurrence
    input_rows = []
    for c, f in enumerate(stim):
        if int(f[8], 16) and int(f[0], 16):
            n = int(f[11], 16)
            xr = np.array([cm.signed(int(f[14 + 4 * i], 16), 12) for i in range(slots)])
            xi = np.array([cm.signed(int(f[15 + 4 * i], 16), 12) for i in range(slots)])
            yr = np.array([cm.signed(int(f[16 + 4 * i], 16), 12) for i in range(slots)])
            yi = np.array([cm.signed(int(f[17 + 4 * i], 16), 12) for i in range(slots)])
            input_rows.append((c, n, xr, xi, yr, yi))
    by_cycle = {r[0]: r for r in input_rows}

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
        _, n, xr, xi, yr, yi = source
        ref_x = cm.rotate(xr, xi, row["phase"])
        ref_y = cm.rotate(yr, yi, row["phase"])
        got_x = (row["x"].real.astype(np.int64), row["x"].imag.astype(np.int64))
        got_y = (row["y"].real.astype(np.int64), row["y"].imag.astype(np.int64))
        for i in range(n):
            checks += 1
            if (ref_x[0][i], ref_x[1][i], ref_y[0][i], ref_y[1][i]) != (got_x[0][i], got_x[1][i], got_y[0][i], got_y[1][i]):
                rot_bad += 1
        freq = rows[t - lat_nco - 5]["freq"] if t - lat_nco - 5 >= 0 else 0
        expect_phase = cm.nco_phases(base, freq % cm.WORD_SCALE, slots)
        checks += 1
        if not np.array_equal(expect_phase, row["phase"]):
            nco_bad += 1
        base = (base + n * freq) % cm.WORD_SCALE
    if rot_bad:
        errors += rot_bad
        report.append(f"rotator: {rot_bad} symbols differ from the table model")
    if nco_bad:
        errors += nco_bad
        report.append(f"NCO: {nco_bad} beats with slot phases off the recurrence")

    # Each estimate against the NumPy estimator on the same rotated beats
    k_lat = est_latency(p) + 17 + 3
    first_lines = meta["first"]
    worst = 0.0
    estimates = 0
    prev_freq = 0
    for u, row in enumerate(rows):
        if row["rst"] == 0:
            prev_freq = 0
            continue
        if not row["update"]:
            prev_freq = row["freq"]
            continue
        change = (row["freq"] - prev_freq) % cm.WORD_SCALE
        change = change - cm.WORD_SCALE if change >= cm.WORD_SCALE // 2 else change
        prev_freq = row["freq"]
        last_first = max([f for f in first_lines if f < u], default=-1)
        gain_one = last_first >= 0 and not any(rows[v]["update"] for v in range(last_first + 1, u))
        angle_rtl = change * (1 if gain_one else 2 ** meta["shift"]) / 2 ** 30
        last = u - k_lat
        group = [t for t in range(last, -1, -1) if rows[t]["valid"]][:meta["beats"]]
        group.sort()
        if len(group) < meta["beats"]:
            continue
        prev_t = [t for t in range(group[0] - 1, -1, -1) if rows[t]["valid"]]
        zx = np.concatenate([rows[t]["x"][:rows[t]["count"]] for t in group])
        zy = np.concatenate([rows[t]["y"][:rows[t]["count"]] for t in group])
        prev_x = rows[prev_t[0]]["x"][rows[prev_t[0]]["count"] - 1] if prev_t else 0
        prev_y = rows[prev_t[0]]["y"][rows[prev_t[0]]["count"] - 1] if prev_t else 0
        total = cm.foe_sum(zx, prev_x, meta["thresh"]) + cm.foe_sum(zy, prev_y, meta["thresh"])
        angle_ref = np.angle(total) / (2 * np.pi)
        diff = (angle_rtl - angle_ref + 0.5) % 1.0 - 0.5
        # A symbol within the CORDIC magnitude error of the threshold may take
        # either class, which turns its two terms by half a turn.
        ambiguous = 0.0
        for z, prev in ((zx, prev_x), (zy, prev_y)):
            chain = np.abs(np.concatenate([[prev], z]))
            near = np.abs(np.floor(cm.CORDIC_GAIN * chain) - ((meta["thresh"] * 26980) >> 14)) <= CLASS_TIE
            weight = chain[1:] + chain[:-1]
            touched = near[1:] | near[:-1]
            ambiguous += 2 * np.sum(weight[touched])
        tol = (ANGLE_TOL + (0 if gain_one else 2 ** (meta["shift"] - 30))
               + ambiguous / abs(total) / (2 * np.pi))
        worst = max(worst, abs(diff))
        estimates += 1
        checks += 1
        if abs(diff) > tol:
            errors += 1
            report.append(f"estimate at cycle {u}: angle {angle_rtl:.5f} turns, NumPy {angle_ref:.5f}")
    report.append(f"{estimates} estimates, worst angle difference {worst:.6f} turns")
    if estimates == 0:
        errors += 1
        report.append("no estimate was checked")
    return errors, checks, report
