# =============================================================================
# gen_adapt.py : dual-polarization channel for the adaptation tests
# =============================================================================

import argparse
import json
from pathlib import Path

import numpy as np

ROLL_OFF = 0.2


def symbols(rng, fmt, count):
    if fmt == "qpsk":
        index = rng.integers(0, 4, size=(2, count))
        return np.exp(1j * np.pi / 2 * index), index
    # ring 8QAM, ring ratio 2, unit mean power
    ratio = 2.0
    inner = np.sqrt(2.0 / (1.0 + ratio**2))
    index = rng.integers(0, 8, size=(2, count))
    radius = np.where(index % 2 == 0, ratio * inner, inner)
    return radius * np.exp(1j * np.pi / 4 * index), index


def raised_cosine(span):
    t = np.arange(-2 * span, 2 * span + 1) / 2.0
    with np.errstate(divide="ignore", invalid="ignore"):
        pulse = np.sinc(t) * np.cos(np.pi * ROLL_OFF * t) / (1 - (2 * ROLL_OFF * t) ** 2)
    edge = np.isclose(np.abs(2 * ROLL_OFF * t), 1.0)
    pulse[edge] = np.pi / 4 * np.sinc(1 / (2 * ROLL_OFF))
    return pulse


def random_unitary(rng):
    a = rng.normal(size=2) + 1j * rng.normal(size=2)
    a /= np.linalg.norm(a)
    return np.array([[a[0], -np.conj(a[1])], [a[1], np.conj(a[0])]])


def rotation(angle):
    return np.array([[np.cos(angle), -np.sin(angle)], [np.sin(angle), np.cos(angle)]])


def channel(tx, rng, u_in, u_out, dgd, snr_db, rms):
    """tx: (2, n) symbols. Returns (2, 2n) received T/2 samples, symbol n at 2n."""
    count = tx.shape[1]
    up = np.zeros((2, 2 * count), dtype=complex)
    up[:, ::2] = tx
    pulse = raised_cosine(16)
    shaped = np.array([np.convolve(up[p], pulse)[len(pulse) // 2:len(pulse) // 2 + 2 * count]
                       for p in range(2)])
    mixed = u_in @ shaped
    freq = np.fft.fftfreq(2 * count)  # cycles per T/2 sample
    delay = np.exp(-1j * np.pi * freq * dgd)  # dgd in T/2 samples, split over the two axes
    spectrum = np.fft.fft(mixed, axis=1)
    spectrum[0] *= delay
    spectrum[1] *= np.conj(delay)
    received = u_out @ np.fft.ifft(spectrum, axis=1)
    power = np.mean(np.abs(received) ** 2)
    noise = np.sqrt(power / 2 * 10 ** (-snr_db / 10))
    received = received + noise * (rng.normal(size=received.shape)
                                   + 1j * rng.normal(size=received.shape))
    received *= rms / np.sqrt(np.mean(np.abs(received) ** 2))
    return received


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="cma")
    parser.add_argument("--p", type=int, default=16)
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--fmt", default="qpsk")
    parser.add_argument("--dgd", type=float, default=0.6, help="T/2 samples")
    parser.add_argument("--snr", type=float, default=25.0)
    parser.add_argument("--rms", type=float, default=150.0)
    parser.add_argument("--angle", type=float, default=None,
                        help="real rotation in degrees instead of random unitaries")
    parser.add_argument("--delay", type=int, default=0, help="T/2 samples, both polarizations")
    parser.add_argument("--out", default="build/mimo/adapt")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    p = args.p
    slots = p + 1
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    counts = []
    for _ in range(args.cycles):
        counts.append(int(rng.choice([p - 1, p, p + 1])))
    # 127/129-style runs
    for start in range(100, args.cycles - 20, 500):
        for k in range(10):
            counts[start + k] = p - 1 if k % 2 == 0 else p + 1
    total = sum(counts)

    tx, index = symbols(rng, args.fmt, total + 64)
    if args.angle is None:
        u_in, u_out = random_unitary(rng), random_unitary(rng)
    else:
        u_in, u_out = rotation(np.radians(args.angle)), np.eye(2)
    rx = channel(tx, rng, u_in, u_out, args.dgd, args.snr, args.rms)
    rx = np.roll(rx, args.delay, axis=1)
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
    if args.fmt == "qpsk":
        (out / "tx_q.txt").write_text("\n".join(f"{a} {b}" for a, b in index[:, :total].T) + "\n")
    (out / "meta.json").write_text(json.dumps({"case": args.case, "symbols": total,
                                               "fmt": args.fmt, "cycles": args.cycles}))
    print(f"{args.cycles} cycles, {total} symbols, input rms {np.sqrt(np.mean(rx_re**2 + rx_im**2)):.1f}")


if __name__ == "__main__":
    main()
