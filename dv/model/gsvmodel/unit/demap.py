# =============================================================================
# demap.py : demapper unit stimulus and expected LLRs
# =============================================================================

import numpy as np

from .. import channel, demap, tx


def segment(rng, slots, beats, mode):
    """Beats of one kind of traffic as lists of per-beat fields."""
    out = []
    for _ in range(beats):
        beat = {}
        beat["valid"] = int(rng.random() > 0.05)
        beat["set"] = int(rng.integers(2))
        beat["count"] = int(rng.integers(slots - 2, slots + 1))
        beat["kind"] = rng.choice([0, 1, 2, 3, 3, 3, 3, 3], size=slots)
        beat["sf_last"] = (rng.random(slots) < 0.05).astype(int)
        if mode == "corner":
            beat["ro"] = int(rng.choice([0, 1, 4095, rng.integers(4096)]))
            beat["ri"] = int(rng.choice([0, 4095, rng.integers(4096)]))
            beat["iv"] = int(rng.choice([0, 1, 65535, rng.integers(65536)]))
            edges = np.array([-2048, -2047, 2047, 0, -1, 1])
            sym = rng.integers(-2048, 2048, size=(4, slots))
            pick = rng.random((4, slots)) < 0.4
            sym[pick] = rng.choice(edges, size=pick.sum())
            beat["sym"] = sym
        else:
            qpsk = mode == "qpsk"
            ratio = {"r15": 1.5, "r30": 3.0, "qpsk": 1.5}[mode]
            points, outer = tx.ring_points(qpsk, ratio)
            scale = rng.uniform(500, 1500) / outer
            snr_db = rng.uniform(5, 25)
            n0 = scale * scale / 10 ** (snr_db / 10)
            beat["ro"] = int(round(outer * scale * rng.uniform(0.97, 1.03)))
            beat["ri"] = int(round(outer * scale / ratio * rng.uniform(0.97, 1.03)))
            beat["iv"] = demap.inv_var(n0)
            index = rng.integers(len(points), size=(2, slots))
            z = channel.add_noise(points[index], snr_db, rng) * scale
            sym = np.stack([z[0].real, z[0].imag, z[1].real, z[1].imag])
            beat["sym"] = np.clip(np.round(sym), -2048, 2047).astype(np.int64)
        out.append(beat)
    return out


def generate(path, slots, seed):
    rng = np.random.default_rng(seed)
    banks = []
    beats = []
    for mode in ["r15", "r30", "qpsk", "corner", "r15", "qpsk", "r30", "corner"]:
        qpsk = mode == "qpsk" or (mode == "corner" and rng.random() < 0.5)
        part = segment(rng, slots, 120, mode)
        for beat in part:
            bank = [(int(qpsk), int(rng.integers(8))), (int(qpsk), int(rng.integers(8)))]
            if mode == "corner" and rng.random() < 0.5:
                bank = [(int(rng.integers(2)), 0), (int(rng.integers(2)), int(rng.integers(8)))]
            banks.append(bank)
        beats += part

    checks = 0
    with open(path / "stim.txt", "w") as stim, open(path / "expect.txt", "w") as expect:
        for beat, bank in zip(beats, banks):
            qpsk, shift = bank[beat["set"]]
            sym = beat["sym"]
            lx = demap.llr(sym[0], sym[1], beat["ri"], beat["ro"], beat["iv"], shift, qpsk)
            ly = demap.llr(sym[2], sym[3], beat["ri"], beat["ro"], beat["iv"], shift, qpsk)
            head = [beat["valid"], beat["set"], beat["count"], beat["ri"], beat["ro"], beat["iv"],
                    bank[0][0], bank[0][1], bank[1][0], bank[1][1]]
            fields = []
            result = [beat["valid"], beat["count"]]
            for s in range(slots):
                data = int(beat["valid"] and s < beat["count"] and beat["kind"][s] == tx.KIND_DATA)
                fields += [sym[0][s], sym[1][s], sym[2][s], sym[3][s], beat["kind"][s], beat["sf_last"][s]]
                word = demap.pack_slot(lx[s], ly[s]) if data else 0
                result += [data, beat["sf_last"][s] & data, f"{word:010x}"]
                checks += data
            stim.write(" ".join(str(int(v)) for v in head + fields) + "\n")
            expect.write(" ".join(str(v) for v in result) + "\n")
    return len(beats), checks
