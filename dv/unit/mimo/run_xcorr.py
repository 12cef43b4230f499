#!/usr/bin/env python3
# =============================================================================
# run_xcorr.py : coupling check verdicts against the model
# =============================================================================

import argparse
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import sim  # noqa: E402
from gsvmodel import mimo, tx  # noqa: E402

IDLE = 40
GUARD = 0.1  # windows within this fraction of the limit are not judged


@dataclass
class Segment:
    name: str
    pilot_n: int
    frame_k: int
    ratio_code: int
    snr: float = None
    crosstalk: float = 0.0
    shared: bool = False
    qpsk: bool = False
    counts: str = "fixed"
    windows: int = 16

    @property
    def coupled(self):
        return self.crosstalk > 0 or self.shared

    @property
    def code(self):
        return 64 if self.qpsk else self.ratio_code


# Separated outputs of short frames at high ratios, then pairs of the same frames that
# are coupled: mixed, or with the X source on both outputs two symbols apart
SEGMENTS = [
    Segment("n32 k8 157/64 22 dB", 32, 8, 157, snr=22.0, windows=24),
    Segment("n32 k14 3.0 22 dB", 32, 14, 192, snr=22.0, windows=24),
    Segment("n32 k8 157/64 22 dB, P-1 to P+1", 32, 8, 157, snr=22.0, counts="random"),
    Segment("n32 k14 3.0 noiseless", 32, 14, 192),
    Segment("n32 k8 qpsk 9 dB", 32, 8, 128, snr=9.0, qpsk=True, windows=8),
    Segment("n32 k8 157/64 22 dB mixed 0.5", 32, 8, 157, snr=22.0, crosstalk=0.5, windows=8),
    Segment("n32 k14 3.0 22 dB, X on both", 32, 14, 192, snr=22.0, shared=True, windows=8),
    Segment("n32 k8 qpsk 9 dB mixed 0.5", 32, 8, 128, snr=9.0, qpsk=True, crosstalk=0.5, windows=8),
]


def outputs(segment, count, rng):
    """Separated or mixed filter outputs of a superframe at the CMA level, 12-bit integers."""
    ratio = segment.ratio_code / 64
    frame = tx.Frame(segment.pilot_n, segment.frame_k, segment.qpsk, ratio)
    symbols, *_ = tx.build_symbols(frame, count // frame.length + 2, rng)
    start = int(rng.integers(frame.length))
    symbols = symbols[:, start:start + count]
    if segment.crosstalk:
        cross = segment.crosstalk * np.exp(2j * np.pi * rng.random())
        own = np.sqrt(1 - segment.crosstalk ** 2)
        symbols = np.stack([own * symbols[0] + cross * symbols[1],
                            -np.conj(cross) * symbols[0] + own * symbols[1]])
    if segment.shared:
        symbols[1] = np.roll(symbols[0], 2)
    _, _, power = mimo.ring_levels(ratio, segment.qpsk)
    out = symbols * np.sqrt(power) * np.exp(2j * np.pi * rng.random((2, 1)))
    if segment.snr is not None:
        sigma = np.sqrt(power / 2 * 10 ** (-segment.snr / 10))
        out = out + sigma * (rng.normal(size=out.shape) + 1j * rng.normal(size=out.shape))
    re = np.clip(np.round(out.real), -2048, 2047).astype(int)
    im = np.clip(np.round(out.imag), -2048, 2047).astype(int)
    return re + 1j * im


def line(restart, code, valid, x=None, y=None, slots=0):
    words = [int(restart), int(code), int(valid)]
    for s in range(slots):
        if x is None or s >= x.size:
            words += [0, 0, 0, 0]
        else:
            words += [int(x[s].real), int(x[s].imag), int(y[s].real), int(y[s].imag)]
    return " ".join(str(w) for w in words)


def build(p, seed, out):
    """Stimulus lines and the model's excess of every window, segment by segment."""
    rng = np.random.default_rng(seed)
    slots = p + 1
    per_window = mimo.COUPLING_SAMPLES // (max(1, p // 16) * mimo.COUPLING_TAKES)
    lines = []
    expected = []
    for index, segment in enumerate(SEGMENTS):
        beats = segment.windows * per_window
        if segment.counts == "random":
            counts = rng.choice([p - 1, p, p + 1], size=beats)
        else:
            counts = np.full(beats, p)
        stream = outputs(segment, int(counts.sum()), rng)
        check = mimo.CouplingCheck(p, segment.ratio_code / 64, segment.qpsk)
        if index > 0:
            # the last window is judged, in the mode of its segment, before the restart ends it
            lines += [line(0, SEGMENTS[index - 1].code, 0, slots=slots)] * IDLE
            lines.append(line(1, segment.code, 0, slots=slots))
        pos = 0
        for count in counts:
            beat = stream[:, pos:pos + count]
            lines.append(line(0, segment.code, 1, beat[0], beat[1], slots))
            excess = check.beat(beat)
            if excess is not None:
                expected.append((index, excess))
            pos += count
    (out / "xcorr_stim.txt").write_text("\n".join(lines) + "\n")
    return expected


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    out = sim.build_dir(f"mimo/xcorr_p{args.p}_s{args.seed}")
    expected = build(args.p, args.seed, out)
    ok, output = sim.simulate([ROOT / "rtl/common/common.f", ROOT / "rtl/mimo/mimo.f", HERE / "tb_xcorr.f"],
                              "tb_gsv_adapt_xcorr", seed=args.seed, plusargs=[f"dir={out}"],
                              params={"P": args.p}, log=out / "sim.log")
    print(output[-1500:])
    if not ok:
        print("simulation failed")
        sys.exit(1)

    verdicts = [int(words[2]) for words in
                (text.split() for text in (out / "xcorr_log.txt").read_text().splitlines())
                if words and words[0] == "window"]
    errors = []
    if len(verdicts) != len(expected):
        errors.append(f"{len(verdicts)} windows judged, the model has {len(expected)}")

    limit = mimo.COUPLING_LIMIT
    for index, segment in enumerate(SEGMENTS):
        rows = [(excess, verdict) for (seg, excess), verdict in zip(expected, verdicts) if seg == index]
        if not rows:
            errors.append(f"{segment.name}: no windows")
            continue
        excess = np.array([row[0] for row in rows])
        rtl = np.array([row[1] for row in rows])
        model = excess > limit
        judged = np.abs(excess - limit) > GUARD * limit
        differ = int(np.count_nonzero(judged & (rtl != model)))
        print(f"{segment.name}: {len(rows)} windows, model excess {excess.min():+.4f} to {excess.max():+.4f}, "
              f"model coupled {int(model.sum())}, design coupled {int(rtl.sum())}, "
              f"{int(np.count_nonzero(~judged))} within the guard band, {differ} differ")
        if segment.coupled and not model.all():
            errors.append(f"{segment.name}: the model reads {int(np.count_nonzero(~model))} windows not coupled")
        if not segment.coupled and model.any():
            errors.append(f"{segment.name}: the model reads {int(model.sum())} windows coupled")
        if differ:
            errors.append(f"{segment.name}: {differ} verdicts differ from the model")

    for message in errors:
        print("ERROR:", message)
    print("CHECK FAILED" if errors else "CHECK PASSED")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
