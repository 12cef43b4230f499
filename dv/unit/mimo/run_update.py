#!/usr/bin/env python3
# =============================================================================
# run_update.py : tap accumulators, rounding and leakage on given gradients
# =============================================================================

import argparse
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import sim  # noqa: E402
from gsvmodel import equalizer  # noqa: E402
from gsvmodel import taps_fixed as tf  # noqa: E402

ADAPT_CMA, ADAPT_RDE, ADAPT_DD = 1, 2, 3
FLUSH = 8
RDE_STEP = 8
START_TAPS = [7, -4, -65, 148, -19, -470, 1100, 2702, 1100, -470, -19, 148, -65, -4, 7]
WARMUP = 12


# -----------------------------------------------------------------------------
# Stimulus: phases of controls and gradients
# -----------------------------------------------------------------------------
def phases(p):
    """(cycles, beat every n, mode, mode_y, cma_step, dd_step, acc_beats, leak, half_taps,
    cma_fast, gradient scale) per phase."""
    return [
        (400, 1, ADAPT_DD, ADAPT_DD, 8, 10, 8, 0, 15, 0, 2**12),
        (300, 1, ADAPT_RDE, ADAPT_CMA, 8, 10, 1, 18, 15, 1, 2**14),
        (200, 2, ADAPT_RDE, ADAPT_CMA, 3, 12, 2, 3, 15, 0, 2**10),
        (200, 1, ADAPT_DD, ADAPT_DD, 0, 0, 1, 1, 10, 0, 2**31),
        (300, 1, ADAPT_DD, ADAPT_DD, 15, 15, 1, 6, 15, 0, 0),
        (200, 3, ADAPT_DD, ADAPT_CMA, 8, 10, 0, 31, 12, 1, 2**20),
    ]


def write_stimulus(p, seed, out):
    rng = np.random.default_rng(seed)
    lines = []
    ctrl_rows = []
    grads = []
    beats = []
    for cycles, every, mode, mode_y, cma_step, dd_step, acc, leak, half, fast, scale in phases(p):
        for c in range(cycles):
            reinit = int(len(lines) == 0)
            beat = int(len(lines) >= WARMUP and c % every == 0)
            if scale >= 2**31:
                g = rng.integers(-2**31, 2**31, size=(2, 4, 31))
            elif scale:
                # small gradients in multiples of 8, as DD errors give
                g = 8 * rng.integers(-scale, scale + 1, size=(2, 4, 31))
            else:
                g = np.zeros((2, 4, 31), dtype=np.int64)
            ctrl = [beat, mode, mode_y, cma_step, dd_step, acc, leak, half, fast, reinit]
            words = ctrl + [int(v) for f in range(4) for i in range(31) for v in (g[0, f, i], g[1, f, i])]
            lines.append(" ".join(str(w) for w in words))
            ctrl_rows.append(ctrl)
            grads.append(g)
            beats.append(beat)
    (out / "update_stim.txt").write_text("\n".join(lines) + "\n")
    return ctrl_rows, grads


# -----------------------------------------------------------------------------
# Model of the block schedule and the accumulators, from the datasheet
# -----------------------------------------------------------------------------
def model(ctrl_rows, grads, p, gear0, gear_updates):
    err_slots = equalizer.err_slots(p)
    start = np.zeros((4, 31), dtype=np.int64)
    start[0, 8:23] = START_TAPS
    start[3, 8:23] = START_TAPS
    acc = [np.zeros((4, 31), dtype=np.int64), np.zeros((4, 31), dtype=np.int64)]
    history = []        # accumulator (re, im) during each cycle
    changes = []        # accumulators after each change
    pending = {}        # add cycle -> (delta re, delta im, mask, k)
    flush = 0
    beats = 0
    gear = gear0
    gear_count = 0
    prev_mode = 0
    n = len(ctrl_rows)
    for j in range(n + 8):
        # after the stimulus the testbench keeps the last controls without beats
        row = ctrl_rows[j] if j < n else [0] + ctrl_rows[-1][1:9] + [0]
        beat, mode, mode_y, cma_step, dd_step, acc_beats, leak, half, fast, reinit = row
        history.append((acc[0].copy(), acc[1].copy()))
        new = None
        finish = False
        mode_change = mode != prev_mode
        prev_mode = mode
        stop = reinit or flush or mode_change
        if reinit:
            new = [start << tf.FRAC, np.zeros((4, 31), dtype=np.int64)]
            pending.clear()
        elif j in pending and not stop:
            k_out, mask, round_re, round_im = pending.pop(j)
            # the leak term is formed in the cycle before the add, with that cycle's shift
            before = history[j - 1]
            leak_before = ctrl_rows[min(j - 1, n - 1)][6]
            new = []
            for part, grad in ((0, round_re), (1, round_im)):
                step = tf.update(acc[part], grad, k_out, leak_before, acc_before=before[part],
                                 mask=mask)
                new.append(step)
            finish = True
        block_end = beat and flush == 0 and beats + 1 >= max(acc_beats, 1)
        if block_end and not stop:
            k_out = []
            for out_mode in (mode, mode_y):
                # in DD both outputs take the DD step, and the CMA flag only acts outside DD
                if mode == ADAPT_DD:
                    step = dd_step
                else:
                    step = {ADAPT_CMA: cma_step, ADAPT_RDE: RDE_STEP}[out_mode]
                flag = int(fast and out_mode == ADAPT_CMA and mode != ADAPT_DD)
                k_out.append(tf.shift_k(step, gear, flag, err_slots))
            mask = np.abs(np.arange(31) - 15) <= half
            pending[j + 3] = (k_out, mask, grads[j][0], grads[j][1])
        # counters at the end of cycle j
        if stop:
            beats = 0
            pending.clear()
        elif block_end:
            beats = 0
        elif beat:
            beats = min(beats + 1, 255)
        if finish and gear != 0:
            if gear_count + 1 >= gear_updates:
                gear -= 1
                gear_count = 0
            else:
                gear_count += 1
        if reinit or mode_change:
            gear = gear0
            gear_count = 0
        flush = FLUSH if reinit or mode_change else max(flush - 1, 0)
        if new is not None:
            acc = new
            changes.append((new[0].copy(), new[1].copy()))
    return changes


def read_dump(path):
    rows = []
    for line in path.read_text().splitlines():
        values = np.array([int(v) for v in line.split()[1:]], dtype=np.int64).reshape(4, 31, 2)
        rows.append((values[:, :, 0], values[:, :, 1]))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--gear", type=int, default=2)
    parser.add_argument("--gear-updates", type=int, default=40)
    args = parser.parse_args()

    out = sim.build_dir(f"mimo/update_p{args.p}_s{args.seed}")
    ctrl_rows, grads = write_stimulus(args.p, args.seed, out)
    ok, output = sim.simulate([ROOT / "rtl/common/common.f", ROOT / "rtl/mimo/mimo.f",
                               HERE / "tb_update.f"], "tb_gsv_adapt_update", seed=args.seed,
                              plusargs=[f"dir={out}", f"gear={args.gear}",
                                        f"gear_updates={args.gear_updates}"],
                              params={"P": args.p}, log=out / "sim.log")
    print(output[-2000:])
    if not ok:
        print("simulation failed")
        sys.exit(1)

    expect = model(ctrl_rows, grads, args.p, args.gear, args.gear_updates)
    got_acc = read_dump(out / "update_acc.txt")
    got_taps = read_dump(out / "update_taps.txt")
    errors = 0
    if len(got_acc) != len(expect):
        print(f"ERROR: {len(got_acc)} accumulator changes, model {len(expect)}")
        errors += 1
    for n, (got, want) in enumerate(zip(got_acc, expect)):
        for part in range(2):
            if not np.array_equal(got[part], want[part]):
                where = np.argwhere(got[part] != want[part])[0]
                if errors < 10:
                    print(f"ERROR: change {n} part {part} filter {where[0]} tap {where[1]}: "
                          f"{got[part][tuple(where)]}, model {want[part][tuple(where)]}")
                errors += 1
    if len(got_taps) != len(expect):
        print(f"ERROR: {len(got_taps)} tap loads, model {len(expect)}")
        errors += 1
    for n, (got, want) in enumerate(zip(got_taps, expect)):
        for part in range(2):
            if not np.array_equal(got[part], tf.rounded_taps(want[part])):
                if errors < 10:
                    print(f"ERROR: tap load {n} part {part} differs from the rounded accumulators")
                errors += 1

    # the leak must have acted, and the fraction bits must have held sub-LSB updates
    leaked = sum(1 for row in ctrl_rows if row[6])
    fractions = sum(int(np.count_nonzero(want[0] & 0xFFFF)) for want in expect)
    print(f"{len(expect)} accumulator changes checked, {leaked} cycles with leakage, "
          f"{fractions} accumulators with fraction bits set")
    if not expect or fractions == 0:
        print("ERROR: nothing was checked")
        errors += 1
    print("CHECK PASSED" if errors == 0 else "CHECK FAILED")
    sys.exit(0 if errors == 0 else 1)


if __name__ == "__main__":
    main()
