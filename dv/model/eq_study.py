#!/usr/bin/env python3
# =============================================================================
# eq_study.py : equalizer acquisition at the impairment corner, by setting
# =============================================================================

import argparse
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from gsvmodel import channel, equalizer, rx_float, tx  # noqa: E402

ACQ_BUDGET = 1 << 18
MEASURED_FRAMES = 16


def corner_link(snr):
    return channel.Link(dispersion=60000.0, dgd=40.0, linewidth=300e3, freq_offset=3e9, snr=snr,
                        clock_ppm=200.0)


def one_run(job):
    name, fields, p, seed, snr = job
    frame = tx.Frame(64, 16, False, 2.0)
    frames = int(np.ceil(ACQ_BUDGET / frame.length)) + 1 + MEASURED_FRAMES
    cap = channel.run(channel.Case("study", seed=seed, frames=frames, frame=frame, link=corner_link(snr)))
    settings = rx_float.Settings(dispersion=60000.0, matched=True, aligned=True)
    settings.adapt.p = p
    # upper-case names are constants of the model equalizer, restored after the run
    saved = {key: getattr(equalizer, key) for key in fields if key.isupper()}
    for key, value in fields.items():
        setattr(equalizer if key.isupper() else settings.adapt, key, value)
    try:
        res = rx_float.receive(cap.lanes, frame, settings)
    finally:
        for key, value in saved.items():
            setattr(equalizer, key, value)
    locked = res.info.get("eq_locked_symbols")
    stages = dict((stage, symbol) for symbol, stage in res.info["eq_stages"])
    ber = None
    if res.info.get("frame_lock") and locked is not None and res.info.get("eq_pass") == 0:
        err, bits, _ = rx_float.count_errors(res, cap.burst)
        ber = err / bits
    return name, p, seed, snr, locked, stages.get("FREQ"), ber, res.info["eq_rebuilds"]


# -----------------------------------------------------------------------------
# Settings under study, register values and model options
# -----------------------------------------------------------------------------
STUDIES = {
    "reset": {},
    "cma7": {"cma_step": 7},
    "gear2": {"gear": 2},
    "acc1": {"acc_beats": 1},
    "acc1_b0": {"acc_beats": 1, "step_offset": -1.0},
    "cma7_acc1": {"cma_step": 7, "acc_beats": 1},
    "cma7_acc1_b0": {"cma_step": 7, "acc_beats": 1, "step_offset": -1.0},
    "acc1_ddc": {"acc_beats": 1, "dd_compensate": True},
    "cma7_ddc": {"cma_step": 7, "dd_compensate": True},
    "cma7_acc1_ddc": {"cma_step": 7, "acc_beats": 1, "dd_compensate": True},
    "cma7_dd40": {"cma_step": 7, "dd_latency": 40},
    "cma7_acc1_dd40": {"cma_step": 7, "acc_beats": 1, "dd_latency": 40},
    "cma7_dd9": {"cma_step": 7, "dd_step": 9},
    "cma7_dd11": {"cma_step": 7, "dd_step": 11},
    "gear1": {"gear": 1},
    "gear1_255": {"gear": 1, "gear_updates": 255},
    "cma_blocks64": {"cma_blocks": 64},
    "cma_blocks96": {"cma_blocks": 96},
    "cma7_short_loop": {"cma_step": 7, "FILTER_LATENCY": 2, "ERROR_READY": 1, "GRADIENT_CYCLES": 1},
    "slots4": {"error_slots": 4, "cma_step": 8, "rde_step": 9, "dd_step": 11},
    # P = 128 with 32 slots, the steps of slots4 and the step base of 32 slots
    "slots32": {"error_slots": 32, "cma_step": 7, "rde_step": 8, "dd_step": 10, "step_offset": 1.0},
    "slots8_steps": {"cma_step": 7, "rde_step": 8, "dd_step": 10},
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("studies", nargs="+", choices=sorted(STUDIES))
    parser.add_argument("-p", type=int, nargs="+", default=[16])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3, 4, 5, 6])
    parser.add_argument("--snr", type=float, nargs="+", default=[12.48])
    parser.add_argument("-j", type=int, default=2)
    args = parser.parse_args()
    jobs = [(name, STUDIES[name], p, seed, snr) for name in args.studies for p in args.p
            for snr in args.snr for seed in args.seeds]
    print(f"{'setting':14s} {'P':>4s} {'seed':>4s} {'SNR':>5s} {'FREQ at':>9s} {'LOCKED at':>10s} "
          f"{'BER':>9s} {'rebuilds':>8s}")
    with ProcessPoolExecutor(args.j) as pool:
        for name, p, seed, snr, locked, freq, ber, rebuilds in pool.map(one_run, jobs):
            ber_text = "-" if ber is None else f"{ber:.2e}"
            print(f"{name:14s} {p:4d} {seed:4d} {snr:5.1f} {str(freq):>9s} {str(locked):>10s} "
                  f"{ber_text:>9s} {rebuilds:8d}", flush=True)


if __name__ == "__main__":
    main()
