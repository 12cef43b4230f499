# =============================================================================
# framesync.py : frame sync unit stimulus and the check of its output
# =============================================================================

import numpy as np

from .. import channel, tx

SCALE = 700.0

# Slip-free run length at P = 16 and at P = 128
QUIET_SYMBOLS = (600_000, 4_000_000)


def derotate(re, im, q):
    for _ in range(q):
        re, im = im, -re
    return re, im


def generate(path, p, seed, case):
    rng = np.random.default_rng(seed)
    qpsk = case.startswith("qpsk")
    ratio = 3.0 if "r30" in case else 1.5
    pilot_n = int(rng.choice([32, 40, 64, 100]))
    frame_k = int(rng.choice([8, 10, 13]))
    frames = 6
    if case.startswith("longest"):
        # Only the longest superframe has positions past 16,383
        pilot_n, frame_k = 256, 64
        frames = 4
    snr_db = 12.0
    if case.startswith("slip") and case.endswith("9"):
        # Real slips at the lowest SNR of the range
        qpsk = True
        snr_db = 9.0
    if case.startswith("quiet"):
        # Lowest SNR of the range, densest pilots, no slip: every pilot pair is a chance
        # of a false repair
        qpsk = True
        pilot_n, frame_k = 32, 13
        snr_db = 9.0
        frames = -(-QUIET_SYMBOLS[p > 16] // (64 + pilot_n * frame_k))
    length = 64 + pilot_n * frame_k
    swap = int(rng.integers(2))
    quadrant = [int(rng.integers(4)), int(rng.integers(4))]
    delay = [int(rng.integers(5)), int(rng.integers(5))]
    miss_max = 2
    if case.endswith("loss"):
        frames = 8
    repair = case.startswith(("slip", "noise", "fo", "reset", "quiet"))
    if repair and not case.startswith("quiet"):
        # The second slip can fall in the last full superframe, and its repair
        # needs the two pilots after it
        frames = 9
    # Reset once lock and the output latency have passed, then room to lock again
    reset_at = 3 * length + 40 * p
    if case.startswith("reset"):
        frames = -(-(reset_at + 3 * length + 40 * p) // length) + 1
        miss_max = 3

    # Transmitted superframes, structure by position
    frame = tx.Frame(pilot_n, frame_k, qpsk, ratio)
    _, outer = tx.ring_points(qpsk, ratio)
    start = int(rng.integers(length))
    total = frames * length
    t = np.arange(total)
    pos = (t + start) % length
    kind = frame.kinds()[pos].astype(int)
    ref = frame.references()[:, pos]
    sent, _ = tx.random_points(rng, (2, total), ratio, qpsk)
    known = kind != tx.KIND_DATA
    stop = None
    if case.endswith("loss"):
        # Headers stop after the fourth superframe boundary
        stop = np.nonzero((pos == 0) & (t > 3 * length))[0][0]
        known &= ~((kind == tx.KIND_HEADER) & (t >= stop))
    for pol in range(2):
        sent[pol, known] = outer * np.exp(1j * np.pi / 2 * ref[pol, known])

    # Slips, wrong single pilots and step flags, by transmitted symbol
    turns = np.zeros((2, total), dtype=int)
    flags = np.zeros((2, total), dtype=int)
    slips = []
    flagged = 0
    lone = 0
    pilot_t = np.nonzero(kind == tx.KIND_PILOT)[0]
    if case.startswith(("slip", "fo")):
        # One slip per received output, in different superframes after lock
        for o, frame in ((0, 4), (1, 6)):
            if case.startswith("fo") and o == 1:
                break
            base = int(np.nonzero((pos == 0) & (t >= frame * length))[0][0])
            j = int(rng.integers(1, frame_k - 2))
            at_pilot = case.startswith(("slipat", "fo"))
            offset = 0 if at_pilot else int(rng.integers(1, pilot_n))
            ts = base + 64 + j * pilot_n + offset
            step = int(rng.choice([1, 3]))
            turns[o, ts:] = (turns[o, ts:] + step) % 4
            # The estimator's flag has the opposite sense of the turn it causes.
            # A phase step of the link turns the symbols with no flag.
            if "nf" not in case:
                flags[o, ts] = (-step) % 4
                flagged += 1
            slips.append((o, ts, step))
    if case.startswith("noise"):
        # Every third pilot of one output is sent a random quarter turn off
        for n, tp in enumerate(pilot_t):
            if n % 3 == 1:
                o = int(rng.integers(2))
                sent[o ^ swap, tp] *= 1j ** int(rng.integers(1, 4))
        # A flagged step that is never a slip
        lone_t = int(np.nonzero((pos == 64 + pilot_n // 2) & (t >= 5 * length))[0][0])
        flags[0, lone_t] = 1
        lone = 1
    wander = np.zeros(total)
    if case.startswith("fo"):
        # Residual phase left by the loops near the frequency edge
        wander = 0.3 * np.sin(2 * np.pi * t / 1500.0)

    # Channel: swap, quadrant, noise, per-polarization delay
    quarters = np.asarray(quadrant)[:, None] + turns
    received = channel.symbol_channel(sent, swap, quarters, wander, snr_db, delay, rng)
    rx = []
    step_in = []
    for o in range(2):
        z = received[o]
        rx.append(np.stack([np.clip(np.round(z.real * SCALE), -2047, 2047),
                            np.clip(np.round(z.imag * SCALE), -2047, 2047)]).astype(int))
        step_in.append(np.concatenate([np.zeros(delay[o], dtype=int), flags[o]])[:total])

    # Beats
    beats = []
    n = 0
    while n + p + 1 <= total:
        count = int(rng.integers(p - 1, p + 2))
        beats.append((n, count))
        n += count
    reset_beat = -1
    if case.startswith("reset"):
        reset_beat = next(b for b, (first, _) in enumerate(beats) if first >= reset_at)
    with open(path / "stim.txt", "w") as f:
        f.write(f"{pilot_n} {frame_k} {int(qpsk)} {miss_max} {len(beats)} {int(repair)} "
                f"{reset_beat}\n")
        for first, count in beats:
            fields = [1, count]
            for s in range(p + 1):
                k = min(first + s, total - 1)
                live = s < count
                fields += [rx[0][0][k], rx[0][1][k], rx[1][0][k], rx[1][1][k],
                           step_in[0][k] if live else 0, step_in[1][k] if live else 0]
            f.write(" ".join(str(int(v)) for v in fields) + "\n")

    # Expected output per transmitted symbol index, and the span a slip may corrupt
    expect = {}
    for o in range(2):
        source = o ^ swap
        d = delay[source]
        re = np.zeros(total, dtype=int)
        im = np.zeros(total, dtype=int)
        idx = np.arange(total) + d
        ok = idx < total
        for q in range(4):
            sel = ok & ((quadrant[source] + turns[source]) % 4 == q)
            re[sel], im[sel] = derotate(rx[source][0][idx[sel]], rx[source][1][idx[sel]], q)
        expect[o] = (re, im, ok)
    # Around each slip, either rotation may be sent between the pilot before the
    # slip and the second pilot after it. The check measures the span.
    zones = []
    for source, ts, step in slips:
        before = pilot_t[pilot_t < ts][-1]
        after = pilot_t[pilot_t >= ts][1]
        next_pilot = pilot_t[pilot_t >= ts][0]
        zones.append(dict(output=source ^ swap, slip=ts, step=step, first=int(before),
                          end=int(after) + 1, next_pilot=int(next_pilot), hit=[]))
    final = [(quadrant[o] + turns[o, -1]) % 4 for o in range(2)]
    truth = dict(kind=kind, ref=ref, pos=pos, length=length, expect=expect, swap=swap,
                 quadrant=final, delay=delay, stop=stop, miss_max=miss_max,
                 pilot_n=pilot_n, frame_k=frame_k, slips=slips, zones=zones,
                 lone=lone, flagged=flagged, beats=beats, reset_beat=reset_beat, repair=repair)
    return truth


def rotate(re, im, q):
    return derotate(re, im, (4 - q) % 4)


def check_segment(labelled, truth, earliest, errors):
    """Align one run of labelled slots with the stream and compare every slot."""
    ex, ey = truth["expect"][0], truth["expect"][1]
    first = labelled[0]
    starts = [t for t in np.nonzero((ex[0] == first[4]) & (ex[1] == first[5]) &
                                    (ey[0] == first[6]) & (ey[1] == first[7]))[0]
              if t >= earliest]
    start = None
    for t0 in starts:
        if all(t0 + k < len(ex[0]) and ex[0][t0 + k] == labelled[k][4] and
               ey[0][t0 + k] == labelled[k][6] for k in range(min(32, len(labelled)))):
            start = t0
            break
    if start is None:
        errors.append("labelled symbols do not follow the transmitted stream")
        return None, 0, 0
    length = truth["length"]
    if start - earliest > 3 * length:
        errors.append(f"lock took until symbol {start}, more than three superframes")
    checks = 0
    corrupted = 0
    for k, (kind, refx, refy, last, xr, xi, yr, yi) in enumerate(labelled):
        t = start + k
        if t >= len(ex[0]) or not ex[2][t] or not ey[2][t]:
            break
        want = [truth["kind"][t], truth["ref"][0][t], truth["ref"][1][t],
                int(truth["pos"][t] == length - 1), ex[0][t], ex[1][t], ey[0][t], ey[1][t]]
        if truth["kind"][t] == tx.KIND_DATA:
            want[1:3] = [0, 0]
        got = [kind, refx, refy, last, xr, xi, yr, yi]
        for o in range(2):
            if got[4 + 2 * o:6 + 2 * o] == want[4 + 2 * o:6 + 2 * o]:
                continue
            for zone in truth["zones"]:
                if zone["output"] != o or not zone["first"] <= t < zone["end"]:
                    continue
                # Old rotation after the slip, or new rotation ahead of it
                if t >= zone["slip"]:
                    other = rotate(want[4 + 2 * o], want[5 + 2 * o], zone["step"])
                else:
                    other = derotate(want[4 + 2 * o], want[5 + 2 * o], zone["step"])
                if got[4 + 2 * o:6 + 2 * o] == list(other):
                    want[4 + 2 * o:6 + 2 * o] = list(other)
                    zone["hit"].append(t)
                    corrupted += 1
        if got != want:
            errors.append(f"symbol {t} (position {truth['pos'][t]}): got {tuple(got)}, "
                          f"want {tuple(want)}")
            if len(errors) > 10:
                break
        checks += 1
    return start, checks, corrupted


def check(path, p, truth):
    """Compare the dumped output with the transmitted superframes."""
    errors = []
    segments = [[]]
    resets = []
    lost_at = []
    locked_seen = []
    counters = None
    for line in open(path / "out.txt"):
        if line.startswith("R"):
            resets.append(int(line.split()[1]))
            segments.append([])
            continue
        if line.startswith("C"):
            counters = [int(x) for x in line.split()[1:]]
            continue
        v = [int(x) for x in line.split()]
        locked, found, lost, slip, swap, qx, qy, count = v[:8]
        if lost:
            lost_at.append(len(segments[-1]))
        if locked:
            locked_seen.append((swap, qx, qy))
        slots = v[8:]
        for s in range(count):
            kind, refx, refy, last, xr, xi, yr, yi = slots[8 * s:8 * s + 8]
            if kind != tx.KIND_NONE:
                segments[-1].append((kind, refx, refy, last, xr, xi, yr, yi))
    if counters is None:
        return ["no counter line in the dump"], 0
    if truth["reset_beat"] >= 0 and resets != [truth["reset_beat"]]:
        errors.append(f"reset markers {resets}, expected one at beat {truth['reset_beat']}")
    checks = 0
    corrupted = 0
    labelled = []
    for n, segment in enumerate(segments):
        earliest = 0
        if n > 0:
            earliest = truth["beats"][resets[n - 1]][0]
        if not segment:
            errors.append(f"no slot labelled in run {n} of {len(segments)}")
            continue
        start, seg_checks, seg_corrupted = check_segment(segment, truth, earliest, errors)
        checks += seg_checks
        corrupted += seg_corrupted
        labelled = segment
        if start is None:
            return errors, 0
    length = truth["length"]
    if locked_seen:
        swap, qx, qy = locked_seen[-1] if truth["stop"] is None else locked_seen[0]
        q = truth["quadrant"]
        if swap != truth["swap"] or (qx, qy) != (q[truth["swap"]], q[1 - truth["swap"]]):
            errors.append(f"status swap {swap} quadrants {qx} {qy}, channel swap {truth['swap']} "
                          f"quadrants {q}")

    # Slip repair
    slips, found, lost, steps, unmatched, pair_errors = counters
    spans = []
    for zone in truth["zones"]:
        hit = zone["hit"]
        span = int(max(hit) - min(hit) + 1) if hit else 0
        timing = "on time"
        if hit and min(hit) < zone["slip"]:
            timing = "early"
        if hit and max(hit) >= zone["next_pilot"]:
            timing = "late"
        spans.append(span)
        print(f"repair output {zone['output']} slip at {zone['slip']}: {timing}, span {span}")
        if truth["repair"] and span > truth["pilot_n"]:
            errors.append(f"output {zone['output']}: corrupted span of {span} symbols around the "
                          f"slip at {zone['slip']}, more than one pilot interval ({truth['pilot_n']})")
    if truth["repair"]:
        if slips != len(truth["slips"]):
            errors.append(f"{slips} slip pulses, expected {len(truth['slips'])}")
        want_steps = truth["flagged"] + truth["lone"]
        if steps != want_steps:
            errors.append(f"{steps} flagged steps counted, expected {want_steps}")
        if unmatched != truth["lone"]:
            errors.append(f"{unmatched} unmatched steps, expected {truth['lone']}")
    print(f"slips {slips} corrupted {corrupted} spans {spans} steps {steps} "
          f"unmatched {unmatched} pair errors {pair_errors}")

    if truth["stop"] is None:
        if lost_at:
            errors.append(f"header loss reported at labelled symbol {lost_at[0]}")
    else:
        # Lock must drop at the end of the miss_max-th missing header
        stop = truth["stop"]
        end = stop + (truth["miss_max"] - 1) * length + 63
        if lost != 1:
            errors.append(f"{lost} header-loss pulses, expected 1")
        ex = truth["expect"][0]
        first = labelled[0]
        t0 = [t for t in np.nonzero((ex[0] == first[4]) & (ex[1] == first[5]))[0]][0]
        last_t = t0 + len(labelled) - 1
        if abs(last_t - end) > p + 1:
            errors.append(f"labels end at symbol {last_t}, expected near {end}")
    return errors, checks
