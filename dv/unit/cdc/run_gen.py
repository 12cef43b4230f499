#!/usr/bin/env python3
# =============================================================================
# run_gen.py : coefficient generation time and banks against the model
# =============================================================================
"""usage: run_gen.py [--p N] [--disp0 PS_NM] [--disp1 PS_NM] [--seed N]"""

import argparse
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import sim  # noqa: E402
from gsvmodel import cdfilter as model  # noqa: E402
from gsvmodel import tx  # noqa: E402

HERE = Path(__file__).resolve().parent
UNIT = 2 ** 14        # coefficient 1.0
PHASE_BITS = 36       # generator phase, turns
SCALE_DROP = 4        # scale LSB is 2^-40 turn
INDEX_BITS = 12       # sine table, 1/4096 turn
GAIN_FRAC = 11        # matched-filter gain, 1.0 = 2048

# The table index is within 2^-13 turn of the exact phase, the gain within half
# its LSB of the exact one, and the sine table and the product add one LSB
MODEL_BOUND = 2 * np.pi * 2.0 ** -13 * UNIT + UNIT * 2.0 ** -(GAIN_FRAC + 1) + 1
TABLE_BOUND = 0


def table_index(disp, scale):
    """Sine table index of every bin, from the integer phase of the datasheet."""
    step = (scale * disp + (1 << (SCALE_DROP - 1))) >> SCALE_DROP
    k = np.arange(model.NFFT, dtype=object)
    ks = np.where(k < model.NFFT // 2, k, k - model.NFFT)
    phase = np.array([(step * int(v) * int(v)) % (1 << PHASE_BITS) for v in ks], dtype=object)
    drop = PHASE_BITS - INDEX_BITS
    index = [((int(ph) >> drop) + ((int(ph) >> (drop - 1)) & 1) + 1024 * (int(kk) % 4)) % 4096
             for ph, kk in zip(phase, k)]
    return np.array(index, dtype=float)


def table_coefficients(disp, scale):
    """Integer bank of the datasheet: Q14 table value at the index times the Q11 gain, rounded half up."""
    turns = table_index(disp, scale) / 4096
    table_re = np.round(UNIT * np.cos(2 * np.pi * turns)).astype(np.int64)
    table_im = np.round(-UNIT * np.sin(2 * np.pi * turns)).astype(np.int64)
    gain = np.round(tx.rrc_response(model.NFFT) * 2 ** GAIN_FRAC).astype(np.int64)
    half = 1 << (GAIN_FRAC - 1)
    return ((table_re * gain + half) >> GAIN_FRAC) + 1j * ((table_im * gain + half) >> GAIN_FRAC)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--disp0", type=int, default=60000)
    parser.add_argument("--disp1", type=int, default=-45000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    p = args.p
    fft_w = 4 * p
    fft_t = model.NFFT // fft_w
    scale = model.CD_SCALE_RESET
    work = sim.build_dir("cdc") / f"gen_p{p}_s{args.seed}"
    work.mkdir(parents=True, exist_ok=True)
    out = work / "banks.txt"
    if out.exists():
        out.unlink()

    filelist = work / "tb.f"
    filelist.write_text(f"{HERE / 'tb_cdc_gen.sv'}\n")
    ok, output = sim.simulate(
        [sim.ROOT / "rtl/common/common.f", sim.ROOT / "rtl/cdc/cdc.f", filelist], "tb_cdc_gen",
        seed=args.seed, params={"P": p},
        plusargs=[f"out={out}", f"disp0={args.disp0}", f"disp1={args.disp1}", f"scale={scale}",
                  f"latency={model.gen_latency(p)}"],
        log=work / "sim.log")
    sys.stdout.write(output[-3000:])
    if not ok:
        print("FAIL: simulation")
        sys.exit(1)

    times = [int(v) for v in re.findall(r"generation: bank \d in (\d+) cycles", output)]
    if len(times) != 2:
        print(f"FAIL: {len(times)} generation times reported, 2 expected")
        sys.exit(1)

    banks = {}
    for line in out.read_text().splitlines():
        fields = [int(v) for v in line.split()]
        values = np.array(fields[2:], dtype=float).reshape(fft_w, 2)
        banks.setdefault(fields[0], {})[fields[1]] = values[:, 0] + 1j * values[:, 1]

    failed = False
    for bank, disp in ((0, args.disp0), (1, args.disp1)):
        rows = banks.get(bank, {})
        if sorted(rows) != list(range(fft_t)):
            print(f"FAIL: bank {bank} has {len(rows)} of {fft_t} rows")
            failed = True
            continue
        got = np.array([rows[j] for j in range(fft_t)])
        reference = model.permuted_rows(model.coefficients(disp, scale) * UNIT, fft_w, fft_t)
        indexed = model.permuted_rows(table_coefficients(disp, scale), fft_w, fft_t)
        model_error = np.max(np.maximum(np.abs((got - reference).real), np.abs((got - reference).imag)))
        table_error = np.max(np.maximum(np.abs((got - indexed).real), np.abs((got - indexed).imag)))
        print(f"bank {bank}, {disp} ps/nm: largest error {model_error:.2f} LSB against the model "
              f"(bound {MODEL_BOUND:.2f}), {table_error:.2f} LSB against the table and gain at the "
              f"exact index (bound {TABLE_BOUND})")
        if model_error > MODEL_BOUND or table_error > TABLE_BOUND:
            failed = True

    allowance = 8 * fft_t
    print(f"generation at P = {p}: {max(times)} cycles, allowance {allowance} cycles "
          f"(8 blocks), latency table {model.gen_latency(p)} cycles")
    if max(times) > allowance or any(t != model.gen_latency(p) for t in times):
        failed = True
    if failed:
        print("FAIL")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
