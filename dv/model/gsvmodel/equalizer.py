# =============================================================================
# equalizer.py : receiver equalizer and its acquisition in double precision
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from . import carrier, mimo

# -----------------------------------------------------------------------------
# Filter and adaptation pipeline
# -----------------------------------------------------------------------------
MAX_TAPS = 31
CENTRE = 15
UNITY = 4096.0
OUT_SCALE = 1024.0
PAD = 64

FILTER_LATENCY = 12
ERROR_READY = 7
GRADIENT_CYCLES = 4
UPDATE_CYCLES = 5
CLEAR_HOLD = 8
MOVE_GUARD = 15
SING_PAUSE = 16
RECOVER_SYMBOLS = 32768
RECOVER_WINDOW = 16
RECOVER_WINDOWS = 8
RECOVER_LIMIT = 131072
POWER_BEATS = 16
COUPLING_DECIDE = 15
EVEN_FLOOR = 256
MODE_DELAY = 2
LEVEL_BEATS = 32
LEVEL_RMS = 200.0
LEVEL_STEPS = 3

# filter output to DD error: frequency estimator, phase estimator, DD stage
DD_LATENCY = {16: 10 + 112 + 13, 128: 11 + 117 + 16}

BLOCK_SYMBOLS = 1024
INPUT_RMS = 181.0
CPE_WINDOW = 64
CPE_WINDOW2 = 32
FREQ_TOL = 2 * np.pi / 1024       # rad per symbol, the reset FREQ_TOL of Rs / 1024
FREQ_TRACK = 4096

START_TAPS = {15: 2702, 14: 1100, 16: 1100, 13: -470, 17: -470, 12: -19, 18: -19,
              11: 148, 19: 148, 10: -65, 20: -65, 9: -4, 21: -4, 8: 7, 22: 7}

MODE_OFF, MODE_CMA, MODE_RDE, MODE_DD = range(4)
MODE_NAMES = ("off", "cma", "rde", "dd")

# sequencer stages
CMA, FREQ, PHASE, FRAME, DD, LOCKED, FAILED = "CMA", "FREQ", "PHASE", "FRAME", "DD", "LOCKED", "FAILED"
TIMEOUT_BLOCKS = {CMA: 128, FREQ: 24, PHASE: 16, FRAME: 64, DD: 80}


@dataclass
class AdaptSettings:
    p: int = 16
    num_taps: int = 15
    acc_beats: int = 8
    cma_step: int = None           # None for the reset value of the build
    rde_step: int = 8
    dd_step: int = 10
    gear: int = 0
    gear_updates: int = 16
    leak_shift: int = 18           # ADAPT_STEP.LEAK_SHIFT reset
    center_en: bool = True
    sing_en: bool = True
    sing_shift: int = 4
    cma_blocks: int = 32
    rde_thresh: int = 0x2000
    dd_thresh: int = 0x2000
    rde_updates: int = 8
    dd_updates: int = 8
    freq_blocks: int = 4
    phase_blocks: int = 4
    input_rms: float = INPUT_RMS   # None keeps the level of the samples
    # study settings, none of them in the design
    dd_latency: int = None        # cycles, None for the chain of the build
    step_offset: float = 0.0      # added to k, a fraction scales the step finely
    dd_compensate: bool = False   # DD error corrected for the taps changed since its beat
    error_slots: int = None       # error slots per beat, None for the build's
    modes: list = None            # (beat, mode) in place of the sequencer's mode choices




def freq_word(freq):
    """Frequency in rad per symbol as the NCO word holds it, within plus or minus Rs / 8."""
    return (freq + np.pi / 4) % (np.pi / 2) - np.pi / 4


def err_stride(p):
    """Symbols per error slot, 4 up to P = 16 and 16 above."""
    if p > 16:
        return 16
    return min(p, 4)


def cma_step_reset(p):
    """ADAPT_STEP.CMA_STEP reset, 7 with four slots per 16 symbols and 8 with one."""
    return 7 if err_stride(p) < 16 else 8


def err_slots(p):
    return p // err_stride(p)


def step_base(p):
    return int(np.floor(np.log2(err_slots(p)) / 2))


def gradient_latency(p):
    return GRADIENT_CYCLES + int(np.log2(err_slots(p)))


def ratio_code(ratio, qpsk):
    return 64 if qpsk else int(round(ratio * 64))


def levels(ratio, qpsk):
    """Inner, outer and threshold radii and the mean symbol power, output LSB."""
    code = ratio_code(ratio, qpsk)
    r = max(code, 64) / 64.0
    inner, outer, power = mimo.ring_levels(r, qpsk)
    return inner, outer, (1 + r) / 2 * inner, power


def cma_flag(ratio, qpsk):
    return 1 if qpsk or ratio_code(ratio, qpsk) <= 100 else 0


def start_taps():
    h = np.zeros((2, 2, MAX_TAPS), complex)
    for i, v in START_TAPS.items():
        h[0, 0, i] = v
        h[1, 1, i] = v
    return h


def tap_mask(num_taps):
    return mimo.tap_mask(num_taps)


def decision_points(ratio, qpsk):
    inner, outer, _, _ = levels(ratio, qpsk)
    quarter = 1j ** np.arange(4)
    if qpsk:
        return outer * quarter
    return np.concatenate([outer * quarter, inner * np.exp(1j * np.pi / 4) * quarter])


# -----------------------------------------------------------------------------
# Adaptive equalizer with the sequencer's mode sequence
# -----------------------------------------------------------------------------
@dataclass
class Trace:
    stages: list = field(default_factory=list)        # (cycle, stage)
    modes: list = field(default_factory=list)         # (cycle, adaptation mode)
    updates: list = field(default_factory=list)       # (cycle, error_power, mode)
    moves: list = field(default_factory=list)         # (cycle, offset)
    rebuilds: list = field(default_factory=list)
    recovered: list = field(default_factory=list)
    coupling: list = field(default_factory=list)      # (cycle, worst v, coupled)
    locked_cycle: int = None
    residuals: list = field(default_factory=list)      # (cycle, FREQ residual in rad per symbol)
    freq: float = 0.0                                  # rad per symbol


class AdaptiveEqualizer:
    """The MIMO filter and its adaptation at beat level, without rounding.

    Every beat carries P symbols. Samples and taps keep the scale of the
    hardware (10-bit input, 4096 as unity tap, 12-bit output), so the steps
    and thresholds of the registers apply unchanged.
    """

    def __init__(self, ratio, qpsk, settings=None, blind=False, frame_length=1088):
        self.s = settings or AdaptSettings()
        self.qpsk = qpsk
        self.ratio = ratio
        self.blind = blind
        p = self.s.p
        self.p = p
        self.slots = self.s.error_slots or err_slots(p)
        self.stride = p // self.slots
        self.base = step_base(p)
        self.glat = gradient_latency(p)
        self.dd_latency = self.s.dd_latency if self.s.dd_latency is not None else DD_LATENCY[p]
        self.inner, self.outer, self.thresh, self.power = levels(ratio, qpsk)
        self.flag = cma_flag(ratio, qpsk) if self.stride >= 16 else 0
        self.points = decision_points(ratio, qpsk)
        self.mask = tap_mask(self.s.num_taps)
        self.block_beats = BLOCK_SYMBOLS // p
        # frame lock from an arbitrary start: the second header seen in full
        self.frame_symbols = 2 * frame_length + 64

    # -------------------------------------------------------------------------
    # Errors
    # -------------------------------------------------------------------------
    def radius_error(self, y, mode):
        mag2 = np.abs(y) ** 2
        if mode == MODE_CMA:
            target = mimo.CMA_RADIUS ** 2
        else:
            target = np.where(mag2 > self.thresh ** 2, self.outer ** 2, self.inner ** 2)
        diff = target - mag2
        return y * diff / 2.0 ** 18, diff

    def dd_decision(self, z, thresh):
        """DD decision: the ring from the tracker's threshold, the point on the nearer axis or diagonal."""
        outer = self.qpsk or np.abs(z) >= thresh
        axis = self.points[:4][np.argmin(np.abs(z[..., None] - self.points[:4]) ** 2, axis=-1)]
        diagonal = self.points[-4:][np.argmin(np.abs(z[..., None] - self.points[-4:]) ** 2, axis=-1)]
        return np.where(outer, axis, diagonal)

    def power_value(self, mode, diff=None, dd=None):
        """Error power of each polarization, 65,536 for the symbol power."""
        if mode == MODE_DD:
            value = np.abs(dd) ** 2 / self.power
        else:
            value = diff ** 2 / (2 * self.power ** 2)
        return np.minimum(65535.0, 65536.0 * value)

    @staticmethod
    def reported_power(mode, powers):
        """ERROR_POWER and the uneven flag from the window of each polarization.

        ERROR_POWER is the mean of both in CMA and RDE and the worse one in DD.
        In DD the outputs are uneven while the worse is above twice the better
        and above EVEN_FLOOR.
        """
        means = np.mean(np.array(powers), axis=0)
        if mode != MODE_DD:
            return int(np.mean(means)), False
        worse, better = int(np.max(means)), int(np.min(means))
        return worse, worse > 2 * better and worse > EVEN_FLOOR

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------
    def run(self, samples, cycles=None, stop_after=None):
        """Equalize T/2 samples [2, 2n] beat by beat; returns outputs [2, n].

        stop_after(eq, cycle) may end the run early once it returns True.
        """
        # carrier functions of the receiver chain, which imports this module
        from . import rx_float

        s = self.s
        p = self.p
        cma_step = s.cma_step if s.cma_step is not None else cma_step_reset(p)
        gain = 1.0 if s.input_rms is None else s.input_rms / np.sqrt(np.mean(np.abs(samples) ** 2))
        x = np.concatenate([np.zeros((2, PAD)), samples * gain, np.zeros((2, PAD))], axis=1)
        view = sliding_window_view(x, MAX_TAPS, axis=-1)
        nsym = samples.shape[1] // 2
        total = nsym // p if cycles is None else min(cycles, nsym // p)
        out = np.zeros((2, total * p), complex)
        self.out = out
        trace = Trace()
        self.trace = trace

        h = start_taps() * self.mask
        active = h[:, :, ::-1].copy()
        offset = 0
        beat_offset = np.zeros(total, int)
        beat_taps = np.zeros(total, int)
        tap_history = [h.copy()]
        loads = {}

        mode = MODE_OFF
        mode_at = np.zeros(total + 1, np.int8)
        pending_mode = [(0, MODE_CMA)] if s.modes is None else list(s.modes)
        stage = CMA
        stage_start = 0
        trace.stages.append((0, CMA))

        acc = np.zeros((2, 2, MAX_TAPS), complex)
        acc_count = 0
        hold_until = -1
        pipe = deque()
        last_move_load = -MOVE_GUARD
        sing_wait = 0
        gear = 0
        gear_count = 0
        update_since_mode = 0
        powers = deque(maxlen=POWER_BEATS)
        error_power = 65535
        uneven = False
        run_count = 0
        coupled = True
        cpl_pending = []
        freq_window = None
        ymode = None
        ymode_at = np.full(total + 1, -1, np.int8)
        recover_count = 0
        settle_count = 0
        window_sum = 0.0
        window_beats = 0
        window_run = 0

        slot_r = np.arange(self.slots) * self.stride

        # input level of the first sample of every beat, one block of LEVEL_BEATS at a time
        first = x[:, PAD + 2 * p * np.arange(total)]
        beat_power = np.sum(np.abs(first) ** 2, axis=0)
        level_limits = 2 * LEVEL_RMS ** 2 * LEVEL_BEATS * 2.0 ** np.arange(LEVEL_STEPS)
        level = 0

        cpl = mimo.CouplingCheck(p, max(ratio_code(self.ratio, self.qpsk), 64) / 64, self.qpsk)

        def windows(beat, slots_in_beat):
            n = beat * p + slots_in_beat
            m = 2 * n - 7 + 2 * beat_offset[beat] + PAD
            return view[:, m - (MAX_TAPS - 1), :]        # [pol, slot, tap k], tap i = 30 - k

        def filter_beat(beat):
            n = beat * p + np.arange(p)
            m = 2 * n - 7 + 2 * offset + PAD
            win = view[:, m - (MAX_TAPS - 1), :]
            return np.einsum("abk,bsk->as", active, win) / OUT_SCALE

        theta = np.zeros((2, total * p))
        phase_done = np.zeros(total, bool)
        chunk_beats = max(1, BLOCK_SYMBOLS // p)

        # ring tracker of the phase estimator, on the output magnitudes from the first adaptive mode
        tracker = {"at": None, "mean": 0.0, "inner": 0.0, "outer": 0.0}
        tracker_gain = 2.0 ** -carrier.TRACKER_SHIFT

        def ring_threshold(upto):
            while tracker["at"] + BLOCK_SYMBOLS <= upto:
                mag = np.abs(out[:, tracker["at"]:tracker["at"] + BLOCK_SYMBOLS]).ravel()
                outer = mag >= tracker["mean"]
                tracker["mean"] += (mag.sum() - mag.size * tracker["mean"]) * tracker_gain
                tracker["inner"] += (mag[~outer].sum() - np.count_nonzero(~outer) * tracker["inner"]) * tracker_gain
                tracker["outer"] += (mag[outer].sum() - np.count_nonzero(outer) * tracker["outer"]) * tracker_gain
                tracker["at"] += BLOCK_SYMBOLS
            return (tracker["inner"] + tracker["outer"]) / 2

        def ensure_phase(beat, t):
            """Carrier phase of a chunk of beats from the outputs up to beat t."""
            lo = beat * p
            hi = min(total, beat + chunk_beats) * p
            hi = max(lo + p, min(hi, (t + 1) * p - 2 * CPE_WINDOW))
            a = max(0, lo - 2 * CPE_WINDOW)
            b = min((t + 1) * p, hi + 2 * CPE_WINDOW)
            # the frequency loop goes on tracking, here at a gain of 1/4 per chunk
            recent = np.arange(max(0, b - FREQ_TRACK), b)
            z = out[:, recent] * np.exp(-1j * self.trace.freq * recent)
            self.trace.freq = freq_word(self.trace.freq + rx_float.estimate_frequency(z, self.thresh, self.qpsk) / 4)
            ramp = self.trace.freq * np.arange(a, b)
            z = out[:, a:b] * np.exp(-1j * ramp)
            est, _ = rx_float.carrier_phase(z, self.thresh, self.qpsk, CPE_WINDOW, CPE_WINDOW2)
            theta[:, lo:hi] = (est + ramp)[:, lo - a:hi - a]
            phase_done[lo // p:hi // p] = True

        def set_stage(cycle, new):
            nonlocal stage, stage_start
            stage = new
            stage_start = cycle
            trace.stages.append((cycle, new))

        for t in range(total):
            # mode reaches the adaptation
            while pending_mode and pending_mode[0][0] <= t:
                _, new_mode = pending_mode.pop(0)
                if new_mode != mode:
                    mode = new_mode
                    trace.modes.append((t, MODE_NAMES[mode]))
                    acc[:] = 0
                    acc_count = 0
                    pipe.clear()
                    hold_until = t + CLEAR_HOLD
                    for k in [k for k in loads if loads[k][3]]:
                        del loads[k]
                    gear = s.gear
                    gear_count = 0
                    update_since_mode = 0
                    powers.clear()
                    run_count = 0
                    coupled = True
                    cpl.restart()
                    cpl_pending.clear()
                    settle_count = 0
                    if mode in (MODE_OFF, MODE_CMA):
                        ymode = None
            mode_at[t] = mode
            ymode_at[t] = mode if ymode is None else ymode
            if tracker["at"] is None and mode != MODE_OFF:
                tracker["at"] = t * p

            # tap load
            if t in loads:
                h_new, off_new, _, _ = loads.pop(t)
                active = (h_new * self.mask)[:, :, ::-1].copy()
                offset = off_new
                tap_history.append(h_new.copy())
            beat_offset[t] = offset
            beat_taps[t] = len(tap_history) - 1

            # blind steps halve for every doubling of the input power above the first limit
            if t % LEVEL_BEATS == 0 and t > 0:
                level = int(np.sum(np.sum(beat_power[t - LEVEL_BEATS:t]) >= level_limits))

            # filter
            y = filter_beat(t)
            out[:, t * p:(t + 1) * p] = y

            # output coupling check on the beat leaving the filter
            worst = cpl.beat(y)
            if worst is not None:
                cpl_pending.append((t + FILTER_LATENCY + COUPLING_DECIDE, worst))
            while cpl_pending and cpl_pending[0][0] <= t:
                cycle_c, worst = cpl_pending.pop(0)
                coupled = worst > mimo.COUPLING_LIMIT
                trace.coupling.append((cycle_c, worst, coupled))

            # errors meeting their delay-line rows
            if mode in (MODE_CMA, MODE_RDE):
                beat = t - FILTER_LATENCY - ERROR_READY - 1
                formed = beat + FILTER_LATENCY + ERROR_READY
                use = beat >= 0 and mode_at[formed] == mode
            elif mode == MODE_DD:
                beat = t - FILTER_LATENCY - self.dd_latency - 1
                use = beat >= 0
            else:
                use = False
            if use and t > hold_until and beat_offset[beat] == (max(loads.items())[1][1] if loads else offset):
                r = beat % self.stride
                slots = slot_r + r
                slots = slots[slots < p]
                win = windows(beat, slots)
                yk = out[:, beat * p + slots]
                if mode == MODE_DD:
                    n = beat * p + slots
                    if not phase_done[beat]:
                        ensure_phase(beat, t)
                    rot = np.exp(1j * theta[:, n])
                    zc = yk / rot
                    d = self.dd_decision(zc, ring_threshold(beat * p))
                    dd = (d - zc) * rot
                    if s.dd_compensate:
                        change = tap_history[-1] - tap_history[beat_taps[beat]]
                        dd = dd - np.einsum("abk,bsk->as", (change * self.mask)[:, :, ::-1], win) / OUT_SCALE
                    e = 8 * dd
                    pv = self.power_value(MODE_DD, dd=dd[:, 0])
                else:
                    e, diff = self.radius_error(yk, mode)
                    pv = self.power_value(mode, diff=diff[:, 0])

                # Y recovering from a rebuild adapts blind in its own mode
                if ymode is not None:
                    formed = min(total, beat + FILTER_LATENCY + ERROR_READY)
                    ey, diff_y = self.radius_error(yk[1], ymode)
                    e = e.copy()
                    e[1] = ey if ymode_at[formed] == ymode else 0
                    recover_count += 1
                    if ymode == MODE_CMA and recover_count >= RECOVER_SYMBOLS // p:
                        ymode = MODE_RDE
                        ymode_at[t] = ymode
                        pipe.clear()
                        acc[:] = 0
                        acc_count = 0
                        hold_until = t + CLEAR_HOLD
                        window_sum, window_beats, window_run = 0.0, 0, 0
                    elif ymode == MODE_RDE:
                        window_sum += min(65535.0, 65536.0 * diff_y[0] ** 2 / (2 * self.power ** 2))
                        window_beats += 1
                        if window_beats == RECOVER_WINDOW:
                            window_run = window_run + 1 if window_sum <= RECOVER_LIMIT else 0
                            window_sum, window_beats = 0.0, 0
                            if window_run >= RECOVER_WINDOWS:
                                ymode = None
                                trace.recovered.append(t)
                                pipe.clear()
                                acc[:] = 0
                                acc_count = 0
                                hold_until = t + CLEAR_HOLD
                # a rebuilt Y in CMA holds error_power for the CMA part of a recovery
                if settle_count:
                    settle_count -= 1
                grad = np.einsum("as,bsk->abk", e, np.conj(win))[:, :, ::-1]
                pipe.append((t + self.glat, grad))
                if not powers:
                    powers.extend([pv] * POWER_BEATS)
                else:
                    powers.append(pv)

            # accumulate and end a block
            while pipe and pipe[0][0] <= t:
                acc += pipe.popleft()[1]
                acc_count += 1
            if acc_count >= max(1, s.acc_beats):
                grad = acc.copy()
                acc[:] = 0
                acc_count = 0
                current = tap_history[-1] if not loads else max(loads.items())[1][0]
                h = current.copy()
                shifts = []
                # in DD a recovering Y returns with the DD loop delay and takes the DD step
                for out_mode in (mode, mode if ymode is None or mode == MODE_DD else ymode):
                    step = {MODE_CMA: cma_step, MODE_RDE: s.rde_step, MODE_DD: s.dd_step}[out_mode]
                    f = self.flag if out_mode == MODE_CMA else 0
                    if out_mode in (MODE_CMA, MODE_RDE):
                        step = min(step + level, 15)
                    shifts.append(8 + self.base + step - gear - f + s.step_offset)
                energy = np.sum(np.abs(h) ** 2, axis=(0, 1)) / UNITY
                total_e = energy.sum()
                moment = np.sum((np.arange(MAX_TAPS) - CENTRE) * energy)
                cur_off = max(loads.items())[1][1] if loads else offset
                guard = t - last_move_load >= MOVE_GUARD
                move = 0
                if s.center_en and guard:
                    if moment > 2 * total_e and cur_off > -4:
                        move = -1
                    elif moment < -2 * total_e and cur_off < 4:
                        move = 1
                if move:
                    shifted = np.zeros_like(h)
                    if move < 0:
                        shifted[:, :, :-2] = h[:, :, 2:]
                    else:
                        shifted[:, :, 2:] = h[:, :, :-2]
                    loads[t + UPDATE_CYCLES] = (shifted * self.mask, cur_off + move, True, False)
                    last_move_load = t + UPDATE_CYCLES
                    trace.moves.append((t, cur_off + move))
                    pipe.clear()
                    hold_until = t + CLEAR_HOLD
                    continue_update = False
                else:
                    continue_update = True
                if continue_update:
                    sums = h.sum(axis=-1) / 8
                    det = sums[0, 0] * sums[1, 1] - sums[0, 1] * sums[1, 0]
                    singular = (s.sing_en and guard and sing_wait == 0
                                and np.abs(det) ** 2 / 4096 < total_e ** 2 / 2.0 ** s.sing_shift)
                    before = h
                    h = h + grad / (2.0 ** np.array(shifts))[:, None, None]
                    if s.leak_shift:
                        h = h - before / 2.0 ** s.leak_shift
                    h *= self.mask
                    if sing_wait:
                        sing_wait -= 1
                    if singular:
                        h[1, 1] = np.conj(before[0, 0, ::-1])
                        h[1, 0] = -np.conj(before[0, 1, ::-1])
                        h *= self.mask
                        sing_wait = SING_PAUSE
                        trace.rebuilds.append(t)
                        if mode in (MODE_RDE, MODE_DD):
                            ymode = MODE_CMA
                            recover_count = 0
                        elif mode == MODE_CMA:
                            settle_count = RECOVER_SYMBOLS // p
                        last_move_load = t + UPDATE_CYCLES
                        pipe.clear()
                        hold_until = t + CLEAR_HOLD
                    loads[t + UPDATE_CYCLES] = (h, cur_off, False, True)
                    if gear > 0:
                        gear_count += 1
                        if gear_count >= s.gear_updates:
                            gear -= 1
                            gear_count = 0
                    blocked = coupled or ymode is not None or settle_count > 0 or not powers
                    error_power, uneven = (65535, False) if blocked else self.reported_power(mode, powers)
                    trace.updates.append((t + UPDATE_CYCLES, error_power, MODE_NAMES[mode]))
                    update_since_mode += 1
                    if stage in (CMA, DD) and not self.blind:
                        limit = s.rde_thresh if mode == MODE_RDE else s.dd_thresh
                        counts = (mode == MODE_RDE and stage == CMA) or (mode == MODE_DD and stage == DD)
                        need = max(1, s.rde_updates if stage == CMA else s.dd_updates)
                        if counts and update_since_mode > 1:
                            counted = error_power <= limit and not (stage == DD and uneven)
                            run_count = run_count + 1 if counted else 0
                            if run_count >= need:
                                run_count = 0
                                if stage == CMA:
                                    set_stage(t + UPDATE_CYCLES, FREQ)
                                    freq_window = t + UPDATE_CYCLES
                                else:
                                    set_stage(t + UPDATE_CYCLES, LOCKED)
                                    trace.locked_cycle = t + UPDATE_CYCLES

            # sequencer
            elapsed = (t - stage_start) // self.block_beats
            rde_due = mode == MODE_CMA and not pending_mode and error_power < 65535 and s.modes is None
            if stage == CMA and rde_due and elapsed >= s.cma_blocks:
                pending_mode.append((t + MODE_DELAY, MODE_RDE))
            elif stage == FREQ:
                # the residual of each window, corrected at gain 1, must lie within FREQ_TOL
                if t - freq_window >= max(1, s.freq_blocks) * self.block_beats:
                    span = np.arange(freq_window * p, t * p)
                    z = out[:, span] * np.exp(-1j * trace.freq * span)
                    residual = rx_float.estimate_frequency(z, self.thresh, self.qpsk)
                    trace.freq = freq_word(trace.freq + residual)
                    trace.residuals.append((t, residual))
                    freq_window = t
                    if abs(residual) <= FREQ_TOL:
                        set_stage(t, PHASE)
            elif stage == PHASE:
                if t - stage_start >= s.phase_blocks * self.block_beats:
                    set_stage(t, FRAME)
            elif stage == FRAME:
                if (t - stage_start) * p >= self.frame_symbols:
                    set_stage(t, DD)
                    if s.modes is None:
                        pending_mode.append((t + MODE_DELAY, MODE_DD))
            # a stage entered on this beat starts its own block count
            if (not self.blind and stage in TIMEOUT_BLOCKS and stage_start != t
                    and elapsed >= TIMEOUT_BLOCKS[stage]):
                set_stage(t, FAILED)
            if stop_after is not None and stop_after(self, t):
                out = out[:, :(t + 1) * p]
                break
        self.out = out
        self.final_taps = tap_history[-1]
        return out
