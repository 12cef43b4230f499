#!/usr/bin/env python3
# =============================================================================
# run_mimo.py : MIMO filter bit-exact test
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
from gsvmodel import mimo  # noqa: E402

NUM_TAPS = list(range(7, 32, 2))


def random_taps(rng):
    scale = rng.choice([8192, 1024, 128])
    re = rng.integers(-scale, scale, size=4 * mimo.MAX_TAPS)
    im = rng.integers(-scale, scale, size=4 * mimo.MAX_TAPS)
    return np.clip(re, -8192, 8191), np.clip(im, -8192, 8191)


def write_stimulus(args, out):
    """Random beats, loads and resets with the outputs of the filter model."""
    p = args.p
    slots = p + 1
    rng = np.random.default_rng(args.seed)
    model = mimo.BeatFilter()
    stim_lines = []
    tap_lines = []
    beats = []  # (cycle, count, seq, err, out_re, out_im)
    resets = []

    num_taps = [31, 7]
    nt_order = [list(rng.permutation(NUM_TAPS)), list(rng.permutation(NUM_TAPS))]
    bank_set = 0
    seq = 0
    burst = []
    reset_at = {args.cycles // 2, args.cycles // 2 + 1}

    for cycle in range(args.cycles):
        rst = cycle < 4 or cycle in reset_at
        drain = cycle >= args.cycles - mimo.LATENCY - 4

        # bank and set changes, every tap count in both banks
        if cycle % max(1, min(23, args.cycles // 40)) == 0:
            bank = rng.integers(0, 2)
            if nt_order[bank]:
                num_taps[bank] = int(nt_order[bank].pop())
        if cycle % 37 == 0:
            bank_set ^= 1

        # 127/129 style bursts mixed with random counts
        if not burst and rng.random() < 0.1:
            burst = [p - 1, p + 1] * int(rng.integers(2, 5))
        count = burst.pop(0) if burst else int(rng.choice([p - 1, p, p + 1]))
        valid = int(not drain and rng.random() < 0.9)

        load = 0
        offset = 0
        if not drain and (cycle % 17 == 5 or (cycle % 17 == 6 and rng.random() < 0.5)
                          or rng.random() < 0.03):
            load = 1
            offset = int(rng.integers(-4, 5))

        x = rng.integers(-512, 512, size=(slots, 2, 2))
        y = rng.integers(-512, 512, size=(slots, 2, 2))
        err = 0
        if valid:
            for s in rng.choice(count, size=2, replace=False):
                err |= 1 << int(s)

        line = [int(rst), valid, bank_set, count, load, offset, num_taps[0], num_taps[1],
                seq, f"{err:x}"]
        for s in range(slots):
            for j in range(2):
                line += [int(x[s, j, 0]), int(x[s, j, 1]), int(y[s, j, 0]), int(y[s, j, 1])]
        stim_lines.append(" ".join(v if isinstance(v, str) else str(int(v)) for v in line))

        if rst:
            model.reset()
            resets.append(cycle)
            seq = (seq + 1) % 256
            continue
        if load:
            t_re, t_im = random_taps(rng)
            tap_lines.append(" ".join(str(int(v)) for v in np.concatenate([t_re, t_im])))
            model.load(t_re, t_im, offset)
        if valid:
            o_re, o_im = model.beat(count, num_taps[bank_set], x[:, :, 0], x[:, :, 1],
                                    y[:, :, 0], y[:, :, 1])
            beats.append((cycle, count, seq, err, o_re, o_im))
        seq = (seq + 1) % 256

    # a reset at cycle r drops the beats of cycles r - mimo.LATENCY + 1 to r
    exp_lines = []
    kept = 0
    for cycle, count, seq_tag, err, o_re, o_im in beats:
        if any(cycle <= r < cycle + mimo.LATENCY for r in resets):
            continue
        kept += 1
        line = [count, seq_tag, f"{err:x}"]
        for s in range(count):
            line += [int(o_re[s, 0]), int(o_im[s, 0]), int(o_re[s, 1]), int(o_im[s, 1])]
        exp_lines.append(" ".join(v if isinstance(v, str) else str(int(v)) for v in line))

    (out / "mimo_stim.txt").write_text("\n".join(stim_lines) + "\n")
    (out / "mimo_taps.txt").write_text("\n".join(tap_lines) + "\n")
    (out / "mimo_exp.txt").write_text("\n".join(exp_lines) + "\n")
    print(f"{args.cycles} cycles, {len(tap_lines)} loads, {kept} expected beats")
    if args.all_taps and any(nt_order):
        return False
    return True




def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=700)
    parser.add_argument("--randinit", action="store_true")
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--all-taps", type=int, default=1, help="require every tap count")
    args = parser.parse_args()

    out = sim.build_dir(f"mimo/filter_p{args.p}_s{args.seed}")
    if not write_stimulus(args, out):
        print("not every tap count was used")
        sys.exit(1)
    ok, output = sim.simulate([ROOT / "rtl/common/common.f", ROOT / "rtl/mimo/mimo.f",
                               HERE / "tb_mimo.f"], "tb_gsv_mimo", seed=args.seed,
                              plusargs=[f"dir={out}"], params={"P": args.p},
                              randinit="gsv_mimo" if args.randinit else None,
                              log=out / "sim.log")
    sim.main_exit(ok, output)


if __name__ == "__main__":
    main()
