#!/usr/bin/env python3
# =============================================================================
# run_adapt.py : adaptation tests around the MIMO filter
# =============================================================================

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import sim  # noqa: E402
from gsvmodel import channel, mimo  # noqa: E402


def channel_options(words):
    parser = argparse.ArgumentParser()
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--fmt", default="qpsk")
    parser.add_argument("--ratio", type=float, default=2.0)
    parser.add_argument("--dgd", type=float, default=0.6, help="T/2 samples")
    parser.add_argument("--snr", type=float, default=25.0)
    parser.add_argument("--rms", type=float, default=150.0)
    parser.add_argument("--angle", type=float, default=None,
                        help="real rotation in degrees instead of random unitaries")
    parser.add_argument("--delay", type=int, default=0, help="T/2 samples, both polarizations")
    parser.add_argument("--ppm", type=float, default=0.0,
                        help="sampling clock offset after the channel, drifts the symbol timing")
    parser.add_argument("--residual", type=float, default=0.0,
                        help="residual dispersion in ps/nm on both polarizations")
    return parser.parse_args(words)


def write_stimulus(options, p, seed, out):
    """Beats of P - 1, P or P + 1 symbols from the equalizer channel of the model."""
    rng = np.random.default_rng(seed)
    slots = p + 1
    counts = [int(rng.choice([p - 1, p, p + 1])) for _ in range(options.cycles)]
    for start in range(100, options.cycles - 20, 500):
        for k in range(10):
            counts[start + k] = p - 1 if k % 2 == 0 else p + 1
    total = sum(counts)

    margin = 64
    if options.ppm:
        # the resampler eats its own length and the drift from the tail
        margin += 64 + int(np.ceil(abs(options.ppm) * 1e-6 * total))
    tx, index = channel.eq_symbols(rng, options.fmt, total + margin, options.ratio)
    if options.angle is None:
        u_in, u_out = channel.unit_rotation(rng), channel.unit_rotation(rng)
    else:
        u_in, u_out = channel.real_rotation(np.radians(options.angle)), np.eye(2)
    rx = channel.eq_channel(tx, rng, u_in, u_out, options.dgd, options.snr, options.rms)
    if options.residual:
        spectrum = np.fft.fft(rx, axis=1)
        spectrum *= np.exp(1j * channel.dispersion_phase(options.residual, rx.shape[1]))
        rx = np.fft.ifft(spectrum, axis=1)
    rx = np.roll(rx, options.delay, axis=1)
    if options.ppm:
        rx = channel.resample(rx, options.ppm)
    rx_re = np.clip(np.round(rx.real), -512, 511).astype(int)
    rx_im = np.clip(np.round(rx.imag), -512, 511).astype(int)

    lines = []
    pos = 0
    for count in counts:
        line = [1, count]
        for s in range(slots):
            n = pos + s if s < count else pos
            for j in range(2):
                k = 2 * n + j
                line += [rx_re[0, k], rx_im[0, k], rx_re[1, k], rx_im[1, k]]
        lines.append(" ".join(str(int(v)) for v in line))
        pos += count
    (out / "adapt_stim.txt").write_text("\n".join(lines) + "\n")
    np.save(out / "tx.npy", tx[:, :total])
    np.save(out / "rx.npy", (rx_re + 1j * rx_im)[:, :2 * total])
    if options.fmt == "qpsk":
        (out / "tx_q.txt").write_text("\n".join(f"{a} {b}" for a, b in index[:, :total].T) + "\n")
    (out / "meta.json").write_text(json.dumps({"symbols": total, "fmt": options.fmt,
                                               "ratio": options.ratio, "cycles": options.cycles}))
    print(f"{options.cycles} cycles, {total} symbols, "
          f"input rms {np.sqrt(np.mean(rx_re**2 + rx_im**2)):.1f}")

# channel options, testbench plusargs, checker options
CASES = {
    "cma": (
        ["--cycles", "8000"],
        ["acc=8", "center=1", "sing=1"],
        ["--max-dispersion", "0.03", "--no-sing"],
    ),
    "cma_reset": (
        ["--cycles", "12000"],
        ["acc=8", "center=1", "sing=1", "reset_at=3000", "reinit_at=7000",
         "hold_from=5000", "hold_to=5600"],
        ["--max-dispersion", "0.06", "--no-sing"],
    ),
    "dd": (
        ["--cycles", "6000", "--angle", "20", "--dgd", "0.4"],
        ["mode=3", "acc=8", "dd_lat=100", "dd_radius=600", "center=1", "sing=1"],
        ["--max-dispersion", "0.06", "--no-sing", "--first-update-after", "100"],
    ),
    # Y at half of DD_THRESH while X has settled
    "dd_lagging": (
        ["--cycles", "6000", "--angle", "20", "--dgd", "0.4"],
        ["mode=3", "qpsk=1", "acc=8", "dd_lat=100", "dd_radius=600", "center=1", "sing=1", "y_error=DD*0.5",
         "error_until=3000"],
        ["--max-dispersion", "0.06", "--no-sing", "--dd-criterion", "thresh=DD", "--judge-from", "1500",
         "--error-until", "3000", "--settle", "1000"],
    ),
    # X at 0.7 and Y at 1.2 times DD_THRESH, the mean under it
    "dd_near": (
        ["--cycles", "6000", "--angle", "20", "--dgd", "0.4"],
        ["mode=3", "qpsk=1", "acc=8", "dd_lat=100", "dd_radius=600", "center=1", "sing=1", "x_error=DD*0.7",
         "y_error=DD*1.2", "error_until=3000"],
        ["--max-dispersion", "0.06", "--no-sing", "--dd-criterion", "thresh=DD", "--judge-from", "1500",
         "--error-until", "3000", "--settle", "1000"],
    ),
    "dd_chain": (
        ["--cycles", "6000", "--angle", "20", "--dgd", "0.4"],
        ["mode=3", "acc=8", "dd_lat=140", "dd_radius=600", "center=1", "sing=1"],
        ["--max-dispersion", "0.06", "--no-sing"],
    ),
    "sing": (
        ["--cycles", "8000", "--angle", "20", "--dgd", "0"],
        ["mode=3", "dd_step=9", "gear=1", "acc=8", "dd_lat=90", "dd_radius=600", "sing=1", "sing_shift=4",
         "swap_until=2500"],
        ["--max-dispersion", "0.06", "--sing-events", "1", "--collapse",
         "--first-update-after", "90"],
    ),
    "leak_drift": (
        ["--cycles", "125000", "--angle", "20", "--dgd", "0.4", "--rms", "181", "--snr", "20"],
        ["acc=8", "center=1", "sing=1", "dd_at=3000", "dd_lat=100", "dd_radius=1024", "leak=18"],
        ["--max-dispersion", "0.06", "--no-sing", "--level", "0.01", "--level-from", "16000",
         "--max-drift", "0.005"],
    ),
    "rebuild_cma": (
        ["--cycles", "10000", "--angle", "20", "--dgd", "0.4", "--rms", "256", "--residual", "137"],
        ["mode=3", "acc=8", "dd_lat=90", "dd_radius=1024", "sing=1", "sing_from=1500",
         "cma_at=1500", "swap_until=1500"],
        ["--max-dispersion", "0.03", "--sing-events", "1", "--collapse", "--cma-hold-updates", "256"],
    ),
    "rebuild_dd": (
        ["--cycles", "12000", "--angle", "20", "--dgd", "0.4", "--rms", "256", "--residual", "137"],
        ["mode=3", "acc=8", "dd_lat=140", "dd_radius=1024", "sing=1", "sing_from=1500",
         "swap_until=1500"],
        ["--max-dispersion", "0.06", "--sing-events", "1", "--collapse",
         "--recovery", "blind", "--recovery-updates", "256"],
    ),
    "rde": (
        ["--cycles", "6000", "--fmt", "8qam", "--rms", "181"],
        ["acc=8", "center=1", "sing=1", "rde_at=2048"],
        ["--max-dispersion", "0.03", "--rings", "--no-sing", "--coupling-from", "32768"],
    ),
    "rde_1p5": (
        ["--cycles", "6000", "--fmt", "8qam", "--ratio", "1.5", "--rms", "181"],
        ["acc=8", "center=1", "sing=1", "rde_at=2048", "ratio=96"],
        ["--max-dispersion", "0.03", "--rings", "--no-sing"],
    ),
    "rde_3p0": (
        ["--cycles", "6000", "--fmt", "8qam", "--ratio", "3.0", "--rms", "181"],
        ["acc=8", "center=1", "sing=1", "rde_at=2048", "ratio=192"],
        ["--max-dispersion", "0.03", "--rings", "--no-sing"],
    ),
    "cma_dgd_45": (
        ["--cycles", "8000", "--fmt", "8qam", "--rms", "181", "--dgd", "3.0", "--angle", "45",
         "--snr", "12"],
        ["acc=8", "center=1", "sing=1", "rde_at=reset", "rde_clear=1"],
        ["--max-dispersion", "0.12", "--rings", "--no-sing"],
    ),
    "mixed": (
        ["--cycles", "8000", "--fmt", "8qam", "--rms", "181", "--dgd", "3.0", "--angle", "45",
         "--snr", "12"],
        ["acc=8", "center=1", "sing=1", "rde_at=0"],
        ["--rings", "--max-dispersion", "1", "--min-match", "0", "--max-cross", "1",
         "--power-drop", "0", "--mixed-refused", "thresh=RDE"],
    ),
    "blind_1p5": (
        ["--cycles", "3600", "--fmt", "8qam", "--ratio", "1.5", "--rms", "177", "--dgd", "1.7",
         "--snr", "16"],
        ["acc=8", "center=1", "sing=1", "rde_at=reset", "ratio=96", "steps=reset"],
        ["--max-dispersion", "0.06", "--rings", "--no-sing", "--model-margin", "1.0"],
    ),
    "rde128": (
        ["--cycles", "800", "--fmt", "8qam", "--rms", "181"],
        ["acc=8", "center=1", "sing=1", "rde_at=256"],
        ["--max-dispersion", "0.03", "--rings", "--no-sing"],
    ),
    "center_limit": (
        ["--cycles", "8000", "--angle", "0", "--dgd", "0", "--delay", "1", "--snr", "20",
         "--rms", "75"],
        ["mode=3", "acc=8", "dd_lat=80", "dd_radius=600", "center=1",
         "train_lag=17"],
        ["--max-dispersion", "0.1", "--offset", "-4", "-4", "--limit", "--no-sing"],
    ),
    "cma128": (
        ["--cycles", "800"],
        ["acc=8", "center=1", "sing=1"],
        ["--max-dispersion", "0.03", "--no-sing"],
    ),
    "dd128": (
        ["--cycles", "600", "--angle", "20", "--dgd", "0.4"],
        ["mode=3", "acc=8", "dd_lat=90", "dd_radius=600", "center=1", "sing=1"],
        ["--max-dispersion", "0.06", "--no-sing"],
    ),
    "tag_overrun": (
        ["--cycles", "2000", "--angle", "20", "--dgd", "0.4"],
        ["mode=3", "acc=8", "dd_lat=253", "dd_radius=600"],
        [],
    ),
    "center_blind": (
        ["--cycles", "32000", "--dgd", "0.3", "--ppm", "5"],
        ["acc=8", "center=1", "sing=1"],
        ["--max-dispersion", "0.06", "--offset", "-2", "-2", "--no-sing"],
    ),
    "center": (
        ["--cycles", "6000", "--angle", "0", "--dgd", "0", "--delay", "1", "--snr", "20",
         "--rms", "75"],
        ["mode=3", "acc=8", "dd_lat=80", "dd_radius=600", "center=1",
         "train_lag=15"],
        ["--max-dispersion", "0.1", "--offset", "-3", "-2", "--no-sing"],
    ),
}


def register_reset(name):
    for line in (ROOT / "dv/tests/cases/registers.txt").read_text().splitlines():
        words = line.split()
        if len(words) > 3 and words[1] == name:
            return int(words[3], 16)
    sys.exit(f"{name} missing from registers.txt")


def reset_steps():
    """Step and gear plusargs from the ADAPT_STEP reset value."""
    value = register_reset("ADAPT_STEP")
    return [f"cma_step={value & 0xF}", f"rde_step={(value >> 4) & 0xF}", f"dd_step={(value >> 8) & 0xF}",
            f"gear={(value >> 12) & 0x3}", f"gear_updates={(value >> 16) & 0xFF}"]


def extra_error(arg):
    """NAME=DD*F: the size of the extra error that adds F times the DD_THRESH reset in QPSK."""
    name, factor = arg.split("=DD*")
    thresh = register_reset("SEQ_THRESH") >> 16
    _, _, power = mimo.ring_levels(1.0, qpsk=True)
    return f"{name}={int(round(np.sqrt(float(factor) * thresh * power / 65536)))}"


def reset_cma_cycles(p):
    """Cycles of CMA that the sequencer gives from reset, one block being 1,024 symbols."""
    return (register_reset("SEQ_ACQ") & 0xFF) * 1024 // p


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--randinit", action="store_true")
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--cycles", type=int, default=None, help="override the case length")
    parser.add_argument("--tag", default="", help="output folder suffix")
    parser.add_argument("--plusarg", action="append", default=[], help="extra testbench NAME=VALUE")
    parser.add_argument("--channel", action="append", default=[], help="extra channel option")
    parser.add_argument("--check", action="append", default=[], help="extra checker option")
    args = parser.parse_args()

    link, plusargs, checks = CASES[args.case]
    if args.cycles is not None:
        link = link + ["--cycles", str(args.cycles)]
    link = link + [word for option in args.channel for word in option.split()]
    plusargs = args.plusarg + plusargs
    plusargs = [f"rde_at={reset_cma_cycles(args.p)}" if arg == "rde_at=reset" else arg
                for arg in plusargs]
    plusargs = [extra_error(arg) if "=DD*" in arg else arg for arg in plusargs]
    if "steps=reset" in plusargs:
        plusargs = [arg for arg in plusargs if arg != "steps=reset"] + reset_steps()
    checks = checks + [word for option in args.check for word in option.split()]
    checks = [str(register_reset("SEQ_THRESH") & 0xFFFF) if word == "thresh=RDE" else word
              for word in checks]
    checks = [str(register_reset("SEQ_THRESH") >> 16) if word == "thresh=DD" else word for word in checks]
    checks = [str(reset_cma_cycles(args.p)) if word == "rde_at" else word for word in checks]
    out = sim.build_dir(f"mimo/adapt_{args.case}_p{args.p}_s{args.seed}{args.tag}")
    write_stimulus(channel_options(link), args.p, args.seed, out)

    if args.case == "tag_overrun":
        # Verilator stops at the first failed assertion unless its error limit is raised
        plusargs = plusargs + ["verilator+error+limit+1000000"]
    ok, output = sim.simulate([ROOT / "rtl/common/common.f", ROOT / "rtl/mimo/mimo.f",
                               HERE / "tb_adapt.f"], "tb_gsv_adapt", seed=args.seed,
                              plusargs=[f"dir={out}"] + plusargs, params={"P": args.p},
                              randinit="gsv_adapt" if args.randinit else None,
                              log=out / "sim.log")
    print(output[-3000:])
    if args.case == "tag_overrun":
        # The errors come back after their rows were rewritten, which the tag check must
        # catch. The testbench counts the failures itself, because one simulator exits
        # with an error on a failed assertion and the other, with its limit raised, does not.
        found = re.search(r"^row tag failures: (\d+)", output, flags=re.M)
        failures = int(found.group(1)) if found else 0
        caught = "a_row_tag" in output and "adapt run:" in output and failures > 0
        print(f"tag check fired {failures} times" if caught else "tag check did not fire")
        sys.exit(0 if caught else 1)
    if not ok:
        print("simulation failed")
        sys.exit(1)

    check = subprocess.run([sys.executable, str(HERE / "check_adapt.py"), "--dir", str(out)]
                           + checks, capture_output=True, text=True)
    print(check.stdout + check.stderr)
    sys.exit(check.returncode)


if __name__ == "__main__":
    main()
