# =============================================================================
# check_adapt.py : convergence and separation of the adapted MIMO outputs
# =============================================================================

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from gsvmodel import equalizer, mimo  # noqa: E402

WINDOW = 4000
# cycles from a DD error at the adaptation input to the update that can report it
POWER_LAGS = range(4, 25)


def dispersion(z):
    """Normalized constant-modulus dispersion, var(|z|^2) / mean(|z|^2)^2."""
    power = np.abs(z) ** 2
    return np.var(power) / np.mean(power) ** 2


def ring_dispersion(z, inner, outer):
    """Dispersion of |z|^2 about the nearer ring, over the mean power squared."""
    power = np.abs(z) ** 2
    target = np.where(np.abs(z) > (inner + outer) / 2, outer**2, inner**2)
    return np.mean((power - target) ** 2) / np.mean(power) ** 2


def best_correlation(out, ref):
    """Largest normalized |correlation| of out against ref over every lag."""
    size = 1 << int(np.ceil(np.log2(len(ref) + len(out))))
    spectrum = np.fft.fft(ref, size) * np.conj(np.fft.fft(out, size))
    corr = np.abs(np.fft.ifft(spectrum))
    norm = np.sqrt(np.sum(np.abs(out) ** 2) * np.mean(np.abs(ref) ** 2) * len(out))
    return np.max(corr) / norm, int(np.argmax(corr))


def symbol_snr(out, ref):
    """SNR of out against ref at the best lag, after one complex gain, in dB."""
    _, lag = best_correlation(out, ref)
    if lag + out.size > ref.size:
        return -np.inf
    sent = ref[lag:lag + out.size]
    gain = np.vdot(sent, out) / np.vdot(sent, sent)
    return 10 * np.log10(np.mean(np.abs(gain * sent) ** 2) / np.mean(np.abs(out - gain * sent) ** 2))


def longest_run(flags):
    run = longest = 0
    for flag in flags:
        run = run + 1 if flag else 0
        longest = max(longest, run)
    return longest


def judge_dd_criterion(log, updates, meta, args):
    """The DD criterion while extra errors keep an output unsettled, then with both settled.

    The expected ERROR_POWER and uneven flag of every update are the model's,
    taken from the last POWER_BEATS errors of slot 0 that reached the
    adaptation a number of cycles before it. That delay is the one, within
    POWER_LAGS, that matches the reported values best, since the pipeline
    ahead of the update is not part of the rule. Updates held at full scale
    for coupling or a recovery are left out. An update counts toward the
    criterion when its error power is at most the threshold and the outputs
    are not uneven, and the criterion is a run of --run such updates.
    """
    errors = []
    thresh, until = args.dd_criterion, args.error_until
    _, _, power = mimo.ring_levels(meta.get("ratio", 2.0), meta["fmt"] == "qpsk")
    samples = np.array([[int(v) for v in line[1:]] for line in log if line[0] == "dd"])
    if samples.size == 0:
        return ["no DD errors logged"]
    cycles = samples[:, 0]
    error = np.stack([samples[:, 1] + 1j * samples[:, 2], samples[:, 3] + 1j * samples[:, 4]], axis=1)
    values = np.minimum(65535.0, 65536.0 * np.abs(error) ** 2 / power)
    phases = {"unsettled": (args.judge_from, until), "settled": (until + args.settle, None)}

    def expected(lag):
        judged = {}
        for name, (first, last) in phases.items():
            rows = []
            for line in updates:
                cycle = int(line[1])
                if cycle < first or (last is not None and cycle >= last) or int(line[6]):
                    continue
                seen = np.searchsorted(cycles, cycle - lag, side="right")
                if seen < equalizer.POWER_BEATS:
                    continue
                window = values[seen - equalizer.POWER_BEATS:seen]
                worse, uneven = equalizer.AdaptiveEqualizer.reported_power(equalizer.MODE_DD, window)
                rows.append({"cycle": cycle, "rtl": int(line[2]), "rtl_uneven": bool(int(line[7])),
                             "model": worse, "uneven": uneven, "mean": int(np.mean(window))})
            judged[name] = rows
        return judged

    def spread(judged):
        gaps = [abs(row["rtl"] - row["model"]) / max(row["model"], 1) for rows in judged.values() for row in rows]
        return np.percentile(gaps, 90) if gaps else np.inf

    def counted(rows, rtl):
        if rtl:
            return [row["rtl"] <= thresh and not row["rtl_uneven"] for row in rows]
        return [row["model"] <= thresh and not row["uneven"] for row in rows]

    lag = min(POWER_LAGS, key=lambda k: spread(expected(k)))
    judged = expected(lag)
    print(f"model windows end {lag} cycles ahead of each update")
    for name, rows in judged.items():
        if not rows:
            errors.append(f"{name}: no updates to judge")
            continue
        rtl, model, mean = (np.array([row[k] for row in rows]) for k in ("rtl", "model", "mean"))
        gap = np.abs(rtl - model) / np.maximum(model, 1)
        flags = np.mean([row["rtl_uneven"] == row["uneven"] for row in rows])
        print(f"{name}: {len(rows)} updates from cycle {rows[0]['cycle']}, model worse output "
              f"{np.median(model):.0f} and mean {np.median(mean):.0f} (medians), ERROR_POWER "
              f"{np.median(rtl):.0f}, within {np.percentile(gap, 90):.3f} of the model in 90 % of updates, "
              f"uneven flag as the model's in {100 * flags:.1f} %, longest counted runs: "
              f"RTL {longest_run(counted(rows, True))}, model {longest_run(counted(rows, False))}")
        if np.percentile(gap, 90) > args.power_tolerance:
            errors.append(f"{name}: ERROR_POWER differs from the model's worse output by more than "
                          f"{args.power_tolerance} in over 10 % of updates")
        if flags < 0.9:
            errors.append(f"{name}: the uneven flag differs from the model's in over 10 % of updates")
    rows = judged["unsettled"]
    if rows:
        split = sum(1 for row in rows if row["mean"] <= thresh and not (row["model"] <= thresh and not row["uneven"]))
        if split < 2 * args.run:
            errors.append(f"only {split} updates that the mean of both outputs passes and the model does not, "
                          f"the stimulus does not tell the rules apart")
        if longest_run(counted(rows, False)) >= args.run:
            errors.append("the model meets the DD criterion with an output unsettled, the stimulus is too weak")
        if longest_run(counted(rows, True)) >= args.run:
            errors.append(f"DD criterion met with an output unsettled: {args.run} updates in a row counted")
    rows = judged["settled"]
    if rows:
        if longest_run(counted(rows, False)) < args.run:
            errors.append("the model does not meet the DD criterion with both outputs settled")
        if longest_run(counted(rows, True)) < args.run:
            errors.append("DD criterion not met with both outputs settled")
    return errors


def load(path):
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return np.stack([data[:, 0] + 1j * data[:, 1], data[:, 2] + 1j * data[:, 3]])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--max-dispersion", type=float, default=0.1)
    parser.add_argument("--min-match", type=float, default=0.9)
    parser.add_argument("--max-cross", type=float, default=0.3)
    parser.add_argument("--power-drop", type=float, default=4.0,
                        help="first over last reported error power, at least")
    parser.add_argument("--sing-events", type=int, default=0, help="at least this many")
    parser.add_argument("--no-sing", action="store_true", help="fail on any singularity event")
    parser.add_argument("--collapse", action="store_true",
                        help="some window must show both outputs on one source")
    parser.add_argument("--rings", action="store_true",
                        help="judge the dispersion about the RDE rings of the ratio instead")
    parser.add_argument("--limit", action="store_true", help="center_limit must end set")
    parser.add_argument("--model-margin", type=float, default=None,
                        help="each output's SNR may lie this many dB below the model equalizer's")
    parser.add_argument("--first-update-after", type=int, default=None,
                        help="no update before this cycle, when the first errors arrive")
    parser.add_argument("--offset", type=int, nargs=2, default=None,
                        help="lowest and highest accepted final window offset")
    parser.add_argument("--mixed-refused", type=int, default=None, metavar="THRESH",
                        help="outputs end mixed, the mean of the two radius errors passes "
                             "THRESH, and no run of --run updates reports at most THRESH")
    parser.add_argument("--run", type=int, default=8, help="updates in a row for --mixed-refused")
    parser.add_argument("--min-crosstalk", type=float, default=0.3,
                        help="crosstalk that makes a pair mixed for --mixed-refused")
    parser.add_argument("--min-covariance", type=float, default=1 / 16,
                        help="model coupling excess of a mixed pair for --mixed-refused")
    parser.add_argument("--coupling-from", type=int, default=0,
                        help="first output symbol of the printed coupling windows")
    parser.add_argument("--from-cycle", type=int, default=0,
                        help="updates before this cycle are not judged by --mixed-refused")
    parser.add_argument("--level", type=float, default=None, metavar="TOL",
                        help="output RMS within TOL of the programmed level at the end")
    parser.add_argument("--level-from", type=int, default=0,
                        help="first output symbol of the level and drift windows")
    parser.add_argument("--max-drift", type=float, default=None,
                        help="largest level slope, relative to the programmed level per million symbols")
    parser.add_argument("--recovery", choices=["blind"], default=None,
                        help="a rebuild sends Y to blind recovery while X keeps its mode")
    parser.add_argument("--recovery-updates", type=int, default=1,
                        help="updates that the CMA part of the recovery lasts at least")
    parser.add_argument("--cma-hold-updates", type=int, default=0,
                        help="updates after a rebuild in CMA with the error power at full scale, at least")
    parser.add_argument("--dd-criterion", type=int, default=None, metavar="THRESH",
                        help="DD criterion at THRESH: not met while the extra errors last, met once the outputs settle")
    parser.add_argument("--judge-from", type=int, default=0, help="first cycle judged with the extra errors")
    parser.add_argument("--error-until", type=int, default=0, help="cycle where the extra errors end")
    parser.add_argument("--settle", type=int, default=0, help="cycles that the outputs take to settle after it")
    parser.add_argument("--power-tolerance", type=float, default=0.1,
                        help="relative error power difference to the model allowed in 10 %% of updates")
    args = parser.parse_args()

    folder = Path(args.dir)
    out = load(folder / "adapt_out.txt")
    tx = np.load(folder / "tx.npy")
    log = [line.split() for line in (folder / "adapt_log.txt").read_text().splitlines()]
    updates = [line for line in log if line[0] == "update"]
    errors = []

    if out.shape[1] < 3 * WINDOW:
        errors.append(f"only {out.shape[1]} output symbols")
    first = out[:, :WINDOW]
    last = out[:, -WINDOW:]

    # error power and dispersion
    meta = json.loads((folder / "meta.json").read_text())
    inner, outer, _ = mimo.ring_levels(meta.get("ratio", 2.0), meta["fmt"] == "qpsk")
    measure = (lambda z: ring_dispersion(z, inner, outer)) if args.rings else dispersion
    for pol in range(2):
        before, after = measure(first[pol]), measure(last[pol])
        print(f"output {pol}: dispersion {before:.3f} -> {after:.3f}, "
              f"rms {np.sqrt(np.mean(np.abs(last[pol])**2)):.0f}")
        if after > args.max_dispersion:
            errors.append(f"output {pol} dispersion {after:.3f} above {args.max_dispersion}")
    if updates:
        powers = [int(line[2]) for line in updates]
        run = max(1, len(powers) // 20)
        head = max(np.mean(powers[k:k + run]) for k in range(0, max(1, len(powers) // 2)))
        tail = np.mean(powers[-2 * run:])
        print(f"error power {head:.1f} -> {tail:.1f} over {len(powers)} updates")
        if tail * args.power_drop > head:
            errors.append(f"error power fell only from {head:.1f} to {tail:.1f}")
        first = int(updates[0][1])
        print(f"first update at cycle {first}")
        if args.first_update_after is not None and first <= args.first_update_after:
            errors.append(f"update at cycle {first}, before any error could arrive "
                          f"(cycle {args.first_update_after})")
        offset = int(updates[-1][3])
        print(f"final window offset {offset}")
        if args.limit and int(updates[-1][5]) != 1:
            errors.append("center_limit is not set at the end")
        if args.offset is not None and not args.offset[0] <= offset <= args.offset[1]:
            errors.append(f"final offset {offset}, expected {args.offset[0]} to {args.offset[1]}")
    else:
        errors.append("no updates logged")

    # blocks of 1,024 symbols until the dispersion stays within 1.5 times its final value
    block = 1024
    for pol in range(2):
        trace = [measure(out[pol, k:k + block]) for k in range(0, out.shape[1] - block + 1, block)]
        limit = max(1.5 * measure(last[pol]), args.max_dispersion)
        settle = len(trace)
        while settle > 0 and trace[settle - 1] <= limit:
            settle -= 1
        print(f"output {pol}: within {limit:.3f} from block {settle} of {len(trace)}")

    # separation
    match = np.zeros((2, 2))
    for pol in range(2):
        for source in range(2):
            match[pol, source], _ = best_correlation(last[pol], tx[source])
    print("correlation of outputs (rows) with sources (columns):")
    print(np.array2string(match, precision=3))
    pairing = [int(np.argmax(match[0])), int(np.argmax(match[1]))]
    if pairing[0] == pairing[1]:
        errors.append("both outputs carry the same source")
    for pol in range(2):
        if match[pol, pairing[pol]] < args.min_match:
            errors.append(f"output {pol} matches its source only {match[pol, pairing[pol]]:.3f}")
        if match[pol, 1 - pairing[pol]] > args.max_cross:
            errors.append(f"output {pol} crosstalk {match[pol, 1 - pairing[pol]]:.3f}")

    if args.model_margin is not None:
        samples = np.load(folder / "rx.npy")
        model = mimo.blind_reference(samples, meta["fmt"], meta.get("ratio", 2.0))
        model_last = model[:, -WINDOW - 64:-64]
        for pol in range(2):
            rtl_snr = symbol_snr(last[pol], tx[pairing[pol]])
            model_snr = max(symbol_snr(model_last[k], tx[pairing[pol]]) for k in range(2))
            print(f"output {pol}: SNR {rtl_snr:.2f} dB, model equalizer {model_snr:.2f} dB")
            if rtl_snr < model_snr - args.model_margin:
                errors.append(f"output {pol} SNR {rtl_snr:.2f} dB, more than {args.model_margin} dB "
                              f"below the model's {model_snr:.2f} dB")

    if args.collapse:
        collapsed = []
        for start in range(0, out.shape[1] - WINDOW, WINDOW):
            chunk = out[:, start:start + WINDOW]
            ref = tx[:, max(0, start - 500):start + WINDOW + 500]
            best = [max(range(2), key=lambda src: best_correlation(chunk[pol], ref[src])[0])
                    for pol in range(2)]
            level = [best_correlation(chunk[pol], ref[best[pol]])[0] for pol in range(2)]
            if best[0] == best[1] and min(level) > 0.6:
                collapsed.append(start)
        print(f"windows with both outputs on one source: {len(collapsed)}")
        if not collapsed:
            errors.append("the outputs never collapsed onto one source")

    # coupling check of the model on the dump, in beats of 16 symbols
    check = mimo.CouplingCheck(16, meta.get("ratio", 2.0), meta["fmt"] == "qpsk")
    windows = [check.beat(out[:, k:k + 16]) for k in range(args.coupling_from, out.shape[1] - 15, 16)]
    windows = [value for value in windows if value is not None]
    if windows:
        print(f"model coupling excess in {len(windows)} windows from symbol {args.coupling_from}: "
              f"{min(windows):+.3f} to {max(windows):+.3f}")

    if args.mixed_refused is not None:
        ratio, qpsk = meta.get("ratio", 2.0), meta["fmt"] == "qpsk"
        crosstalk = max(match[pol, 1 - pairing[pol]] for pol in range(2))
        pol_power = [mimo.error_power("rde", y=last[pol], ratio=ratio, qpsk=qpsk) for pol in range(2)]
        mean_power, worse_power = np.mean(pol_power), max(pol_power)
        coupling = mimo.output_covariance(last[0], last[1], ratio, qpsk)
        print(f"mixed pair: crosstalk {crosstalk:.3f}, model error power mean {mean_power:.0f}, "
              f"worse {worse_power:.0f}, coupling excess {coupling:.3f}")
        if crosstalk < args.min_crosstalk:
            errors.append(f"the outputs are not mixed (crosstalk {crosstalk:.3f})")
        if coupling < args.min_covariance:
            errors.append(f"the model sees no coupling ({coupling:.3f})")
        if mean_power > args.mixed_refused:
            errors.append(f"a mean error power of {mean_power:.0f} would not pass either")
        judged = [int(line[2]) for line in updates if int(line[1]) >= args.from_cycle]
        run = longest = 0
        for value in judged:
            run = run + 1 if value <= args.mixed_refused else 0
            longest = max(longest, run)
        print(f"longest run at or under {args.mixed_refused}: {longest} of {len(judged)} updates")
        if not judged:
            errors.append("no updates to judge")
        if longest >= args.run:
            errors.append(f"{longest} updates in a row at or under {args.mixed_refused}")

    if args.level is not None or args.max_drift is not None:
        _, _, power = mimo.ring_levels(meta.get("ratio", 2.0), meta["fmt"] == "qpsk")
        level = np.sqrt(power)
        span = 1 << 16
        starts = list(range(args.level_from, out.shape[1] - span + 1, span))
        if len(starts) < 2:
            errors.append("too few symbols for the level windows")
        else:
            centres = np.array(starts) + span / 2
            for pol in range(2):
                rms = np.array([np.sqrt(np.mean(np.abs(out[pol, k:k + span]) ** 2)) for k in starts])
                ratio = rms / level
                slope = np.polyfit(centres / 1e6, ratio, 1)[0]
                print(f"output {pol}: RMS over programmed level {ratio[0]:.4f} to {ratio[-1]:.4f} "
                      f"in {len(starts)} windows of {span}, slope {slope:+.5f} per million symbols")
                if args.level is not None and abs(ratio[-1] - 1) > args.level:
                    errors.append(f"output {pol} level {ratio[-1]:.4f} of the programmed level, "
                                  f"beyond {args.level}")
                if args.max_drift is not None and abs(slope) > args.max_drift:
                    errors.append(f"output {pol} level drifts {slope:+.5f} per million symbols")

    # A rebuild in CMA holds the error power for the CMA part of a recovery. The
    # update that makes the rebuild still reports the value before it.
    if args.cma_hold_updates:
        first = [k for k, line in enumerate(updates) if int(line[4])]
        if not first:
            errors.append("no rebuild in CMA to hold the error power after")
        else:
            held = 0
            for line in updates[first[0] + 1:]:
                if int(line[2]) != 65535:
                    break
                held += 1
            print(f"rebuild in CMA at cycle {updates[first[0]][1]}, error power held at full scale for "
                  f"{held} updates after it")
            if held < args.cma_hold_updates:
                errors.append(f"error power held for {held} updates after the rebuild in CMA, fewer than "
                              f"{args.cma_hold_updates}")
            if first[0] + 1 + held >= len(updates):
                errors.append("error power still held at the end of the run")

    if args.recovery == "blind":
        rebuilds = [int(line[1]) for line in updates if int(line[4])]
        if not rebuilds:
            errors.append("no rebuild to recover from")
        else:
            after = [(int(line[1]), int(line[2])) for line in updates if int(line[1]) >= rebuilds[0]]
            held = []
            for cycle, value in after:
                if value != 65535:
                    break
                held.append(cycle)
            freed = [cycle for cycle, value in after if value < 65535 and cycle > rebuilds[-1]]
            print(f"first rebuild at cycle {rebuilds[0]}, last at {rebuilds[-1]}, error power held "
                  f"at full scale for {len(held)} updates after it, first update under it at "
                  f"{freed[0] if freed else 'none'}")
            if len(held) < args.recovery_updates:
                errors.append(f"error power held at full scale for {len(held)} updates after the "
                              f"rebuild, fewer than the {args.recovery_updates} of the CMA part")
            if not freed:
                errors.append("the rebuilt output did not return to the adaptation mode")
            else:
                # X keeps its mode and stays converged while Y recovers
                rate = meta["symbols"] / meta["cycles"]
                first_sym, last_sym = int(rebuilds[0] * rate), int(freed[0] * rate)
                x_part = out[0, first_sym:last_sym]
                if x_part.size < 1024:
                    errors.append("the recovery is too short to judge X")
                else:
                    x_disp = max(measure(x_part[k:k + 1024])
                                 for k in range(0, x_part.size - 1023, 1024))
                    print(f"output 0 during the recovery: worst dispersion {x_disp:.3f} "
                          f"in blocks of 1,024")
                    if x_disp > args.max_dispersion:
                        errors.append(f"output 0 dispersion {x_disp:.3f} during the recovery")

    if args.dd_criterion is not None:
        errors += judge_dd_criterion(log, updates, meta, args)

    sing = sum(int(line[4]) for line in updates)
    print(f"singularity events {sing}")
    if args.no_sing and sing:
        errors.append(f"{sing} singularity events")
    if sing < args.sing_events:
        errors.append(f"{sing} singularity events, expected at least {args.sing_events}")

    for message in errors:
        print("ERROR:", message)
    if errors:
        print("CHECK FAILED")
        sys.exit(1)
    print("CHECK PASSED")


if __name__ == "__main__":
    main()
