# =============================================================================
# fe.py : front-end unit stimulus and expected results
# =============================================================================

from pathlib import Path

import numpy as np

from .. import channel, fe, tx

LATENCY = 13
BLOCK_SAMPLES = 2048
# Beats without a block start for the 32-bit power accumulator to saturate
LIMIT_PAUSE = 4600


# -----------------------------------------------------------------------------
# Line signal
# -----------------------------------------------------------------------------
def signal(rng, p, cycles, seed):
    """ADC lanes with lane DC, IQ imbalance, skew and a power burst.

    The clock offset is left out, because it adds nothing to a bit-exact check
    and its resampler takes most of the generation time.
    """
    n = 2 * p * cycles
    frame = tx.Frame(64, 16)
    frames = -(-(n + 4096) // (2 * frame.length))
    burst = [2 * p * (cycles // 3), 2 * p * 20, 4.0]
    link = channel.Link(dispersion=float(rng.uniform(-60000, 60000)), dgd=float(rng.uniform(0, 40)),
                        linewidth=300e3, freq_offset=float(rng.uniform(-3e9, 3e9)), snr=20.0,
                        adc_rms=float(rng.uniform(25, 45)),
                        iq_gain=tuple(float(v) for v in rng.uniform(0.7, 1.3, 2)),
                        iq_phase=tuple(float(v) for v in rng.uniform(-17, 17, 2)),
                        lane_skew=tuple(float(v) for v in rng.uniform(-2, 2, 4)),
                        lane_dc=tuple(float(v) for v in rng.uniform(-8, 8, 4)),
                        transients=[burst])
    capture = channel.run(channel.Case("fe", seed=seed, frames=frames, frame=frame, link=link))
    return capture.lanes[:, :n]


def limit_signal(p, cycles, seed):
    """ADC lanes that drive every clamp of the front end, in four links.

    The first clips at full scale on every lane, so that the block power
    saturates while block starts pause. The IQ imbalance of the second and the
    last puts the Gram-Schmidt coefficients past their limits, one with a
    positive and one with a negative correlation. The third is almost silent
    and starves the AGC, and a burst in the last overloads it.
    """
    n = 2 * p
    full = LIMIT_PAUSE + 200
    rest = (cycles - full) // 10
    frame = tx.Frame(64, 16)
    links = [
        (full, dict(adc_rms=2000.0)),
        (2 * rest, dict(adc_rms=30.0, iq_gain=(2.4, 0.2), iq_phase=(80.0, 0.0))),
        (4 * rest, dict(adc_rms=0.6)),
        (cycles - full - 6 * rest, dict(adc_rms=30.0, iq_gain=(2.4, 4.0), iq_phase=(-80.0, 0.0),
                                        transients=[[n * rest, n * 40, 4.0]])),
    ]
    parts = []
    for index, (beats, settings) in enumerate(links):
        frames = -(-(n * beats + 4096) // (2 * frame.length))
        link = channel.Link(snr=20.0, lane_dc=(5.0, -5.0, 3.0, -3.0), **settings)
        case = channel.Case("fe_limits", seed=seed + index, frames=frames, frame=frame, link=link)
        parts.append(channel.run(case).lanes[:, :n * beats])
    return np.concatenate(parts, axis=1)


# -----------------------------------------------------------------------------
# Schedule
# -----------------------------------------------------------------------------
def random_bank_set(rng, limits=False):
    skew = [int(v) for v in rng.integers(-140, 141, size=4)]
    if rng.random() < 0.3:
        skew[int(rng.integers(4))] = int(rng.choice([-128, 128, 0]))
    target = rng.integers(12000, 30000)
    if limits:
        # Skewed lanes would decorrelate I and Q and hide the imbalance
        skew = [int(v) for v in rng.integers(-4, 5, size=4)]
        target = rng.integers(50000, 65536)
    return {"skew": skew, "dc_shift": int(rng.integers(1, 7)), "agc_target": int(target)}


def generate(p, seed, out, cycles=3000, limits=False):
    """Write the control rows, lane files and expected results; return the counts.

    With limits set, the lanes come from limit_signal, the loops run at their
    fastest shifts, and block starts pause for long enough that the block
    power and its accumulator saturate.
    """
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    n = 2 * p
    lt = n.bit_length() - 1
    blk_beats = BLOCK_SAMPLES // n

    samples = limit_signal(p, cycles, seed) if limits else signal(rng, p, cycles, seed)
    bank = [random_bank_set(rng, limits), random_bank_set(rng, limits)]
    tag = 0
    flip_cycle = -1000

    def span(fraction_a, fraction_b):
        return range(int(cycles * fraction_a), int(cycles * fraction_b))

    hold_span = span(0.22, 0.26)
    gsop_off = span(0.33, 0.36)
    dc_off = span(0.43, 0.45)
    agc_off = span(0.50, 0.52)
    gap_burst = span(0.72, 0.73)
    reset_at = (int(cycles * (0.61 if limits else 0.6)) // blk_beats) * blk_beats + blk_beats // 2
    reset_span = range(reset_at, reset_at + 3)
    ctrl_base = {"gsop_shift": int(rng.integers(2, 6)), "agc_shift": int(rng.integers(2, 5))}
    pause = range(0)
    if limits:
        ctrl_base = {"gsop_shift": 0, "agc_shift": 0}
        pause = range(100, 100 + LIMIT_PAUSE)

    # The ADC streamer sends the next lane line on every valid beat only, so
    # the samples of invalid beats are never sent and the model sees zeros.
    rows = []
    sent = 0
    for c in range(cycles):
        rst_n = c >= 3 and c not in reset_span
        blk_start = c % blk_beats == 0 and c not in pause
        if blk_start and rng.random() < 0.5:
            tag ^= 1
            flip_cycle = c
        if c - flip_cycle == 40:
            bank[tag ^ 1] = random_bank_set(rng, limits)
        valid = not (c in gap_burst or rng.random() < 0.04)
        ctrl = dict(ctrl_base)
        ctrl["hold"] = c in hold_span
        ctrl["dc_en"] = c not in dc_off
        ctrl["gsop_en"] = c not in gsop_off
        ctrl["agc_en"] = c not in agc_off
        lanes = np.zeros((4, n), dtype=np.int64)
        if valid:
            lanes = samples[:, sent * n:(sent + 1) * n]
            sent += 1
        rows.append((rst_n, fe.Beat(valid, blk_start, tag, ctrl, lanes, [dict(bank[0]), dict(bank[1])])))
    channel.write_lanes(samples[:, :sent * n], out, p)

    # -------------------------------------------------------------------------
    # Model, one segment per reset
    # -------------------------------------------------------------------------
    expect, powers, gains = [], [], []
    gaps = 0
    model = None
    beat_cycles = []
    for c, (rst_n, beat) in enumerate(rows):
        if not rst_n:
            model = None
            gains.append(None)
            continue
        if model is None:
            model = fe.FrontEnd(p)
            beat_cycles = []
        result = model.step(beat)
        beat_cycles.append(c)
        if not beat.valid:
            gaps += 1
        flushed = any(not rows[r][0] for r in range(c, min(c + LATENCY, cycles)))
        if beat.valid and not flushed and c + LATENCY <= cycles:
            expect.append((beat.blk_start, beat.set, result))
        # a reset before the blk_start beat reaches the power stage loses its result
        lost = any(not rows[r][0] for r in range(c, min(c + 3 + lt, cycles)))
        if not lost and c + 4 + lt <= cycles:
            powers.extend(power[1:] for power in model.powers)
        model.powers.clear()
        # gain in the next cycle shows the updates of beats LT + 17 cycles older
        done = sum(1 for bc in beat_cycles if bc <= c + 1 - 17 - lt)
        agc = model.agc[done]
        gains.append((int(agc[0] >> 12), int(agc[1] >> 12)))

    # -------------------------------------------------------------------------
    # Files
    # -------------------------------------------------------------------------
    with open(out / "stim.hex", "w") as f:
        for rst_n, beat in rows:
            word = int(rst_n) | int(beat.valid) << 1 | int(beat.blk_start) << 2
            word |= beat.set << 3 | int(beat.ctrl["hold"]) << 4
            word |= int(beat.ctrl["dc_en"]) << 5 | int(beat.ctrl["gsop_en"]) << 6
            word |= int(beat.ctrl["agc_en"]) << 7
            word |= beat.ctrl["gsop_shift"] << 8 | beat.ctrl["agc_shift"] << 12
            for s in range(2):
                base = 16 + 56 * s
                for lane in range(4):
                    word |= (beat.bank[s]["skew"][lane] & 0x1FF) << (base + 9 * lane)
                word |= beat.bank[s]["dc_shift"] << (base + 36)
                word |= beat.bank[s]["agc_target"] << (base + 40)
            f.write(f"{word:x}\n")
    with open(out / "expect.hex", "w") as f:
        for blk_start, tag_out, data in expect:
            word = int(blk_start) | tag_out << 1
            for i, v in enumerate(data.reshape(-1)):
                word |= (int(v) & 0x3FF) << (2 + 10 * i)
            f.write(f"{word:x}\n")
    with open(out / "power.hex", "w") as f:
        for px, py in powers:
            f.write(f"{py << 16 | px:x}\n")
    with open(out / "gain.hex", "w") as f:
        for g in gains:
            f.write("0\n" if g is None else f"{1 << 32 | g[1] << 16 | g[0]:x}\n")
    (out / "counts.txt").write_text(f"{cycles} {len(expect)} {len(powers)} {gaps}\n")
    return cycles, len(expect), len(powers), gaps
