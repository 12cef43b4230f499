#!/usr/bin/env python3
# =============================================================================
# run_tr.py : timing-recovery unit tests, NumPy stimulus and checks
# =============================================================================
"""usage: run_tr.py TEST [--p P] [--seed N] [options]

TEST is chain, ted, elastic or formal.
"""

import argparse
import json
import subprocess
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tb"))

import sim  # noqa: E402
import stage_error  # noqa: E402
from gsvmodel import cdfilter, channel, rx_float, timing, tx  # noqa: E402

FILELISTS = [ROOT / "rtl/common/common.f", ROOT / "rtl/tr/tr.f", HERE / "tb_tr.f"]
SMP_W = 10
SCALE = 128.0
NNEW = 2048

# Error bounds, interpolated samples against the ideal samples
RMS_ERR_DB = -24.0
TAG_TOL = 0.05

# Noisy runs: mean timing offset after lock, and the timing stage of the
# acquisition budget in symbols
OFFSET_TOL = 0.1
TIMING_BUDGET = 20 * 1024


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def quantize(values):
    q = np.round(values * SCALE)
    return np.clip(q, -(1 << (SMP_W - 1)), (1 << (SMP_W - 1)) - 1).astype(int)


def pack_beats(path, xs, ys, valid, blk, bset):
    """One hex word per beat: valid, blk_start, set, then Y and X samples."""
    lines = []
    for b in range(xs.shape[0]):
        word = (int(valid[b]) << 2) | (int(blk[b]) << 1) | int(bset[b])
        for comp in (ys[b][::-1], xs[b][::-1]):
            for value in comp:
                re = int(np.real(value)) & 0x3FF
                im = int(np.imag(value)) & 0x3FF
                word = (word << 20) | (re << 10) | im
        lines.append(f"{word:x}")
    path.write_text("\n".join(lines) + "\n")


def disperse(samples, dispersion):
    """Residual dispersion in ps/nm on a T/2-spaced run, applied circularly."""
    phase = channel.dispersion_phase(dispersion, samples.size)
    return np.fft.ifft(np.fft.fft(samples) * np.exp(1j * phase))


class Stream:
    """ADC-side samples with a clock offset, DGD and a polarization rotation."""

    def __init__(self, p, beats, ppm, dgd, psp, out, seed, delay=0.0, phi=0.3, snr=None, qpsk=False,
                 drop_at=-1, carrier=None, dispersion=0.0):
        rng = np.random.default_rng(seed)
        self.p = p
        self.dispersion = dispersion
        self.period = 0.5 / (1.0 + ppm * 1e-6)
        self.delay = delay
        count = int(beats * p * 1.01) + 200
        sx = timing.symbols(rng, count, qpsk)
        sy = timing.symbols(rng, count, qpsk)
        self.channel = timing.Channel(sx, sy, dgd, psp, out, phi)
        n = np.arange(beats * 2 * p)
        self.t0 = 60.0
        times = self.t0 + delay + n * self.period
        if snr is None:
            rx, ry = self.channel.sample(times)
        else:
            rx, ry = self.channel.sample_noisy(times, snr, rng)
        if drop_at >= 0:
            # Signal removed from beat drop_at on, the noise left as it was
            cut = drop_at * 2 * p
            clean_x, clean_y = self.channel.sample(times[cut:])
            rx[cut:] -= clean_x
            ry[cut:] -= clean_y
        if dispersion:
            rx, ry = disperse(rx, dispersion), disperse(ry, dispersion)
        if carrier is not None:
            offset, linewidth = carrier
            link = channel.Link(freq_offset=offset, linewidth=linewidth)
            turned, _ = channel.carrier(np.vstack([rx, ry]), link, rng)
            rx, ry = turned[0], turned[1]
        qx = quantize(rx.real) + 1j * quantize(rx.imag)
        qy = quantize(ry.real) + 1j * quantize(ry.imag)
        self.x = qx.reshape(beats, 2 * p)
        self.y = qy.reshape(beats, 2 * p)
        self.block_beats = NNEW // (2 * p)
        self.blk = (np.arange(beats) % self.block_beats) == 0
        self.set = (np.arange(beats) // self.block_beats) % 2
        self.valid = np.ones(beats, dtype=int)

    def sample_time(self, index):
        """Signal time of ADC sample index, in symbols, without the stream delay."""
        return self.t0 + self.delay + index * self.period


class LinkStream:
    """Samples of a top-level case through the model channel, compensated in the model.

    The model removes the dispersion and applies the matched filter of the
    compensator. The level matches the compensator output of the top level
    (about 1.4 times the unit scale), and a residual dispersion can be left as
    the scan would.
    """

    LEVEL = 1.4

    def __init__(self, p, beats, case_file, residual=0.0, loss=None, seed=1):
        spec = json.loads(Path(case_file).read_text())
        self.frame = tx.Frame(**spec["frame"])
        frames = int(np.ceil(beats * p * 1.02 / self.frame.length)) + 2
        self.case = channel.Case(spec["name"], seed=spec["seed"], frames=frames, frame=self.frame,
                                 link=channel.Link(**spec["link"]))
        capture = channel.run(self.case)
        self.burst = capture.burst
        sig = rx_float.lanes_to_complex(capture.lanes)
        sig = cdfilter.matched_filter(rx_float.compensate_dispersion(sig, self.case.link.dispersion - residual))
        self.signal = sig[:, :beats * 2 * p]
        scaled = self.signal * self.LEVEL
        if loss is not None:
            # Signal lost over beats [first, last), noise of the same power in its place
            first, last = (b * 2 * p for b in loss)
            rng = np.random.default_rng(seed)
            shape = (2, last - first)
            power = np.mean(np.abs(scaled) ** 2)
            scaled = scaled.copy()
            scaled[:, first:last] = np.sqrt(power / 2) * (rng.normal(size=shape) + 1j * rng.normal(size=shape))
        qx = quantize(scaled[0].real) + 1j * quantize(scaled[0].imag)
        qy = quantize(scaled[1].real) + 1j * quantize(scaled[1].imag)
        self.p = p
        self.x = qx.reshape(beats, 2 * p)
        self.y = qy.reshape(beats, 2 * p)
        self.block_beats = NNEW // (2 * p)
        self.blk = (np.arange(beats) % self.block_beats) == 0
        self.set = (np.arange(beats) // self.block_beats) % 2
        self.valid = np.ones(beats, dtype=int)


# -----------------------------------------------------------------------------
# Output dump and checks
# -----------------------------------------------------------------------------
def aligned_reference(stream, out_x):
    """Ideal samples on the T/2 grid, aligned to the output by correlation."""
    span = out_x.size
    t_last = stream.sample_time(stream.x.size)
    grid = np.arange(0, int(2 * t_last) + 200)
    ideal_x, ideal_y = stream.channel.sample(grid / 2.0)
    if stream.dispersion:
        ideal_x, ideal_y = disperse(ideal_x, stream.dispersion), disperse(ideal_y, stream.dispersion)
    ideal_x *= SCALE
    ideal_y *= SCALE
    probe = min(span, 2000)
    best = None
    for lag in range(0, grid.size - span + 1):
        score = abs(np.vdot(ideal_x[lag:lag + probe], out_x[:probe]))
        if best is None or score > best[1]:
            best = (lag, score)
    lag = best[0]
    return grid, lag, ideal_x[lag:lag + span], ideal_y[lag:lag + span]


def timing_offset(ref, out):
    """Mean timing offset of out against ref in T/2, least squares on the derivative."""
    deriv = (np.roll(ref, -1) - np.roll(ref, 1)) / 2
    return np.real(np.vdot(deriv[1:-1], (out - ref)[1:-1])) / np.real(np.vdot(deriv[1:-1], deriv[1:-1]))


def check_chain(stream, beats, args):
    failures = []
    counts = np.array([b["count"] for b in beats])
    p = stream.p
    hist = {c: int(np.sum(counts == c)) for c in (p - 1, p, p + 1)}
    pairs = int(np.sum((counts[1:] + counts[:-1] == 2 * p) & (counts[1:] != p)))
    print(f"output beats {len(beats)}, counts {hist}, P-1/P+1 back to back {pairs}")

    # Locked stretch after the last reset
    start = 0
    for i, b in enumerate(beats):
        if b.get("restart"):
            start = i
    locked = [i for i in range(start, len(beats)) if beats[i]["locked"]]
    if not locked:
        return ["never locked"]
    first_lock = locked[0]
    keep = beats[first_lock:]
    out_x = np.concatenate([b["x"] for b in keep])
    out_y = np.concatenate([b["y"] for b in keep])
    print(f"locked from output beat {first_lock}, {out_x.size} samples checked")

    grid, lag, ref_x, ref_y = aligned_reference(stream, out_x)
    span = out_x.size
    err = np.concatenate([out_x - ref_x, out_y - ref_y])
    ref = np.concatenate([ref_x, ref_y])
    rms_db = 10 * np.log10(np.mean(np.abs(err) ** 2) / np.mean(np.abs(ref) ** 2))
    worst = np.max(np.abs(err)) / np.sqrt(np.mean(np.abs(ref) ** 2))
    on_time = "even" if (grid[lag] % 2 == 0) else "odd"
    # With noise the bound is the input noise power plus the interpolation bound
    bound_db = RMS_ERR_DB
    if args.snr is not None:
        bound_db = 10 * np.log10(10 ** (-args.snr / 10) + 10 ** (RMS_ERR_DB / 10))
    print(f"RMS error {rms_db:.1f} dB (bound {bound_db:.1f} dB), worst {20 * np.log10(worst):.1f} dB,"
          f" slot sample 0 at {on_time} T/2 points")
    if rms_db > bound_db:
        failures.append(f"RMS error {rms_db:.1f} dB above {bound_db:.1f} dB")
    if args.centre and on_time != "even":
        failures.append("slot sample 0 at the transitions, not at the symbol centres")

    resid = timing_offset(ref_x, out_x)
    print(f"mean timing offset {resid:+.4f} T/2")
    if args.snr is not None and abs(resid) > OFFSET_TOL:
        failures.append(f"mean timing offset {resid:+.4f} T/2 beyond {OFFSET_TOL}")

    # Block tags after the elastic stage
    t_out0 = grid[lag] / 2.0
    block_times = [stream.sample_time(b * 2 * p) + 0.0 for b in range(stream.x.shape[0]) if stream.blk[b]]
    block_sets = [stream.set[b] for b in range(stream.x.shape[0]) if stream.blk[b]]
    sample_index = 0
    prev_time = None
    tag_checks = 0
    starts_seen = 0
    for b in keep:
        slot0 = t_out0 + sample_index / 2.0
        sample_index += 2 * b["count"]
        crossed = [i for i, tb in enumerate(block_times)
                   if prev_time is not None and prev_time < tb - TAG_TOL / 2 and slot0 >= tb + TAG_TOL / 2]
        ambiguous = any(abs(slot0 - tb) < TAG_TOL / 2 or (prev_time is not None and abs(prev_time - tb) < TAG_TOL / 2)
                        for tb in block_times)
        if prev_time is not None and not ambiguous:
            tag_checks += 1
            if crossed and not b["blk"]:
                failures.append(f"missing blk_start at beat cycle {b['cycle']}")
            if not crossed and b["blk"]:
                failures.append(f"spurious blk_start at beat cycle {b['cycle']}")
            current = [i for i, tb in enumerate(block_times) if tb <= slot0]
            if current and b["set"] != block_sets[current[-1]]:
                failures.append(f"set {b['set']} at beat cycle {b['cycle']}")
        starts_seen += b["blk"]
        prev_time = slot0
    print(f"tag checks {tag_checks}, blk_start beats {starts_seen}")
    if tag_checks == 0:
        failures.append("no tag checked")
    if args.need_pairs and pairs == 0:
        failures.append("no P-1/P+1 beats back to back")
    return failures[:20]


# Cycles from an input beat to the detector, then the blocks LOCKED may take to clear
DROP_DELAY = 60
DROP_BLOCKS = 4


def check_stress(beats, args):
    """Counts and pairing only, for a loop driven hard enough to dither across the wrap."""
    counts = np.array([b["count"] for b in beats])
    p = args.p
    hist = {c: int(np.sum(counts == c)) for c in (p - 1, p, p + 1)}
    pairs = int(np.sum((counts[1:] + counts[:-1] == 2 * p) & (counts[1:] != p)))
    print(f"output beats {len(beats)}, counts {hist}, P-1/P+1 back to back {pairs}")
    failures = []
    if sum(hist.values()) != counts.size:
        failures.append("count out of range")
    if pairs == 0:
        failures.append("no P-1/P+1 beats back to back")
    return failures


# Output cycles after the preload in which the jump alone has moved the phase,
# before the trim step reaches the output
JUMP_WINDOW = (25, 70)
LANDING_TOL = 0.025
TED_GAIN = 0.5


def check_landing(stream, beats, output, args):
    """Phase after the jump against the reference detector.

    The loop stays open after the preload, so the output keeps the phase that
    the jump gave it until the trim step arrives. With no clock offset the
    samples are late by twice the stream delay in T/2, and the jump must
    remove the angle that the reference detector gives over the measured
    blocks, which the loop sees at mu = 0.
    """
    if args.ppm != 0.0:
        return ["the landing check needs a stream without clock offset"]
    preload = [int(line.split()[1].rstrip(":")) for line in output.splitlines()
               if line.startswith("cycle ") and "frequency preload" in line]
    if len(preload) != 1:
        return [f"{len(preload)} frequency preloads reported"]
    begin, end = preload[0] + JUMP_WINDOW[0], preload[0] + JUMP_WINDOW[1]
    part = [b for b in beats if begin <= b["cycle"] < end]
    if len(part) < 8:
        return ["too few output beats after the jump"]
    out_x = np.concatenate([b["x"] for b in part])
    _, _, ref_x, _ = aligned_reference(stream, out_x)
    landed = timing_offset(ref_x, out_x)

    block_beats = NNEW // (2 * stream.p)
    first = args.freq_at
    last = first + (args.blocks + 1) * block_beats
    rx = stream.x[first:last].reshape(-1) / SCALE
    ry = stream.y[first:last].reshape(-1) / SCALE
    angle = timing.timing_error(timing.tone_matrix(rx, ry, (first * 2 * stream.p) % 2, TED_GAIN))
    expected = (2 * stream.delay - angle + 0.5) % 1.0 - 0.5
    error = landed - expected
    print(f"jump landed at {landed:+.4f} T/2, reference {expected:+.4f} T/2, difference {error:+.4f} T/2")
    if abs(error) > LANDING_TOL:
        return [f"jump landed {error:+.4f} T/2 away from the reference, beyond {LANDING_TOL}"]
    return []


# Link runs: wander of the tone-determinant phase over blocks of WANDER_BLOCK
# samples after lock, and the SNR of the model receiver on the unit output, each
# against the model timing recovery on the same input
WANDER_BLOCK = 2048
WANDER_RATIO = 1.25
LOCK_SETTLE_BEATS = 64


def det_wander(samples):
    """RMS deviation of the determinant phase from a straight line, T/2 samples."""
    det = rx_float.tone_determinant(samples, WANDER_BLOCK)
    phase = np.unwrap(np.angle(det))
    blocks = np.arange(phase.size)
    slope, offset = np.polyfit(blocks, phase, 1)
    return float(np.std(phase - (slope * blocks + offset)) / (2 * np.pi))


def model_receiver_snr(samples, stream):
    """Genie SNR per polarization after the model equalizer, with its aligned span."""
    out = rx_float.receive_timed(samples, stream.frame, rx_float.Settings()).stages["mimo"]
    return stage_error.stage_pairs(out, stream.burst, stream.frame, 2 * stream.frame.length)


def count_pairs(beats, p):
    """Histogram of beat counts and the number of P - 1 and P + 1 beats back to back."""
    counts = np.array([b["count"] for b in beats])
    hist = {c: int(np.sum(counts == c)) for c in (p - 1, p, p + 1)}
    pairs = int(np.sum((counts[1:] + counts[:-1] == 2 * p) & (counts[1:] != p)))
    print(f"output beats {len(beats)}, counts {hist}, P-1/P+1 back to back {pairs}")
    return pairs


def check_link(stream, beats, args, output):
    pairs = count_pairs(beats, stream.p)
    if args.need_pairs and pairs == 0:
        return ["no P-1/P+1 beats back to back"]
    if args.pairs_only:
        return []
    # Judged from the lock that follows the last reset or preload
    preloads = [int(line.split()[1].rstrip(":")) for line in output.splitlines()
                if line.startswith("cycle ") and "frequency preload" in line]
    start = max([i for i, b in enumerate(beats) if b.get("restart")], default=0)
    if preloads:
        start = max(start, min((i for i, b in enumerate(beats) if b["cycle"] > preloads[-1]), default=len(beats)))
    locked = [i for i in range(start, len(beats)) if beats[i]["locked"]]
    if not locked:
        return ["never locked"]
    keep = beats[locked[0] + LOCK_SETTLE_BEATS:]
    unit = np.vstack([np.concatenate([b["x"] for b in keep]), np.concatenate([b["y"] for b in keep])])
    timed, _, _ = rx_float.recover_timing(stream.signal, rx_float.Settings())
    model = timed[:, -unit.shape[1]:]
    failures = []

    unit_wander, model_wander = det_wander(unit), det_wander(model)
    print(f"timing wander over {WANDER_BLOCK}-sample blocks: unit {unit_wander:.4f} T/2, "
          f"model {model_wander:.4f} T/2, bound {WANDER_RATIO} times the model")
    if unit_wander > WANDER_RATIO * model_wander:
        failures.append(f"wander {unit_wander:.4f} T/2 over {WANDER_RATIO} x {model_wander:.4f}")

    unit_pairs = model_receiver_snr(unit, stream)
    model_pairs = model_receiver_snr(model, stream)
    for pol, (lo, hi) in enumerate(stage_error.common_span(unit_pairs, model_pairs)):
        if hi - lo < 4 * stream.frame.length:
            failures.append(f"polarization {pol}: {hi - lo} symbols in common with the model")
            continue
        got, sent = stage_error.cut(unit_pairs[pol], lo, hi)
        ref, ref_sent = stage_error.cut(model_pairs[pol], lo, hi)
        snr = stage_error.symbol_figures(got, sent, stream.frame)["genie_snr_db"]
        ref_snr = stage_error.symbol_figures(ref, ref_sent, stream.frame)["genie_snr_db"]
        print(f"polarization {pol}: model receiver {snr:.2f} dB on the unit output, {ref_snr:.2f} dB on the"
              f" model timing, {hi - lo} symbols")
        if ref_snr - snr > stage_error.BOUND_DB:
            failures.append(f"polarization {pol}: {ref_snr - snr:.2f} dB below the model timing")
    return failures


def check_lock_time(output, args):
    """Symbols from FREQ_EST to LOCKED against the timing stage of the budget."""
    if not args.budget:
        return []
    times = [int(line.split()[-2]) for line in output.splitlines() if line.startswith("timing lock ")]
    if not times:
        return ["no lock time reported"]
    print(f"symbols to timing lock {times}, budget {TIMING_BUDGET}")
    return [f"timing lock after {t} symbols, over {TIMING_BUDGET}" for t in times if t > TIMING_BUDGET]


def check_drop(beats, args):
    """LOCKED before the signal is removed, clear within DROP_BLOCKS blocks after, and never again."""
    block_beats = NNEW // (2 * args.p)
    settle = args.drop_at + DROP_DELAY + DROP_BLOCKS * block_beats
    before = [b["locked"] for b in beats if b["cycle"] < args.drop_at]
    after = [b["locked"] for b in beats if b["cycle"] >= settle]
    print(f"locked in {sum(before)} of {len(before)} beats before the drop, "
          f"{sum(after)} of {len(after)} beats from cycle {settle}")
    failures = []
    if not any(before):
        failures.append("never locked before the signal was removed")
    if not after:
        failures.append("no beat after the settling time")
    if any(after):
        failures.append(f"LOCKED still set {DROP_BLOCKS} blocks after the signal was removed")
    return failures


# Bursts of FREQ_EST, each preload after the last pulse of a burst held against
# the model's own block measurement over the same stream
DELTA_FRAC = 1 << 24
DET_WINDOW = 256


def model_preload_spread(stream, blocks):
    """Worst error in ppm of the model's block measurement over every window of the stream.

    The model takes the detector of each beat over the last DET_WINDOW samples
    (one beat at P = 128), sums it over blocks of NNEW samples and reads the
    rotation from the sum of block-to-block products, as the measurement does.
    """
    p = stream.p
    beat_n = 2 * p
    span = max(DET_WINDOW, beat_n)
    rx = stream.x.reshape(-1) / SCALE
    ry = stream.y.reshape(-1) / SCALE
    first = span // beat_n
    dets = np.zeros(stream.x.shape[0], dtype=complex)
    for b in range(first, stream.x.shape[0] - 1):
        lo = (b + 1) * beat_n - span
        hi = (b + 1) * beat_n + 1
        dets[b] = timing.det2(timing.tone_matrix(rx[lo - 1:hi], ry[lo - 1:hi], (lo - 1) % 2, TED_GAIN))
    block_beats = NNEW // beat_n
    truth = (1.0 / (2 * stream.period) - 1.0) * 1e6
    worst = 0.0
    for start in range(first, stream.x.shape[0] - 1 - (blocks + 1) * block_beats):
        sums = dets[start:start + (blocks + 1) * block_beats].reshape(blocks + 1, block_beats).sum(axis=1)
        # The determinant turns back as the samples run ahead of the symbols
        turns = np.angle(np.sum(sums[1:] * np.conj(sums[:-1]))) / (2 * np.pi)
        worst = max(worst, abs(-turns / NNEW * 1e6 - truth))
    return worst


def check_bursts(stream, output, args):
    """After the last pulse of each burst: a preload a whole measurement later, within the model spread, and a lock.

    The testbench prints a preload two cycles after its load, and a pulse
    aborts a load of its own cycle, so a preload printed one cycle after the
    pulse belongs to the one before.
    """
    lines = output.splitlines()
    last = [int(line.split()[-1]) for line in lines if line.startswith("burst ")]
    preloads = [(int(line.split()[1].rstrip(":")), int(line.split()[-1])) for line in lines
                if line.startswith("cycle ") and "frequency preload" in line]
    failures = []
    if len(last) != args.bursts:
        return [f"{len(last)} of {args.bursts} bursts reported"]
    block_beats = NNEW // (2 * args.p)
    measure = (max(args.blocks, 1) + 1) * block_beats
    bound = model_preload_spread(stream, max(args.blocks, 1))
    truth = args.ppm
    print(f"model measurement over every window: worst {bound:.2f} ppm off {truth:+.1f} ppm")
    for index, cycle in enumerate(last):
        after = [(c, d) for c, d in preloads if c >= cycle + 2]
        if not after:
            failures.append(f"burst {index}: no preload after the last pulse")
            continue
        done, delta = after[0]
        ppm = delta / DELTA_FRAC * 1e6
        print(f"burst {index}: preload {done - cycle} cycles after the last pulse, {ppm:+.2f} ppm")
        if done - cycle < measure:
            failures.append(f"burst {index}: preload {done - cycle} cycles after the last pulse, before a"
                            f" measurement of {measure} beats")
        if abs(ppm - truth) > bound:
            failures.append(f"burst {index}: preload {ppm:+.2f} ppm, beyond {bound:.2f} ppm of {truth:+.1f}")
    # The lock of the last pulse is reported after the line of its burst
    starts = [i for i, line in enumerate(lines) if line.startswith("burst ")] + [len(lines)]
    for index in range(args.bursts):
        if not any(line.startswith("timing lock ") for line in lines[starts[index]:starts[index + 1]]):
            failures.append(f"burst {index}: no lock after the last pulse")
    return failures


def check_never_locked(beats):
    """A loop that cannot pull in must never report LOCKED."""
    locked = sum(b["locked"] for b in beats)
    print(f"locked in {locked} of {len(beats)} output beats")
    return [f"LOCKED set in {locked} beats of a loop that never locks"] if locked else []


def write_with_gaps(path, stream, rate, seed):
    """Stimulus with idle cycles between beats, one in 1 / rate on average, some in runs.

    Returns the number of cycles. Beat counts in the options stay counts of
    valid beats, and cycle options (FREQ_EST, reset) count cycles.
    """
    rng = np.random.default_rng(seed + 7919)
    beats = stream.x.shape[0]
    idle = rng.geometric(1.0 - rate, beats) - 1
    burst = rng.random(beats) < rate / 8
    idle[burst] += rng.integers(4, 12, int(np.sum(burst)))
    idle[0] = 0
    order = np.repeat(np.arange(beats), idle + 1)
    last = np.cumsum(idle + 1) - 1
    valid = np.zeros(order.size, dtype=int)
    valid[last] = 1
    xs = np.zeros((order.size, stream.x.shape[1]), dtype=complex)
    ys = np.zeros_like(xs)
    xs[last] = stream.x
    ys[last] = stream.y
    blk = np.zeros(order.size, dtype=int)
    blk[last] = stream.blk
    pack_beats(path, xs, ys, valid, blk, stream.set[order])
    print(f"{beats} beats in {order.size} cycles, {order.size - beats} idle")
    return int(order.size)


def run_chain(args):
    path = sim.build_dir(f"tr/chain_{args.name}")
    beats = args.beats
    if args.link:
        loss = (args.hold_at, args.hold_at + args.hold_len) if args.hold_at >= 0 else None
        stream = LinkStream(args.p, beats, ROOT / args.link, args.dispersion, loss, args.seed)
    else:
        stream = Stream(args.p, beats, args.ppm, args.dgd, args.psp, args.out, args.seed, args.delay,
                        snr=args.snr, qpsk=args.qpsk, drop_at=args.drop_at,
                        carrier=(args.freq_offset, args.linewidth) if args.freq_offset or args.linewidth else None,
                        dispersion=args.dispersion)
    cycles = beats
    if args.gaps:
        cycles = write_with_gaps(path / "stim.hex", stream, args.gaps, args.seed)
    else:
        pack_beats(path / "stim.hex", stream.x, stream.y, stream.valid, stream.blk, stream.set)
    plus = [*args.plus, f"stim={path / 'stim.hex'}", f"dump={path / 'dump.txt'}", f"beats={cycles}",
            f"freq_at={args.freq_at}", f"blocks={args.blocks}", f"kp={args.kp}", f"ki={args.ki}"]
    if args.rst_at >= 0:
        plus += [f"rst_at={args.rst_at}", "rst_len=9"]
    if args.bursts:
        plus += [f"bursts={args.bursts}", f"burst_pulses={args.pulses}", f"gap={args.gap}",
                 f"gap_step={args.gap_step}", f"settle={args.settle}"]
    if args.hold_at >= 0:
        plus += [f"hold_at={args.hold_at}", f"hold_len={args.hold_len}"]
    if args.stress or args.drop_at >= 0 or args.never_lock or args.landing:
        plus += ["nolock"]
    if args.landing:
        plus += ["open"]
    if args.loop_only:
        plus += ["loop_only"]
    ok, output = sim.simulate(FILELISTS, "tb_tr", args.seed, plus, {"P": args.p},
                              log=path / "sim.log", randinit="gsv_tr" if args.randinit else None)
    print(output[-1500:])
    if not ok:
        return False
    dump = read_dump_with_resets(path / "dump.txt")
    if args.link:
        failures = check_link(stream, dump, args, output)
    elif args.landing:
        failures = check_landing(stream, dump, output, args)
    elif args.bursts:
        failures = check_bursts(stream, output, args)
    elif args.stress:
        failures = check_stress(dump, args)
    elif args.drop_at >= 0:
        failures = check_drop(dump, args)
    elif args.never_lock:
        failures = check_never_locked(dump)
    else:
        failures = check_chain(stream, dump, args)
    failures += check_lock_time(output, args)
    for text in failures:
        print("CHECK FAILED:", text)
    return not failures


def read_dump_with_resets(path):
    beats = []
    restart = False
    for line in path.read_text().splitlines():
        if line.endswith("reset"):
            restart = True
            continue
        if line.endswith("idle"):
            continue
        beat = read_dump_line(line)
        beat["restart"] = restart
        restart = False
        beats.append(beat)
    return beats


def read_dump_line(line):
    fields = line.split()
    cycle, blk, bset, count, locked = (int(v) for v in fields[:5])
    values = np.array([int(v) for v in fields[5:]], dtype=float).reshape(count, 2, 4)
    x = values[:, :, 0] + 1j * values[:, :, 1]
    y = values[:, :, 2] + 1j * values[:, :, 3]
    return dict(cycle=cycle, blk=blk, set=bset, count=count, locked=locked,
                x=x.reshape(-1), y=y.reshape(-1))


# -----------------------------------------------------------------------------
# Detector S-curve
# -----------------------------------------------------------------------------
TED_CASES = [(0.0, 0.0, 0.0), (0.0, 30.0, 10.0), (11.7, 45.0, 0.0), (35.2, 45.0, 0.0),
             (11.7, 45.0, 20.0), (35.2, 45.0, 60.0), (20.0, 22.0, 70.0), (40.0, 45.0, 45.0)]
TED_TAUS = [-0.3, -0.15, -0.05, 0.0, 0.05, 0.15, 0.3]
TED_PHASE = 0.3

# The in-phase cross term Im I_xy is the largest of the eight sums only when the two
# principal states carry opposite tones (DGD of T/2 or 3T/2), the output rotation mixes
# them at 45 degrees with a quarter-turn phase, and the offset is near T/4.
TED_CROSS_CASES = [(11.7, 0.0, 45.0), (35.2, 0.0, 45.0)]
TED_CROSS_TAUS = [-0.45, -0.4, 0.4, 0.45]
TED_CROSS_PHASE = -np.pi / 2
TED_BEATS = 72
TED_SKIP = 8
TED_MODEL_TOL = 0.03
TED_SLOPE = (0.6, 1.4)


def run_ted(args):
    p = args.p
    states, taus, phase = TED_CASES, TED_TAUS, TED_PHASE
    if args.cases == "cross":
        states, taus, phase = TED_CROSS_CASES, TED_CROSS_TAUS, TED_CROSS_PHASE
    suffix = "_cross" if args.cases == "cross" else ""
    path = sim.build_dir(f"tr/ted{suffix}_p{p}")
    rng = np.random.default_rng(args.seed)
    n_beat = 2 * p + 1
    lines = []
    bounds = []
    summary = []
    for dgd, psp, out in states:
        count = TED_BEATS * n_beat // 2 + 200
        chan = timing.Channel(timing.symbols(rng, count), timing.symbols(rng, count), dgd, psp, out, phase)
        for tau in taus:
            # Random 2P - 1, 2P, 2P + 1 sample beats, running parity kept
            counts = rng.choice([2 * p - 1, 2 * p, 2 * p + 1], TED_BEATS, p=[0.25, 0.5, 0.25])
            total = int(np.sum(counts))
            n = np.arange(total + 2)
            rx, ry = chan.sample(40.0 + (n + tau) / 2.0)
            qx = quantize(rx.real) + 1j * quantize(rx.imag)
            qy = quantize(ry.real) + 1j * quantize(ry.imag)
            pos = 0
            model = []
            window = 256 if p < 128 else 2 * p
            for b, c in enumerate(counts):
                parity = pos % 2
                word = (parity << 10) | int(c)
                vals = []
                for comp in (qy, qx):
                    for i in range(n_beat - 1, -1, -1):
                        v = comp[pos + i] if i < c else 0
                        vals.append((int(np.real(v)) & 0x3FF) << 10 | (int(np.imag(v)) & 0x3FF))
                for v in vals:
                    word = (word << 20) | v
                lines.append(f"{word:x}")
                # Model: float detector over the same sliding span
                lo = max(0, pos + c - window)
                m = timing.tone_matrix(qx[lo - 1 if lo else 0:pos + c], qy[lo - 1 if lo else 0:pos + c],
                                       (lo - 1) % 2 if lo else 0, 0.5)
                model.append(timing.timing_error(m))
                pos += int(c)
            ref = float(np.mean(model[TED_SKIP:]))
            bounds.append((tau, ref))
            summary.append((dgd, psp, out, tau, ref))
    (path / "ted.hex").write_text("\n".join(lines) + "\n")
    with open(path / "expect.txt", "w") as f:
        for tau, ref in bounds:
            lo_s, hi_s = TED_SLOPE
            if tau == 0.0:
                lo, hi = -TED_MODEL_TOL, TED_MODEL_TOL
            elif tau > 0:
                lo, hi = max(lo_s * tau, ref - TED_MODEL_TOL), min(hi_s * tau, ref + TED_MODEL_TOL)
            else:
                lo, hi = max(hi_s * tau, ref - TED_MODEL_TOL), min(lo_s * tau, ref + TED_MODEL_TOL)
            f.write(f"{int(round(lo * 4096))} {int(round(hi * 4096))}\n")
    for dgd, psp, out, tau, ref in summary:
        if tau == taus[-1]:
            print(f"model DGD {dgd:5.1f} ps, PSP {psp:4.1f} deg: mean angle at tau {tau:+.2f} is {ref:+.3f}")
    plus = [f"stim={path / 'ted.hex'}", f"expect={path / 'expect.txt'}",
            f"cases={len(bounds)}", f"beats={TED_BEATS}", f"skip={TED_SKIP}",
            f"result={path / 'result.txt'}"]
    ok, output = sim.simulate(FILELISTS, "tb_tr_ted", args.seed, plus, {"P": p},
                              log=path / "sim.log")
    print(output[-3000:])
    return ok


# -----------------------------------------------------------------------------
# Elastic stage and its proof
# -----------------------------------------------------------------------------
def run_elastic(args):
    path = sim.build_dir(f"tr/elastic_p{args.p}")
    ok, output = sim.simulate(FILELISTS, "tb_tr_elastic", args.seed, [], {"P": args.p},
                              log=path / "sim.log",
                              randinit="gsv_tr_elastic" if args.randinit else None)
    print(output[-2000:])
    return ok


def run_formal(args):
    path = sim.build_dir("tr/formal")
    cmd = ["sby", "-f", "--prefix", str(path / "elastic"), "elastic.sby"]
    proc = subprocess.run(cmd, cwd=ROOT / "dv/formal/elastic", capture_output=True, text=True,
                          timeout=600)
    text = proc.stdout + proc.stderr
    (path / "sby.log").write_text(text)
    done = [line for line in text.splitlines() if " DONE " in line]
    print("\n".join(line for line in text.splitlines() if "summary" in line or " DONE " in line))
    passed = proc.returncode == 0 and done and all("DONE (PASS" in line for line in done)
    if passed:
        print("TEST PASSED: elastic proof")
    return bool(passed)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=["chain", "ted", "elastic", "formal"])
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--name", default="run")
    parser.add_argument("--cases", choices=["scurve", "cross"], default="scurve")
    parser.add_argument("--beats", type=int, default=3000)
    parser.add_argument("--ppm", type=float, default=0.0)
    parser.add_argument("--dgd", type=float, default=0.0)
    parser.add_argument("--psp", type=float, default=0.0)
    parser.add_argument("--out", type=float, default=0.0)
    parser.add_argument("--delay", type=float, default=0.0)
    parser.add_argument("--freq-at", type=int, default=100)
    parser.add_argument("--blocks", type=int, default=4)
    parser.add_argument("--kp", type=int, default=6)
    parser.add_argument("--ki", type=int, default=12)
    parser.add_argument("--rst-at", type=int, default=-1)
    parser.add_argument("--hold-at", type=int, default=-1, help="link runs: signal lost and loops held from this beat")
    parser.add_argument("--hold-len", type=int, default=0, help="beats of the loss")
    parser.add_argument("--need-pairs", action="store_true")
    parser.add_argument("--stress", action="store_true")
    parser.add_argument("--randinit", action="store_true")
    parser.add_argument("--plus", action="append", default=[])
    parser.add_argument("--snr", type=float, default=None)
    parser.add_argument("--qpsk", action="store_true")
    parser.add_argument("--drop-at", type=int, default=-1)
    parser.add_argument("--centre", action="store_true")
    parser.add_argument("--budget", action="store_true")
    parser.add_argument("--loop-only", action="store_true")
    parser.add_argument("--never-lock", action="store_true")
    parser.add_argument("--landing", action="store_true", help="open loop after the jump, jump against the model")
    parser.add_argument("--freq-offset", type=float, default=0.0)
    parser.add_argument("--linewidth", type=float, default=0.0)
    parser.add_argument("--dispersion", type=float, default=0.0, help="residual dispersion, ps/nm")
    parser.add_argument("--link", help="top-level case whose link the model channel gives")
    parser.add_argument("--pairs-only", action="store_true", help="link runs: count back-to-back beats only")
    parser.add_argument("--gaps", type=float, default=0.0, help="share of idle input cycles")
    parser.add_argument("--bursts", type=int, default=0, help="bursts of FREQ_EST, each after a lock")
    parser.add_argument("--pulses", type=int, default=2, help="pulses in each burst")
    parser.add_argument("--gap", type=int, default=51, help="cycles between the pulses of the first burst")
    parser.add_argument("--gap-step", type=int, default=0, help="gap added for each further burst")
    parser.add_argument("--settle", type=int, default=20, help="beats from a lock to the next burst")
    args = parser.parse_args()
    runner = {"chain": run_chain, "ted": run_ted, "elastic": run_elastic, "formal": run_formal}
    ok = runner[args.test](args)
    print("PASS" if ok else "FAIL")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
