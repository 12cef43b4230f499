#!/usr/bin/env python3
# =============================================================================
# stage_error.py : signal error after each unit, RTL against the model
# =============================================================================

import argparse
import hashlib
import json
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from gsvmodel import channel, equalizer, rx_float, tx  # noqa: E402

SYMBOL_STAGES = ("mimo", "foe", "cpe", "fs")
SYM_BITS = 12
SMP_BITS = 10
TONE_BLOCK = 512
GENIE_WINDOW = 64
BOUND_DB = 0.25
EQ_BOUND_DB = 0.1


# -----------------------------------------------------------------------------
# Probe files
# -----------------------------------------------------------------------------
def signed(values, bits):
    return np.where(values >= 1 << (bits - 1), values - (1 << bits), values)


def read_probe(path, slots, parts, bits, skip_cycles, end_cycles=None):
    """Valid symbols of a stream in order, [2, n * parts], both I/Q orders.

    Slot 0 sits in the low bits of a beat. The order of I and Q inside a
    field is not part of the stream format, so both readings are returned.
    """
    field = 2 * bits
    width = slots * parts * field
    mask = (1 << bits) - 1
    high, low = [[], []], [[], []]
    cycles = []
    for line in Path(path).read_text().splitlines():
        cycle, count, *words = line.split()
        if int(cycle) < skip_cycles:
            continue
        if end_cycles is not None and int(cycle) >= end_cycles:
            break
        count = int(count)
        cycles.append(int(cycle))
        for pol, word in enumerate(words):
            value = int(word, 16) & ((1 << width) - 1)
            for k in range(count * parts):
                f = (value >> (field * k)) & ((1 << field) - 1)
                high[pol].append((f >> bits, f & mask))
                low[pol].append((f & mask, f >> bits))
    out = []
    for order in (high, low):
        a = np.array(order, dtype=np.int64).reshape(2, -1, 2)
        out.append(signed(a[..., 0], bits) + 1j * signed(a[..., 1], bits))
    return out, np.array(cycles)


# -----------------------------------------------------------------------------
# Alignment to the transmitted symbols
# -----------------------------------------------------------------------------
def differential(z):
    return z[1:] * np.conj(z[:-1])


def correlate(a, b):
    """|sum a[j + k] conj(b[k])| for every start j of a."""
    n = a.size + b.size
    return np.abs(np.fft.ifft(np.fft.fft(a, n) * np.conj(np.fft.fft(b, n)))[:a.size - b.size + 1])


def align(stream, burst, search):
    """Transmit polarization and offset of the stream: stream[k] = sent[k + offset].

    Differential products remove a constant frequency offset and phase, so the
    match also works ahead of carrier recovery.
    """
    frame = burst.frame
    head = stream[:search + frame.length]
    best = None
    for pol in range(2):
        sent = burst.symbols[pol]
        ref = differential(sent[:tx.HEADER_LEN])
        corr = correlate(differential(head), ref)
        j = int(np.argmax(corr[:search]))
        seg = differential(stream[j:j + frame.length])
        frames = sent.size // frame.length
        scores = [np.abs(np.vdot(differential(sent[f * frame.length:(f + 1) * frame.length]), seg))
                  for f in range(frames)]
        f = int(np.argmax(scores))
        score = scores[f] / max(np.sum(np.abs(seg)), 1e-12)
        if best is None or score > best[2]:
            best = (pol, f * frame.length - j, score)
    return best


def offset_changes(stream, sent, offset, chunk):
    """Chunks whose own best offset differs from the start, a lost or repeated symbol."""
    changes = []
    for start in range(0, stream.size - chunk - 16, chunk):
        seg = differential(stream[start:start + chunk])
        lo = start + offset - 8
        if lo < 1 or lo + chunk + 16 > sent.size:
            break
        ref = differential(sent[lo:lo + chunk + 16])
        corr = [np.abs(np.vdot(ref[d:d + seg.size], seg)) for d in range(17)]
        shift = int(np.argmax(corr)) - 8
        if shift:
            changes.append((start, shift))
    return changes


# -----------------------------------------------------------------------------
# Figures of one symbol stream
# -----------------------------------------------------------------------------
def moving_sum(v, window):
    return rx_float.moving_sum(v[None, :], window)[0]


def genie_symbols(stream, sent):
    """The stream with the genie frequency, phase and gain removed, and the frequency."""
    prod = stream * np.conj(sent)
    turn = np.angle(np.sum(differential(prod)))
    ramp = np.exp(-1j * turn * np.arange(stream.size))
    phase = np.angle(moving_sum(prod * ramp, GENIE_WINDOW))
    derot = stream * ramp * np.exp(-1j * phase)
    gain = np.vdot(sent, derot) / np.vdot(sent, sent)
    return derot / gain, turn


def symbol_figures(stream, sent, frame):
    """Genie SNR, and the penalty of the stream's own phase against it.

    The genie removes a constant frequency and then the phase of a centred
    window of GENIE_WINDOW symbols, so its SNR is what a perfect carrier
    recovery would see. The own-phase SNR keeps the stream's phase and removes
    only the quarter turn of each pilot interval, so the difference is the
    penalty of the carrier recovery ahead of the probe. Intervals whose quarter
    turn differs from the first are counted as rotated.
    """
    prod = stream * np.conj(sent)
    genie, turn = genie_symbols(stream, sent)
    genie_err = genie - sent
    power = np.mean(np.abs(sent) ** 2)
    genie_snr = 10 * np.log10(power / np.mean(np.abs(genie_err) ** 2))

    n = frame.pilot_n
    intervals = stream.size // n
    quarter = np.zeros(stream.size)
    turns = []
    for i in range(intervals):
        q = np.round(np.angle(np.sum(prod[i * n:(i + 1) * n])) / (np.pi / 2))
        quarter[i * n:(i + 1) * n] = q
        turns.append(int(q) % 4)
    own = stream * np.exp(-1j * np.pi / 2 * quarter)
    own_gain = np.abs(np.vdot(sent, own) / np.vdot(sent, sent))
    used = intervals * n
    own_err = own[:used] / own_gain - sent[:used]
    own_snr = 10 * np.log10(power / np.mean(np.abs(own_err) ** 2))
    rotated = sum(t != turns[0] for t in turns)
    points, _ = tx.constellation(frame.qpsk, frame.ring_ratio)
    wrong = np.count_nonzero(rx_float.decide(own[:used] / own_gain, points)
                             != rx_float.decide(sent[:used], points))
    return {"genie_snr_db": genie_snr, "own_snr_db": own_snr, "freq_mhz": turn / (2 * np.pi) * tx.SYMBOL_RATE / 1e6,
            "rotated_intervals": rotated, "intervals": intervals, "symbol_errors": int(wrong), "symbols": used}


def timing_figures(samples):
    """Residual clock offset and timing wander from the 2x2 clock-tone determinant."""
    det = rx_float.tone_determinant(samples, TONE_BLOCK)
    phase = np.unwrap(np.angle(det))
    blocks = np.arange(phase.size)
    slope, offset = np.polyfit(blocks, phase, 1)
    wander = phase - (slope * blocks + offset)
    return {"residual_ppm": abs(slope) / (2 * np.pi) / TONE_BLOCK * 1e6,
            "wander_rms_ui": float(np.std(wander) / (2 * np.pi)), "blocks": int(phase.size)}


# -----------------------------------------------------------------------------
# RTL and model side by side
# -----------------------------------------------------------------------------
def stage_pairs(streams, burst, frame, search):
    """Per stream polarization: aligned stream and transmitted symbols."""
    pairs = []
    for pol in range(2):
        sent_pol, offset, score = align(streams[pol], burst, search)
        sent = burst.symbols[sent_pol]
        first = max(0, -offset)
        last = min(streams[pol].size, sent.size - offset)
        pairs.append({"sent_pol": sent_pol, "offset": offset, "score": score,
                      "stream": streams[pol][first:last], "sent": sent[first + offset:last + offset],
                      "first_sent": first + offset})
    return pairs


def common_span(rtl, model):
    """Symbol range of the burst that both hold, per polarization."""
    spans = []
    for r, m in zip(rtl, model):
        lo = max(r["first_sent"], m["first_sent"])
        hi = min(r["first_sent"] + r["stream"].size, m["first_sent"] + m["stream"].size)
        spans.append((lo, hi))
    return spans


def cut(pair, lo, hi):
    a = lo - pair["first_sent"]
    b = hi - pair["first_sent"]
    return pair["stream"][a:b], pair["sent"][a:b]


MODE_PROBE_HEAD = "cycle mode reinit settings_changed"


def mode_schedule(folder, p):
    """Adaptation modes of the RTL as (beat, mode) on the beats of the timing probe.

    A mode change in cycle c takes effect from the first sample that the
    timing probe wrote in cycle c or later, and hold counts as ADAPT_OFF.
    Returns the schedule, the cycles of reinit pulses and the cycles at which
    the other adaptation settings changed, or None for a probe file of
    another form.
    """
    lines = (folder / "probe_mode.txt").read_text().splitlines()
    if not lines or lines[0] != MODE_PROBE_HEAD:
        return None
    changes = [[int(v) for v in line.split()] for line in lines[1:] if line.strip()]
    schedule = []
    symbols = 0
    tr_lines = iter((folder / "probe_tr.txt").read_text().splitlines())
    line = next(tr_lines, None)
    for cycle, mode, _, _ in changes:
        while line is not None and int(line.split()[0]) < cycle:
            symbols += int(line.split()[1])
            line = next(tr_lines, None)
        schedule.append((symbols // p, mode))
    reinits = [cycle for cycle, _, reinit, _ in changes if reinit]
    settings = [cycle for cycle, _, _, changed in changes if changed]
    return schedule, reinits, settings


def aligned_model(samples, frame, p, skip, modes=None):
    """Output of the model equalizer run on the RTL timing output from its first beat.

    The samples keep the level of the RTL. Without modes the model runs its
    own mode sequence, and the symbols from skip or from the model's LOCKED on,
    whichever is later, are returned. With the RTL's modes the symbols from
    skip on are returned. None if the model does not reach LOCKED on its own
    or leaves less than four superframes.
    """
    settings = equalizer.AdaptSettings(p=p, input_rms=None, modes=modes)
    eq = equalizer.AdaptiveEqualizer(frame.ring_ratio, frame.qpsk, settings, frame_length=frame.length)
    out = eq.run(samples)
    locked = eq.trace.locked_cycle
    if modes is not None:
        start = skip
    elif locked is None:
        return None
    else:
        start = max(skip, locked * p)
    if out.shape[1] - start < 4 * frame.length:
        return None
    return out[:, start:]


def model_key(case_file, p):
    """Digest of the case, the size and the model sources, which the cached stages must match."""
    digest = hashlib.sha256(Path(case_file).read_bytes() + str(p).encode())
    for source in sorted((ROOT / "dv" / "model" / "gsvmodel").glob("*.py")):
        digest.update(source.read_bytes())
    return digest.hexdigest()


def model_run(folder, case_file, p):
    """Case, transmitted burst and model stages of a case file, cached in the run folder."""
    spec = json.loads(Path(case_file).read_text())
    frame = tx.Frame(**spec["frame"])
    cycles = spec["cycles"] * 16 // p
    frames = int(np.ceil(cycles * p / frame.length)) + 2
    case = channel.Case(spec["name"], seed=spec["seed"], frames=frames, frame=frame,
                        link=channel.Link(**spec["link"]))
    burst = tx.transmit(frame, frames, case.seed)
    key = model_key(case_file, p)
    cache = folder / "model_stages.npz"
    stages = dict(np.load(cache)) if cache.exists() else {}
    if str(stages.pop("key", "")) != key:
        capture = channel.run(case)
        res = rx_float.receive(capture.lanes, frame, rx_float.Settings(dispersion=case.link.dispersion))
        stages = dict(res.stages, eq_first=np.array(res.info["eq_first"]))
        np.savez(cache, key=key, **stages)
    return spec, frame, burst, stages


def analyse(folder, case_file, p, skip_cycles, aligned=False, modes=None, end_cycles=None):
    spec, frame, burst, stages = model_run(folder, case_file, p)
    slots = p + 1
    search = 2 * frame.length
    report = {"case": spec["name"], "skip_cycles": skip_cycles, "stages": {}}

    # timing recovery: clock figures alone, the samples are not yet symbols
    path = folder / "probe_tr.txt"
    tr_readings = None
    tr_full = None
    tr_skip = 0
    if path.exists():
        tr_readings, _ = read_probe(path, slots, 2, SMP_BITS, skip_cycles)
        tr_full, _ = read_probe(path, slots, 2, SMP_BITS, 0)
        tr_skip = (tr_full[0].shape[1] - tr_readings[0].shape[1]) // 2
        report["stages"]["tr"] = {"rtl": timing_figures(tr_readings[0]),
                                  "model": timing_figures(stages["tr"][:, -tr_readings[0].shape[1]:])}
    else:
        report["stages"]["tr"] = {"missing": True}

    for name in SYMBOL_STAGES:
        path = folder / f"probe_{name}.txt"
        if not path.exists() or name not in stages:
            report["stages"][name] = {"missing": True}
            continue
        readings, _ = read_probe(path, slots, 1, SYM_BITS, skip_cycles, end_cycles)
        if readings[0].shape[1] < 4 * frame.length:
            report["stages"][name] = {"missing": True, "symbols": int(readings[0].shape[1])}
            continue
        options = [stage_pairs(r, burst, frame, search) for r in readings]
        rtl = max(options, key=lambda pr: pr[0]["score"] + pr[1]["score"])
        mod = stage_pairs(stages[name], burst, frame, search)
        entry = {"rtl": [], "model": [], "swap": [r["sent_pol"] for r in rtl],
                 "model_swap": [m["sent_pol"] for m in mod]}
        for pol, (lo, hi) in enumerate(common_span(rtl, mod)):
            moves = offset_changes(rtl[pol]["stream"], burst.symbols[rtl[pol]["sent_pol"]],
                                   rtl[pol]["first_sent"], frame.length)
            # A lost or repeated symbol misaligns everything after it, so the
            # figures stop at the first chunk that moved.
            if moves:
                hi = min(hi, rtl[pol]["first_sent"] + moves[0][0])
            if hi - lo < 2 * frame.length:
                entry["rtl"].append(None)
                entry["model"].append(None)
                continue
            rs, rsent = cut(rtl[pol], lo, hi)
            ms, msent = cut(mod[pol], lo, hi)
            r_fig = symbol_figures(rs, rsent, frame)
            r_fig["offset_changes"] = moves[:8]
            entry["rtl"].append(r_fig)
            entry["model"].append(symbol_figures(ms, msent, frame))
        report["stages"][name] = entry

        # the model equalizer on the timing output of the RTL, for both readings of I and Q
        # (the receiver's own adaptation when aligned, else the model's equalizer
        # that made the model stages, so that the losses below add up)
        if name == "mimo" and tr_full is not None:
            fed = []
            for reading in (tr_full if aligned else tr_readings):
                if aligned:
                    out = aligned_model(reading, frame, p, tr_skip, modes)
                else:
                    out = rx_float.receive_timed(reading, frame, rx_float.Settings()).stages["mimo"]
                if out is None:
                    continue
                pairs = stage_pairs(out, burst, frame, search)
                fed.append((pairs[0]["score"] + pairs[1]["score"], pairs))
            entry["model_on_rtl_timing"] = []
            entry["model_locked"] = bool(fed)
            if not fed:
                entry["model_on_rtl_timing"] = [None, None]
                continue
            pairs = max(fed, key=lambda f: f[0])[1]
            for pol, (lo, hi) in enumerate(common_span(rtl, pairs)):
                if hi - lo < 2 * frame.length:
                    entry["model_on_rtl_timing"].append(None)
                    continue
                fs_, fsent = cut(pairs[pol], lo, hi)
                entry["model_on_rtl_timing"].append(symbol_figures(fs_, fsent, frame))
    return report


def print_report(report):
    print(f"stage error, case {report['case']}, from cycle {report['skip_cycles']}")
    tr = report["stages"].get("tr", {})
    if "rtl" in tr:
        print(f"  tr    residual clock RTL {tr['rtl']['residual_ppm']:.2f} ppm, wander "
              f"{tr['rtl']['wander_rms_ui']:.4f} UI rms; model {tr['model']['residual_ppm']:.2f} ppm, "
              f"{tr['model']['wander_rms_ui']:.4f} UI rms")
    else:
        print("  tr    no probe data")
    first = None

    # The model equalizer on the RTL timing output separates a loss at the
    # timing output, or ahead of it, from the loss of the MIMO unit itself.
    mimo = report["stages"]["mimo"]
    report["losses"] = []
    for pol, fed in enumerate(mimo.get("model_on_rtl_timing", [None, None])):
        r, m = (mimo["rtl"][pol], mimo["model"][pol]) if "rtl" in mimo else (None, None)

        # frame sync may swap the polarizations, so its stream is matched by the transmitted one
        fs = report["stages"]["fs"]
        match = [k for k in range(2) if "rtl" in fs and "rtl" in mimo and fs["swap"][k] == mimo["swap"][pol]]
        last = fs["rtl"][match[0]] if match else None
        last_model = fs["model"][match[0]] if last else None
        if fed is None or r is None:
            report["losses"].append(None)
            continue
        losses = {"timing": m["genie_snr_db"] - fed["genie_snr_db"], "mimo": fed["genie_snr_db"] - r["genie_snr_db"],
                  "after_mimo": ((m["genie_snr_db"] - r["genie_snr_db"])
                                 - (last_model["own_snr_db"] - last["own_snr_db"])) * -1 if last else None}
        report["losses"].append(losses)
        after = f"{losses['after_mimo']:+.2f} dB" if last else "not measured"
        print(f"  loss pol {pol}: timing output {losses['timing']:+.2f} dB, MIMO unit {losses['mimo']:+.2f} dB, "
              f"units after the MIMO {after}")
        if losses["timing"] > BOUND_DB:
            first = "tr"
    for name in SYMBOL_STAGES:
        entry = report["stages"][name]
        if "rtl" not in entry:
            print(f"  {name:5s} no probe data")
            first = first or name
            continue
        for pol in range(2):
            r, m = entry["rtl"][pol], entry["model"][pol]
            if r is None:
                print(f"  {name:5s} pol {pol}: no common span with the model")
                continue
            print(f"  {name:5s} pol {pol}: genie SNR RTL {r['genie_snr_db']:.2f} model {m['genie_snr_db']:.2f} dB, "
                  f"residual frequency RTL {r['freq_mhz']:.3f} model {m['freq_mhz']:.3f} MHz")
            beyond = m["genie_snr_db"] - r["genie_snr_db"] > BOUND_DB
            fed = entry.get("model_on_rtl_timing", [None, None])[pol]
            if fed is not None:
                print(f"        model equalizer on the RTL timing output: genie SNR {fed['genie_snr_db']:.2f} dB, "
                      f"MIMO gap {fed['genie_snr_db'] - r['genie_snr_db']:+.2f} dB (bound {EQ_BOUND_DB} dB)")
            if name in ("cpe", "fs"):
                print(f"        own-phase SNR RTL {r['own_snr_db']:.2f} model {m['own_snr_db']:.2f} dB, "
                      f"rotated intervals RTL {r['rotated_intervals']} model {m['rotated_intervals']} of "
                      f"{r['intervals']}, symbol errors RTL {r['symbol_errors']} model {m['symbol_errors']} of "
                      f"{r['symbols']}")
                beyond = (beyond or m["own_snr_db"] - r["own_snr_db"] > BOUND_DB
                          or r["rotated_intervals"] > m["rotated_intervals"])
            if r["offset_changes"]:
                print(f"        alignment moves (stream index, symbols): {r['offset_changes']}")
            if beyond and first is None:
                first = name
    print(f"first unit beyond the model by more than {BOUND_DB} dB or with more rotated intervals: {first}")
    return first


# -----------------------------------------------------------------------------
# Wrong decisions of the RTL against the noise of the link
# -----------------------------------------------------------------------------
def wrong_decisions(folder, case_file, p, skip_cycles, stages_listed=("mimo", "fs")):
    """Data symbols decided wrongly in an RTL stream, each beside the model.

    A symbol that the RTL decides wrongly while the model's error there is
    among the largest of the compared span, in the same direction, is one
    where the link's own noise is large. A wrong symbol with a small model
    error points at the RTL, and the rank of the RTL's departure from the
    model tells a corrupted symbol from the tail of the RTL's own excess noise.
    """
    spec, frame, burst, stages = model_run(folder, case_file, p)
    points, _ = tx.constellation(frame.qpsk, frame.ring_ratio)
    search = 2 * frame.length
    per = frame.data_per_frame
    for name in stages_listed:
        readings, _ = read_probe(folder / f"probe_{name}.txt", p + 1, 1, SYM_BITS, skip_cycles)
        rtl = max((stage_pairs(r, burst, frame, search) for r in readings),
                  key=lambda pr: pr[0]["score"] + pr[1]["score"])
        mod = stage_pairs(stages[name], burst, frame, search)
        for pol, (lo, hi) in enumerate(common_span(rtl, mod)):
            match = [m for m in mod if m["sent_pol"] == rtl[pol]["sent_pol"]][0]
            span = max(lo, match["first_sent"]), min(hi, match["first_sent"] + match["stream"].size)
            rs, sent = cut(rtl[pol], *span)
            ms, _ = cut(match, *span)
            rtl_genie, _ = genie_symbols(rs, sent)
            model_genie, _ = genie_symbols(ms, sent)
            model_error = np.abs(model_genie - sent)
            departure = np.abs(rtl_genie - model_genie)
            data = burst.kinds[span[0]:span[1]] == tx.KIND_DATA
            wrong = np.nonzero(data & (rx_float.decide(rtl_genie, points) != rx_float.decide(sent, points)))[0]
            print(f"{name} output, sent polarization {rtl[pol]['sent_pol']}: {wrong.size} wrong decisions "
                  f"in {np.count_nonzero(data)} data symbols from symbol {span[0]}")
            for k in wrong:
                symbol = span[0] + k
                data_index = tx.data_index(frame, symbol)
                rank = int(np.count_nonzero(model_error[data] > model_error[k])) + 1
                departure_rank = int(np.count_nonzero(departure[data] > departure[k])) + 1
                turn = np.angle((model_genie[k] - sent[k]) * np.conj(rtl_genie[k] - sent[k]))
                print(f"  symbol {symbol} (superframe {data_index // per}, data {data_index % per}): "
                      f"RTL error {abs(rtl_genie[k] - sent[k]):.3f}, model error {model_error[k]:.3f}, "
                      f"rank {rank} of the model errors, {np.degrees(turn):+.0f} degrees between the errors; "
                      f"departure from the model {departure[k]:.3f}, rank {departure_rank}, "
                      f"RMS {np.sqrt(np.mean(departure[data] ** 2)):.3f}")


# -----------------------------------------------------------------------------
# MIMO output against the aligned model equalizer, case by case
# -----------------------------------------------------------------------------
def skip_of(folder):
    noise = folder / "noise_cycle.txt"
    skip = int(noise.read_text()) if noise.exists() else -1
    if skip < 0:
        return None
    windows = folder / "windows.txt"
    if windows.exists():
        ends = [int(line.split()[1]) for line in windows.read_text().splitlines() if line.strip()]
        skip = max([skip] + ends)
    return skip


def mimo_gap(case_file, p, seed, simulate=True):
    """Genie SNR of the model equalizer on the RTL timing output minus that of the RTL MIMO output."""
    spec = json.loads(Path(case_file).read_text())
    folder = ROOT / "build" / "dv" / f"{spec['name']}_p{p}_s{seed}"
    if simulate:
        subprocess.run([sys.executable, str(ROOT / "dv" / "tb" / "run_top.py"), "case", str(case_file),
                        "--seed", str(seed), "-p", str(p), "--probe"],
                       stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, check=False)
    if not (folder / "sim.log").exists():
        return spec["name"], "no simulation log", None
    skip = skip_of(folder)
    if skip is None:
        return spec["name"], "RTL not locked", None
    if not all((folder / f"probe_{name}.txt").exists() for name in ("tr", "mimo", "mode")):
        return spec["name"], "no probe files", None
    probe = mode_schedule(folder, p)
    if probe is None:
        return spec["name"], "mode probe of another form", None
    modes, reinits, settings = probe
    if reinits:
        return spec["name"], "reinit in the run", None
    # the model keeps the reset settings, so the comparison ends where the RTL's change
    end = min(settings, default=None)
    if end is not None and end <= skip:
        return spec["name"], "adaptation settings changed before the noise window", None
    report = analyse(folder, case_file, p, skip, aligned=True, modes=modes, end_cycles=end)
    (folder / "stage_error.json").write_text(json.dumps(report, indent=2, default=float) + "\n")
    mimo = report["stages"]["mimo"]
    if "rtl" not in mimo:
        return spec["name"], "MIMO stream under four superframes after the last window", None
    if not mimo.get("model_locked"):
        return spec["name"], "model not locked", None
    gaps = []
    for fed, rtl in zip(mimo["model_on_rtl_timing"], mimo["rtl"]):
        gaps.append(None if fed is None or rtl is None else fed["genie_snr_db"] - rtl["genie_snr_db"])
    if None in gaps:
        return spec["name"], "no common span", gaps
    return spec["name"], "compared", gaps


def eqgap(cases, p, seed, jobs, simulate):
    print(f"MIMO output against the model equalizer on the RTL timing output, P = {p}, "
          f"bound {EQ_BOUND_DB} dB")
    print(f"{'case':28s} {'X (dB)':>8s} {'Y (dB)':>8s}  verdict")
    good = True
    with ThreadPoolExecutor(jobs) as pool:
        for name, state, gaps in pool.map(lambda c: mimo_gap(c, p, seed, simulate), cases):
            if state != "compared":
                good = False
                print(f"{name:28s} {'-':>8s} {'-':>8s}  FAIL, {state}")
                continue
            # a model far behind the RTL has not converged and is no reference
            if max(gaps) > EQ_BOUND_DB:
                verdict = "FAIL"
            elif min(gaps) < -EQ_BOUND_DB:
                verdict = "FAIL, model behind the RTL"
            else:
                verdict = "pass"
            good = good and verdict == "pass"
            print(f"{name:28s} {gaps[0]:8.2f} {gaps[1]:8.2f}  {verdict}", flush=True)
    return good


# -----------------------------------------------------------------------------
# Self-check on synthetic probe files made from the model stages
# -----------------------------------------------------------------------------
SELF_LINK = {"dispersion": 2000.0, "dgd": 10.0, "freq_offset": 2e8, "clock_ppm": 20.0, "linewidth": 1e5,
             "snr": 14.0}
SELF_LEAD = 1000
SELF_LOSS_DB = 1.0


def probe_text(streams, parts, bits, scale, p, rng, q_high=False):
    """Beat lines of the probe format, P - 1, P or P + 1 symbols a beat, from cycle SELF_LEAD."""
    top = (1 << (bits - 1)) - 1
    mask = (1 << bits) - 1
    symbols = streams.shape[1] // parts
    lines = []
    position = 0
    cycle = SELF_LEAD
    while position + p + 1 <= symbols:
        count = p + int(rng.integers(-1, 2))
        words = []
        for pol in range(2):
            values = streams[pol, position * parts:(position + count) * parts] * scale
            re = np.clip(np.round(values.real), -top - 1, top).astype(np.int64) & mask
            im = np.clip(np.round(values.imag), -top - 1, top).astype(np.int64) & mask
            fields = (im << bits | re) if q_high else (re << bits | im)
            word = 0
            for k, field in enumerate(fields):
                word |= int(field) << (2 * bits * k)
            words.append(f"{word:x}")
        lines.append(f"{cycle} {count} {words[0]} {words[1]}")
        position += count
        cycle += 1
    return "\n".join(lines) + "\n"


def self_check(p):
    """The analysis against streams with a known loss, a swap and a lost symbol.

    Run A writes the model stages themselves, so every unit must agree with
    the model. Run B swaps the polarizations, puts Q in the high field, adds
    noise for a loss of SELF_LOSS_DB from the MIMO output on and drops one
    symbol at the frame-sync output.
    """
    folder = ROOT / "build" / "dv" / "stage_error_selfcheck"
    folder.mkdir(parents=True, exist_ok=True)
    spec = {"name": "stage_selfcheck", "test": "decode", "seed": 5, "cycles": 9000,
            "frame": {"pilot_n": 64, "frame_k": 8, "qpsk": False, "ring_ratio": 2.0},
            "link": SELF_LINK}
    case_file = folder / "case.json"
    if not case_file.exists() or json.loads(case_file.read_text()) != spec:
        case_file.write_text(json.dumps(spec, indent=2) + "\n")
    _, frame, burst, stages = model_run(folder, case_file, p)
    # the frame-sync stage starts at LOCKED of the model, the others before it
    lead = frame.length * 3 // 2 + 7
    locked_at = int(stages["eq_first"])
    good = True

    def verdict(ok, text):
        nonlocal good
        good = good and ok
        print(f"{'ok   ' if ok else 'WRONG'} {text}")

    for run in ("A", "B"):
        rng = np.random.default_rng(11)
        for name in ("tr",) + SYMBOL_STAGES:
            start = lead if name == "fs" else locked_at + lead
            stream = stages[name][:, (2 if name == "tr" else 1) * start:]
            if run == "B" and name != "tr":
                stream = stream[::-1].copy()
                if name != "foe":
                    pairs = stage_pairs(stream, burst, frame, 2 * frame.length)
                    error = np.mean([10 ** (-symbol_figures(pr["stream"], pr["sent"], frame)["genie_snr_db"] / 10)
                                     * np.mean(np.abs(pr["stream"]) ** 2) for pr in pairs])
                else:
                    error = last_error
                last_error = error
                extra = error * (10 ** (SELF_LOSS_DB / 10) - 1)
                stream = stream + np.sqrt(extra / 2) * (rng.standard_normal(stream.shape)
                                                       + 1j * rng.standard_normal(stream.shape))
                if name == "fs":
                    # at a chunk start, so that no misaligned symbol enters the figures before the move
                    stream = np.delete(stream, stream.shape[1] // 2 // frame.length * frame.length, axis=1)
            parts, bits, scale = (2, SMP_BITS, 150.0) if name == "tr" else (1, SYM_BITS, 400.0)
            (folder / f"probe_{name}.txt").write_text(
                probe_text(stream, parts, bits, scale, p, rng, q_high=(run == "B" and name != "tr")))
        report = analyse(folder, case_file, p, SELF_LEAD)
        first = print_report(report)
        tr = report["stages"]["tr"]
        verdict(abs(tr["rtl"]["residual_ppm"] - tr["model"]["residual_ppm"]) < 0.05,
                f"run {run}: residual clock {tr['rtl']['residual_ppm']:.3f} against {tr['model']['residual_ppm']:.3f} ppm")
        for name in SYMBOL_STAGES:
            entry = report["stages"][name]
            if "rtl" not in entry or None in entry["rtl"]:
                verdict(False, f"run {run}: {name} not compared")
                continue
            for pol in range(2):
                loss = entry["model"][pol]["genie_snr_db"] - entry["rtl"][pol]["genie_snr_db"]
                expected = SELF_LOSS_DB if run == "B" else 0.0
                verdict(abs(loss - expected) < 0.15,
                        f"run {run}: {name} pol {pol} genie SNR {loss:+.3f} dB below the model, expected {expected:.2f}")
            if run == "B":
                verdict(entry["swap"] == entry["model_swap"][::-1],
                        f"run B: {name} polarizations {entry['swap']} against the model {entry['model_swap']}")
        verdict(first == ("mimo" if run == "B" else None), f"run {run}: first unit beyond the model {first}")
        if run == "B":
            drop = (stages["fs"].shape[1] - lead) // 2 // frame.length * frame.length
            for pol, figures in enumerate(report["stages"]["fs"]["rtl"]):
                moves = figures["offset_changes"]
                verdict(bool(moves) and moves[0][1] == 1 and abs(moves[0][0] - drop) <= frame.length,
                        f"run B: frame-sync pol {pol} alignment moves from {moves[:1]}, symbol dropped at {drop}")
    print("STAGE ERROR SELF-CHECK PASSED" if good else "STAGE ERROR SELF-CHECK FAILED")
    return good


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", nargs="?")
    parser.add_argument("case", nargs="?")
    parser.add_argument("-p", type=int, default=16)
    parser.add_argument("--skip-cycles", type=int, default=None,
                        help="default: the first noise window or the end of the last marked window")
    parser.add_argument("--selfcheck", action="store_true", help="the analysis on synthetic probe files")
    parser.add_argument("--eqgap", nargs="+", metavar="CASE", help="simulate the cases with probes and print "
                        "the MIMO output's gap to the aligned model equalizer")
    parser.add_argument("--no-sim", action="store_true", help="with --eqgap, analyse the existing runs only")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("--decisions", action="store_true", help="list the wrong decisions of the MIMO and "
                        "frame-sync outputs beside the model's error on the same symbols")
    args = parser.parse_args()
    if args.selfcheck:
        sys.exit(0 if self_check(args.p) else 1)
    if args.eqgap:
        sys.exit(0 if eqgap(args.eqgap, args.p, args.seed, args.j, not args.no_sim) else 1)
    if not args.folder or not args.case:
        parser.error("a run folder and its case file are needed")
    folder = Path(args.folder)
    skip = args.skip_cycles
    if skip is None:
        noise = folder / "noise_cycle.txt"
        skip = int(noise.read_text()) if noise.exists() else -1
        if skip < 0:
            print("no lock in this run, nothing to compare")
            sys.exit(1)
        windows = folder / "windows.txt"
        if windows.exists():
            ends = [int(line.split()[1]) for line in windows.read_text().splitlines() if line.strip()]
            skip = max([skip] + ends)
    if args.decisions:
        wrong_decisions(folder, args.case, args.p, skip)
        sys.exit(0)
    report = analyse(folder, args.case, args.p, skip)
    first = print_report(report)
    (folder / "stage_error.json").write_text(json.dumps(report, indent=2, default=float) + "\n")
    sys.exit(0 if first is None else 1)


if __name__ == "__main__":
    main()
