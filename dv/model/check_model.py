#!/usr/bin/env python3
# =============================================================================
# check_model.py : self-checks of the channel and reference model
# =============================================================================

import argparse
import json
import sys
import tempfile
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from gsvmodel import (carrier, cdfilter, channel, demap, equalizer, fe, genie, mimo, mon, outport,  # noqa: E402
                      rx_float, taps, tx)

ROOT = Path(__file__).resolve().parents[2]
FIGURES = ROOT / "build" / "dv" / "model_figures{}.json"


class Checker:
    def __init__(self):
        self.checks = 0
        self.errors = 0

    def expect(self, ok, what):
        self.checks += 1
        if not ok:
            self.errors += 1
            print(f"ERROR: {what}")
        return ok

    def finish(self):
        if self.errors or not self.checks:
            print(f"TEST FAILED: {self.errors} errors in {self.checks} checks")
            return 1
        print(f"TEST PASSED: {self.checks} checks")
        return 0


def evm_db(got, ref):
    return 10 * np.log10(np.mean(np.abs(got - ref) ** 2) / np.mean(np.abs(ref) ** 2))


# -----------------------------------------------------------------------------
# Channel generator
# -----------------------------------------------------------------------------
def check_channel(chk):
    hx, hy = tx.header_indices()
    chk.expect(list(hx[:8]) == [0, 0, 0, 2, 0, 0, 3, 0], f"X header starts {hx[:8]}")
    chk.expect(list(hy[:8]) == [0, 1, 3, 1, 2, 0, 2, 2], f"Y header starts {hy[:8]}")
    bits = tx.lfsr_bits(9, 5, 0x1FF, 1022)
    chk.expect(np.array_equal(bits[:511], bits[511:]) and bits[:511].sum() == 256, "pilot register is not maximal")
    px, py = tx.pilot_indices(64)
    chk.expect(not np.array_equal(px, py), "X and Y pilots equal")

    # constellations
    for ratio in (1.5, 2.0, 3.0):
        points, outer = tx.constellation(False, ratio)
        chk.expect(abs(np.mean(np.abs(points) ** 2) - 1) < 1e-12, f"8QAM power at ratio {ratio}")
        inner = np.min(np.abs(points))
        chk.expect(abs(outer / inner - ratio) < 1e-12, f"ring ratio {ratio}")
        m = np.round(np.angle(points) / (np.pi / 4)).astype(int) % 8
        for label in range(8):
            nxt = int(np.nonzero(m == (m[label] + 1) % 8)[0][0])
            chk.expect(bin(label ^ nxt).count("1") == 1, f"Gray labels {label} {nxt}")
    points, outer = tx.constellation(False, 2.0)
    chk.expect(abs(points[3] - outer * 1j) < 1e-12, "label 3 is not at pi/2")
    qp, _ = tx.constellation(True, 2.0)
    chk.expect(np.allclose(qp, [1, 1j, -1j, -1]), f"QPSK labels {qp}")

    # back to back through the matched filter
    frame = tx.Frame(64, 8, False, 2.0)
    burst = tx.transmit(frame, 3, 7)
    mf = rx_float.matched_filter(burst.samples)
    chk.expect(evm_db(mf[:, ::2], burst.symbols) < -40, "back-to-back EVM")
    chk.expect(np.all(burst.kinds[64:frame.length:64] == tx.KIND_PILOT), "pilot positions")
    chk.expect(np.count_nonzero(burst.kinds == tx.KIND_DATA) == 3 * frame.data_per_frame, "data count")

    # dispersion round trip and sign
    rng = np.random.default_rng(5)
    for disp in (60000.0, -60000.0):
        link = channel.Link(dispersion=disp, dgd=0.0, psp_angle=0.0)
        out = channel.fibre(burst.samples, link, rng)
        back = rx_float.compensate_dispersion(out, disp)
        mix = np.linalg.lstsq(burst.samples.T, back.T, rcond=None)[0]
        chk.expect(evm_db(back, (burst.samples.T @ mix).T) < -40, f"dispersion {disp} round trip")
        n = burst.samples.shape[1]
        spread = np.abs(np.fft.ifft(np.exp(1j * channel.dispersion_phase(disp, n)) * tx.rrc_response(n)))
        width = np.count_nonzero(spread > spread.max() * 1e-2)
        chk.expect(1500 < width < 2600, f"dispersion spread {width} samples at {disp} ps/nm")

    # DGD from the eigen-phases of the Jones matrix
    link = channel.Link(dgd=40.0, psp_angle=45.0)
    n = 4096
    probe = np.zeros((2, n), complex)
    probe[0, 0] = 1
    hx_resp = np.fft.fft(channel.fibre(probe, link, np.random.default_rng(9)), axis=-1)
    probe = np.zeros((2, n), complex)
    probe[1, 0] = 1
    hy_resp = np.fft.fft(channel.fibre(probe, link, np.random.default_rng(9)), axis=-1)
    k1, k2 = 10, 110
    jones = [np.array([[hx_resp[0, k], hy_resp[0, k]], [hx_resp[1, k], hy_resp[1, k]]]) for k in (k1, k2)]
    eig = np.linalg.eigvals(jones[1] @ np.linalg.inv(jones[0]))
    df = (k2 - k1) * tx.SAMPLE_RATE / n
    dgd = abs(np.angle(eig[0] / eig[1])) / (2 * np.pi * df) * 1e12
    chk.expect(abs(dgd - 40.0) < 0.1, f"DGD measured {dgd:.2f} ps")
    chk.expect(np.allclose(jones[0] @ jones[0].conj().T, np.eye(2)), "Jones matrix not unitary")

    # dispersion that changes with time: each block as the whole burst at its own value
    burst = tx.transmit(frame, 40, 7)
    points = [[3000, 0.0], [15000, 2000.0]]
    moved = channel.drifting_dispersion(burst.samples, points)
    values = channel.drift_values(-(-burst.samples.shape[1] // channel.DRIFT_BLOCK), points)
    n = burst.samples.shape[1]
    for block in (0, 3, 8, 14, len(values) - 1):
        whole = np.fft.ifft(np.fft.fft(burst.samples, axis=-1)
                            * np.exp(1j * channel.dispersion_phase(values[block], n))[None], axis=-1)
        span = slice(block * channel.DRIFT_BLOCK, min((block + 1) * channel.DRIFT_BLOCK, n))
        chk.expect(evm_db(moved[:, span], whole[:, span]) < -60, f"drifting dispersion block {block}")
    chk.expect(values[0] == 0.0 and values[-1] == 2000.0 and np.all(np.diff(values) >= 0), "drift values")

    # rotation rate steps keep the angle continuous
    link = channel.Link(rotation_rate=0.5, rotation_steps=[[1000, 3.0], [5000, 0.5]])
    angle = channel.rotation_angle(20000, link)
    t = np.arange(20000) / tx.SAMPLE_RATE * 1e6
    edges = (2000 / tx.SAMPLE_RATE * 1e6, 10000 / tx.SAMPLE_RATE * 1e6)
    want = 0.5 * t + 2.5 * (np.clip(t, *edges) - edges[0])
    chk.expect(np.max(np.abs(angle - want)) < 1e-6, "rotation angle across rate steps")

    # noise level, carrier and clock
    snr = 12.0
    quiet = np.zeros((2, 400000), complex)
    noise = channel.add_noise(quiet, snr, np.random.default_rng(3))
    measured = -10 * np.log10(np.mean(np.abs(noise) ** 2))
    chk.expect(abs(measured - snr) < 0.05, f"noise level {measured:.3f} dB")
    link = channel.Link(linewidth=300e3, freq_offset=3e9)
    _, phase = channel.carrier(quiet, link, np.random.default_rng(4))
    steps = np.diff(phase) - 2 * np.pi * 3e9 / tx.SAMPLE_RATE
    ratio = np.var(steps) / (2 * np.pi * 300e3 / tx.SAMPLE_RATE)
    chk.expect(abs(ratio - 1) < 0.02, f"phase-noise variance ratio {ratio:.3f}")
    chk.expect(abs(np.mean(steps)) < 1e-4, "frequency offset slope")

    tone = np.exp(2j * np.pi * 0.11 * np.arange(20000))[None, :]
    got = channel.resample(tone, 200.0)
    want = np.exp(2j * np.pi * 0.11 * np.arange(got.shape[1]) * (1 + 200e-6))
    chk.expect(evm_db(got[0, 100:-100], want[100:-100]) < -60, "resampler accuracy")

    # tabled kernel against the windowed sinc summed tap by tap
    rng = np.random.default_rng(21)
    signal = rng.normal(size=(2, 3000)) + 1j * rng.normal(size=(2, 3000))
    positions = np.sort(rng.uniform(-40.0, 3000.0, 2000))
    positions[:3] = [0.0, 17.0, 2999.5]
    for taps in (64, 32):
        half = taps // 2
        base = np.floor(positions).astype(np.int64)
        frac = positions - base
        direct = np.zeros((2, positions.size), complex)
        for k in range(-half + 1, half + 1):
            window = np.i0(8.0 * np.sqrt(1 - np.clip((k - frac) / half, -1, 1) ** 2)) / np.i0(8.0)
            direct += np.sinc(k - frac) * window * signal[:, (base + k) % signal.shape[1]]
        error = np.max(np.abs(channel.interpolate(signal, positions, taps) - direct))
        chk.expect(error < 1e-12, f"{taps}-tap interpolation {error:.1e} from the direct sum")

    # receiver lanes: IQ imbalance, skew, offsets and transients
    rng = np.random.default_rng(13)
    quiet = (rng.normal(size=(2, 200000)) + 1j * rng.normal(size=(2, 200000))) / np.sqrt(2)
    link = channel.Link(adc_rms=20.0, adc_bits=10, iq_gain=(0.8, 1.25), iq_phase=(10.0, -20.0),
                        lane_dc=(3.0, -5.0, 0.0, 7.0), transients=[[1000, 500, 4.0]])
    lanes = channel.quantize(quiet, link).astype(float)
    steady = np.delete(lanes, np.s_[1000:1500], axis=1)
    chk.expect(np.allclose(steady.mean(axis=1), link.lane_dc, atol=0.2), f"lane offsets {steady.mean(axis=1)}")
    centred = steady - steady.mean(axis=1)[:, None]
    for pol in range(2):
        i_lane, q_lane = centred[2 * pol], centred[2 * pol + 1]
        gain = np.sqrt(np.mean(q_lane ** 2) / np.mean(i_lane ** 2))
        angle = np.degrees(np.arcsin(np.mean(i_lane * q_lane) / np.sqrt(np.mean(i_lane ** 2) * np.mean(q_lane ** 2))))
        chk.expect(abs(gain - link.iq_gain[pol]) < 0.01, f"IQ gain {gain:.3f} of polarization {pol}")
        chk.expect(abs(angle - link.iq_phase[pol]) < 0.5, f"IQ phase {angle:.2f} degrees of polarization {pol}")
    burst = np.sqrt(np.mean(lanes[0, 1000:1500] ** 2)) / np.sqrt(np.mean(steady[0] ** 2))
    chk.expect(abs(burst - 4.0) < 0.4, f"transient gain {burst:.2f}")
    tone = np.exp(2j * np.pi * 0.01 * np.arange(20000))[None, :].repeat(2, axis=0)
    skewed = channel.receiver_lanes(tone, channel.Link(lane_skew=(0.0, 0.0, 1.25, -0.5)))
    for lane, delay in ((2, 1.25), (3, -0.5)):
        want = np.cos(2 * np.pi * 0.01 * (np.arange(20000) - delay)) if lane == 2 else \
            np.sin(2 * np.pi * 0.01 * (np.arange(20000) - delay))
        chk.expect(np.max(np.abs(skewed[lane, 100:-100] - want[100:-100])) < 1e-9, f"lane {lane} skew")

    # without mixing the receiver sees the launch axes, and the DGD alone couples
    link = channel.Link(dgd=0.0, psp_angle=30.0, mixing=False)
    probe = np.random.default_rng(2).normal(size=(2, 4096)) + 0j
    chk.expect(np.allclose(channel.fibre(probe, link, np.random.default_rng(8)), probe), "unmixed channel at zero DGD")
    link = channel.Link(dgd=11.7, psp_angle=45.0, mixing=False)
    pulse = np.zeros((2, 4096), complex)
    pulse[0, 0] = 1
    resp = np.fft.fft(channel.fibre(pulse, link, np.random.default_rng(8)), axis=-1)
    f = np.fft.fftfreq(4096) * tx.SAMPLE_RATE
    chk.expect(np.allclose(np.abs(resp[0]), np.abs(np.cos(np.pi * f * 11.7e-12)), atol=1e-9),
               "unmixed DGD at 45 degrees is not a half-and-half split")

    # symbol-rate channel at the frame-sync input
    symbols = np.exp(1j * np.pi / 2 * np.random.default_rng(4).integers(0, 4, (2, 40000)))
    quarters = np.zeros((2, 40000), dtype=np.int64)
    quarters[0], quarters[1, 20000:] = 1, 3
    out = channel.symbol_channel(symbols, 1, quarters, 0.0, 15.0, (3, 0), np.random.default_rng(6))
    err = out[0, 3:] - 1j * symbols[1, :-3]
    level = -10 * np.log10(np.mean(np.abs(err) ** 2))
    chk.expect(abs(level - 15.0) < 0.1, f"symbol channel noise {level:.2f} dB")
    chk.expect(np.mean(np.abs(out[1, 20000:] - (-1j) * symbols[0, 20000:])) < 0.3, "symbol channel slip")

    # ADC codes and lane files
    case = channel.Case("sanity", seed=11, frames=3, frame=frame,
                        link=channel.Link(dispersion=60000, dgd=40, linewidth=300e3, freq_offset=3e9,
                                          snr=15, clock_ppm=200))
    cap = channel.run(case)
    chk.expect(cap.lanes.min() >= -128 and cap.lanes.max() <= 127, "ADC range")
    rms = np.sqrt(np.mean(cap.lanes.astype(float) ** 2, axis=1))
    chk.expect(np.all(np.abs(rms / case.link.adc_rms - 1) < 0.05), f"ADC RMS {rms}")
    clipped = np.mean(np.abs(cap.lanes) >= 127)
    chk.expect(clipped < 1e-4, f"ADC clipping rate {clipped}")
    with tempfile.TemporaryDirectory() as tmp:
        cycles = channel.write_lanes(cap.lanes, tmp, 16)
        lines = (Path(tmp) / "adc_yq.hex").read_text().split()
        chk.expect(len(lines) == cycles and all(len(line) == 64 for line in lines), "lane file shape")
        word = int(lines[5], 16)
        back = [(word >> (8 * k)) & 0xFF for k in range(32)]
        want = [int(v) & 0xFF for v in cap.lanes[3, 5 * 32:6 * 32]]
        chk.expect(back == want, "lane file sample order")
        count = channel.write_bits(cap.burst, tmp)
        chk.expect(count == 3 * frame.data_per_frame, "label file length")

    # ADC gaps against the rule counted cycle by cycle, each gap the next
    # length at the start of its period
    period, shortest, longest, p = 11, 1, 3, 16
    beats = cap.lanes.shape[1] // (2 * p)
    gaps = channel.gap_pattern(period, shortest, longest, beats)
    lanes, valid = channel.insert_gaps(cap.lanes, gaps, p)
    flags = []
    while len(flags) - flags.count(False) < beats:
        cycle = len(flags)
        length = shortest + (cycle // period) % (longest - shortest + 1)
        flags.append(cycle % period >= length)
    chk.expect(np.array_equal(valid[::2 * p], flags[:valid.size // (2 * p)]) and valid.size == 2 * p * len(flags),
               "gap cycles against the periodic rule")
    chk.expect(np.array_equal(lanes[:, valid], cap.lanes[:, :beats * 2 * p]) and not np.any(lanes[:, ~valid]),
               "lanes across the gaps")
    with tempfile.TemporaryDirectory() as tmp:
        channel.write_gaps(gaps, tmp)
        rows = [tuple(int(v) for v in line.split()) for line in (Path(tmp) / "adc_gaps.txt").read_text().split("\n")
                if line]
        chk.expect(rows == gaps and rows[:4] == [(0, 1), (10, 2), (19, 3), (27, 1)], f"gap file {rows[:4]}")


# -----------------------------------------------------------------------------
# Receiver model at the edges, high SNR
# -----------------------------------------------------------------------------
EDGE_CASES = (
    ("plus", 60000.0, 40.0, None, 3e9, 200.0, False, 2.0),
    ("minus", -60000.0, 40.0, None, -3e9, -200.0, False, 2.0),
    ("dgd_half", 60000.0, 11.7, 45.0, 3e9, 200.0, False, 2.0),
    ("dgd_three_halves", -60000.0, 35.2, 45.0, -3e9, -200.0, False, 2.0),
    ("ratio_low", 20000.0, 20.0, None, 1e9, 100.0, False, 1.5),
    ("ratio_high", 20000.0, 20.0, None, 1e9, 100.0, False, 3.0),
    ("qpsk", -60000.0, 40.0, None, 3e9, -200.0, True, 2.0),
)


def check_slip_repair(chk):
    """A pi/2 carrier step exactly at a pilot is repaired from that pilot on."""
    frame = tx.Frame(64, 16, False, 2.0)
    step = 5 * frame.length + tx.HEADER_LEN + 6 * frame.pilot_n
    case = channel.Case("slip", seed=41, frames=12, frame=frame,
                        link=channel.Link(dispersion=-60000.0, dgd=40.0, linewidth=300e3, freq_offset=3e9,
                                          snr=16.0, clock_ppm=200.0, phase_steps=[step]))
    cap = channel.run(case)
    res = rx_float.receive(cap.lanes, frame, rx_float.Settings(dispersion=-60000.0))
    if not chk.expect(res.info.get("frame_lock"), "slip case: no frame lock"):
        return
    err, bits, _ = rx_float.count_errors(res, cap.burst)
    floor = genie.ber(frame, 16.0, 400000, 41) * bits
    print(f"slip at a pilot     errors {err}/{bits} genie {floor:.1f} repairs {res.slips}")
    chk.expect(res.slips >= 1, "slip at a pilot not repaired")
    chk.expect(err <= 4 * floor + 2 * frame.pilot_n * 3, f"slip corrupted {err} bits")


def check_receiver(chk):
    for name, disp, dgd, psp, fo, ppm, qpsk, ratio in EDGE_CASES:
        case = channel.Case(name, seed=21, frames=12, frame=tx.Frame(64, 16, qpsk, ratio),
                            link=channel.Link(dispersion=disp, dgd=dgd, psp_angle=psp, linewidth=300e3,
                                              freq_offset=fo, snr=18.0, clock_ppm=ppm))
        cap = channel.run(case)
        res = rx_float.receive(cap.lanes, case.frame, rx_float.Settings(dispersion=disp))
        if not chk.expect(res.info.get("frame_lock"), f"{name}: no frame lock"):
            continue
        err, bits, _ = rx_float.count_errors(res, cap.burst)
        floor = genie.ber(case.frame, 18.0, 400000, 21) * bits
        chk.expect(err <= 4 * floor + 10, f"{name}: {err} errors in {bits} bits, genie {floor:.1f}")
        chk.expect(abs(res.clock_ppm - ppm) < 15, f"{name}: clock {res.clock_ppm:.1f} ppm")
        chk.expect(abs(res.freq_offset - fo) < 30e6, f"{name}: offset {res.freq_offset / 1e6:.1f} MHz")
        print(f"{name:18s} errors {err}/{bits} clock {res.clock_ppm:7.1f} ppm offset "
              f"{res.freq_offset / 1e9:6.3f} GHz repairs {res.slips}")
    check_slip_repair(chk)


# -----------------------------------------------------------------------------
# BER at 1e-2 against the genie detector
# -----------------------------------------------------------------------------
TARGET = 1e-2
ACQ_BUDGET = 1 << 18


def acquisition_frames(frame):
    """Superframes that hold the acquisition budget, ahead of the measured ones."""
    return int(np.ceil(ACQ_BUDGET / frame.length)) + 1


def model_ber(snr, seed, frames, qpsk=False, base=None, p=16, aligned=False):
    """Model BER of the impairment corner; base is a capture of the same link at another SNR.

    With the receiver's own adaptation (aligned) the BER is taken after
    LOCKED, on a capture that also holds the acquisition.
    """
    frame = tx.Frame(64, 16, qpsk, 2.0)
    lead = acquisition_frames(frame) if aligned else 0
    case = channel.Case("bisect", seed=seed, frames=frames + lead, frame=frame,
                        link=channel.Link(dispersion=60000.0, dgd=40.0, linewidth=300e3, freq_offset=3e9,
                                          snr=snr, clock_ppm=200.0))
    cap = channel.run(case) if base is None else channel.with_snr(base, case.link, snr)
    settings = rx_float.Settings(dispersion=60000.0, matched=aligned, aligned=aligned)
    settings.adapt.p = p
    res = rx_float.receive(cap.lanes, case.frame, settings)
    if aligned:
        print(f"  {snr:6.2f} dB  LOCKED after {res.info.get('eq_locked_symbols')} symbols", end="")
        if res.info.get("eq_locked_symbols") is None:
            print(", not locked")
            return 0.5
    if not res.info.get("frame_lock"):
        if aligned:
            print(", no frame lock")
        return 0.5
    err, bits, _ = rx_float.count_errors(res, cap.burst)
    if aligned:
        print(f", BER {err / bits:.3e} in {bits} bits")
    return err / bits


def bisect(fn, lo, hi, steps):
    """SNR where fn crosses TARGET, log-linear inside the last bracket."""
    f_lo, f_hi = fn(lo), fn(hi)
    for _ in range(steps):
        mid = (lo + hi) / 2
        f_mid = fn(mid)
        if f_mid > TARGET:
            lo, f_lo = mid, f_mid
        else:
            hi, f_hi = mid, f_mid
    if f_hi > TARGET:
        return np.inf
    if f_lo <= 0 or f_hi <= 0:
        return (lo + hi) / 2
    t = (np.log10(f_lo) - np.log10(TARGET)) / (np.log10(f_lo) - np.log10(f_hi))
    return lo + t * (hi - lo)


def check_ber(chk, seed, frames, p=16, aligned=False):
    frame = tx.Frame(64, 16, False, 2.0)
    lead = acquisition_frames(frame) if aligned else 0
    base = channel.run(channel.Case("bisect", seed=seed, frames=frames + lead, frame=frame,
                                    link=channel.Link(dispersion=60000.0, dgd=40.0, linewidth=300e3,
                                                      freq_offset=3e9, snr=12.0, clock_ppm=200.0)))
    model_snr = bisect(lambda s: model_ber(s, seed, frames, base=base, p=p, aligned=aligned), 9.0, 15.0, 6)
    symbols = frames * tx.Frame(64, 16).data_per_frame * 2
    genie_snr = bisect(lambda s: genie.ber(tx.Frame(64, 16), s, symbols, seed), 9.0, 15.0, 6)
    gap = model_snr - genie_snr
    what = f"receiver's adaptation, P = {p}" if aligned else "block equalizer"
    print(f"model SNR at BER 1e-2  {model_snr:6.2f} dB")
    print(f"genie SNR at BER 1e-2  {genie_snr:6.2f} dB")
    print(f"gap                    {gap:6.2f} dB (bound 1.0 dB), {what}")
    chk.expect(gap <= 1.0, f"model {gap:.2f} dB from genie detection")
    chk.expect(gap > -0.2, f"model better than genie by {-gap:.2f} dB")
    figures = Path(str(FIGURES).format(f"_aligned_p{p}" if aligned else ""))
    figures.parent.mkdir(parents=True, exist_ok=True)
    figures.write_text(json.dumps({"model_snr_db": model_snr, "genie_snr_db": genie_snr, "gap_db": gap,
                                   "seed": seed, "frames": frames, "p": p, "aligned": aligned},
                                  indent=2) + "\n")


# -----------------------------------------------------------------------------
# Acquisition and BER of the receiver's equalizer at the impairment corner
# -----------------------------------------------------------------------------
# cycles of scan, dispersion commit, timing and stage handovers in the plan of
# the acquisition budget, which the equalizer's stages must leave to the rest
UPSTREAM_CYCLES = {16: 1116 + 612 + 1280 + 120, 128: 220 + 164 + 160 + 120}


def check_corner(chk, seed, frames, p):
    frame = tx.Frame(64, 16, False, 2.0)
    budget = ACQ_BUDGET - UPSTREAM_CYCLES[p] * p
    symbols = frames * frame.data_per_frame * 2
    genie_snr = bisect(lambda s: genie.ber(frame, s, symbols, seed), 9.0, 15.0, 6)
    snr = round(genie_snr + 1.0, 2)

    # acquisition at the highest SNR the BER bound allows the model
    cap = channel.run(channel.Case("corner", seed=seed, frames=frames + acquisition_frames(frame), frame=frame,
                                   link=channel.Link(dispersion=60000.0, dgd=40.0, linewidth=300e3,
                                                     freq_offset=3e9, snr=snr, clock_ppm=200.0)))
    settings = rx_float.Settings(dispersion=60000.0, matched=True, aligned=True)
    settings.adapt.p = p
    res = rx_float.receive(cap.lanes, frame, settings)
    locked = res.info.get("eq_locked_symbols")
    print(f"P = {p}, {snr:.2f} dB: stages {res.info['eq_stages']}, rebuilds {res.info['eq_rebuilds']}")
    print(f"LOCKED after {locked} symbols from CMA entry (bound {budget})")
    chk.expect(locked is not None and locked <= budget and res.info.get("eq_pass") == 0,
               f"LOCKED after {locked} symbols, bound {budget}")
    if locked is not None and res.info.get("frame_lock"):
        err, bits, _ = rx_float.count_errors(res, cap.burst)
        print(f"BER after LOCKED {err / bits:.3e} in {bits} bits")
        chk.expect(err / bits <= TARGET, f"BER {err / bits:.3e} at {snr:.2f} dB after LOCKED")
    else:
        chk.expect(False, "no frame lock after LOCKED")

    check_ber(chk, seed, frames, p, aligned=True)


# -----------------------------------------------------------------------------
# Edge links of the top-level tests with the receiver's own algorithms
# -----------------------------------------------------------------------------
CASES = ROOT / "dv" / "tests" / "cases"
EDGE_LINK_CASES = ("top_edge_plus", "top_edge_minus", "top_edge_mixed_a", "top_edge_mixed_b", "top_acq_corner_plus",
                   "top_acq_corner_minus")
EDGE_MARGIN_DB = 0.25             # the top-level bound lies at the case SNR less this


def edge_errors(cap, frame, link, matched, aligned, p):
    settings = rx_float.Settings(dispersion=link.dispersion, matched=matched, aligned=aligned)
    settings.adapt.p = p
    res = rx_float.receive(cap.lanes, frame, settings)
    if not res.info.get("frame_lock"):
        return None
    errors, bits, _ = rx_float.count_errors(res, cap.burst)
    return errors, bits


def check_edges(chk, p):
    """The edge links decoded by the receiver's own algorithms, against the top-level bound.

    Each link is captured as its top-level test captures it, and the bound is
    the one that test computes (the block equalizer on the unfiltered signal,
    EDGE_MARGIN_DB below the case SNR). The receiver's own chain, with the
    matched filter of the compensator and the adaptation at size p, must
    decode the case SNR within that bound and its count allowance. The same
    chain without the matched filter is printed beside it.
    """
    for name in EDGE_LINK_CASES:
        spec = json.loads((CASES / f"{name}.json").read_text())
        frame = tx.Frame(**spec["frame"])
        frames = int(np.ceil(spec["cycles"] * 16 / frame.length)) + 2
        link = channel.Link(**spec["link"])
        cap = channel.run(channel.Case(spec["name"], seed=spec["seed"], frames=frames, frame=frame, link=link))
        low = link.snr - EDGE_MARGIN_DB
        low_link = channel.Link(**{**link.__dict__, "snr": low})
        block = edge_errors(channel.with_snr(cap, low_link, low), frame, link, False, False, p)
        own = edge_errors(cap, frame, link, True, True, p)
        unmatched = edge_errors(cap, frame, link, False, True, p)
        if not chk.expect(block is not None and own is not None, f"{name}: no frame lock"):
            continue
        bound = block[0] / block[1]
        expected = bound * own[1]
        allowed = expected + 3 * np.sqrt(expected) + 1
        spare = f"{unmatched[0] / unmatched[1]:.3e}" if unmatched else "no frame lock"
        print(f"{name:22s} bound {bound:.3e}; own chain {own[0] / own[1]:.3e} ({own[0]} of {own[1]} bits, "
              f"{allowed:.0f} allowed), without the matched filter {spare}")
        chk.expect(own[0] <= allowed, f"{name}: {own[0]} errors against {allowed:.0f} allowed")


# -----------------------------------------------------------------------------
# Polarization rotation rate that the receiver's adaptation tracks
# -----------------------------------------------------------------------------
ROTATION_CASE = ROOT / "dv" / "tests" / "cases" / "top_rotation.json"
ROTATION_PENALTY = 0.5            # dB of output SNR against the same link unrotated
ROTATION_MEASURED = 12            # superframes at the end of the capture


def output_snr(res, frame, superframes):
    """Output SNR of the data symbols of the last superframes, from their nearest points."""
    if res.symbols is None or res.info.get("eq_locked_symbols") is None:
        return -np.inf
    points, _ = tx.constellation(frame.qpsk, frame.ring_ratio)
    points = points / np.sqrt(np.mean(np.abs(points) ** 2))
    count = res.symbols.shape[1]
    keep = (res.kinds == tx.KIND_DATA) & (np.arange(count) >= count - superframes * frame.length)
    noise = 0.0
    for pol in range(2):
        z = res.symbols[pol, keep]
        z = z / np.sqrt(np.mean(np.abs(z) ** 2))
        nearest = points[np.argmin(np.abs(z[:, None] - points[None, :]), axis=1)]
        noise += np.mean(np.abs(z - nearest) ** 2) / 2
    return -10 * np.log10(noise)


def rotation_snr(rate, case, p):
    spec = case["frame"]
    frame = tx.Frame(spec["pilot_n"], spec["frame_k"], spec["qpsk"], spec["ring_ratio"])
    link = channel.Link(**{**case["link"], "rotation_rate": rate})
    cap = channel.run(channel.Case("rotation", seed=case["seed"],
                                   frames=acquisition_frames(frame) + ROTATION_MEASURED, frame=frame, link=link))
    settings = rx_float.Settings(dispersion=link.dispersion, matched=True, aligned=True)
    settings.adapt.p = p
    res = rx_float.receive(cap.lanes, frame, settings)
    snr = output_snr(res, frame, ROTATION_MEASURED)
    print(f"  {rate:6.3f} rad/us  LOCKED after {res.info.get('eq_locked_symbols')} symbols, "
          f"rebuilds {res.info.get('eq_rebuilds')}, output SNR {snr:6.2f} dB")
    return snr


def check_rotation(chk, p):
    """The rotation link of the top-level tests runs at the rate the receiver's adaptation tracks.

    The case's rate must cost at most ROTATION_PENALTY of output SNR against the
    same link unrotated, and twice that rate must cost more, so the case sits
    at the tracked rate within a factor of two.
    """
    case = json.loads(ROTATION_CASE.read_text())
    rate = case["link"]["rotation_rate"]
    still = rotation_snr(0.0, case, p)
    at_rate = rotation_snr(rate, case, p)
    doubled = rotation_snr(2 * rate, case, p)
    print(f"P = {p}: penalty {still - at_rate:.2f} dB at {rate} rad/us, {still - doubled:.2f} dB at "
          f"{2 * rate} rad/us (bound {ROTATION_PENALTY} dB, {case['link']['snr']} dB link)")
    chk.expect(np.isfinite(still), "no lock on the unrotated link")
    chk.expect(still - at_rate <= ROTATION_PENALTY, f"{still - at_rate:.2f} dB lost at {rate} rad/us")
    chk.expect(still - doubled > ROTATION_PENALTY, f"only {still - doubled:.2f} dB lost at {2 * rate} rad/us, "
               "so the case runs below the tracked rate")


# -----------------------------------------------------------------------------
# Dispersion ramp step in DD
# -----------------------------------------------------------------------------
RAMP_CASE = ROOT / "dv" / "tests" / "cases" / "top_commit_b2b.json"
RAMP_STEPS = 6                    # alternately up and back by one step
RAMP_GAP = 24 * 1024              # symbols from one step to the next
RAMP_WINDOW = 4096                # symbols compared before and after each step
RAMP_PENALTY = 0.25               # dB, the RTL's margin against the model


def ramp_step_reset():
    for line in (ROOT / "dv" / "tests" / "cases" / "registers.txt").read_text().splitlines():
        words = line.split()
        if len(words) > 3 and words[1] == "CD_RAMP":
            return int(words[3], 16) & 0xFFFF
    return None


def check_ramp(chk, p):
    """One ramp step at the reset CD_RAMP.STEP costs the receiver's adaptation at most RAMP_PENALTY.

    The step changes the compensator, not the link, so the equalizer must absorb
    it in DD. The output is compared over RAMP_WINDOW symbols before and after
    each step, averaged over the steps.
    """
    step = ramp_step_reset()
    if not chk.expect(step is not None, "CD_RAMP missing from the register table"):
        return
    case = json.loads(RAMP_CASE.read_text())
    spec = case["frame"]
    frame = tx.Frame(spec["pilot_n"], spec["frame_k"], spec["qpsk"], spec["ring_ratio"])
    link = channel.Link(**case["link"])
    first = ACQ_BUDGET
    starts = [first + k * RAMP_GAP for k in range(RAMP_STEPS)]
    frames = int(np.ceil((starts[-1] + RAMP_GAP) / frame.length)) + 1
    cap = channel.run(channel.Case("ramp", seed=case["seed"], frames=frames, frame=frame, link=link))

    # compensator at the link value, one step above it from every other step on
    sig = rx_float.lanes_to_complex(cap.lanes)
    n = sig.shape[-1]
    spectrum = np.fft.fft(sig, axis=-1)
    compensated = np.empty(sig.shape, complex)
    edges = [0] + [2 * s for s in starts] + [n]
    for k, (lo, hi) in enumerate(zip(edges[:-1], edges[1:])):
        value = link.dispersion + (step if k % 2 else 0)
        h = np.exp(-1j * channel.dispersion_phase(value, n))
        compensated[:, lo:hi] = np.fft.ifft(spectrum * h[None, :], axis=-1)[:, lo:hi]

    settings = rx_float.Settings(dispersion=link.dispersion, matched=True, aligned=True)
    settings.adapt.p = p
    sig = rx_float.matched_filter(compensated)
    sig, _, _ = rx_float.recover_timing(sig, settings)
    res = rx_float.receive_timed(sig, frame, settings)
    locked = res.info.get("eq_locked_symbols")
    if not chk.expect(locked is not None and locked < first, f"model LOCKED after {locked} symbols, "
                      f"not before the first step at {first}"):
        return

    # decision error of the carrier-recovered output
    z = res.stages["cpe"]
    points, _ = tx.constellation(frame.qpsk, frame.ring_ratio)
    points = points / np.sqrt(np.mean(np.abs(points) ** 2))
    z = z / np.sqrt(np.mean(np.abs(z[:, first - RAMP_WINDOW:]) ** 2))
    error = np.abs(z - points[rx_float.decide(z, points)]) ** 2
    before = np.mean([error[:, s - RAMP_WINDOW:s].mean() for s in starts])
    after = np.mean([error[:, s:s + RAMP_WINDOW].mean() for s in starts])
    penalty = 10 * np.log10(after / before)
    print(f"P = {p}: {RAMP_STEPS} steps of {step} ps/nm in DD, output SNR {-10 * np.log10(before):.2f} dB "
          f"before and {-10 * np.log10(after):.2f} dB after, penalty {penalty:.2f} dB (bound {RAMP_PENALTY} dB)")
    chk.expect(penalty <= RAMP_PENALTY, f"a step of {step} ps/nm costs {penalty:.2f} dB")


# -----------------------------------------------------------------------------
# Bit-exact blocks against double precision
# -----------------------------------------------------------------------------
def check_demap(chk):
    rng = np.random.default_rng(17)
    for qpsk, ratio in ((False, 2.0), (False, 1.5), (False, 3.0), (True, 1.0)):
        ro = 1000
        ri = ro if qpsk else int(round(ro / ratio))
        points = np.array([ro * np.exp(1j * np.pi / 4 * m) if m % 2 == 0 else ri * np.exp(1j * np.pi / 4 * m)
                           for m in range(8)])
        n0 = 60000.0
        z = points[rng.integers(0, 8, 4000) & (6 if qpsk else 7)]
        z = z + (rng.normal(size=z.size) + 1j * rng.normal(size=z.size)) * np.sqrt(n0 / 2)
        x = np.clip(np.round(z.real), -2048, 2047).astype(np.int64)
        y = np.clip(np.round(z.imag), -2048, 2047).astype(np.int64)
        v = demap.inv_var(n0)
        for shift in (0, 3):
            got = demap.llr(x, y, ri, ro, v, shift, qpsk)
            used = [0, 2, 4, 6] if qpsk else list(range(8))
            dist = np.abs((x + 1j * y)[:, None] - points[None, used]) ** 2
            labels = np.array([m ^ (m >> 1) for m in range(8)])[used]
            if qpsk:
                labels = np.array([q ^ (q >> 1) for q in range(4)])
            nbits = 2 if qpsk else 3
            for b in range(nbits):
                one = ((labels >> b) & 1) == 1
                ref = (dist[:, one].min(axis=1) - dist[:, ~one].min(axis=1)) / n0
                scaled = np.clip(ref * 2.0 ** (4 - shift), -31, 31)
                off = np.abs(got[:, b] - scaled)
                chk.expect(np.max(off) <= 1.01, f"demap qpsk={qpsk} ratio={ratio} bit {b} off by {np.max(off):.2f}")
                strong = np.abs(scaled) >= 1.5
                chk.expect(np.all(np.sign(got[strong, b]) == np.sign(scaled[strong])), "demap sign")
            if qpsk:
                chk.expect(np.all(got[:, 2] == 0), "QPSK b2 not zero")
            chk.expect(got.min() >= -31 and got.max() <= 31, "LLR range")
    x = rng.integers(-2048, 2048, 3000)
    y = rng.integers(-2048, 2048, 3000)
    radius_in = rng.integers(0, 4096, 3000)
    radius_out = rng.integers(0, 4096, 3000)
    scale = rng.integers(0, 65536, 3000)
    shift = rng.integers(0, 8, 3000)
    qpsk = rng.integers(0, 2, 3000).astype(bool)
    together = demap.llr(x, y, radius_in, radius_out, scale, shift, qpsk)
    alone = np.array([demap.llr(x[k], y[k], int(radius_in[k]), int(radius_out[k]), int(scale[k]), int(shift[k]),
                                bool(qpsk[k])) for k in range(0, 3000, 7)])
    chk.expect(np.array_equal(together[::7], alone), "demap with per-symbol settings")
    zero = demap.llr(np.array([300]), np.array([-20]), 500, 1000, 0, 0, False)
    chk.expect(np.all(zero == 0), "zero noise scale")
    word = demap.pack_slot([1, -2, 31], [-31, 0, 5])
    chk.expect(demap.unpack_slot(word) == ([1, -2, 31], [-31, 0, 5]), "slot packing")


def check_mimo(chk):
    rng = np.random.default_rng(23)
    nsym = 300
    x = rng.integers(-512, 512, 2 * nsym) + 1j * rng.integers(-512, 512, 2 * nsym)
    y = rng.integers(-512, 512, 2 * nsym) + 1j * rng.integers(-512, 512, 2 * nsym)
    ox, oy = mimo.filter_stream(x, y, mimo.centre_spike(), 0, 31)
    n = np.arange(11, nsym)
    chk.expect(np.array_equal(ox[n], np.clip(4 * x[2 * (n - 11)].real, -2048, 2047)
                              + 1j * np.clip(4 * x[2 * (n - 11)].imag, -2048, 2047)), "centre spike X")
    chk.expect(np.array_equal(oy[n], np.clip(4 * y[2 * (n - 11)].real, -2048, 2047)
                              + 1j * np.clip(4 * y[2 * (n - 11)].imag, -2048, 2047)), "centre spike Y")

    # random taps against a convolution
    for num_taps, offset in ((31, 0), (15, 3), (7, -4), (16, 1)):
        taps = rng.integers(-300, 300, (4, 31)) + 1j * rng.integers(-300, 300, (4, 31))
        ox, oy = mimo.filter_stream(x, y, taps, offset, num_taps)
        half = num_taps // 2  # an even count acts as the next higher odd one
        keep = np.abs(np.arange(31) - 15) <= half
        h = taps * keep[None, :]
        full_x = np.convolve(x, h[0]) + np.convolve(y, h[1])
        full_y = np.convolve(x, h[2]) + np.convolve(y, h[3])
        idx = 2 * np.arange(nsym) - 7 + 2 * offset
        ok = (idx >= 0) & (idx < full_x.size)

        def rnd(v):
            return np.clip(np.floor((v.real + 512) / 1024), -2048, 2047) + 1j * np.clip(
                np.floor((v.imag + 512) / 1024), -2048, 2047)

        chk.expect(np.array_equal(ox[ok], rnd(full_x[idx[ok]])), f"MIMO X taps {num_taps} offset {offset}")
        chk.expect(np.array_equal(oy[ok], rnd(full_y[idx[ok]])), f"MIMO Y taps {num_taps} offset {offset}")


def check_outport(chk):
    rng = np.random.default_rng(29)
    slots = 17
    beats = []
    tag = 1
    qpsk = 0
    mode_of = {}
    for cycle in range(3000):
        take = rng.random() > 0.03
        if rng.random() < 0.01:
            qpsk ^= 1
        count = int(rng.integers(0, slots + 1))
        syms = [(tag + k, 0) for k in range(count)] if take else []
        mode_of.update((t, qpsk) for t, _ in syms)
        tag += count
        beats.append(dict(take=take, syms=syms, qpsk=qpsk, cycle=cycle, cause="" if take else "stream"))
    beats.append(dict(take=False, syms=[], qpsk=qpsk, cycle=3000, cause="stream"))
    packed = outport.pack(beats, slots)
    sent = [t for beat in beats if beat["take"] for t, _ in beat["syms"]]
    got = [t for beat in packed for t, _, _ in beat["syms"]]
    chk.expect(got == sent, "packed symbols differ from the taken ones")
    chk.expect(all(len(beat["syms"]) == slots or beat["flush"] for beat in packed), "short beat not flushed")
    chk.expect(all(beat["flush"] for beat in packed if len(beat["syms"]) < slots), "full beat flushed")
    chk.expect(all(mode_of[t] == beat["qpsk"] for beat in packed for t, _, _ in beat["syms"]),
               "a packed beat holds a symbol of the other mode")
    after_gap = [packed[k + 1]["disc"] for k in range(len(packed) - 1)
                 if packed[k]["flush"] and packed[k]["cause"] != "mode"]
    chk.expect(packed[0]["disc"] and after_gap and all(after_gap), "disc after a gap")
    after_mode = [packed[k + 1]["disc"] for k in range(len(packed) - 1)
                  if packed[k]["flush"] and packed[k]["cause"] == "mode"]
    chk.expect(after_mode and not any(after_mode), "disc after a mode change")
    chk.expect(not all(beat["disc"] for beat in packed), "disc on every beat")


def check_fe(chk):
    table = fe.fir_table()
    chk.expect(np.all(table.sum(axis=1) == 1024), "FIR phases do not sum to 1024")
    chk.expect(list(table[0]) == [0, 0, 0, 1024, 0, 0, 0, 0], f"FIR phase 0 {table[0]}")
    chk.expect(np.all(np.abs(table) < 2048), "FIR taps exceed 12 bits")
    p = 16
    width = 2 * p
    rng = np.random.default_rng(31)

    # pass-through with every loop off
    beats = 60
    lanes = rng.integers(-100, 100, (beats, 4, width))
    off = fe.Settings(dc_en=False, gsop_en=False, agc_en=False)
    out = fe.run(lanes, np.ones(beats, bool), off)
    stream = lanes.transpose(1, 0, 2).reshape(4, -1)
    got = out.x.reshape(-1)
    want = np.concatenate([np.zeros(5), 4 * stream[0, :-5]]) + 1j * np.concatenate([np.zeros(5), 4 * stream[1, :-5]])
    chk.expect(np.array_equal(got, np.clip(want.real, -512, 511) + 1j * np.clip(want.imag, -512, 511)),
               "pass-through is not 4 x[n - 5]")

    # fractional delay on a slow tone
    n = np.arange(beats * width)
    for skew in (-128, -37, 0, 21, 64, 128):
        tone = 60 * np.cos(2 * np.pi * 0.05 * n)
        lanes = np.round(np.tile(tone, (4, 1))).astype(np.int64).reshape(4, beats, width).transpose(1, 0, 2)
        out = fe.run(lanes, np.ones(beats, bool), fe.Settings(skew=(skew,) * 4, dc_en=False, gsop_en=False,
                                                              agc_en=False))
        delay = 3 + (skew + 128) / 64
        ideal = 4 * 60 * np.cos(2 * np.pi * 0.05 * (n - delay))
        err = out.x.reshape(-1).real[100:] - ideal[100:]
        sqnr = 10 * np.log10(np.mean(ideal[100:] ** 2) / np.mean(err ** 2))
        chk.expect(sqnr > 30, f"skew {skew}: delay error {sqnr:.1f} dB")

    # DC, Gram-Schmidt and AGC convergence
    beats = 1500
    n = np.arange(beats * width)
    sym = rng.normal(size=(2, n.size)) + 1j * rng.normal(size=(2, n.size))
    sym *= 25
    i_x, q_x = sym[0].real, 0.8 * (sym[0].imag + 0.3 * sym[0].real)
    lanes = np.stack([i_x + 10, q_x - 6, sym[1].real, sym[1].imag])
    lanes = np.clip(np.round(lanes), -128, 127).astype(np.int64).reshape(4, beats, width).transpose(1, 0, 2)
    settings = fe.Settings(dc_shift=6, gsop_shift=0, agc_shift=0, agc_target=0x1000)
    out = fe.run(lanes, np.ones(beats, bool), settings)
    tail = out.x[-300:].reshape(-1)
    chk.expect(abs(tail.real.mean()) < 2 and abs(tail.imag.mean()) < 2, f"DC left {tail.mean():.2f}")
    corr = np.mean(tail.real * tail.imag) / np.sqrt(np.mean(tail.real ** 2) * np.mean(tail.imag ** 2))
    chk.expect(abs(corr) < 0.03, f"Gram-Schmidt correlation {corr:.3f}")
    ratio = np.mean(tail.imag ** 2) / np.mean(tail.real ** 2)
    chk.expect(abs(ratio - 1) < 0.05, f"Gram-Schmidt power ratio {ratio:.3f}")
    power = np.mean(np.abs(out.y[-300:]) ** 2)
    chk.expect(abs(power / (4 * 0x1000) - 1) < 0.05, f"AGC power {power:.0f}")

    # block power and gaps
    valid = np.ones(beats, bool)
    valid[100:110] = False
    blk = np.zeros(beats, bool)
    blk[::64] = True
    out = fe.run(lanes[:400], valid[:400], settings, blk[:400])
    first = lanes[64:128] * valid[64:128, None, None]
    want = int(np.sum(first[:, 0] ** 2 + first[:, 1] ** 2)) >> 11
    chk.expect(len(out.power) == 6 and out.power[1][1] == want, f"block power {out.power[:2]} want {want}")


def check_cd(chk):
    rng = np.random.default_rng(51)
    noise = rng.normal(size=5 * 2048) + 1j * rng.normal(size=5 * 2048)
    chk.expect(np.allclose(cdfilter.overlap_save(noise, 0.0, matched=False), noise),
               "zero dispersion is not a pass-through")

    burst = tx.transmit(tx.Frame(64, 16), 40, 3)
    exact = (channel.WAVELENGTH ** 2 * 1e-3 * (tx.SAMPLE_RATE / cdfilter.NFFT) ** 2 / channel.LIGHT_SPEED
             / 2 * 2 ** 40)
    chk.expect(round(exact) == cdfilter.CD_SCALE_RESET, f"CD_SCALE reset {cdfilter.CD_SCALE_RESET}, exact {exact:.2f}")
    for disp in (60000.0, -60000.0):
        sig = channel.fibre(burst.samples, channel.Link(dispersion=disp, dgd=0.0, psp_angle=0.0),
                            np.random.default_rng(1))[0]
        ideal = cdfilter.matched_filter(
            np.fft.ifft(np.fft.fft(sig) * np.exp(-1j * channel.dispersion_phase(disp, sig.size))))
        start = 2 * cdfilter.NNEW
        framed = cdfilter.overlap_save(sig, disp, exact)
        floor = cdfilter.sqnr_db(framed[start:], ideal[start:framed.size])
        chk.expect(floor >= 35, f"overlap-save framing at {disp} ps/nm: {floor:.1f} dB")
        programmed = cdfilter.overlap_save(sig, disp)
        residual = cdfilter.sqnr_db(programmed[start:], ideal[start:programmed.size])
        chk.expect(residual >= 25, f"reset CD_SCALE at {disp} ps/nm: {residual:.1f} dB")
        print(f"{disp:9.0f} ps/nm  framing {floor:5.1f} dB  with reset CD_SCALE {residual:5.1f} dB")


def check_taps(chk, seed):
    """Tap analysis of ideal 31-tap inverses against the link they invert."""
    rng = np.random.default_rng(seed)
    worst_dgd = worst_residual = 0.0
    for _ in range(200):
        residual = rng.uniform(-600, 600)
        dgd = rng.uniform(0, 44)
        tap_set = taps.equalizer_taps(residual, dgd, rng.uniform(0, 90), rng.uniform(0, 2 * np.pi),
                                      output=channel.random_unitary(rng),
                                      scale=rng.uniform(1000, 6000))
        result = taps.analyse(tap_set)
        worst_dgd = max(worst_dgd, abs(result["dgd"] - dgd))
        worst_residual = max(worst_residual, abs(result["residual"] - residual))
    print(f"worst DGD error {worst_dgd:.2f} ps, worst residual error {worst_residual:.1f} ps/nm")
    chk.expect(worst_dgd <= 4.0, f"DGD error {worst_dgd:.2f} ps above 4 ps")
    chk.expect(worst_residual <= 60.0, f"residual error {worst_residual:.1f} ps/nm above 60 ps/nm")
    identity = taps.analyse(taps.equalizer_taps())
    chk.expect(abs(identity["dgd"]) < 1e-6 and abs(identity["residual"]) < 1e-6,
               "centre spike gives DGD or dispersion")


# Accuracies of the monitors datasheet against the link: the analysis on ideal
# 31-tap inverses plus the engine
TAP_DGD_BOUND = 3.1 + 0.3
TAP_CD_BOUND = 49 + 3
CORNER_TAP_CASES = ["top_estimates_corner.json", "top_estimates_corner_minus.json"]
SCAN_STEP_RESET = 274


def scanned_dispersion(disp):
    """Centre of the scan candidate in which the link dispersion peaks, at the reset settings."""
    k = cdfilter.scan_candidate(disp, cdfilter.CD_SCALE_RESET)
    k = k - 512 if k >= 256 else k
    return (2 * k + 1) * SCAN_STEP_RESET // 2


def check_corner_taps(chk):
    """Tap analysis of the receiver's adaptation at the corners against the applied link."""
    for name in CORNER_TAP_CASES:
        spec = json.loads((ROOT / "dv" / "tests" / "cases" / name).read_text())
        frame = tx.Frame(**spec["frame"])
        link = channel.Link(**spec["link"])
        cap = channel.run(channel.Case(spec["name"], seed=spec["seed"], frames=acquisition_frames(frame) + 60,
                                       frame=frame, link=link))
        # the dispersion the scan would leave programmed, so the taps carry the same residual
        programmed = scanned_dispersion(link.dispersion)
        res = rx_float.receive(cap.lanes, frame, rx_float.Settings(dispersion=programmed, matched=True,
                                                                   aligned=True))
        locked = res.info.get("eq_locked_symbols")
        if locked is None:
            chk.expect(False, f"{name}: the adaptation did not lock")
            continue
        result = taps.analyse(np.asarray(res.info["eq_taps"]).reshape(4, taps.MAX_TAPS))
        total = programmed + result["residual"]
        print(f"{name}: LOCKED after {locked} symbols, skew {res.info.get('skew')}, DGD {result['dgd']:.2f} ps "
              f"for {link.dgd:.2f}, total dispersion {total:.0f} ps/nm for {link.dispersion:.0f} "
              f"({programmed} ps/nm programmed)")
        chk.expect(abs(result["dgd"] - link.dgd) <= TAP_DGD_BOUND,
                   f"{name}: DGD {result['dgd']:.2f} ps against {link.dgd:.2f} ps")
        chk.expect(abs(total - link.dispersion) <= TAP_CD_BOUND,
                   f"{name}: total dispersion {total:.0f} ps/nm against {link.dispersion:.0f} ps/nm")


def check_blind(chk, seed):
    """Blind noise estimate against the true N0 on ring 8QAM of ratio 2."""
    rng = np.random.default_rng(seed)
    outer, inner = 1000, 500
    points = np.array([outer * 1j ** k for k in range(4)] +
                      [inner * np.exp(1j * np.pi / 4) * 1j ** k for k in range(4)])
    energy = np.mean(np.abs(points) ** 2)
    for snr, low, high in ((10, 0.85, 1.02), (13, 0.97, 1.02), (20, 0.98, 1.02)):
        noise = energy / 10 ** (snr / 10)
        z = rng.choice(points, 20000) + np.array([1, 1j]) @ rng.normal(0, np.sqrt(noise / 2), (2, 20000))
        d = [mon.blind_distance(int(round(v.real)), int(round(v.imag)), inner, outer, False)
             for v in z]
        ratio = float(np.mean(d) / noise)
        print(f"blind N0 / N0 at {snr} dB: {ratio:.3f}")
        chk.expect(low <= ratio <= high, f"blind N0 ratio {ratio:.3f} at {snr} dB")


def check_dd(chk, seed):
    """DD decisions of the model equalizer against those of the phase estimator model."""
    rng = np.random.default_rng(seed)
    for ratio, qpsk in ((2.0, False), (1.5, False), (1.0, True)):
        eq = equalizer.AdaptiveEqualizer(ratio, qpsk)
        energy = np.mean(np.abs(eq.points) ** 2)
        noise = energy / 10 ** (12 / 10)
        z = rng.choice(eq.points, 20000) + np.array([1, 1j]) @ rng.normal(0, np.sqrt(noise / 2), (2, 20000))
        # a tracked threshold sits a little below the programmed one in noise
        thresh = 0.97 * eq.thresh
        got = eq.dd_decision(z, thresh)
        ref = np.array([carrier.dd_error(v, qpsk or abs(v) >= thresh, eq.inner, eq.outer, 0.0, 0.0)[1] for v in z])
        nearest = eq.points[np.argmin(np.abs(z[:, None] - eq.points) ** 2, axis=-1)]
        wrong = np.count_nonzero(np.abs(got - ref) > 1e-6)
        apart = np.count_nonzero(np.abs(nearest - ref) > 1e-6)
        print(f"ratio {ratio}{' QPSK' if qpsk else ''}: {wrong} of {z.size} decisions differ from the phase "
              f"estimator's, and its ring rule departs from the nearest point on {apart}")
        chk.expect(wrong == 0, f"{wrong} DD decisions differ at ratio {ratio}")
        chk.expect(qpsk or apart > 0, f"no symbol tells the ring rule from the nearest point at ratio {ratio}")


def check_cpe(chk, seed):
    """Carrier phase of the model chain against the phase estimator model, PS_CPE reset values."""
    rng = np.random.default_rng(seed)
    for ratio, qpsk in ((2.0, False), (1.5, False), (1.0, True)):
        points, _ = tx.constellation(qpsk, ratio)
        inner, outer = (1.0, 1.0) if qpsk else tx.ring_radii(ratio)
        thresh = 0.0 if qpsk else (inner + outer) / 2
        n = 20000
        walk = np.cumsum(rng.normal(0, 0.01, (2, n)), axis=1) + 0.3
        noise = rng.normal(0, np.sqrt(10 ** (-16 / 10) / 2), (2, 2, n))
        z = rng.choice(points, (2, n)) * np.exp(1j * walk) + noise[0] + 1j * noise[1]
        got, _ = rx_float.carrier_phase(z, thresh, qpsk, 64, 32)
        cls = np.ones(z.shape, bool) if qpsk else np.abs(z) >= thresh
        ref = carrier.cpe_reference_joint(z[0], z[1], cls[0], cls[1], 2, 8, 64, 32)
        apart = max(np.max(np.abs(carrier.wrap((got[k] / (2 * np.pi)) - ref[k][0]))) for k in range(2))

        # stage 2 decisions of the ring rule against the nearest point, on the same stage 1 phase
        y = z * np.exp(-2j * np.pi * np.stack([(np.cumsum(r[1]) + r[2]) / 4 for r in ref]))
        nearest = np.angle(points[rx_float.decide(y, points)])
        quarter = np.angle(y) / (np.pi / 2)
        ring = np.pi / 2 * np.where(cls, np.round(quarter), np.floor(quarter) + 0.5)
        rule = np.count_nonzero(np.abs(carrier.wrap((nearest - ring) / (2 * np.pi))) > 1e-6)
        print(f"ratio {ratio}{' QPSK' if qpsk else ''}: model chain {apart:.2e} turn from the phase estimator "
              f"model, nearest-point stage 2 apart on {rule} of {2 * n} symbols")
        chk.expect(apart < 1e-9, f"model chain carrier phase {apart:.2e} turn from the phase estimator "
                   f"at ratio {ratio}")
        chk.expect(qpsk or rule > 0, f"no symbol tells the ring rule from the nearest point at ratio {ratio}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("what", choices=["channel", "receiver", "ber", "corner", "demap", "mimo", "fe", "cd",
                                         "outport", "taps", "corner-taps", "blind", "dd", "cpe", "rotation",
                                         "ramp", "edges"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=48)
    parser.add_argument("-p", type=int, default=16, choices=[16, 128])
    args = parser.parse_args()
    chk = Checker()
    if args.what == "channel":
        check_channel(chk)
    elif args.what == "receiver":
        check_receiver(chk)
    elif args.what == "ber":
        check_ber(chk, args.seed, args.frames)
    elif args.what == "corner":
        check_corner(chk, args.seed, args.frames, args.p)
    elif args.what == "demap":
        check_demap(chk)
    elif args.what == "fe":
        check_fe(chk)
    elif args.what == "cd":
        check_cd(chk)
    elif args.what == "outport":
        check_outport(chk)
    elif args.what == "taps":
        check_taps(chk, args.seed)
    elif args.what == "corner-taps":
        check_corner_taps(chk)
    elif args.what == "blind":
        check_blind(chk, args.seed)
    elif args.what == "dd":
        check_dd(chk, args.seed)
    elif args.what == "cpe":
        check_cpe(chk, args.seed)
    elif args.what == "ramp":
        check_ramp(chk, args.p)
    elif args.what == "rotation":
        check_rotation(chk, args.p)
    elif args.what == "edges":
        check_edges(chk, args.p)
    else:
        check_mimo(chk)
    sys.exit(chk.finish())


if __name__ == "__main__":
    main()
