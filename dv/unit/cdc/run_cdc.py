#!/usr/bin/env python3
# =============================================================================
# run_cdc.py : compensator test against the NumPy overlap-save model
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
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
import sim  # noqa: E402
import cdc_model as model  # noqa: E402

HERE = Path(__file__).resolve().parent
SQNR_MIN = 35.0

# Error mean per block and component
# The last inverse stage halves with rounding to even, so three outputs in four
# are even and 3/32 of them sit on a tie of round(data / 16). Half up, the ties
# add 3/64 LSB to the mean. The bound adds five standard errors of the block's
# own error for noise.
BIAS_TIES = 3.0 / 64
BIAS_SIGMAS = 5.0


class Scenario:
    def __init__(self, p, cycles):
        self.p = p
        self.fft_t = model.NFFT // (4 * p)
        self.cycles = cycles
        self.rst_n = np.ones(cycles, dtype=int)
        self.hard_rst_n = np.ones(cycles, dtype=int)
        self.valid = np.zeros(cycles, dtype=int)
        self.blk_start = np.zeros(cycles, dtype=int)
        self.set = np.zeros(cycles, dtype=int)
        self.scan = np.zeros(cycles, dtype=int)
        self.gen = {}  # cycle -> (bank, disp, scale)
        self.hard_rst_n[:4] = 0

    def datapath_rst_n(self, c):
        return int(self.rst_n[c] and self.hard_rst_n[c])

    def traffic(self, first, blocks, sets):
        for b in range(blocks):
            start = first + b * self.fft_t
            self.blk_start[start] = 1
            self.valid[start:start + self.fft_t] = 1
            self.set[start:start + self.fft_t] = sets[b]
        return [first + b * self.fft_t for b in range(blocks)]


def write_stimulus(path, scenario, x, y):
    two_p = 2 * scenario.p
    with open(path, "w") as handle:
        for c in range(scenario.cycles):
            bank, disp, scale = scenario.gen.get(c, (0, 0, 0))
            handle.write(f"{scenario.datapath_rst_n(c)} {scenario.valid[c]} "
                         f"{scenario.blk_start[c]} {scenario.set[c]} {int(c in scenario.gen)} "
                         f"{bank} {disp} {scale} {scenario.scan[c]} {scenario.hard_rst_n[c]}\n")
            parts = []
            for pol in (x, y):
                seg = pol[c * two_p:(c + 1) * two_p]
                parts += [f"{int(v.real)} {int(v.imag)}" for v in seg]
            handle.write(" ".join(parts) + "\n")


def expected_sideband(scenario):
    """Output sideband per cycle: the input sideband delayed by the unit latency.

    A bank is ready from the cycle after its generation completes until a hard
    reset or the next generation into it starts. A datapath reset aborts a
    generation and leaves the ready flags alone.
    """
    latency = model.unit_latency(scenario.p)
    gen_latency = model.gen_latency(scenario.p)
    framer = model.Framer(scenario.p)
    line = [None] * latency
    rows = []
    ready = [False, False]
    pending = None  # (bank, cycle the flag is set)
    for c in range(scenario.cycles):
        head = line[-1]
        rows.append((-1, 0, 0) if head is None else head)
        if not scenario.hard_rst_n[c]:
            ready = [False, False]
        if pending is not None and pending[1] == c and scenario.hard_rst_n[c]:
            ready[pending[0]] = True
            pending = None
        if not scenario.datapath_rst_n(c):
            framer.reset()
            line = [(0, 0, 0)] * latency
            pending = None
        else:
            primed = framer.step(scenario.blk_start[c], scenario.scan[c],
                                 ready[scenario.set[c]])
            entry = (int(scenario.valid[c] and primed), int(scenario.blk_start[c]),
                     int(scenario.set[c]))
            line = [entry] + line[:-1]
            if c in scenario.gen:
                bank = scenario.gen[c][0]
                ready[bank] = False
                pending = (bank, c + gen_latency + 1)
    return rows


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
    scale = model.SCALE_DEFAULT
    rng = np.random.default_rng(args.seed)
    budget = 8 * fft_t
    first = budget + 16
    banks = {}   # bank -> list of (cycle written from, disp, scale)

    # Schedule
    if args.scenario == "sqnr":
        blocks = 10
        cycles = first + blocks * fft_t + latency + 2 * fft_t
        scenario = Scenario(p, cycles)
        scenario.gen[6] = (0, args.disp, scale)
        starts = scenario.traffic(first, blocks, [0] * blocks)
        channel_disp = args.disp
    elif args.scenario == "commit":
        gen_b = first + 2 * fft_t + 5
        switch_1 = (gen_b + budget - first) // fft_t + 1
        clear = switch_1 + (latency + fft_t) // fft_t + 1
        gen_c = first + clear * fft_t + 7
        switch_2 = (gen_c + budget - first) // fft_t + 1
        blocks = switch_2 + 3
        sets = [0] * switch_1 + [1] * (switch_2 - switch_1) + [0] * (blocks - switch_2)
        cycles = first + blocks * fft_t + latency + 2 * fft_t
        scenario = Scenario(p, cycles)
        scenario.gen[6] = (0, 20000, scale)
        scenario.gen[gen_b] = (1, -45000, scale)
        scenario.gen[gen_c] = (0, 60000, 1700)
        starts = scenario.traffic(first, blocks, sets)
        channel_disp = 0
    elif args.scenario == "scan":
        scan_first = 2
        blocks = scan_first + args.scan_blocks + 4
        cycles = first + blocks * fft_t + latency + 2 * fft_t + 600
        scenario = Scenario(p, cycles)
        scenario.gen[6] = (0, args.disp, scale)
        starts = scenario.traffic(first, blocks, [0] * blocks)
        scan_starts = starts[scan_first:scan_first + args.scan_blocks]
        for start in scan_starts:
            scenario.scan[start:start + fft_t] = 1
        channel_disp = args.disp
    elif args.scenario in ("soft", "hard"):
        blocks = 12 + latency // fft_t
        cycles = first + blocks * fft_t + latency + 2 * fft_t
        scenario = Scenario(p, cycles)
        scenario.gen[6] = (0, args.disp, scale)
        starts = scenario.traffic(first, blocks, [0] * blocks)
        reset_at = first + latency + 4 * fft_t + 23
        if args.scenario == "soft":
            scenario.rst_n[reset_at:reset_at + 37] = 0
        else:
            scenario.hard_rst_n[reset_at:reset_at + 37] = 0
        channel_disp = args.disp
    elif args.scenario == "flip":
        # Bank 1 is written from gen_at, bank 0 never. The last block that starts
        # before bank 1 is ready and the first block after it are of the wrong
        # set, so only the later blocks of set 1 pass.
        start = 20
        gen_at = 100
        ready_at = gen_at + model.gen_latency(p) + 1
        last_early = (ready_at - 1 - start) // fft_t
        blocks = last_early + 7
        sets = [1 if b < 2 else 0 for b in range(last_early)] + [1, 0] + [1] * 5
        cycles = start + blocks * fft_t + latency + 2 * fft_t
        scenario = Scenario(p, cycles)
        scenario.gen[gen_at] = (1, args.disp, scale)
        starts = scenario.traffic(start, blocks, sets)
        channel_disp = args.disp
    else:
        blocks = 16
        cycles = first + blocks * fft_t + latency + 2 * fft_t
        scenario = Scenario(p, cycles)
        scenario.gen[6] = (0, -30000, scale)
        starts = scenario.traffic(first, blocks, [0] * blocks)
        reset_at = first + 5 * fft_t + 23
        scenario.rst_n[reset_at:reset_at + 37] = 0
        scenario.gen[reset_at + 37] = (1, 12345, scale)
        channel_disp = -30000

    # Bank contents by cycle, a block uses the contents of its own set
    history = sorted(scenario.gen.items())

    def taps_for(block_cycle, bank):
        disp_scale = None
        for cycle, (gen_bank, disp, gen_scale) in history:
            if gen_bank == bank and cycle < block_cycle:
                disp_scale = (disp, gen_scale)
        return model.coefficients(*disp_scale)

    samples = cycles * 2 * p
    x, y = model.line_signal(rng, samples, channel_disp, args.offset * 1e9, scale,
                             angle=np.radians(args.angle), dgd=args.dgd * 1e-12 * model.FS)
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
    write_stimulus(stim, scenario, x, y)
    with open(expect, "w") as handle:
        for row in expected_sideband(scenario):
            handle.write(f"{row[0]} {row[1]} {row[2]}\n")
    if out.exists():
        out.unlink()

    filelist = work / "tb.f"
    filelist.write_text(f"{HERE / 'tb_cdc.sv'}\n")
    ok, output = sim.simulate(
        [sim.ROOT / "rtl/common/common.f", sim.ROOT / "rtl/cdc/cdc.f", filelist], "tb_cdc",
        seed=args.seed, params={"P": p, "CYCLES": cycles},
        plusargs=[f"stim={stim}", f"expect={expect}", f"out={out}", f"scan={scan_out}",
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
        taps = taps_for(block_cycle, bank)
        first_sample = block_cycle * 2 * p
        rtl = got[out_cycle:out_cycle + fft_t]
        signal = 0.0
        error = 0.0
        for pol, record in enumerate((x, y)):
            reference = model.overlap_save_block(record, first_sample, taps)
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
    rows = expected_sideband(scenario)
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
    if failed:
        print("FAIL")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
