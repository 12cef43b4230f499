#!/usr/bin/env python3
# =============================================================================
# run_top.py : top-level test driver, stimulus, simulation and BER check
# =============================================================================

import argparse
import json
import math
import multiprocessing
import os
import re
import shlex
import subprocess
import sys
import threading
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "model"))
import sim  # noqa: E402
from gsvmodel import channel, rx_float, tx  # noqa: E402

FILELISTS = [ROOT / "rtl" / "gsv.f", ROOT / "dv" / "tb" / "tb.f"]
ACCESS = {"RO": 0, "RW": 1, "W1C": 2, "LIVE": 3, "HOLE": 4}
BOUND_MARGIN_DB = 0.25
# Ten times the BER target at the impairment corner. A model above it has not
# decoded the link, and its figure would let any stream pass.
MODEL_DECODE_LIMIT = 1e-1
# The receiver's own chain is the reference at P = 16, where it acquires the
# corner (model_eq_corner_p16). At P = 128 it does not lock there.
OWN_CHAIN_P = 16


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def register_table(folder):
    lines = []
    for line in (ROOT / "dv" / "tests" / "cases" / "registers.txt").read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        offset, _, access, reset, rw_mask, test_mask = fields
        lines.append(f"{int(offset, 16):x} {ACCESS[access]} {int(reset, 16):x} {int(rw_mask, 16):x} "
                     f"{int(test_mask, 16):x}")
    (folder / "registers.txt").write_text("\n".join(lines) + "\n")


def case_cycles(spec, p):
    """Case lengths are given in cycles at P = 16 and keep their symbol count."""
    return spec["cycles"] * 16 // p


# Plusargs of a case that set its ADC gaps. The driver turns them into the
# gap file, which the testbench and the model both follow.
GAP_PLUSARGS = ("GAP_PERIOD", "GAP_SHORTEST", "GAP_LONGEST")


def make_case(spec, p, folder):
    frame = tx.Frame(**spec["frame"])
    cycles = case_cycles(spec, p)
    frames = math.ceil(cycles * p / frame.length) + 2
    case = channel.Case(spec["name"], seed=spec["seed"], frames=frames, frame=frame,
                        link=channel.Link(**spec["link"]))
    capture = channel.run(case)
    channel.write_lanes(capture.lanes[:, :cycles * 2 * p], folder, p)
    (folder / "adc_gaps.txt").unlink(missing_ok=True)
    gaps = case_gaps(spec, capture.lanes.shape[1] // (2 * p))
    if gaps:
        channel.write_gaps([gap for gap in gaps if gap[0] < cycles], folder)
        case.extra["gaps"] = gaps
    return case, capture


def case_gaps(spec, beats):
    """ADC gaps of a case over the given stimulus beats, empty when it has none."""
    given = spec.get("plusargs", {})
    if "GAP_PERIOD" not in given:
        return []
    return channel.gap_pattern(given["GAP_PERIOD"], given.get("GAP_SHORTEST", 1), given.get("GAP_LONGEST", 1),
                               beats)


def read_dispersion(path):
    """ADC beat and dispersion of each set from the testbench, or None before its last line."""
    if not path.exists():
        return None
    lines = path.read_text().split("\n")
    if "end" not in lines:
        return None
    return ramp_schedule([tuple(int(v) for v in line.split()) for line in lines[:lines.index("end")]])


def ramp_schedule(lines):
    """(ADC beat, dispersion) of every set change.

    A line of three numbers is one set change of a commit, with the commit's
    target and the ramp step in force (0 for a change at once). Each such
    change moves the dispersion toward the target by at most the step, as
    the control datasheet specifies the ramp, so the model sees the same
    dispersion at each step as the design.
    """
    schedule = [lines[0][:2]]
    value = lines[0][1]
    for line in lines[1:]:
        beat, target = line[:2]
        step = line[2] if len(line) > 2 else 0
        if step and target - value > step:
            value += step
        elif step and value - target > step:
            value -= step
        else:
            value = target
        schedule.append((beat, value))
    return schedule


def receive_committed(lanes, frame, settings, schedule, p):
    """The model chain with each dispersion from the first sample of its ADC beat on."""
    res = rx_float.Result()
    sig = rx_float.lanes_to_complex(lanes)
    sig, res.clock_ppm, _ = rx_float.recover_timing(compensate_schedule(sig, schedule, p), settings)
    return rx_float.receive_timed(sig, frame, settings, res)


def compensate_schedule(sig, schedule, p):
    """Each dispersion of the schedule over the samples up to the next change.

    Each span is filtered by overlap-save over a window with a guard of half
    the delay spread on either side, so every kept sample has the value of
    the whole burst filtered at once (the burst wraps, as there) without a
    full-length transform per set change.
    """
    n = sig.shape[-1]
    compensated = np.empty(sig.shape, dtype=complex)
    firsts = [0] + [beat * 2 * p for beat, _ in schedule[1:]] + [n]
    largest = max(abs(value) for _, value in schedule)
    spread = channel.WAVELENGTH ** 2 * largest * 1e-3 * tx.SAMPLE_RATE ** 2 / channel.LIGHT_SPEED
    guard = 1 << int(np.ceil(np.log2(spread / 2 + 64)))
    for (_, value), first, last in zip(schedule, firsts[:-1], firsts[1:]):
        first, last = min(first, n), min(last, n)
        if last <= first:
            continue
        size = 1 << int(np.ceil(np.log2(last - first + 2 * guard)))
        window = sig[:, np.arange(first - guard, first - guard + size) % n]
        h = np.exp(-1j * channel.dispersion_phase(value, size))
        compensated[:, first:last] = np.fft.ifft(np.fft.fft(window, axis=-1) * h[None, :],
                                                 axis=-1)[:, guard:guard + last - first]
    return compensated


def drift_residual(link, schedule, p, cycles):
    """Range of the link dispersion minus the compensator's, from the first set change on.

    The link value is the one the channel applied to each block of line
    samples, and ADC beat b is taken at symbol b P, the clock offset aside.
    """
    beats = np.arange(schedule[1][0] if len(schedule) > 1 else 0, cycles)
    blocks = beats * 2 * p // channel.DRIFT_BLOCK
    added = channel.drift_values(int(blocks[-1]) + 1, link.dispersion_drift)[blocks]
    active = np.array([v for _, v in schedule])[np.searchsorted([b for b, _ in schedule], beats, side="right") - 1]
    residual = link.dispersion + added - active
    return float(residual.min()), float(residual.max())


def model_bound(case, capture, overrides=None, schedule=None, p=16):
    """Model BER at the case SNR and at 0.25 dB less, on the same seed.

    Overrides change the link of the model runs only, for an impairment (such
    as a fade) after which the design must return to its normal performance.
    A schedule of (ADC beat, dispersion) pairs replaces the link dispersion,
    so that the model sees the commits of the design at the same blocks.
    The ADC gaps of the case enter the model as the testbench drives them.
    """
    settings = rx_float.Settings(dispersion=case.link.dispersion)
    gaps = case.extra.get("gaps")
    if gaps and schedule:
        sys.exit("the model takes either ADC gaps or a dispersion schedule, not both")
    figures = {}
    base = None
    for label, snr in (("model", case.link.snr), ("bound", case.link.snr - BOUND_MARGIN_DB)):
        link = channel.Link(**{**case.link.__dict__, **(overrides or {}), "snr": snr})
        if not overrides:
            cap = capture if label == "model" else channel.with_snr(capture, link, snr)
        elif base is None:
            cap = base = channel.run(channel.Case(case.name, case.seed, case.frames, case.frame, link))
        else:
            cap = channel.with_snr(base, link, snr)
        if schedule:
            res = receive_committed(cap.lanes, case.frame, settings, schedule, p)
        elif gaps:
            lanes, valid = channel.insert_gaps(cap.lanes, gaps, p)
            res = rx_float.receive(lanes, case.frame, settings, valid)
        else:
            res = rx_float.receive(cap.lanes, case.frame, settings)
        if not res.info.get("frame_lock"):
            figures[label] = None
            continue
        errors, bits, shift = rx_float.count_errors(res, cap.burst)
        figures[label] = errors / bits
        figures[f"{label}_frames"] = frame_errors(res, cap.burst, shift)
    return figures


def frame_errors(res, burst, shift):
    """Bit errors of the model in each transmitted superframe, aligned as count_errors aligns them."""
    frame = burst.frame
    per = frame.data_per_frame
    received = res.symbols.shape[1] // frame.length
    data = res.kinds == tx.KIND_DATA
    rx_bits = (res.llr[:, data, :] < 0).reshape(2, received, per, -1)
    labels = burst.data_labels().reshape(2, -1, per)
    tx_bits = tx.labels_to_bits(labels.ravel(), frame.qpsk).reshape(2, labels.shape[1], per, -1)
    return {r + shift: int(np.count_nonzero(rx_bits[:, r] != tx_bits[:, r + shift]))
            for r in range(1, received - 1) if 0 <= r + shift < tx_bits.shape[1]}


def same_frames(figures, label, error_map, frame):
    """Model BER over the superframes that the design's stream was compared on, and their count."""
    model = figures.get(f"{label}_frames") or {}
    shared = [f for f in error_map if f in model]
    bits = len(shared) * 2 * frame.data_per_frame * tx.bits_per_symbol(frame.qpsk)
    return (sum(model[f] for f in shared) / bits if bits else None), len(shared)


class BoundJob:
    """The model bound in a second process while the design simulates.

    The model does not depend on the simulation, and on a locked link it takes
    longer than the simulation, so the two overlap. The process is stopped
    when the simulation fails.
    """

    def __init__(self, case, capture, overrides, schedule=None, p=16):
        context = multiprocessing.get_context("fork")
        self.receive, send = context.Pipe(duplex=False)
        self.process = context.Process(target=self._run, args=(send, case, capture, overrides, schedule, p),
                                       daemon=True)
        self.process.start()
        send.close()

    @staticmethod
    def _run(send, case, capture, overrides, schedule, p):
        send.send(model_bound(case, capture, overrides, schedule, p))
        send.close()

    def result(self):
        try:
            figures = self.receive.recv()
        except EOFError:
            figures = None
        self.process.join()
        if figures is None or self.process.exitcode != 0:
            sys.exit(f"model bound process ended with code {self.process.exitcode} and no figures")
        return figures

    def stop(self):
        if self.process.is_alive():
            self.process.terminate()
        self.process.join()


# -----------------------------------------------------------------------------
# Output stream against the transmitted bits
# -----------------------------------------------------------------------------
def read_beats(path, p):
    return read_beats_lines(Path(path).read_text().splitlines(), p)


def read_beats_lines(lines, p):
    beats = []
    for line in lines:
        cycle, last, disc, qpsk, split, mask, data = line.split()
        word = int(data, 16)
        count = bin(int(mask, 16)).count("1")
        llr = np.zeros((count, 6), dtype=np.int64)
        for s in range(count):
            slot = (word >> (40 * s)) & ((1 << 40) - 1)
            for k in range(6):
                v = (slot >> (6 * k)) & 0x3F
                llr[s, k] = v - 64 if v >= 32 else v
        beats.append({"cycle": int(cycle), "last": int(last), "disc": int(disc), "qpsk": int(qpsk),
                      "split": int(split), "llr": llr})
    return beats


def kept_runs(beats, start, windows, opens_run):
    """Beats from cycle start on and outside the windows, in runs.

    A run begins at the first beat after start or after a window for which
    opens_run holds, and the beats ahead of it are left out. That beat is
    flagged disc and restart, so the first superframe compared in the run is
    the one that begins at the next TLAST split. Return the kept beats and the
    count of those ahead of start.
    """
    kept = []
    restart = True
    early = 0
    for beat in beats:
        if beat["cycle"] < start:
            early += 1
            continue
        if any(a <= beat["cycle"] <= b for a, b in windows):
            restart = True
            continue
        if restart:
            if not opens_run(beat):
                continue
            beat = {**beat, "disc": 1, "restart": 1}
            restart = False
        kept.append(beat)
    return kept, early


def settled(beats, noise_cycle, windows=()):
    """Beats from the first one with a non-zero LLR after the first noise window.

    The demapper sends zero LLRs until MON_NOISE.INV_VAR is set, so a run
    starts at the first non-zero beat. Beats inside a window that the testbench
    marked (a reset or LOS up to the new lock) are left out, and a new run
    starts after each. Return the beats and the count of those left out.
    """
    kept, _ = kept_runs(beats, noise_cycle, windows, lambda beat: np.any(beat["llr"]))
    return kept, len(beats) - len(kept)


def from_lock(beats, locks, windows=()):
    """Every beat from the first LOCKED on, outside the marked windows.

    locks holds one (before, at) pair per LOCKED that the testbench saw: the
    sink cycle of the last SEQ_STATUS read that did not show it and of the one
    that did. A marked window that a LOCKED closes ends at the read before it,
    so the beats of the first cycles after that LOCKED are kept. Zero LLRs are
    kept as well, so a run starts at its first beat. Return the beats and the
    count of those ahead of the first LOCKED.
    """
    trimmed = []
    for first, last in windows:
        closing = [before for before, at in locks if first < at <= last]
        trimmed.append((first, max(first, closing[0] - 1) if closing else last))
    return kept_runs(beats, locks[0][0], trimmed, lambda beat: True)


def segments(beats, join=False):
    """Runs of symbols between gaps, each with superframe starts (symbol index) and the cycle of each symbol.

    With join, a disc flag starts a new run only at a restart that settled
    marked, and the symbol index of every other disc beat is kept in discs.
    """
    runs = []
    current = None
    for beat in beats:
        if current is None or (beat.get("restart") if join else beat["disc"]):
            current = {"llr": [], "starts": [], "cycles": [], "length": 0, "discs": []}
            runs.append(current)
        elif beat["disc"]:
            current["discs"].append(current["length"])
        if beat["last"]:
            current["starts"].append(current["length"] + beat["split"])
        current["llr"].append(beat["llr"])
        current["cycles"].append(np.full(len(beat["llr"]), beat["cycle"], np.int64))
        current["length"] += len(beat["llr"])
    for run in runs:
        run["llr"] = np.concatenate(run["llr"]) if run["llr"] else np.zeros((0, 6), np.int64)
        run["cycles"] = np.concatenate(run["cycles"]) if run["cycles"] else np.zeros(0, np.int64)
    return runs


def compare(beats, burst, early=None, join=False, whole_run=False):
    """Errors of every whole superframe against the sent bits.

    early is a (first, last) pair of sink cycles, over which the errors of
    each polarization are also counted. These counts take in the symbols
    ahead of the first whole superframe of each run as well (the head),
    aligned as the tail of the superframe before it, which the BER leaves out.
    With join the runs go on across disc beats (see segments), and every
    symbol in error is placed by its distance from the disc beats around it.
    With whole_run the head and the symbols after the last TLAST of each run
    (the tail, aligned as the start of the next superframe) enter the error
    and bit counts too, and symbols of a run that cannot be aligned are
    counted as unjudged.
    """
    frame = burst.frame
    per = frame.data_per_frame
    nbits = tx.bits_per_symbol(frame.qpsk)
    labels = burst.data_labels().reshape(2, -1, per)
    tx_bits = tx.labels_to_bits(labels.ravel(), frame.qpsk).reshape(2, labels.shape[1], per, nbits)
    errors = zeros = bits = frames = jumps = 0
    pol_errors = np.zeros(2, np.int64)
    early_errors = np.zeros(2, np.int64)
    early_symbols = 0
    head_errors = np.zeros(2, np.int64)
    head_symbols = 0
    tail_symbols = unjudged = 0
    error_cycles = []
    first_cycle = None
    error_map = {}

    def count_early(wrong, cycles):
        inside = (cycles >= early[0]) & (cycles <= early[1])
        return np.count_nonzero(wrong[:, inside], axis=(1, 2)), int(np.count_nonzero(inside))
    def count_part(block, sent, cycles):
        nonlocal errors, zeros, bits
        wrong = ((block < 0) != sent) | (block == 0)
        errors += int(np.count_nonzero(wrong))
        pol_errors[:] += np.count_nonzero(wrong, axis=(1, 2))
        zeros += int(np.count_nonzero(block == 0))
        bits += block.size
        error_cycles.extend(cycles[np.any(wrong, axis=(0, 2))].tolist())
        return wrong

    places = []
    for run in segments(beats, join):
        if len(run["starts"]) < 2:
            unjudged += run["length"]
            continue
        llr = run["llr"]
        whole = list(zip(run["starts"][:-1], run["starts"][1:]))
        rx = [(i, np.stack([llr[a:b, 0:nbits], llr[a:b, 3:3 + nbits]])) for i, (a, b) in enumerate(whole)
              if b - a == per]
        if not rx:
            unjudged += run["length"]
            continue
        first_index, first = rx[0]
        scores = [np.count_nonzero((first < 0) != tx_bits[:, f]) for f in range(tx_bits.shape[1])]
        start = int(np.argmin(scores)) - first_index
        head = run["starts"][0]
        if whole_run and head and (head > per or start < 1):
            unjudged += head
        if (early or whole_run) and 0 < head <= per and start >= 1:
            block = np.stack([llr[:head, 0:nbits], llr[:head, 3:3 + nbits]])
            if whole_run:
                wrong = count_part(block, tx_bits[:, start - 1, per - head:], run["cycles"][:head])
            else:
                wrong = ((block < 0) != tx_bits[:, start - 1, per - head:]) | (block == 0)
            head_errors += np.count_nonzero(wrong, axis=(1, 2))
            head_symbols += head
            if early:
                counts, inside = count_early(wrong, run["cycles"][:head])
                early_errors += counts
                early_symbols += inside
        tail = run["length"] - run["starts"][-1]
        if whole_run and tail:
            f = start + len(whole)
            if tail > per or f >= tx_bits.shape[1]:
                unjudged += tail
            else:
                block = np.stack([llr[-tail:, 0:nbits], llr[-tail:, 3:3 + nbits]])
                wrong = count_part(block, tx_bits[:, f, :tail], run["cycles"][-tail:])
                tail_symbols += tail
                if early:
                    counts, inside = count_early(wrong, run["cycles"][-tail:])
                    early_errors += counts
                    early_symbols += inside
        for i, block in rx:
            f = start + i
            if f >= tx_bits.shape[1]:
                break
            hard = block < 0
            wrong = (hard != tx_bits[:, f]) | (block == 0)
            error_map[f] = np.any(wrong, axis=(0, 2))
            if join:
                places += disc_places(run, whole[i][0], np.any(wrong, axis=2), f)
            errors += int(np.count_nonzero(wrong))
            pol_errors += np.count_nonzero(wrong, axis=(1, 2))
            zeros += int(np.count_nonzero(block == 0))
            bits += hard.size
            frames += 1
            cycles = run["cycles"][whole[i][0]:whole[i][1]]
            if whole_run:
                error_cycles.extend(cycles[np.any(wrong, axis=(0, 2))].tolist())
            first_cycle = int(cycles[0]) if first_cycle is None else min(first_cycle, int(cycles[0]))
            if early:
                counts, inside = count_early(wrong, cycles)
                early_errors += counts
                early_symbols += inside
        jumps += len(whole) - len(rx)
    result = {"errors": errors, "bits": bits, "zeros": zeros, "frames": frames, "short_frames": jumps,
            "pol_errors": pol_errors.tolist(), "early_errors": early_errors.tolist(),
            "early_bits": early_symbols * 2 * nbits, "head_errors": head_errors.tolist(),
            "head_bits": head_symbols * 2 * nbits,
            "first_cycle": first_cycle, "error_map": error_map, "error_places": places}
    if whole_run:
        result.update(tail_bits=tail_symbols * 2 * nbits, unjudged_symbols=unjudged, error_cycles=sorted(error_cycles))
    return result


def disc_places(run, first, wrong, superframe):
    """Each symbol in error of a superframe that starts at symbol first of a joined run.

    Its place is (superframe, data symbol, polarizations in error, sink
    cycle, symbols since the last disc beat, symbols up to the next one),
    with None where the run has no disc beat on that side.
    """
    places = []
    discs = np.asarray(run["discs"], np.int64)
    for symbol in np.nonzero(np.any(wrong, axis=0))[0]:
        index = first + int(symbol)
        before = discs[discs <= index]
        after = discs[discs > index]
        places.append((superframe, int(symbol), "".join("XY"[k] for k in range(2) if wrong[k, symbol]),
                       int(run["cycles"][index]), index - int(before[-1]) if before.size else None,
                       int(after[0]) - index if after.size else None))
    return places


# Beats on either side of a change of the qpsk flag whose ring 8QAM slots are checked
MODE_WINDOW = 64


def check_modes(beats, window=MODE_WINDOW):
    """Every beat demapped in the mode that its qpsk flag gives, from the b2 fields.

    In QPSK mode both b2 fields of a slot are zero, so a beat flagged QPSK
    with a non-zero b2 field holds ring 8QAM symbols. A slot of a beat
    flagged ring 8QAM whose two b2 fields are zero while a b0 or b1 field is
    not was demapped in QPSK. Ring 8QAM gives that only for a symbol within
    a fraction of an LSB of the b2 boundary on both polarizations at once,
    so this is checked on the beats within window of a change of the flag,
    where the two modes meet. Beats whose LLRs are all zero are left out.
    Return the changes of the flag as (beat, cycle, new flag) and the beats
    that break the rule.
    """
    changes = []
    for k in range(1, len(beats)):
        if beats[k]["qpsk"] != beats[k - 1]["qpsk"]:
            changes.append((k, beats[k]["cycle"], beats[k]["qpsk"]))
    near = np.zeros(len(beats), bool)
    for k, _, _ in changes:
        near[max(0, k - window):k + window] = True
    wrong = []
    for k, beat in enumerate(beats):
        llr = beat["llr"]
        b2 = llr[:, [2, 5]] != 0
        soft = np.any(llr[:, [0, 1, 3, 4]] != 0, axis=1)
        if beat["qpsk"]:
            slots = np.nonzero(np.any(b2, axis=1))[0]
        elif near[k]:
            slots = np.nonzero(~np.any(b2, axis=1) & soft)[0]
        else:
            continue
        if slots.size:
            wrong.append((k, beat["cycle"], beat["qpsk"], slots.tolist(), len(llr)))
    return changes, wrong


def report_modes(beats, noise_cycle):
    """The mode rule on the beats from the first noise window on; True when it holds."""
    beats = [b for b in beats if b["cycle"] >= noise_cycle]
    changes, wrong = check_modes(beats)
    flagged = sum(b["qpsk"] for b in beats)
    print(f"mode flags: {len(beats)} beats from cycle {noise_cycle}, {flagged} flagged QPSK, changes " +
          ", ".join(f"to {'QPSK' if q else 'ring 8QAM'} at beat {k} (cycle {c})" for k, c, q in changes))
    for k, cycle, qpsk, slots, count in wrong[:12]:
        mode, other = ("QPSK", "ring 8QAM (b2 non-zero)") if qpsk else ("ring 8QAM", "QPSK (both b2 zero)")
        print(f"beat {k} at cycle {cycle} flagged {mode} with {len(slots)} of {count} slots demapped in {other}: "
              f"slots {slots}")
    print(f"{len(wrong)} beats with slots of the other mode")
    if not flagged:
        print("no beat flagged QPSK, the switch did not reach the output")
    return not wrong and flagged > 0


def error_runs(flags, gap=3):
    """First and last index of each run of True, runs joined across gaps of up to gap."""
    hits = np.nonzero(flags)[0]
    if not hits.size:
        return []
    breaks = np.nonzero(np.diff(hits) > gap + 1)[0]
    firsts = np.concatenate([hits[:1], hits[breaks + 1]])
    lasts = np.concatenate([hits[breaks], hits[-1:]])
    return list(zip(firsts.tolist(), lasts.tolist()))


def corrupted_spans(error_map, frame, steps):
    """Data symbols hit around each transmit phase step, from the error map.

    A span is a run of symbols in error (either polarization), with gaps of at
    most three symbols inside it, that reaches into the pilot interval before
    or after the step. A repair made one pilot early corrupts the interval
    ahead of the step, and a late one runs past the pilot after it. The
    longest such run is given, 0 when there is none, and None marks a step
    whose superframe or either neighbour was not compared.
    """
    per = frame.data_per_frame
    reach = frame.pilot_n - 1
    spans = []
    for symbol in steps:
        first = tx.data_index(frame, symbol)
        tx_frame = first // per
        if any(f not in error_map for f in (tx_frame - 1, tx_frame, tx_frame + 1)):
            spans.append(None)
            continue
        flags = np.concatenate([error_map[tx_frame - 1], error_map[tx_frame], error_map[tx_frame + 1]])
        start = first - (tx_frame - 1) * per
        runs = [(a, b) for a, b in error_runs(flags) if b >= start - reach and a < start + reach]
        spans.append(max((b - a + 1 for a, b in runs), default=0))
    return spans


def longest_span(error_map):
    """Longest run of data symbols in error anywhere in the compared stream.

    Runs are formed as in corrupted_spans, with gaps of at most three symbols
    inside them, and they may cross superframes that follow each other.
    """
    if not error_map:
        return 0
    first, last = min(error_map), max(error_map)
    per = next(iter(error_map.values())).size
    flags = np.zeros((last - first + 1) * per, dtype=bool)
    for index, row in error_map.items():
        flags[(index - first) * per:(index - first + 1) * per] = row
    return max((b - a + 1 for a, b in error_runs(flags)), default=0)


def check_spans(case, error_map):
    """Every phase step of the case compared after LOCKED, each span within one pilot interval.

    The error map holds only superframes compared after LOCKED and the first
    noise window, so a step outside it was not reached.
    """
    frame = case.frame
    spans = corrupted_spans(error_map, frame, case.link.phase_steps)
    limit = frame.pilot_n - 1
    ok = True
    for symbol, span in zip(case.link.phase_steps, spans):
        position = symbol % frame.length
        pilot = (position - tx.HEADER_LEN) / frame.pilot_n
        where = f"pilot {int(pilot)}" if pilot == int(pilot) and pilot >= 0 else f"position {position}"
        if span is None:
            print(f"phase step at symbol {symbol} ({where}): not reached, outside the superframes compared "
                  f"after LOCKED")
            ok = False
        else:
            print(f"phase step at symbol {symbol} ({where}): corrupted span {span} data symbols, "
                  f"limit {limit} (one pilot interval)")
            ok = ok and span <= limit
    return ok


def describe_snapshot(path):
    """Ring radii, fourth-power coherence and quadrant spread of a capture."""
    words = np.array([int(line, 16) for line in Path(path).read_text().split()], dtype=np.int64)
    fields = [((words >> (8 * k)) & 0xFF) for k in range(4)]
    fields = [np.where(f >= 128, f - 256, f) for f in fields]
    for name, z in (("X", fields[0] + 1j * fields[1]), ("Y", fields[2] + 1j * fields[3])):
        mag = np.abs(z)
        four = np.mean(z ** 4) / max(np.mean(mag ** 4), 1e-9)
        rings, _ = np.histogram(mag, bins=16, range=(0, 96))
        print(f"{Path(path).name} {name}: rms {np.sqrt(np.mean(mag ** 2)):.1f}, fourth-power coherence "
              f"{abs(four):.2f} at {np.angle(four) / 4:.2f} rad, |z| histogram {[int(v) for v in rings]}")


# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------
def synthetic_beats(burst, p, frames, start, flips=0, drop_at=None, mark_drop=True, seed=0):
    """Beat log lines as the sink writes them, from the transmitted labels."""
    frame = burst.frame
    slots = p + 1
    nbits = tx.bits_per_symbol(frame.qpsk)
    labels = burst.data_labels()[:, start * frame.data_per_frame:(start + frames) * frame.data_per_frame]
    bits = tx.labels_to_bits(labels.ravel(), frame.qpsk).reshape(2, -1, nbits)
    llr = np.where(bits == 1, -9, 9)
    if flips:
        pick = np.random.default_rng(seed).choice(llr.size, flips, replace=False)
        llr.reshape(-1)[pick] *= -1
    ends = set(range(frame.data_per_frame - 1, labels.shape[1], frame.data_per_frame))
    lines = []
    disc = 1
    for base in range(0, labels.shape[1], slots):
        count = min(slots, labels.shape[1] - base)
        if drop_at is not None and base <= drop_at < base + count:
            disc = int(mark_drop)
            continue
        word = 0
        last = 0
        split = count
        for s in range(count):
            n = base + s
            values = list(llr[0, n]) + [0] * (3 - nbits) + list(llr[1, n]) + [0] * (3 - nbits)
            for k, v in enumerate(values):
                word |= (int(v) & 0x3F) << (40 * s + 6 * k)
            if n in ends:
                last, split = 1, s + 1
        mask = (1 << count) - 1
        lines.append(f"0 {last} {disc} {int(frame.qpsk)} {split} {mask:x} {word:x}")
        disc = 0
    return "\n".join(lines) + "\n"


def run_selfcheck(args):
    """The stream comparison against known answers."""
    folder = sim.build_dir("dv/selfcheck")
    burst = tx.transmit(tx.Frame(64, 8), 20, 5)
    cases = (
        ("clean", 0, None, True, lambda r: r["errors"] == 0 and r["frames"] == 11 and not r["short_frames"]),
        ("flips", 300, None, True, lambda r: 240 <= r["errors"] <= 300 and r["frames"] == 11),
        ("drop", 0, 2000, True, lambda r: r["errors"] == 0 and r["frames"] == 10 and not r["short_frames"]),
        ("lost", 0, 2000, False, lambda r: r["short_frames"] == 1 and r["errors"] == 0),
    )
    good = 0
    for name, flips, drop_at, mark, rule in cases:
        path = folder / f"{name}.txt"
        path.write_text(synthetic_beats(burst, args.p, 12, 4, flips, drop_at, mark))
        result = compare(read_beats(path, args.p), burst)
        result.pop("error_map")
        ok = bool(rule(result))
        print(f"{name:6s} {result} {'ok' if ok else 'WRONG'}")
        good += ok

    # zero LLRs ahead of the first noise window, ending mid-superframe
    lines = synthetic_beats(burst, args.p, 12, 4).splitlines()
    for k in range(45):
        cycle, last, disc, qpsk, split, mask, _ = lines[k].split()
        lines[k] = f"{k} {last} {disc} {qpsk} {split} {mask} 0"
    lines[45:] = [f"{45 + k} " + line.split(" ", 1)[1] for k, line in enumerate(lines[45:])]
    path = folder / "zero_lead.txt"
    path.write_text("\n".join(lines) + "\n")
    beats, skipped = settled(read_beats(path, args.p), 20)
    result = compare(beats, burst)
    result.pop("error_map")
    ok = skipped == 45 and result["errors"] == 0 and result["zeros"] == 0 and result["frames"] == 10
    print(f"{'zero':6s} {result} {'ok' if ok else 'WRONG'}")
    good += ok

    # a marked window inside the stream starts a new run after it
    lines = synthetic_beats(burst, args.p, 12, 4).splitlines()
    lines = [f"{k} " + line.split(" ", 1)[1] for k, line in enumerate(lines)]
    path = folder / "window.txt"
    path.write_text("\n".join(lines) + "\n")
    beats, skipped = settled(read_beats(path, args.p), 0, [(150, 200)])
    result = compare(beats, burst)
    result.pop("error_map")
    ok = skipped == 51 and result["errors"] == 0 and not result["short_frames"] and result["frames"] == 9
    print(f"{'window':6s} {result} {'ok' if ok else 'WRONG'}")
    good += ok

    # corrupted spans from an error map
    frame = burst.frame
    step = frame.length * 5 + tx.HEADER_LEN + 3 * frame.pilot_n
    first = tx.data_index(frame, step) - 5 * frame.data_per_frame
    error_map = {f: np.zeros(frame.data_per_frame, bool) for f in range(4, 9)}
    error_map[5][first:first + 40] = True
    error_map[5][first + 50] = True
    error_map[6][10:12] = True
    error_map[7][first - 30:first] = True
    spans = corrupted_spans(error_map, frame, [step, step + frame.length, step + 2 * frame.length,
                                               step + 9 * frame.length])
    ok = spans == [40, 0, 30, None]
    print(f"{'spans':6s} {spans} {'ok' if ok else 'WRONG'}")
    good += ok

    # slip-run spans: two slips among symbol errors at 8 %, and a burst of errors with no common turn
    rng = np.random.default_rng(3)
    quadrants = {f: np.where(rng.random((2, frame.data_per_frame)) < 0.08,
                             rng.integers(0, 4, (2, frame.data_per_frame)), 0) for f in range(10, 14)}
    quadrants[11][0, 100:200] = 1
    quadrants[12][1, 300:340] = 3
    quadrants[13][0, 50:150] = rng.integers(0, 4, 100)
    found = slip_regions(quadrants, frame)
    ok = (len(found) == 2 and found[0][2:] == (0, 1) and found[1][2:] == (1, 3)
          and found[0][0] in range(11 * frame.data_per_frame + 92, 11 * frame.data_per_frame + 101)
          and 100 <= found[0][1] <= 116 and 40 <= found[1][1] <= 56)
    print(f"{'slips':6s} {found} {'ok' if ok else 'WRONG'}")
    good += ok

    # a slip over two pilot intervals cut by wrong decisions must stay one uncorrected span
    quadrants = {f: np.zeros((2, frame.data_per_frame), int) for f in range(10, 13)}
    quadrants[11][1, 200:326] = 2
    quadrants[11][1, 260:268] = (0, 1, 3, 0, 1, 0, 3, 1)
    found = slip_regions(quadrants, frame)
    ok = (len(found) == 1 and found[0][2:] == (1, 2) and found[0][0] == 11 * frame.data_per_frame + 200
          and found[0][1] == 126)
    print(f"{'cut':6s} {found} {'ok' if ok else 'WRONG'}")
    good += ok

    # mode flags: QPSK from beat 40 to 79, b2 zeroed there, the first QPSK beat
    # keeping b2 in three slots and the first ring 8QAM beat after it losing b2 in two
    lines = synthetic_beats(burst, args.p, 12, 4).splitlines()
    beats = read_beats_lines([f"{k} " + line.split(" ", 1)[1] for k, line in enumerate(lines)], args.p)
    for k in range(40, 80):
        beats[k]["qpsk"] = 1
        beats[k]["llr"][3 if k == 40 else 0:, [2, 5]] = 0
    beats[80]["llr"][:2, [2, 5]] = 0
    changes, wrong = check_modes(beats)
    ok = ([c[0] for c in changes] == [40, 80] and [(w[0], w[3]) for w in wrong] == [(40, [0, 1, 2]), (80, [0, 1])])
    beats[40]["llr"][:, [2, 5]] = 0
    beats[80]["llr"][:, [2, 5]] = beats[81]["llr"][:, [2, 5]]
    ok = ok and not check_modes(beats)[1]
    print(f"{'modes':6s} {[(w[0], w[3]) for w in wrong]} {'ok' if ok else 'WRONG'}")
    good += ok

    # errors of each polarization over a span of cycles: X flipped in beats 40 to 49, Y in 80 and 81,
    # and X in beat 2, ahead of the first whole superframe, after the first 10 beats are dropped
    beats = read_beats_lines([f"{k} " + line.split(" ", 1)[1] for k, line in enumerate(lines)], args.p)[10:]
    beats[0]["disc"] = 1
    for k in range(30, 40):
        beats[k]["llr"][:, 0] *= -1
    beats[70]["llr"][:, 3] *= -1
    beats[71]["llr"][:, 3] *= -1
    beats[2]["llr"][:, 1] *= -1
    result = compare(beats, burst, early=(0, 50))
    slots = args.p + 1
    ok = (result["early_errors"] == [11 * slots, 0] and result["pol_errors"] == [10 * slots, 2 * slots]
          and result["errors"] == 12 * slots and result["head_errors"] == [slots, 0])
    print(f"{'early':6s} {result['early_errors']} {result['pol_errors']} {result['head_errors']} "
          f"{'ok' if ok else 'WRONG'}")
    good += ok

    # every bit from LOCKED on: two beats ahead of the LOCKED read, a head after 10 dropped beats with
    # zero LLRs, a tail after the last TLAST, and a window that a later LOCKED closes at cycle 120
    lines = synthetic_beats(burst, args.p, 12, 4).splitlines()
    beats = read_beats_lines([f"{k} " + line.split(" ", 1)[1] for k, line in enumerate(lines)], args.p)[10:-5]
    beats[3]["llr"][:] = 0
    beats[40]["llr"][:, 0] *= -1
    beats[-1]["llr"][:, 3] *= -1
    beats[110]["llr"][:] = 0
    kept, ahead = from_lock(beats, [(12, 14), (120, 125)], [(100, 130)])
    result = compare(kept, burst, whole_run=True)
    symbols = sum(len(beat["llr"]) for beat in kept)
    ok = (ahead == 2 and len(kept) == len(beats) - 22 and result["unjudged_symbols"] == 0
          and result["bits"] == 6 * symbols and result["errors"] == 14 * slots and result["zeros"] == 12 * slots
          and result["pol_errors"] == [7 * slots, 7 * slots] and result["head_bits"] > 0 and result["tail_bits"] > 0
          and result["error_cycles"][0] == 13 and result["error_cycles"][-1] == beats[-1]["cycle"])
    print(f"{'judge':6s} {ahead} {len(kept)} {result['bits']} {result['errors']} {result['zeros']} "
          f"{result['pol_errors']} {'ok' if ok else 'WRONG'}")
    good += ok

    print(f"TEST PASSED: {good} checks" if good == len(cases) + 8 else "TEST FAILED")
    sys.exit(0 if good == len(cases) + 8 else 1)


def run_registers(args):
    folder = sim.build_dir(f"dv/registers_p{args.p}_s{args.seed}")
    register_table(folder)
    plusargs = ["TEST=registers", f"CASE={folder}", "WATCHDOG=200000"]
    if args.verilator:
        ok, output = verilate(FILELISTS, "tb_top", folder / "verilator", args.seed, plusargs, {"P": args.p})
    else:
        ok, output = sim.simulate(FILELISTS, "tb_top", args.seed, plusargs, {"P": args.p}, randinit="gsv_top",
                                  log=folder / "sim.log")
    sim.main_exit(ok, output)


def run_selftest(args):
    folder = sim.build_dir("dv/selftest" + ("_verilator" if args.verilator else ""))
    case = channel.Case("selftest", seed=2, frames=16, frame=tx.Frame(64, 8),
                        link=channel.Link(snr=20.0))
    channel.write_lanes(channel.run(case).lanes, folder, args.p)
    plusargs = [f"CASE={folder}", "WATCHDOG=100000"]
    if args.verilator:
        ok, output = verilate([ROOT / "dv" / "tb" / "selftest.f"], "tb_bfm_selftest", folder / "verilator",
                              args.seed, plusargs, {"P": args.p})
    else:
        ok, output = sim.simulate([ROOT / "dv" / "tb" / "selftest.f"], "tb_bfm_selftest", args.seed,
                                  plusargs, {"P": args.p}, log=folder / "sim.log")
    sim.main_exit(ok, output)


def verilate(filelists, top, folder, seed, plusargs, params):
    """Build and run in Verilator with assertions and a random start state."""
    return sim.verilate(filelists, top, folder, seed, plusargs, params)


# -----------------------------------------------------------------------------
# Unit netlist in place of the unit RTL
# -----------------------------------------------------------------------------
# The netlist starts from X and every other unit from a random two-state value,
# as in the RTL runs. A two-state module takes its whole subtree along, so a
# unit inside another is started through its siblings, and the registers of the
# parent itself start from X.
TOP_UNITS = ["gsv_ctrl", "gsv_fe", "gsv_cdc", "gsv_tr", "gsv_adapt", "gsv_mimo", "gsv_foe", "gsv_cpe",
             "gsv_fs", "gsv_demap", "gsv_out", "gsv_mon"]


def _beside(unit, parent=None, siblings=()):
    outside = [name for name in TOP_UNITS if name not in (unit, parent)]
    return outside + list(siblings)


ADAPT_SIBLINGS = ["gsv_slot_window", "gsv_ram_1r1w", "gsv_adapt_error", "gsv_adapt_grad", "gsv_adapt_power",
                  "gsv_adapt_xcorr"]

CDC_SIBLINGS = ["gsv_cdc_fft", "gsv_cdc_coef"]

# unit: module, parameters that its instance passes, two-state modules, outputs
# checked at every edge (None for all, from the netlist), outputs checked only
# while another is high, checker file of its own
GATE_UNITS = {
    "ctrl": dict(module="gsv_ctrl", params=["P"], random=_beside("gsv_ctrl"), checker="tb_ctrl_known.sv"),
    "tr_loop": dict(module="gsv_tr_loop", params=["P", "ANGLE_W", "DET_W", "WIN", "DET_AGE", "CORR_LAT"],
                    random=_beside("gsv_tr_loop", "gsv_tr", ["gsv_tr_nco", "gsv_tr_farrow", "gsv_tr_ted",
                                                             "gsv_tr_elastic"])),
    # TUSER and TLAST come from FIFO rows that have no reset, and carry meaning
    # only with TVALID, so they are checked while TVALID is high.
    "out": dict(module="gsv_out", params=["P"], random=_beside("gsv_out"),
                outputs=["o_drop", "o_tvalid"], qualified={"o_tuser": "o_tvalid", "o_tlast": "o_tvalid"}),
    # Frame sync: search, lock and header tracking. The beat size and first
    # slot are taken from the beat without reset, so they count only with the
    # beat or the lock pulse they go with.
    "fs_search": dict(module="gsv_fs_search", params=["P"],
                      random=_beside("gsv_fs_search", "gsv_fs", ["gsv_fs_front", "gsv_fs_align", "gsv_fs_pilot",
                                                                 "gsv_fs_repair", "gsv_fs_apply", "gsv_ram_1r1w"]),
                      outputs=["o_sb", "o_active", "o_lock", "o_pos", "o_phase", "o_pilot_index", "o_swap",
                               "o_anchor", "o_delay", "o_quadrant", "o_reload", "o_locked", "o_found", "o_lost"],
                      qualified={"o_count": "o_active", "o_first": "o_lock"}),
    # Coefficient generator: the coefficients are data read from the banks
    "cdc_coef": dict(module="gsv_cdc_coef", params=["P"],
                     random=_beside("gsv_cdc_coef", "gsv_cdc", ["gsv_cdc_framer", "gsv_cdc_fft", "gsv_cdc_scan",
                                                               "gsv_cdc_deframer"]),
                     outputs=["o_gen_busy", "o_gen_done", "o_bank_ready"]),
    # Adaptation: blind recovery of Y, and the update sequencing
    "adapt_recover": dict(module="gsv_adapt_recover", params=["P"],
                          random=_beside("gsv_adapt_recover", "gsv_adapt", ADAPT_SIBLINGS + ["gsv_adapt_update"])),
    "adapt_update": dict(module="gsv_adapt_update", params=["P"],
                         random=_beside("gsv_adapt_update", "gsv_adapt", ADAPT_SIBLINGS + ["gsv_adapt_recover"]),
                         outputs=["o_grad_enable", "o_grad_clear", "o_grad_restart", "o_tap_load", "o_offset",
                                  "o_update", "o_mode_change", "o_sing_event"],
                         qualified={"o_taps": "o_tap_load"}),
    # Compensator: block framing, scan and the frame of the output blocks. The
    # deframer's outputs are rows of its register files, so only the test
    # itself checks it.
    "cdc_framer": dict(module="gsv_cdc_framer", params=["P"],
                       random=_beside("gsv_cdc_framer", "gsv_cdc", CDC_SIBLINGS + ["gsv_cdc_scan", "gsv_cdc_deframer"]),
                       outputs=["o_in_primed", "o_in_scan", "o_in_ready", "o_start", "o_set", "o_primed", "o_scan",
                                "o_ready"]),
    "cdc_scan": dict(module="gsv_cdc_scan", params=["P"],
                     random=_beside("gsv_cdc_scan", "gsv_cdc", CDC_SIBLINGS + ["gsv_cdc_framer", "gsv_cdc_deframer"]),
                     outputs=["o_select", "o_tag", "o_done", "o_peak", "o_peak_metric"]),
    "cdc_deframer": dict(module="gsv_cdc_deframer", params=["P"],
                         random=_beside("gsv_cdc_deframer", "gsv_cdc",
                                        CDC_SIBLINGS + ["gsv_cdc_framer", "gsv_cdc_scan"]),
                         outputs=[]),
    # Timing recovery: elastic stage between the interpolator and the slots
    "tr_elastic": dict(module="gsv_tr_elastic", params=["P", "W"],
                       random=_beside("gsv_tr_elastic", "gsv_tr", ["gsv_tr_nco", "gsv_tr_farrow", "gsv_tr_ted",
                                                                   "gsv_tr_loop"]),
                       outputs=["o_valid", "o_fill", "o_held", "o_err"],
                       qualified={"o_count": "o_valid", "o_data": "o_valid"}),
    # Frequency estimator: the estimate and its beat counter
    "foe_est": dict(module="gsv_foe_est", params=["P"],
                    random=_beside("gsv_foe_est", "gsv_foe", ["gsv_foe_nco", "gsv_carrier_delay", "gsv_carrier_rotate",
                                                             "gsv_cordic"]),
                    outputs=["o_valid"], qualified={"o_count": "o_valid", "o_re": "o_valid", "o_im": "o_valid"}),
    # Phase stage: ring tracker and its collapse state
    "cpe_tracker": dict(module="gsv_cpe_tracker", params=["P"],
                        random=_beside("gsv_cpe_tracker", "gsv_cpe", ["gsv_cpe_pol", "gsv_carrier_delay",
                                                                      "gsv_cpe_joint", "gsv_cpe_align",
                                                                      "gsv_carrier_rotate", "gsv_cpe_dd"])),
    # Front end: gain loop
    "fe_agc": dict(module="gsv_fe_agc", params=["P"],
                   random=_beside("gsv_fe_agc", "gsv_fe", ["gsv_fe_skew", "gsv_fe_dc", "gsv_fe_gsop", "gsv_fe_power"]),
                   outputs=["o_gain"]),
    # Demapper: the LLRs and flags count only with a valid beat (top bit of
    # the sideband)
    "demap": dict(module="gsv_demap", params=["P"], random=_beside("gsv_demap"), outputs=["o_sb"],
                  qualified={"o_count": "o_sb[2]", "o_llr": "o_sb[2]", "o_data": "o_sb[2]",
                             "o_sf_last": "o_sb[2]"}),
    # Monitors: snapshot reads of the register interface
    "mon_snap": dict(module="gsv_mon_snap", params=["P"],
                     random=_beside("gsv_mon_snap", "gsv_mon", ["gsv_mon_pilot", "gsv_mon_blind", "gsv_mon_recip",
                                                               "gsv_mon_taps", "gsv_mon_est"]),
                     outputs=["o_snap_ack", "o_snap_err", "o_busy", "o_done"],
                     qualified={"o_snap_rdata": "o_snap_ack"}),
}

PORT = re.compile(r"^\s*output\s+(?:wire\s+)?(\[[^\]]*\]\s*)?(\\?\S+?)\s*[;,]?\s*$", re.M)


def gate_checker(folder, unit, text, module):
    """Bind the known-value checker to the checked outputs of the netlist."""
    outputs = PORT.findall(text[text.find(f"module {module}("):text.find("endmodule")])
    names = [name for _, name in outputs]
    qualified = unit.get("qualified", {})
    wanted = names if unit.get("outputs") is None else unit["outputs"]
    ports = [*wanted, *qualified, *[valid.split("[")[0] for valid in qualified.values()]]
    missing = [name for name in ports if name not in names]
    if missing or not names:
        raise SystemExit(f"netlist of {module} lacks the outputs {missing or wanted}")
    checks = [(name, name, name) for name in wanted]
    checks += [(f"{name} while {valid}", name, f"{valid} ? {name} : '0") for name, valid in qualified.items()]
    binds = []
    for label, name, value in checks:
        binds.append(f"bind {module} tb_known #(\n    .NAME (\"{label}\"),\n    .WIDTH($bits({name}))\n)"
                     f" u_known_{name} (\n    .i_clk  (i_clk),\n    .i_rst_n(i_rst_n),\n"
                     f"    .i_value({value})\n);\n")
    path = folder / f"tb_{module}_known.sv"
    path.write_text("\n".join(binds))
    return path


def gate_filelist(folder, netlist, p, name):
    """File list with the unit netlist and the cell models; return (list, extra words, two-state modules)."""
    cells = shlex.split(os.environ.get("GSV_GATE_CELLS", ""))
    if not cells:
        raise SystemExit("GSV_GATE_CELLS is not set; run through make gate")
    if name not in GATE_UNITS:
        raise SystemExit(f"no gate-level unit {name}; known: {', '.join(GATE_UNITS)}")
    unit = GATE_UNITS[name]
    module = unit["module"]

    # The netlist has lost its parameters, so the copy declares those that the
    # instance passes. Their values are those it was synthesized at.
    text = Path(netlist).read_text()
    header = text.find(");", text.find(f"module {module}("))
    if header < 0:
        raise SystemExit(f"{netlist} holds no module {module}")
    declared = "".join(f"\n  parameter int {param} = 0;" for param in unit["params"])
    netlist = folder / f"{module}_netlist.v"
    netlist.write_text(text[:header + 2] + declared + text[header + 2:])
    rtl = ROOT / "rtl"
    lines = []
    for entry in (rtl / "gsv.f").read_text().split("\n"):
        if not entry.startswith("-F "):
            continue
        listed = rtl / entry[3:].strip()
        if module == "gsv_ctrl" and listed.name == "ctrl.f":
            # keep the package, drop the modules that the netlist replaces
            lines.append(str(listed.parent / "gsv_ctrl_pkg.sv"))
        elif (listed.parent / f"{module}.sv") in [listed.parent / f for f in listed.read_text().split()]:
            lines += [str(listed.parent / f) for f in listed.read_text().split() if f != f"{module}.sv"]
        else:
            lines.append(f"-F {listed}")
    lines.append(str(Path(netlist).resolve()))
    lines.append(f"-F {ROOT / 'dv' / 'tb' / 'tb.f'}")
    lines.append(str(ROOT / "dv" / "tb" / "tb_known.sv"))
    if unit.get("checker"):
        lines.append(str(ROOT / "dv" / "tb" / unit["checker"]))
    else:
        lines.append(str(gate_checker(folder, unit, text, module)))
    # cell models last, because their timescale would carry into the files after them
    lines += [f"-v {cell}" for cell in cells]
    path = folder / "gate.f"
    path.write_text("\n".join(lines) + "\n")
    return path, shlex.split(os.environ.get("GSV_SIM_GATE", "")), unit["random"]


def run_case(args):
    spec = json.loads(Path(args.case).read_text())
    gate = f"_gate_{args.gate_unit}" if args.gate else ""
    folder = sim.build_dir(f"dv/{spec['name']}_p{args.p}_s{args.seed}{gate}")
    case, capture = make_case(spec, args.p, folder)
    for stale in ["noise_cycle.txt", "lock_cycle.txt", "locks.txt", "windows.txt", "figures.txt", "ber.json",
                  "dispersion.txt", "sim.log", "gap_errors.txt", *folder.glob("snapshot_*.txt")]:
        (folder / stale).unlink(missing_ok=True)
    register_table(folder)
    frame = case.frame
    plusargs = [f"TEST={spec['test']}", f"CASE={folder}", f"DISP={int(round(case.link.dispersion))}",
                f"PILOT_N={frame.pilot_n}", f"FRAME_K={frame.frame_k}", f"QPSK={int(frame.qpsk)}",
                f"RATIO={int(round(frame.ring_ratio * 64))}", f"LLR_SHIFT={spec.get('llr_shift', 0)}",
                f"FRAMES={spec.get('run_frames', 40)}", f"WATCHDOG={case_cycles(spec, args.p) + 20000}",
                f"LINK_FREQ_KHZ={int(round(case.link.freq_offset / (1 + case.link.clock_ppm * 1e-6) / 1e3))}",
                f"LINK_DGD_CPS={int(round(case.link.dgd * 100))}"]
    if case.link.snr is not None:
        plusargs += [f"LINK_SNR_Q8={int(round(case.link.snr * 256))}"]
    if case.link.fade:
        plusargs += [f"FADE_FROM={case.link.fade[0] // args.p}", f"FADE_TO={case.link.fade[1] // args.p}"]
    if case.link.rotation_steps:
        firsts = sorted(symbol for symbol, _ in case.link.rotation_steps)
        plusargs += [f"ROTATION_FROM={firsts[0] // args.p}", f"ROTATION_TO={firsts[-1] // args.p}"]
    if args.dump:
        plusargs += ["DUMP", "PROBE"]
    if args.probe:
        plusargs += ["PROBE_STREAMS"]
    # cycle counts of a case are given at P = 16
    scaled = {"RUN_UNTIL", "COMMIT_AT"}
    plusargs += [f"{k}={v * 16 // args.p if k in scaled else v}" for k, v in spec.get("plusargs", {}).items()
                 if k not in GAP_PLUSARGS]
    if case.extra.get("gaps"):
        plusargs += [f"GAP_FILE={folder / 'adc_gaps.txt'}"]
    plusargs += args.plusarg
    if args.verilator:
        run = lambda: verilate(FILELISTS, "tb_top", folder / "verilator", args.seed, plusargs, {"P": args.p})
    elif args.gate:
        filelist, extra, randinit = gate_filelist(folder, args.gate, args.p, args.gate_unit)
        # the output port's netlist ran past the 30 minutes of an RTL run
        run = lambda: sim.simulate([filelist], "tb_top", args.seed, plusargs, {"P": args.p}, randinit=randinit,
                                   log=folder / "sim.log", extra=extra, timeout=7200)
    else:
        run = lambda: sim.simulate(FILELISTS, "tb_top", args.seed, plusargs, {"P": args.p}, randinit="gsv_top",
                                   log=folder / "sim.log")
    ok, output, bound = simulate_with_bound(run, folder, case, capture,
                                            spec.get("model_link") if spec.get("ber_check", True) else False,
                                            spec.get("model_commits", False), args.p)
    sys.stdout.write(output[-4000:])
    for snap in sorted(folder.glob("snapshot_*.txt")):
        describe_snapshot(snap)
    if (folder / "figures.txt").exists():
        sys.stdout.write((folder / "figures.txt").read_text())
    # The mode rule is judged on the beat log even when the simulation failed, so that its figures are seen.
    modes_ok = True
    if spec.get("mode_check"):
        noise_file = folder / "noise_cycle.txt"
        noise_cycle = int(noise_file.read_text()) if noise_file.exists() else -1
        modes_ok = noise_cycle >= 0 and report_modes(read_beats(folder / "rx_beats.txt", args.p), noise_cycle)
        print("MODE CHECK PASSED" if modes_ok else "MODE CHECK FAILED")
    if not ok:
        if bound:
            bound.stop()
        print("simulation failed")
        sys.exit(1)
    verdict = check_stream(spec, case, capture, folder, args.p, bound) and modes_ok
    if case.extra.get("gaps"):
        verdict = check_gap_count(output, case.extra["gaps"], case_cycles(spec, args.p)) and verdict
    if bound:
        bound.stop()
    print("BER CHECK PASSED" if verdict else "BER CHECK FAILED")
    sys.exit(0 if verdict else 1)


def simulate_with_bound(run, folder, case, capture, overrides, commits=False, p=16):
    """Run the simulation, and start the model bound once the testbench reports LOCKED.

    A run that never locks then costs no model time. overrides False means the
    case needs no bound. A case with commits waits for the dispersion schedule
    instead, which the testbench writes once its commits have completed.
    """
    answer = {}
    thread = threading.Thread(target=lambda: answer.update(zip(("ok", "output"), run())))
    thread.start()
    figures = folder / "figures.txt"
    bound = None
    while thread.is_alive():
        thread.join(5)
        if bound is not None or overrides is False:
            continue
        if commits:
            schedule = read_dispersion(folder / "dispersion.txt")
            if schedule:
                bound = BoundJob(case, capture, overrides, schedule, p)
        elif figures.exists() and "LOCKED" in figures.read_text():
            bound = BoundJob(case, capture, overrides, p=p)
    return answer["ok"], answer["output"], bound


def check_stream(spec, case, capture, folder, p, bound=None):
    """The logged output against the transmitted bits and the model bound."""
    noise_file = folder / "noise_cycle.txt"
    noise_cycle = int(noise_file.read_text()) if noise_file.exists() else -1
    judge = spec.get("judge_from_lock", False)
    if not judge and noise_cycle < 0 and spec.get("min_frames", 1) > 0:
        print("no noise window closed, nothing to compare")
        return False
    windows = []
    if (folder / "windows.txt").exists():
        windows = [tuple(int(v) for v in line.split()) for line in (folder / "windows.txt").read_text().split("\n")
                   if line.strip()]
    if judge:
        locks = read_locks(folder / "locks.txt")
        if not locks:
            print("no LOCKED from the testbench, nothing to compare")
            return False
        beats, ahead = from_lock(read_beats(folder / "rx_beats.txt", p), locks, windows)
        print(f"judged from LOCKED at cycle {locks[0][1]} (last read without it at {locks[0][0]}): {len(beats)} beats, "
              f"{ahead} ahead of it and those inside {len(windows)} marked windows left out, each window ending "
              f"at the read before the LOCKED that closes it")
    else:
        beats, skipped = settled(read_beats(folder / "rx_beats.txt", p), noise_cycle, windows)
        print(f"{skipped} beats ahead of the first noise window or inside {len(windows)} marked windows left out, "
              f"comparison from cycle {beats[0]['cycle'] if beats else noise_cycle}")
    # The early span is given in cycles at P = 16, as the case length is.
    early = None
    early_cycles = spec.get("early_cycles", 0) * 16 // p
    if early_cycles:
        lock_file = folder / "lock_cycle.txt"
        if not lock_file.exists():
            print("no LOCKED cycle from the testbench, nothing to compare")
            return False
        lock_cycle = int(lock_file.read_text())
        early = (lock_cycle, lock_cycle + early_cycles)
    # An ADC gap leaves invalid beats, so the output port flushes its staging
    # beat and flags disc on the next one, and no data symbol is lost (interface
    # datasheet, section 4.2, and demapper datasheet, sections 12.7 and 12.8).
    # Those runs are therefore compared as one, and the symbol count of each
    # superframe still catches a symbol lost or repeated at a gap.
    gaps = case.extra.get("gaps")
    result = compare(beats, capture.burst, early, join=bool(gaps), whole_run=judge)
    error_map = result.pop("error_map")
    places = result.pop("error_places")
    if gaps:
        report_gap_errors(beats, places, folder)
    if judge and not report_from_lock(result, locks):
        return False
    if early and result["first_cycle"] is not None:
        print(f"first whole superframe from cycle {result['first_cycle']}, {result['first_cycle'] - early[0]} "
              f"cycles after LOCKED at cycle {early[0]}, the {result['head_bits']} bits ahead of it hold "
              f"{result['head_errors'][0]} and {result['head_errors'][1]} errors of X and Y, outside the BER")
        print(f"bit errors of X and Y in the first {early_cycles} cycles after LOCKED, those bits included: "
              f"{result['early_errors'][0]} and {result['early_errors'][1]}, of {result['early_bits']} bits of both; "
              f"over the whole superframes of the run: {result['pol_errors'][0]} and {result['pol_errors'][1]}, "
              f"of {result['bits']} bits")
    verdict = True
    if spec.get("ber_check", True):
        schedule = None
        if spec.get("model_commits"):
            schedule = read_dispersion(folder / "dispersion.txt")
            if not schedule:
                print("no dispersion schedule from the testbench, no bound")
                return False
            shown = schedule if len(schedule) <= 12 else schedule[:6] + schedule[-6:]
            print(f"model dispersion from ADC beat, {len(schedule)} sets: " +
                  ", ".join(f"{v} ps/nm from {b}" for b, v in shown))
            if case.link.dispersion_drift:
                low, high = drift_residual(case.link, schedule, p, case_cycles(spec, p))
                print(f"link minus compensator from the first step on: {low:.1f} to {high:.1f} ps/nm")
        figures = bound.result() if bound else model_bound(case, capture, spec.get("model_link"), schedule, p)
        if spec.get("bound_frames") == "compared":
            # The design's stream leaves out a marked window, so the model is
            # counted on the same superframes of the same stimulus.
            for label in ("model", "bound"):
                if figures[label] is None:
                    continue
                whole = figures[label]
                figures[label], shared = same_frames(figures, label, error_map, case.frame)
                print(f"{label} BER {whole:.3e} over the whole burst, {figures[label]} over the {shared} "
                      f"superframes of {len(error_map)} that the design was compared on")
                if shared < len(error_map):
                    figures[label] = None
        ber = result["errors"] / max(result["bits"], 1)
        print(f"RTL BER {ber:.3e} ({result['errors']} of {result['bits']} bits, {result['zeros']} zero LLRs, "
              f"{result['frames']} superframes)")
        print(f"model BER {figures['model']} at {case.link.snr} dB, bound {figures['bound']} at "
              f"{case.link.snr - BOUND_MARGIN_DB} dB")
        if figures["bound"] is None:
            print("model did not lock, no bound")
            verdict = False
        elif figures["bound"] > MODEL_DECODE_LIMIT:
            print(f"model BER above {MODEL_DECODE_LIMIT:g}, the model did not decode the link, no bound")
            verdict = False
        else:
            expected = figures["bound"] * result["bits"]
            allowed = expected + 3 * math.sqrt(expected) + 1
            verdict = result["bits"] > 0 and result["errors"] <= allowed
            print(f"allowed errors {allowed:.1f}")
        kept = {k: v for k, v in figures.items() if not k.endswith("_frames")}
        (folder / "ber.json").write_text(json.dumps({**result, **kept}, indent=2) + "\n")
    if spec.get("ramp_span_check"):
        span = longest_span(error_map)
        limit = case.frame.pilot_n - 1
        print(f"longest corrupted span in the compared stream: {span} data symbols, limit {limit} "
              f"(one pilot interval)")
        verdict = verdict and span <= limit
    if spec.get("span_check") and not check_spans(case, error_map):
        verdict = False
    if result["short_frames"]:
        print(f"{result['short_frames']} superframes with a wrong symbol count")
        verdict = False
    if result["frames"] < spec.get("min_frames", 1):
        print(f"only {result['frames']} superframes compared")
        verdict = False
    return verdict


def read_locks(path):
    """(last read without LOCKED, read with it) for every LOCKED the testbench saw."""
    if not path.exists():
        return []
    return [tuple(int(v) for v in line.split()) for line in path.read_text().split("\n") if line.strip()]


def report_from_lock(result, locks):
    """Errors of every bit from LOCKED on; False when symbols could not be aligned."""
    cycles = result.pop("error_cycles")
    lock = locks[0][1]
    last = f"last at cycle {cycles[-1]}, {cycles[-1] - lock} cycles after LOCKED" if cycles else "none"
    print(f"from LOCKED on: {result['pol_errors'][0]} and {result['pol_errors'][1]} bit errors of X and Y, "
          f"{result['zeros']} zero LLRs counted among them, in {result['bits']} bits ({result['head_bits']} ahead "
          f"of the first whole superframe of each run, {result['tail_bits']} after the last, {result['frames']} "
          f"whole superframes); symbols in error {len(cycles)}, {last}")
    if len(locks) > 1:
        print("later LOCKED reads at cycles " + ", ".join(str(at) for _, at in locks[1:]))
    if result["unjudged_symbols"]:
        print(f"{result['unjudged_symbols']} symbols after LOCKED could not be aligned to the sent superframes")
        return False
    return True


def check_gap_count(output, gaps, cycles):
    """The cycles with ADC valid low that the testbench counted against the gap file.

    Every gap ahead of a beat that was sent is whole. A gap ahead of the first
    beat not sent may have begun, and the stimulus must not have ended.
    """
    found = re.search(r"ADC: (\d+) beats sent, (\d+) cycles with valid low", output)
    if not found:
        print("no ADC beat count from the testbench")
        return False
    sent, low = int(found.group(1)), int(found.group(2))
    least = sum(length for beat, length in gaps if beat < sent)
    most = least + sum(length for beat, length in gaps if beat == sent)
    ok = sent < cycles and least <= low <= most
    print(f"ADC: {sent} of {cycles} stimulus beats sent, {low} cycles with valid low, {least} to {most} from the "
          f"gap file")
    return ok


def report_gap_errors(beats, places, folder):
    """Disc beats of the compared stream, and where each symbol in error lies between them."""
    discs = sum(beat["disc"] and not beat.get("restart") for beat in beats)
    slots = max((len(beat["llr"]) for beat in beats), default=0)
    flushed = sum(len(beat["llr"]) < slots and not beat["last"] for beat in beats[:-1])
    print(f"ADC gaps: {discs} disc beats joined in the compared stream, {flushed} part-filled beats "
          f"without TLAST")
    lines = [f"{f} {symbol} {pols} {cycle} {since} {until}" for f, symbol, pols, cycle, since, until in places]
    (folder / "gap_errors.txt").write_text("superframe symbol polarizations cycle after_disc before_disc\n" +
                                           "".join(line + "\n" for line in lines))
    near = [p for p in places if (p[4] is not None and p[4] < 64) or (p[5] is not None and p[5] <= 64)]
    print(f"{len(places)} symbols in error, {len(near)} of them within 64 symbols of a disc beat; "
          f"(superframe, data symbol, polarizations, cycle, symbols after the last disc, before the next): " +
          ", ".join(str(p) for p in places[:24]))


def model_ber(case, base, snr):
    """Model BER of the case at one SNR, on its own seed; None without frame lock.

    base is a capture of the case link, whose noise draw is scaled to the SNR.
    """
    link = channel.Link(**{**case.link.__dict__, "snr": snr})
    capture = channel.with_snr(base, link, snr)
    res = rx_float.receive(capture.lanes, case.frame, rx_float.Settings(dispersion=case.link.dispersion))
    if not res.info.get("frame_lock"):
        return None
    errors, bits, _ = rx_float.count_errors(res, capture.burst)
    return errors / bits


def own_chain_ber(spec, lanes, frame, capture):
    """Errors and bits after LOCKED of the receiver's own chain in double precision, None without a lock."""
    settings = rx_float.Settings(dispersion=spec["link"]["dispersion"], matched=True, aligned=True)
    settings.adapt.p = OWN_CHAIN_P
    res = rx_float.receive(lanes, frame, settings)
    if res.info.get("eq_locked_symbols") is None or not res.info.get("frame_lock"):
        return None
    errors, bits, _ = rx_float.count_errors(res, capture.burst)
    return errors, bits


def own_chain_snr(spec, target, lo=10.0, hi=14.0, steps=6):
    """SNR at which the receiver's own chain reaches target, with the points measured.

    The chain decodes the lanes that the testbench is given, acquisition
    included. The SNR is read log-linearly inside the last bisection bracket,
    so it always lies between two measured points, or is None when the range
    does not bracket the target.
    """
    frame = tx.Frame(**spec["frame"])
    cycles = case_cycles(spec, OWN_CHAIN_P)
    samples = cycles * 2 * OWN_CHAIN_P
    frames = math.ceil(cycles * OWN_CHAIN_P / frame.length) + 2
    case = channel.Case(spec["name"], seed=spec["seed"], frames=frames, frame=frame,
                        link=channel.Link(**{**spec["link"], "snr": 12.0}))
    base = channel.run(case)
    points = []

    def measure(snr):
        capture = channel.with_snr(base, case.link, snr)
        count = own_chain_ber(spec, capture.lanes[:, :samples], frame, capture)
        if count is None:
            print(f"own chain at {snr:.3f} dB: no lock", flush=True)
            points.append((snr, None))
            return 1.0
        ber = count[0] / count[1]
        print(f"own chain BER {ber:.3e} at {snr:.3f} dB ({count[0]} of {count[1]} bits)", flush=True)
        points.append((snr, ber))
        return ber

    ber_lo, ber_hi = measure(lo), measure(hi)
    for _ in range(steps):
        mid = (lo + hi) / 2
        ber_mid = measure(mid)
        if ber_mid > target:
            lo, ber_lo = mid, ber_mid
        else:
            hi, ber_hi = mid, ber_mid
    if not ber_hi <= target < ber_lo or ber_hi <= 0 or ber_lo >= 1.0:
        return None, points
    share = (np.log10(ber_lo) - np.log10(target)) / (np.log10(ber_lo) - np.log10(ber_hi))
    return lo + share * (hi - lo), points


def snr_at(points, ber):
    """SNR at which log BER, fitted as a line through the points, reaches ber."""
    snrs = np.array([s for s, b in points])
    logs = np.log10([b for s, b in points])
    slope, offset = np.polyfit(snrs, logs, 1)
    return (np.log10(ber) - offset) / slope


def rtl_point(spec, p, seed, snr, folder, label, corner):
    """RTL BER at one SNR under automatic acquisition, with the simulation status and its figures.

    A run that does not lock or compares too few superframes ends the target.
    """
    frame = tx.Frame(**spec["frame"])
    spec = {**spec, "link": {**spec["link"], "snr": snr}}
    (folder / "case.json").write_text(json.dumps(spec, indent=2) + "\n")
    case, capture = make_case(spec, p, folder)
    for stale in ["noise_cycle.txt", "windows.txt", "figures.txt", "ber_gap.json"]:
        (folder / stale).unlink(missing_ok=True)
    register_table(folder)
    plusargs = [f"TEST={spec['test']}", f"CASE={folder}", f"PILOT_N={frame.pilot_n}", f"FRAME_K={frame.frame_k}",
                f"QPSK={int(frame.qpsk)}", f"RATIO={int(round(frame.ring_ratio * 64))}",
                f"LLR_SHIFT={spec['llr_shift']}", f"FRAMES={spec['run_frames']}",
                f"WATCHDOG={case_cycles(spec, p) + 20000}"]
    ok, output = sim.simulate(FILELISTS, "tb_top", seed, plusargs, {"P": p}, randinit="gsv_top",
                              log=folder / "sim.log")
    sys.stdout.write(output[-3000:])
    noise_file = folder / "noise_cycle.txt"
    noise_cycle = int(noise_file.read_text()) if noise_file.exists() else -1
    if noise_cycle < 0:
        print(f"{label} FAILED: the RTL did not lock at the {corner} at {snr:.2f} dB, no gap measured")
        sys.exit(1)
    beats, _ = settled(read_beats(folder / "rx_beats.txt", p), noise_cycle)
    result = compare(beats, capture.burst)
    result.pop("error_map")
    if result["frames"] < spec["min_frames"] or not result["bits"]:
        print(f"{label} FAILED: only {result['frames']} superframes compared at {snr:.2f} dB")
        sys.exit(1)
    result["ber"] = max(result["errors"], 1) / result["bits"]
    figures = (folder / "figures.txt").read_text().strip() if (folder / "figures.txt").exists() else ""
    print(f"RTL BER {result['ber']:.3e} at {snr:.2f} dB ({result['errors']} of {result['bits']} bits, "
          f"{result['frames']} superframes)")
    return ok, result, figures


def run_ber(args):
    """RTL against the model at the SNR where the model's BER is the target.

    The case file names its corner. Only the impairment corner decides the
    requirement; a sub-case reports its own gap and says so.
    """
    case_file = Path(args.case) if args.case else ROOT / "dv" / "tests" / "cases" / "top_ber.json"
    spec = json.loads(case_file.read_text())
    target, limit = spec["target_ber"], spec["gap_limit_db"]
    corner = spec.get("corner", "impairment corner")
    deciding = spec.get("requirement", True)
    label = "BER GAP" if deciding else f"BER GAP ({corner}, sub-case)"
    gate = "_gate" if args.gate else ""
    folder = sim.build_dir(f"dv/{spec['name']}_p{args.p}_s{args.seed}{gate}")
    frame = tx.Frame(**spec["frame"])
    case = channel.Case(spec["name"], seed=spec["seed"], frames=spec["model_frames"], frame=frame,
                        link=channel.Link(**{**spec["link"], "snr": 12.0}))
    base = channel.run(case)
    print(f"{corner}: {json.dumps(spec['link'])}")
    if not deciding:
        print(f"this sub-case measures the gap at the {corner} only and does not decide the requirement")

    # model SNR at the target by bisection, on a shorter burst of the same link
    points = []
    lo, hi = 10.0, 14.0
    for _ in range(6):
        mid = (lo + hi) / 2
        ber = model_ber(case, base, mid)
        print(f"model BER at {mid:.3f} dB: {ber}", flush=True)
        if ber is None or ber > target:
            lo = mid
        else:
            hi = mid
        if ber:
            points.append((mid, ber))
    near = [p for p in points if abs(np.log10(p[1] / target)) < 1.0]
    if len(near) < 2:
        print(f"{label} FAILED: model BER points do not bracket the target")
        sys.exit(1)
    snr = round(float(snr_at(near, target)), 2)
    print(f"model SNR at BER {target:g}: {snr:.2f} dB")

    # RTL at that SNR under automatic acquisition
    ok, first, figures = rtl_point(spec, args.p, args.seed, snr, folder, label, corner)
    rtl_ber = first["ber"]

    # the SNR at which the model shows the RTL's BER, from points around it
    for offset in (-0.5, -0.25, 0.25):
        ber = model_ber(case, base, snr + offset)
        if ber:
            points.append((snr + offset, ber))
    # More model points below the lowest one until the RTL's BER lies among them,
    # so that the gap is read between model points and not on an extrapolated line.
    step = min(s for s, _ in points)
    while max(b for _, b in points) < rtl_ber and step > snr - 4.0:
        step -= 0.5
        ber = model_ber(case, base, step)
        print(f"model BER at {step:.3f} dB: {ber}", flush=True)
        if ber:
            points.append((step, ber))
    estimate = float(snr_at(points, rtl_ber))
    near = [p for p in points if abs(p[0] - estimate) <= 1.0]
    gap = snr - float(snr_at(near, rtl_ber))
    model_range = (min(b for _, b in near), max(b for _, b in near))
    inside = model_range[0] <= rtl_ber <= model_range[1]
    if not inside:
        print(f"RTL BER outside the model points ({model_range[0]:.2e} to {model_range[1]:.2e}), "
              f"so the gap is extrapolated")
    print(f"{label} {gap:.2f} dB at the RTL's BER, read on the model curve")

    # A second RTL point, one limit beyond the SNR that the model gap predicts, so
    # that the RTL's own SNR at the target is read between two RTL points.
    second_snr = round(snr + gap + limit if rtl_ber > target else snr + min(gap, 0.0) - limit, 2)
    second_folder = sim.build_dir(f"dv/{spec['name']}_p{args.p}_s{args.seed}{gate}_second")
    second_ok, second, second_figures = rtl_point(spec, args.p, args.seed, second_snr, second_folder, label, corner)
    rtl_points = [(snr, rtl_ber), (second_snr, second["ber"])]
    rtl_snr = float(snr_at(rtl_points, target))
    bracketed = min(rtl_ber, second["ber"]) <= target <= max(rtl_ber, second["ber"])
    target_gap = rtl_snr - snr
    if not bracketed:
        print(f"RTL points {rtl_ber:.2e} and {second['ber']:.2e} do not bracket {target:g}, "
              f"so the gap at the target is extrapolated")
    print(f"RTL SNR at BER {target:g}: {rtl_snr:.2f} dB, between RTL points at {snr:.2f} and {second_snr:.2f} dB")
    print(f"{label} {target_gap:.2f} dB at BER {target:g}, from two RTL points")
    print(f"{label} {max(gap, target_gap):.2f} dB at the {corner} (limit {limit} dB)")

    # second reference, the receiver's own chain
    own = own_chain_reference(spec, args, gate, target, label, corner, [(snr, rtl_ber), (second_snr, second["ber"])])

    (folder / "ber_gap.json").write_text(json.dumps({"corner": corner, "decides_requirement": deciding,
                                                     "snr_db": snr, "rtl_ber": rtl_ber, "gap_db": gap,
                                                     "extrapolated": not inside, "model_points": points,
                                                     "second_snr_db": second_snr, "second_rtl_ber": second["ber"],
                                                     "rtl_snr_at_target_db": rtl_snr,
                                                     "gap_at_target_db": target_gap,
                                                     "target_extrapolated": not bracketed,
                                                     "acquisition": [figures, second_figures],
                                                     "own_chain": own,
                                                     "second": second, **first}, indent=2) + "\n")
    ok = (ok and second_ok and gap <= limit and target_gap <= limit and not first["short_frames"]
          and not second["short_frames"])
    if own["gap_db"] is None:
        print(f"{label} FAILED: no gap to the receiver's own chain")
        ok = False
    print(f"{label} {'PASSED' if ok else 'FAILED'}")
    sys.exit(0 if ok else 1)


def own_chain_reference(spec, args, gate, target, label, corner, runs):
    """Gap at the target between the RTL and the receiver's own chain in double precision.

    runs holds (SNR, BER) of the RTL points already made. When no two of them
    lie on either side of the target, one more RTL point is run past them. The
    figure is reported and does not set the exit status, but a reference or an
    RTL reading that cannot be made leaves it None, and the target fails.
    """
    own_snr, own_points = own_chain_snr(spec, target)
    figure = {"p": OWN_CHAIN_P, "model_points": own_points, "model_snr_db": own_snr, "gap_db": None}
    if own_snr is None:
        print(f"own chain points do not bracket BER {target:g} between 10 and 14 dB, no reference")
        return figure
    print(f"own chain SNR at BER {target:g}: {own_snr:.2f} dB (P = {OWN_CHAIN_P})")

    rtl = list(runs)
    if not any(b > target for _, b in rtl) or not any(b <= target for _, b in rtl):
        # one more RTL point, 0.25 dB beyond the RTL's SNR at the target on the line of the two
        estimate = float(snr_at(rtl, target))
        high = all(b > target for _, b in rtl)
        extra_snr = round(max(estimate, max(s for s, _ in rtl)) + 0.25 if high
                          else min(estimate, min(s for s, _ in rtl)) - 0.25, 2)
        extra_folder = sim.build_dir(f"dv/{spec['name']}_p{args.p}_s{args.seed}{gate}_third")
        extra_ok, extra, extra_figures = rtl_point(spec, args.p, args.seed, extra_snr, extra_folder, label, corner)
        figure.update({"third_snr_db": extra_snr, "third_rtl_ber": extra["ber"], "third_ok": extra_ok,
                       "third_acquisition": extra_figures, "third": extra})
        if not extra_ok or extra["short_frames"]:
            print(f"RTL point at {extra_snr:.2f} dB failed its checks, no gap to the own chain")
            return figure
        rtl.append((extra_snr, extra["ber"]))

    above = [(s, b) for s, b in rtl if b > target]
    below = [(s, b) for s, b in rtl if b <= target]
    if not above or not below:
        print(f"RTL points do not bracket {target:g}, no gap to the own chain")
        return figure
    pair = [max(above), min(below)]
    rtl_snr = float(snr_at(pair, target))
    gap = rtl_snr - own_snr
    figure.update({"rtl_points": pair, "rtl_snr_at_target_db": rtl_snr, "gap_db": gap})
    print(f"RTL SNR at BER {target:g}: {rtl_snr:.2f} dB, between RTL points at {pair[0][0]:.2f} and "
          f"{pair[1][0]:.2f} dB")
    print(f"{label} TO OWN CHAIN {gap:.2f} dB at BER {target:g} at the {corner}, reported only")
    return figure


# -----------------------------------------------------------------------------
# Slip run: uncorrected slips over millions of decoded symbols, in parts
# -----------------------------------------------------------------------------
SLIP_WINDOW = 32
SLIP_LENGTHS = (63, 64, 66, 100, 126)
SLIP_TRIALS = 100


def quadrant_map(beats, burst, raw=False):
    """Quarter turns of each decoded data symbol against the sent one, per superframe.

    The decisions are the signs of the LLRs, aligned to the sent superframes
    as in compare. Values are 0 to 3 per polarization and symbol, or with raw
    the turn in quarters before rounding.
    """
    frame = burst.frame
    per = frame.data_per_frame
    nbits = tx.bits_per_symbol(frame.qpsk)
    points, _ = tx.constellation(frame.qpsk, frame.ring_ratio)
    labels = burst.data_labels().reshape(2, -1, per)
    tx_bits = tx.labels_to_bits(labels.ravel(), frame.qpsk).reshape(2, labels.shape[1], per, nbits)
    weights = 1 << np.arange(nbits)
    quadrants = {}
    for run in segments(beats):
        if len(run["starts"]) < 2:
            continue
        llr = run["llr"]
        whole = [(i, a, b) for i, (a, b) in enumerate(zip(run["starts"][:-1], run["starts"][1:])) if b - a == per]
        if not whole:
            continue
        first_index, a, b = whole[0]
        first = np.stack([llr[a:b, 0:nbits], llr[a:b, 3:3 + nbits]])
        scores = [np.count_nonzero((first < 0) != tx_bits[:, f]) for f in range(tx_bits.shape[1])]
        start = int(np.argmin(scores)) - first_index
        for i, a, b in whole:
            f = start + i
            if f >= labels.shape[1]:
                break
            got = np.stack([(llr[a:b, 0:nbits] < 0) @ weights, (llr[a:b, 3:3 + nbits] < 0) @ weights])
            turn = np.angle(points[got] / points[labels[:, f]]) / (np.pi / 2)
            quadrants[f] = turn if raw else np.round(turn).astype(int) % 4
    return quadrants


def slip_regions(quadrants, frame):
    """Corrupted spans of a slip in the compared superframes, in data symbols.

    A slip is found where more than half of a window of 32 data symbols of one
    polarization is turned by the same quarter, which noise alone does not do
    at BER 1e-2, and its ends are those of the run of such symbols (gaps of
    up to three symbols) that covers it. Runs of the same turn closer than
    half a window join into one span, because four or more wrong decisions
    in a row inside a slip would otherwise cut it into pieces that each fit
    within the limit. Each span is (first symbol, length, polarization,
    quarter turn).
    """
    spans = []
    groups = []
    for f in sorted(quadrants):
        if groups and f == groups[-1][-1] + 1:
            groups[-1].append(f)
        else:
            groups.append([f])
    for group in groups:
        turns = np.concatenate([quadrants[f] for f in group], axis=1)
        if turns.shape[1] < SLIP_WINDOW:
            continue
        for pol in range(2):
            for quarter in (1, 2, 3):
                flags = turns[pol] == quarter
                density = np.convolve(flags.astype(float), np.ones(SLIP_WINDOW) / SLIP_WINDOW, mode="same")
                dense = density > 0.5
                runs = []
                for a, b in error_runs(flags):
                    if not np.any(dense[a:b + 1]):
                        continue
                    if runs and a - runs[-1][1] <= SLIP_WINDOW // 2:
                        runs[-1] = (runs[-1][0], b)
                    else:
                        runs.append((a, b))
                for a, b in runs:
                    spans.append((group[0] * frame.data_per_frame + a, b - a + 1, pol, quarter))
    return sorted(spans)


def slip_sensitivity(turns, frame, seed, trials=SLIP_TRIALS):
    """Slips added to a part's own decisions, and how many of each length the finder puts over the limit.

    A slip of a quarter turn is added to the unrounded turns of one
    polarization, so that every wrong decision inside it stays wrong as it
    would in the receiver, over four superframes in a row.
    """
    rng = np.random.default_rng(seed)
    per = frame.data_per_frame
    limit = frame.pilot_n - 1
    firsts = [f for f in sorted(turns) if all(f + k in turns for k in range(4))]
    over = {}
    for length in SLIP_LENGTHS:
        count = 0
        for _ in range(trials if firsts else 0):
            first = firsts[rng.integers(len(firsts))]
            pol, quarter = int(rng.integers(2)), int(rng.integers(1, 4))
            start = int(rng.integers(per // 2, 2 * per))
            block = np.concatenate([turns[first + k] for k in range(4)], axis=1)
            block[pol, start:start + length] += quarter
            block = np.round(block).astype(int) % 4
            found = slip_regions({first + k: block[:, k * per:(k + 1) * per] for k in range(4)}, frame)
            where = first * per + start
            count += any(span[2:] == (pol, quarter) and span[0] < where + length and span[0] + span[1] > where
                         and span[1] > limit for span in found)
        over[length] = (count, trials if firsts else 0)
    return over


def slip_run_part(spec, p, seed, snr, collect=False, probe=False, inject=False):
    """One part: acquisition from reset, then run_frames superframes compared.

    With collect the simulation of an earlier run is read again, with the
    verdict that run wrote beside its log.
    """
    spec = json.loads(json.dumps(spec))
    spec["name"] = f"slip_run_{seed}"
    spec["seed"] = seed
    spec["link"]["snr"] = snr
    folder = sim.build_dir(f"dv/slip_run_p{p}_s{seed}")
    frame = tx.Frame(**spec["frame"])
    if collect:
        frames = math.ceil(case_cycles(spec, p) * p / frame.length) + 2
        burst = tx.transmit(frame, frames, seed)
        log = folder / "sim.log"
        verdict = folder / "sim_verdict.txt"
        output = log.read_text() if log.exists() else "no simulation log"
        ok = verdict.exists() and verdict.read_text().strip() == "passed"
    else:
        case, capture = make_case(spec, p, folder)
        burst = capture.burst
        for stale in ["noise_cycle.txt", "windows.txt", "figures.txt", "rx_beats.txt", "sim_verdict.txt"]:
            (folder / stale).unlink(missing_ok=True)
        register_table(folder)
        plusargs = [f"TEST={spec['test']}", f"CASE={folder}", f"DISP={int(round(case.link.dispersion))}",
                    f"PILOT_N={frame.pilot_n}", f"FRAME_K={frame.frame_k}", f"QPSK={int(frame.qpsk)}",
                    f"RATIO={int(round(frame.ring_ratio * 64))}", f"LLR_SHIFT={spec.get('llr_shift', 0)}",
                    f"FRAMES={spec['run_frames']}", f"WATCHDOG={case_cycles(spec, p) + 20000}"]
        plusargs += ["PROBE_STREAMS"] if probe else []
        ok, output = sim.simulate(FILELISTS, "tb_top", seed, plusargs, {"P": p}, randinit="gsv_top",
                                  log=folder / "sim.log")
        (folder / "sim_verdict.txt").write_text("passed\n" if ok else "failed\n")
    lines = output.splitlines()
    errors = [line for line in lines if "error" in line.lower()][:4]
    part = {"seed": seed, "sim_ok": ok, "locked": False, "symbols": 0, "spans": [], "errors": 0, "bits": 0,
            "short_frames": 0, "tail": "\n".join(errors + lines[-4:])}
    figures = folder / "figures.txt"
    part["locked"] = figures.exists() and "LOCKED" in figures.read_text()
    for line in lines:
        if line.startswith("monitors:"):
            part["monitors"] = line
    noise_file = folder / "noise_cycle.txt"
    if not part["locked"] or not noise_file.exists() or not (folder / "rx_beats.txt").exists():
        return part
    beats, _ = settled(read_beats(folder / "rx_beats.txt", p), int(noise_file.read_text()))
    result = compare(beats, burst)
    nbits = tx.bits_per_symbol(frame.qpsk)
    part.update(errors=result["errors"], bits=result["bits"], short_frames=result["short_frames"],
                symbols=result["bits"] // (2 * nbits), spans=slip_regions(quadrant_map(beats, burst), frame))
    if inject:
        part["injected"] = slip_sensitivity(quadrant_map(beats, burst, raw=True), frame, seed)
    return part


def run_slip_run(args):
    """Decoded symbols at the impairment corner, split into parts that each acquire.

    The count is of symbol periods decoded on both polarizations. A part that
    does not lock, fails its simulation, loses a symbol or decodes above the
    BER at which the model is taken not to decode fails the run. A
    corrupted span longer than one pilot interval counts as an uncorrected slip.
    """
    from concurrent.futures import ThreadPoolExecutor

    if args.snr is None:
        sys.exit("slip-run needs --snr")
    case_file = Path(args.case) if args.case else ROOT / "dv" / "tests" / "cases" / "top_ber.json"
    spec = json.loads(case_file.read_text())
    spec["test"] = "slip_run"
    spec["ber_check"] = False
    spec["link"]["snr"] = args.snr
    frame = tx.Frame(**spec["frame"])
    per_part = math.ceil(args.symbols / args.parts)
    spec["run_frames"] = math.ceil(per_part / frame.data_per_frame) + 1
    # acquisition budget of 262,144 symbols, then the superframes and the output latency
    spec["cycles"] = 262144 // 16 + math.ceil((spec["run_frames"] + 6) * frame.length / 16) + 2000
    limit = frame.pilot_n - 1
    print(f"slip run: {args.symbols} symbols in {args.parts} parts of {spec['run_frames']} superframes, "
          f"{spec['cycles']} cycles each, at {args.snr} dB on {json.dumps(spec['link'])}", flush=True)
    seeds = [args.seed + k for k in range(args.parts)]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        parts = list(pool.map(lambda seed: slip_run_part(spec, args.p, seed, args.snr, args.collect, args.probe,
                                                         args.inject), seeds))

    symbols = uncorrected = longest = repaired = 0
    ok = True
    for part in parts:
        spans = [span[1] for span in part["spans"]]
        print(f"part seed {part['seed']}: {'LOCKED' if part['locked'] else 'not locked'}, "
              f"simulation {'passed' if part['sim_ok'] else 'failed'}, {part['symbols']} symbols, "
              f"BER {part['errors'] / max(part['bits'], 1):.2e}, spans {spans}; {part.get('monitors', '')}")
        decoded = part["errors"] <= MODEL_DECODE_LIMIT * part["bits"]
        if not part["locked"] or not part["sim_ok"] or part["short_frames"] or not part["symbols"] or not decoded:
            print(f"  part failed{'' if decoded else f', BER above {MODEL_DECODE_LIMIT:g}'}:\n{part['tail']}")
            ok = False
        symbols += part["symbols"]
        uncorrected += sum(length > limit for length in spans)
        repaired += sum(length <= limit for length in spans)
        longest = max([longest] + spans)
    if args.inject:
        for length in SLIP_LENGTHS:
            found = sum(part["injected"][length][0] for part in parts if "injected" in part)
            tried = sum(part["injected"][length][1] for part in parts if "injected" in part)
            print(f"added slips of {length} data symbols: {found} of {tried} reported over the limit")
    print(f"slip run: {symbols} symbols decoded of {args.symbols}, {uncorrected} uncorrected slips, "
          f"{repaired} shorter corrupted spans, longest span {longest} data symbols (limit {limit})")
    ok = ok and symbols >= args.symbols and uncorrected == 0
    print(f"SLIP RUN {'PASSED' if ok else 'FAILED'}")
    sys.exit(0 if ok else 1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("what", choices=["registers", "selftest", "selfcheck", "case", "ber", "slip-run"])
    parser.add_argument("case", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-p", type=int, default=16)
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--gate", metavar="NETLIST", help="unit netlist in place of the unit RTL (case only)")
    parser.add_argument("--gate-unit", default=os.environ.get("GSV_GATE_UNIT", "ctrl"),
                        help="unit of the netlist, as in GATE_UNITS")
    parser.add_argument("--dump", action="store_true", help="snapshots when frame lock fails")
    parser.add_argument("--probe", action="store_true", help="unit output streams for stage_error.py")
    parser.add_argument("--plusarg", action="append", default=[], help="extra NAME=VALUE for the testbench")
    parser.add_argument("--snr", type=float, help="link SNR in dB (slip-run)")
    parser.add_argument("--symbols", type=int, default=4_000_000, help="symbols to decode (slip-run)")
    parser.add_argument("--parts", type=int, default=40, help="runs that each acquire (slip-run)")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="parts at once (slip-run)")
    parser.add_argument("--collect", action="store_true", help="read the parts of an earlier run again (slip-run)")
    parser.add_argument("--inject", action="store_true",
                        help="add slips to each part's decisions and count those found (slip-run)")
    args = parser.parse_args()
    {"registers": run_registers, "selftest": run_selftest, "selfcheck": run_selfcheck,
     "case": run_case, "ber": run_ber, "slip-run": run_slip_run}[args.what](args)


if __name__ == "__main__":
    main()
