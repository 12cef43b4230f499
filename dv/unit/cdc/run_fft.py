#!/usr/bin/env python3
# =============================================================================
# run_fft.py : transform core test against numpy.fft
# =============================================================================
"""usage: run_fft.py P=16 INVERSE=0 [BLOCKS=4] [--seed N]"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import sim  # noqa: E402
from gsvmodel.cdfilter import NFFT, noise_bound, permuted_rows  # noqa: E402

HERE = Path(__file__).resolve().parent
RMS = 2000.0          # per component, transform data units
SCALE_SHIFTS = 6      # one shift on every odd stage of twelve


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("params", nargs="*")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    params = dict(item.split("=", 1) for item in args.params)
    p = int(params.get("P", 16))
    inverse = int(params.get("INVERSE", 0))
    blocks = int(params.get("BLOCKS", 4))
    fft_w = 4 * p
    fft_t = NFFT // fft_w

    rng = np.random.default_rng(args.seed)
    tag = f"fft_p{p}_{'inv' if inverse else 'fwd'}_s{args.seed}"
    work = sim.build_dir("cdc") / tag
    work.mkdir(parents=True, exist_ok=True)

    inputs = []
    expected = []
    for _ in range(blocks):
        block = np.round(rng.normal(0, RMS, NFFT) + 1j * rng.normal(0, RMS, NFFT))
        block = np.clip(block.real, -32768, 32767) + 1j * np.clip(block.imag, -32768, 32767)
        if not inverse:
            rows_in = block.reshape(fft_t, fft_w)
            rows_out = permuted_rows(np.fft.fft(block) / 2 ** SCALE_SHIFTS, fft_w, fft_t)
        else:
            rows_in = permuted_rows(block, fft_w, fft_t)
            rows_out = (np.fft.ifft(block) * NFFT / 2 ** SCALE_SHIFTS).reshape(fft_t, fft_w)
        inputs.append(rows_in)
        expected.append(rows_out)
    inputs = np.concatenate(inputs).ravel()
    expected = np.concatenate(expected).ravel()

    in_file = work / "in.txt"
    out_file = work / "out.txt"
    with open(in_file, "w") as handle:
        for value in inputs:
            handle.write(f"{int(value.real)} {int(value.imag)}\n")
    if out_file.exists():
        out_file.unlink()

    filelist = work / "tb.f"
    filelist.write_text(f"{HERE / 'tb_cdc_fft.sv'}\n")
    ok, output = sim.simulate(
        [sim.ROOT / "rtl/common/common.f", sim.ROOT / "rtl/cdc/cdc.f", filelist], "tb_cdc_fft",
        seed=args.seed, params={"P": p, "INVERSE": inverse, "BLOCKS": blocks},
        plusargs=[f"in={in_file}", f"out={out_file}"], log=work / "sim.log")
    sys.stdout.write(output[-3000:])
    if not ok:
        print("simulation failed")
        sys.exit(1)

    raw = np.loadtxt(out_file, dtype=np.int64).reshape(-1, 2)
    got = raw[:, 0] + 1j * raw[:, 1]
    if got.size != expected.size:
        print(f"FAIL: {got.size} outputs, expected {expected.size}")
        sys.exit(1)
    error = got - expected
    noise = np.mean(np.abs(error) ** 2) / 2
    bound = noise_bound(p, inverse)
    sqnr = 10 * np.log10(np.mean(np.abs(expected) ** 2) / np.mean(np.abs(error) ** 2))
    worst = np.max(np.abs(error))
    print(f"P={p} {'inverse' if inverse else 'forward'}: SQNR {sqnr:.1f} dB, "
          f"error power {noise:.3f} LSB^2 per component (bound {2 * bound:.3f}), "
          f"worst error {worst:.2f} LSB")
    if noise > 2 * bound:
        print("FAIL: error power above twice the rounding bound")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
