# =============================================================================
# cdc.py : dispersion compensator unit schedules and stimulus
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .. import cdfilter, channel, tx


# -----------------------------------------------------------------------------
# Line signal
# -----------------------------------------------------------------------------
def signal(seed, samples, dispersion, offset_hz, angle=0.0, dgd=0.0, rms=120.0):
    """X and Y at 10 bits from the channel, without noise.

    angle (degrees) and dgd (ps) set the principal states, and the receiver
    sees the launch axes, so the DGD alone couples the polarizations.
    """
    frame = tx.Frame(64, 16)
    frames = -(-(samples + 4096) // (2 * frame.length))
    link = channel.Link(dispersion=float(dispersion), dgd=float(dgd), psp_angle=float(angle), mixing=False,
                        freq_offset=float(offset_hz), adc_rms=rms, adc_bits=10)
    lanes = channel.run(channel.Case("cdc", seed=seed, frames=frames, frame=frame, link=link)).lanes
    x = lanes[0, :samples] + 1j * lanes[1, :samples]
    y = lanes[2, :samples] + 1j * lanes[3, :samples]
    return x, y


# -----------------------------------------------------------------------------
# Schedule
# -----------------------------------------------------------------------------
class Scenario:
    def __init__(self, p, cycles):
        self.p = p
        self.fft_t = cdfilter.NFFT // (4 * p)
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


@dataclass
class Plan:
    scenario: Scenario
    starts: list            # first cycle of every block
    scan_starts: list       # first cycle of every scanned block
    dispersion: float       # channel dispersion, ps/nm

    def taps_for(self, block_cycle, bank):
        """Coefficients of the last generation into bank before the block."""
        setting = None
        for cycle, (gen_bank, dispersion, scale) in sorted(self.scenario.gen.items()):
            if gen_bank == bank and cycle < block_cycle:
                setting = (dispersion, scale)
        return cdfilter.coefficients(*setting)


def plan(name, p, dispersion, scan_blocks=4):
    """Traffic, generations, resets and scans of one scenario."""
    fft_t = cdfilter.NFFT // (4 * p)
    latency = cdfilter.unit_latency(p)
    scale = cdfilter.CD_SCALE_RESET
    budget = 8 * fft_t
    first = budget + 16
    scan_starts = []
    if name == "sqnr":
        blocks = 10
        cycles = first + blocks * fft_t + latency + 2 * fft_t
        scenario = Scenario(p, cycles)
        scenario.gen[6] = (0, dispersion, scale)
        starts = scenario.traffic(first, blocks, [0] * blocks)
        channel_disp = dispersion
    elif name == "commit":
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
    elif name == "scan":
        scan_first = 2
        blocks = scan_first + scan_blocks + 4
        cycles = first + blocks * fft_t + latency + 2 * fft_t + 600
        scenario = Scenario(p, cycles)
        scenario.gen[6] = (0, dispersion, scale)
        starts = scenario.traffic(first, blocks, [0] * blocks)
        scan_starts = starts[scan_first:scan_first + scan_blocks]
        for start in scan_starts:
            scenario.scan[start:start + fft_t] = 1
        channel_disp = dispersion
    elif name in ("soft", "hard"):
        blocks = 12 + latency // fft_t
        cycles = first + blocks * fft_t + latency + 2 * fft_t
        scenario = Scenario(p, cycles)
        scenario.gen[6] = (0, dispersion, scale)
        starts = scenario.traffic(first, blocks, [0] * blocks)
        reset_at = first + latency + 4 * fft_t + 23
        if name == "soft":
            scenario.rst_n[reset_at:reset_at + 37] = 0
        else:
            scenario.hard_rst_n[reset_at:reset_at + 37] = 0
        channel_disp = dispersion
    elif name == "flip":
        # Bank 1 is written from gen_at, bank 0 never. The last block that starts
        # before bank 1 is ready and the first block after it are of the wrong
        # set, so only the later blocks of set 1 pass.
        start = 20
        gen_at = 100
        ready_at = gen_at + cdfilter.gen_latency(p) + 1
        last_early = (ready_at - 1 - start) // fft_t
        blocks = last_early + 7
        sets = [1 if b < 2 else 0 for b in range(last_early)] + [1, 0] + [1] * 5
        cycles = start + blocks * fft_t + latency + 2 * fft_t
        scenario = Scenario(p, cycles)
        scenario.gen[gen_at] = (1, dispersion, scale)
        starts = scenario.traffic(start, blocks, sets)
        channel_disp = dispersion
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
    return Plan(scenario, starts, scan_starts, channel_disp)


# -----------------------------------------------------------------------------
# Files and expected sideband
# -----------------------------------------------------------------------------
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
    latency = cdfilter.unit_latency(scenario.p)
    gen_latency = cdfilter.gen_latency(scenario.p)
    framer = cdfilter.Framer(scenario.p)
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
