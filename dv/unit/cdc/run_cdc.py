#!/usr/bin/env python3
# =============================================================================
# run_cdc.py : compensator test against the overlap-save reference
# =============================================================================
"""usage: run_cdc.py SCENARIO [--p N] [--disp PS_NM] [--offset GHZ] [--seed N] [--randinit]

Scenarios:
  sqnr    one bank, steady traffic, SQNR of every block against the model
  commit  three dispersion commits under traffic, each block with its own set
  reset   reset in mid-traffic, then traffic and a generation right after it
  scan    blind scan over a dispersed signal, metric and peak against the model
  soft    datapath reset in mid-traffic and no generation after it, the bank stays ready
  hard    hard reset in mid-traffic and no generation after it, the output stays invalid
  flip    no bank ready after reset, one generation and a set flip to it
"""

import argparse
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import sim  # noqa: E402
from gsvmodel import cdfilter as model  # noqa: E402
from gsvmodel.unit import cdc as stimulus  # noqa: E402

HERE = Path(__file__).resolve().parent
SQNR_MIN = 35.0

# Error mean per block and component
# The last inverse stage halves with rounding to even, so three outputs in four
# are even and 3/32 of them sit on a tie of round(data / 16). Half up, the ties
# add 3/64 LSB to the mean. The bound adds five standard errors of the block's
# own error for noise.
BIAS_TIES = 3.0 / 64
BIAS_SIGMAS = 5.0


def read_output(path, p):
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = [int(v) if v.lstrip("-").isdigit() else 0 for v in line.split()]
            rows.append(fields)
    data = np.array(rows, dtype=np.int64)
    sideband = data[:, :3]
    samples = data[:, 3:].reshape(len(rows), 2, 2 * p, 2)
    return sideband, samples[..., 0] + 1j * samples[..., 1]


def check_scan(path, records, starts, disp, scale):
    """Peak and metric read back against the model; returns True on failure."""
    peaks = []
    metric = {}
    for line in open(path):
        kind, first, second = line.split()
        if kind == "peak":
            peaks.append((int(first), int(second)))
        else:
            metric[int(first)] = int(second)
    if len(peaks) != 1 or len(metric) != model.NFFT // 8:
        print(f"FAIL: {len(peaks)} scan results and {len(metric)} metrics read back")
        return True
    got = np.array([metric[m] for m in range(len(metric))], dtype=float)
    expected = model.scan_metric(records, starts)
    peak, peak_metric = peaks[0]
    best = int(np.argmax(expected))
    error = np.sqrt(np.mean((got - expected) ** 2)) / np.sqrt(np.mean(expected ** 2))
    target = model.scan_candidate(disp, scale)
    distance = min((peak - target) % len(got), (target - peak) % len(got))
    print(f"scan: peak {peak} (metric {peak_metric}), model peak {best}, candidate for "
          f"{disp} ps/nm is {target}, metric error {100 * error:.2f} % rms")
    failed = False
    if expected[peak] < 0.98 * expected[best]:
        print("FAIL: peak differs from the model's")
        failed = True
    if peak_metric != metric[peak] or int(np.argmax(got)) != peak:
        print("FAIL: reported peak disagrees with the metrics read back")
        failed = True
    if distance > 1:
        print("FAIL: peak is not at the channel dispersion")
        failed = True
    if error > 0.02:
        print("FAIL: metric error above 2 %")
        failed = True
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=["sqnr", "commit", "reset", "scan", "soft", "hard",
                                             "flip"])
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--disp", type=int, default=60000)
    parser.add_argument("--offset", type=float, default=3.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--randinit", action="store_true")
    parser.add_argument("--unknown-idle", action="store_true",
                        help="unknown samples while the input is invalid, up to the last block")
    parser.add_argument("--scan-blocks", type=int, default=4)
    parser.add_argument("--angle", type=float, default=0.0, help="polarization rotation, degrees")
    parser.add_argument("--dgd", type=float, default=0.0, help="differential group delay, ps")
    args = parser.parse_args()

    p = args.p
    fft_t = model.NFFT // (4 * p)
    latency = model.unit_latency(p)
    scale = model.CD_SCALE_RESET
    plan = stimulus.plan(args.scenario, p, args.disp, args.scan_blocks)
    scenario, starts, scan_starts = plan.scenario, plan.starts, plan.scan_starts
    cycles = scenario.cycles

    samples = cycles * 2 * p
    x, y = stimulus.signal(args.seed, samples, plan.dispersion, args.offset * 1e9, args.angle, args.dgd)
    idle = np.repeat(scenario.valid, 2 * p) == 0
    x[idle] = 0
    y[idle] = 0

    tag = (f"cdc_{args.scenario}_p{p}_d{args.disp}_f{args.offset:g}_a{args.angle:g}"
           f"_g{args.dgd:g}_s{args.seed}")
    work = sim.build_dir("cdc") / tag
    work.mkdir(parents=True, exist_ok=True)
    stim = work / "stim.txt"
    expect = work / "expect.txt"
    out = work / "out.txt"
    scan_out = work / "scan.txt"
    stimulus.write_stimulus(stim, scenario, x, y)
    with open(expect, "w") as handle:
        for row in stimulus.expected_sideband(scenario):
            handle.write(f"{row[0]} {row[1]} {row[2]}\n")
    if out.exists():
        out.unlink()

    filelist = work / "tb.f"
    filelist.write_text(f"{HERE / 'tb_cdc.sv'}\n")
    ok, output = sim.simulate(
        [sim.ROOT / "rtl/common/common.f", sim.ROOT / "rtl/cdc/cdc.f", filelist], "tb_cdc",
        seed=args.seed, params={"P": p},
        plusargs=[f"cycles={cycles}", f"stim={stim}", f"expect={expect}", f"out={out}", f"scan={scan_out}",
                  f"scan_blocks={args.scan_blocks}", f"gen_latency={model.gen_latency(p)}"]
        + ([f"unknown_until={starts[-1]}"] if args.unknown_idle else []),
        randinit="gsv_cdc" if args.randinit else None, log=work / "sim.log")
    sys.stdout.write(output[-3000:])
    if not ok:
        print("FAIL: simulation")
        sys.exit(1)

    sideband, got = read_output(out, p)
    failed = False
    checked = 0
    total_signal = 0.0
    total_error = 0.0
    worst = None
    worst_bias = 0.0
    for block_cycle in starts:
        out_cycle = block_cycle + latency
        if out_cycle + fft_t > cycles or not np.all(sideband[out_cycle:out_cycle + fft_t, 0]):
            continue
        bank = scenario.set[block_cycle]
        taps = plan.taps_for(block_cycle, bank)
        first_sample = block_cycle * 2 * p
        rtl = got[out_cycle:out_cycle + fft_t]
        signal = 0.0
        error = 0.0
        for pol, record in enumerate((x, y)):
            reference = model.block(record, first_sample, taps)
            produced = rtl[:, pol, :].reshape(-1)
            signal += np.sum(np.abs(reference) ** 2)
            error += np.sum(np.abs(produced - reference) ** 2)

            # DC bias of the error
            for part, difference in (("I", (produced - reference).real),
                                     ("Q", (produced - reference).imag)):
                bias = np.mean(difference)
                bound = BIAS_TIES + BIAS_SIGMAS * np.std(difference) / np.sqrt(difference.size)
                worst_bias = max(worst_bias, abs(bias) / bound)
                if abs(bias) > bound:
                    print(f"FAIL: block at cycle {block_cycle}, {'XY'[pol]} {part}: error mean "
                          f"{bias:+.4f} LSB, bound {bound:.4f} LSB")
                    failed = True
        sqnr = 10 * np.log10(signal / error)
        total_signal += signal
        total_error += error
        checked += 1
        worst = sqnr if worst is None else min(worst, sqnr)
        print(f"block at cycle {block_cycle}: set {bank}, SQNR {sqnr:.2f} dB")
        if sqnr < SQNR_MIN:
            failed = True
    rows = stimulus.expected_sideband(scenario)
    expected_valid = sum(1 for c, row in enumerate(rows)
                         if row[1] == 1 and c + fft_t <= cycles
                         and all(r[0] == 1 for r in rows[c:c + fft_t]))
    if checked == 0 or checked != expected_valid:
        print(f"FAIL: {checked} blocks checked, {expected_valid} valid blocks expected")
        failed = True
    if checked:
        print(f"{checked} blocks, overall SQNR {10 * np.log10(total_signal / total_error):.2f} dB, "
              f"worst block {worst:.2f} dB (minimum {SQNR_MIN} dB)")
        print(f"largest error mean {100 * worst_bias:.0f} % of its bound "
              f"({BIAS_TIES:.4f} LSB plus {BIAS_SIGMAS:g} standard errors)")
    if args.scenario == "scan":
        failed |= check_scan(scan_out, [x, y], [s * 2 * p for s in scan_starts], args.disp, scale)
        done = [int(v) for v in re.findall(r"scan_done at cycle (\d+)", output)]
        if len(done) != 1:
            print(f"FAIL: {len(done)} scan_done pulses")
            failed = True
        else:
            last_end = scan_starts[-1] + fft_t
            print(f"scan: scan_done {done[0] - last_end} cycles after the last scanned block "
                  f"ended at the input, {done[0] - scan_starts[0]} after the first began")
    if failed:
        print("FAIL")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
