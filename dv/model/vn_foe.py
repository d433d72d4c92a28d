import numpy as np

import vn_fixed
import vn_resampler
from vn_vectors import Vectors


def rnd_table(values):
    return np.floor(np.asarray(values) + 0.5).astype(np.int64)


FINE = np.arange(256)
COS_TABLE = rnd_table(16384 * np.cos(2 * np.pi * FINE / 1024))
SIN_TABLE = rnd_table(16384 * np.sin(2 * np.pi * FINE / 1024))


def quarter_turn(re, im, quadrant):
    quadrant = np.asarray(quadrant) & 3
    out_re = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [re, im, -re], -im)
    out_im = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [im, -re, -im], re)
    return out_re, out_im


def derotate(re, im, phase):
    index = ((phase + (1 << 21)) >> 22) & 1023
    u_re, u_im = quarter_turn(re, im, index >> 8)
    c = COS_TABLE[index & 255]
    s = SIN_TABLE[index & 255]
    y_re = vn_fixed.sat(vn_fixed.round_shift(u_re * c + u_im * s, 14), 14)
    y_im = vn_fixed.sat(vn_fixed.round_shift(u_im * c - u_re * s, 14), 14)
    return y_re, y_im


# ring limits of the kept symbols in units of A**2: QPSK keeps all, the others the diagonal rings
RING_LIMITS = {1: (6, 14), 2: (6, 14, 22, 86)}
LEVEL_UNIT = {0: 2048, 1: 916, 2: 447}
DELAY = 48


def kept_ring(energy, modulation):
    if modulation not in RING_LIMITS:
        return np.ones(np.shape(energy), dtype=bool)
    limits = [k * LEVEL_UNIT[modulation] ** 2 for k in RING_LIMITS[modulation]]
    if modulation == 1:
        return (energy < limits[0]) | (energy >= limits[1])
    return ((energy < limits[0]) | ((energy >= limits[1]) & (energy < limits[2]))
            | (energy >= limits[3]))


def fourth_power(re, im, prev_re, prev_im):
    # w4 of pairs x(t) * conj(x(t-1)) at the fixed scale, real and imaginary parts
    z_re = re * prev_re + im * prev_im
    z_im = im * prev_re - re * prev_im
    w1_re = vn_fixed.sat(vn_fixed.round_shift_half_up(z_re, 11), 16)
    w1_im = vn_fixed.sat(vn_fixed.round_shift_half_up(z_im, 11), 16)
    w2_re = vn_fixed.sat(vn_fixed.round_shift_half_up(w1_re * w1_re - w1_im * w1_im, 13), 18)
    w2_im = vn_fixed.sat(vn_fixed.round_shift_half_up(2 * w1_re * w1_im, 13), 18)
    return (vn_fixed.round_shift_half_up(w2_re * w2_re - w2_im * w2_im, 13),
            vn_fixed.round_shift_half_up(2 * w2_re * w2_im, 13))


def sat48(value):
    return max(-(1 << 47), min((1 << 47) - 1, value))


def wrap32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >= 1 << 31 else value


OPEN, STAGED, COARSE, TRACKING = 0, 1, 2, 3
VOID_SPAN = 96


class Foe:
    # the word, the NCO and the estimator state carry from record to record, so calls must follow
    # the order in which vectors enter the unit. Controller events come through add_event, and the
    # phase-search phases of record vectors through track, before the vectors that need them.

    def __init__(self):
        self.reset()

    def reset(self):
        self.theta = 0
        self.freq = 0
        self.start_word = 0
        self.coarse = 0
        self.stage = 1
        self.attempt = 0
        self.copy = None
        self.commits = 0
        self.vidx = None
        self.epoch = 0
        self.epoch_start = 0
        self.sum = [0, 0]
        self.events = {}
        self.results = {}
        self.initial_commit = None
        self.block_end = -1
        self.prev = np.zeros((2, 2), dtype=np.int64)
        self.prev_kept = np.zeros(2, dtype=bool)
        self.advance = []
        self.last_phase = np.zeros(2, dtype=np.int64)
        self.always_tracking = False

    def add_event(self, vidx, event):
        self.events[int(vidx)] = event

    def track(self, phase):
        # phase-search phases of the next record vectors, (vectors, 2, 4), a full turn 2**16
        p = (np.asarray(phase, dtype=np.int64) >> 8).transpose(1, 0, 2).reshape(2, -1)
        before = np.concatenate([self.last_phase[:, None], p[:, :-1]], axis=1)
        delta = ((p - before + 128) & 255) - 128
        self.advance.extend(delta.reshape(2, -1, 4).sum(axis=(0, 2)).tolist())
        self.last_phase = p[:, -1].copy()

    def needs_phases(self):
        # tracking happens in mode 3, or in mode 1 once an event has brought stage 4
        return self.always_tracking or self.stage == 4 or any(event["stage"] == 4 for event in self.events.values())

    def horizon(self, carrier):
        # tracking results of block end b act at b + DELAY and need the phase search up to b
        if not self.needs_phases():
            return 1 << 62
        return carrier.incoming + len(self.advance) + DELAY

    def start(self, ctx):
        # events and phases left by an earlier record are dropped before this record's arrive
        self.events = {}
        self.advance = []
        self.last_phase[:] = 0
        self.always_tracking = any(int(blk["foe_mode"]) == TRACKING for blk in ctx["blk_sets"])

    def kind(self):
        mode = int(self.copy["foe_mode"]) if self.copy is not None else OPEN
        if mode == COARSE or (mode == STAGED and self.stage == 3):
            return COARSE
        if mode == TRACKING or (mode == STAGED and self.stage == 4):
            return TRACKING
        return OPEN

    def restart_word(self, event, copy):
        limit = (1 << 29) - int(copy["foe_alias_margin"])
        if event["timeout"] and self.coarse > limit:
            return wrap32(self.coarse - (1 << 30))
        if event["timeout"] and self.coarse < -limit:
            return wrap32(self.coarse + (1 << 30))
        return wrap32(int(copy["foe_freq"]))

    def new_epoch(self, v):
        self.epoch += 1
        self.epoch_start = v
        self.sum = [0, 0]

    def process(self, vin, ctx):
        side = vin.side
        count = len(vin)
        sets = ctx["blk_sets"]
        modulation = int(ctx["rec_cfg"]["modulation"])
        sym = vin.data["sym"]
        freqs = np.zeros(count, dtype=np.int64)
        thetas = np.zeros(count, dtype=np.int64)
        sums = self.vector_sums(sym, side, modulation)

        for n in range(count):
            sor, commit = bool(side["sor"][n]), bool(side["commit"][n])
            if sor:
                self.vidx = 0
                self.theta = 0
                self.commits = 0
                self.results = {}
                self.initial_commit = None
                self.block_end = -1
                self.advance = []
                self.last_phase[:] = 0
            elif self.vidx is not None and not side["leadin"][n]:
                self.vidx += 1
            if side["leadin"][n]:
                v = None
            else:
                v = self.vidx
            before = self.copy

            # reload
            if commit:
                self.commits += 1
                self.copy = sets[min(self.commits, len(sets) - 1)]
            elif sor:
                self.copy = sets[0]
            initial = commit and bool(self.copy["coef_load"])
            if sor or initial or (commit and int(self.copy["foe_mode"]) != STAGED):
                self.freq = self.start_word = self.coarse = wrap32(int(self.copy["foe_freq"]))
                self.new_epoch(v)
            if sor or initial:
                self.stage, self.attempt = 1, 0
            if initial:
                self.initial_commit = v

            # controller event
            event = self.events.pop(v, None) if v is not None else None
            # the next record's lead-in has no index and still sees the last commit of this one
            voided = sor or (self.initial_commit is not None and v is not None
                             and self.initial_commit <= v < self.initial_commit + VOID_SPAN)
            if event is not None and not voided:
                self.stage, self.attempt = event["stage"], event["attempt"]
                if int(self.copy["foe_mode"]) == STAGED:
                    if event["restart"]:
                        self.freq = self.start_word = self.coarse = self.restart_word(event, before)
                    self.new_epoch(v)

            # block results
            result = self.results.pop(v, None) if v is not None else None
            if result is not None and result[0] == self.epoch:
                if result[1] == COARSE:
                    self.freq = self.coarse = result[2]
                else:
                    self.freq = wrap32(self.freq + self.tracking_step(*result[2]))

            # estimates
            kind = self.kind() if v is not None else OPEN
            if kind == COARSE:
                self.sum = [sat48(self.sum[0] + int(sums[n, 0])), sat48(self.sum[1] + int(sums[n, 1]))]
            size = 1 << max(int(self.copy["foe_block_log2"]), 4) if self.copy is not None else 16
            if v is not None and v % size == size - 1:
                if v - self.epoch_start + 1 >= size:
                    if kind == COARSE and self.sum != [0, 0]:
                        self.results[v + DELAY] = (self.epoch, COARSE, self.coarse_word())
                    elif kind == TRACKING:
                        shift = max(int(self.copy["foe_block_log2"]), 4) + int(self.copy["foe_track_shift"])
                        self.results[v + DELAY] = (self.epoch, TRACKING, (self.block_end, v, shift))
                self.block_end = v

            freqs[n] = self.freq
            thetas[n] = self.theta
            self.theta = (self.theta + 4 * self.freq) & 0xFFFFFFFF

        slots = np.arange(4)
        phase = (thetas[:, None] + slots[None, :] * freqs[:, None]) & 0xFFFFFFFF
        out = np.zeros_like(sym)
        for pol in range(2):
            out[:, pol, :, 0], out[:, pol, :, 1] = derotate(sym[:, pol, :, 0], sym[:, pol, :, 1], phase)
        result = Vectors(count, sym=out)
        result.side = vin.copy_side()
        result.data["phase"] = phase
        result.data["freq"] = freqs
        return result

    def coarse_word(self):
        r = vn_resampler.norm16(np.array([self.sum], dtype=np.int64))[0]
        angle = int(vn_resampler.atan(r[0], r[1]))
        d = wrap32(angle * (1 << 16) - 4 * self.start_word)
        return wrap32(self.start_word + (d >> 2))

    def tracking_step(self, previous, last, shift):
        if last >= len(self.advance):
            raise RuntimeError(f"phase search of vector {last} not yet known to the frequency unit")
        total = int(sum(self.advance[previous + 1:last + 1]))
        return int(vn_fixed.round_shift_half_up(total << 21, shift))

    def vector_sums(self, sym, side, modulation):
        # S(v) of every vector, from the input symbols alone
        re = sym[:, :, :, 0].astype(np.int64)
        im = sym[:, :, :, 1].astype(np.int64)
        data = (side["leadin"] == 0) & (side["flush"] == 0)
        valid = (2 * np.arange(4)[None, :] < side["nvalid"][:, None]) & data[:, None]
        kept = kept_ring(re * re + im * im, modulation) & valid[:, None, :]

        # symbol t - 1 of slot 0 is slot 3 of the vector before, except after sor
        prev_re = np.concatenate([self.prev[None, :, 0], re[:-1, :, 3]])[:, :, None]
        prev_im = np.concatenate([self.prev[None, :, 1], im[:-1, :, 3]])[:, :, None]
        prev_re = np.concatenate([prev_re, re[:, :, :3]], axis=2)
        prev_im = np.concatenate([prev_im, im[:, :, :3]], axis=2)
        prev_kept = np.concatenate([self.prev_kept[None, :], kept[:-1, :, 3]])[:, :, None]
        prev_kept = np.concatenate([prev_kept, kept[:, :, :3]], axis=2)
        pair = kept & prev_kept
        pair[:, :, 0] &= side["sor"][:, None] == 0
        w_re, w_im = fourth_power(re, im, prev_re, prev_im)
        if len(re):
            self.prev = np.stack([re[-1, :, 3], im[-1, :, 3]], axis=1)
            self.prev_kept = kept[-1, :, 3].copy()
        return np.stack([np.where(pair, w_re, 0).sum(axis=(1, 2)), np.where(pair, w_im, 0).sum(axis=(1, 2))], axis=1)
