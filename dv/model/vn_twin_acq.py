import argparse
import bisect
import concurrent.futures
import json
import os
import sys
import time

import numpy as np

import vn_adapt
import vn_case
import vn_const
import vn_decide
import vn_foe
import vn_prbs
import vn_targets
import vn_twin
import vn_twin_cal
import vn_twin_timing

# vector-time constants of the block
INTERVAL = vn_adapt.MIN_INTERVAL
DELAY = vn_adapt.DELAY
FOE_DELAY = vn_foe.DELAY
CAPTURE_BLOCK = vn_adapt.CAPTURE_BLOCK
MIMO_TAPS, MIMO_CENTER = 15, 7
BFLY_TAPS, BFLY_CENTER = 31, 15
PAD = 48
BPS_HALF = 16

CAL, CMA, RDE, FOE, DD = 0, 1, 2, 3, 4
FORMATS = {0: "qpsk", 1: "qam16", 2: "qam64"}
STAGE_KEYS = {CAL: "cal", CMA: "blind", RDE: "radius", FOE: "frequency", DD: "dd"}

# vectors that stage 0 and one attempt may take, so that four attempts fit in a record
STAGE0_BUDGET = 3072
ATTEMPT_BUDGET = 5400
STAGE_NAMES = {CAL: "first-stage calibration", CMA: "blind CMA", RDE: "blind radius-directed",
               FOE: "frequency acquisition", DD: "decision-directed"}

# first butterfly row of each attempt at the center tap, the second row is its mirror
ROOT_HALF = np.sqrt(0.5)
INITIAL_ROWS = {
    "identity": (1.0, 0.0),
    "rotation": (ROOT_HALF, ROOT_HALF),
    "circular": (ROOT_HALF, 1j * ROOT_HALF),
    "rotation_minus": (ROOT_HALF, -ROOT_HALF),
    "circular_minus": (ROOT_HALF, -1j * ROOT_HALF),
}

DEFAULTS = {
    "acq_taps": 7,
    "bfly_taps": 31,
    "interval": INTERVAL,
    "blind_interval": INTERVAL,
    "blind_delay": DELAY,
    "delay": DELAY,
    "cma_shift": 2, "rde_shift": 4, "dd_shift": 7, "da_shift": 7,
    "mimo_shift": 2, "mimo_dd_shift": 7,
    "cma_steps": [], "mimo_steps": [], "dd_steps": [],
    "dd_narrow_updates": 0, "dd_gate": 0.0, "stop_go": 0,
    "all_slots": 0,
    "qpsk": {}, "qam16": {},
    "qam64": {"acq_taps": 11, "mimo_acq_taps": 7, "cma_limit": 200, "cma_steps": [[100, 3], [150, 4]],
              "foe_blocks": 8, "dd_shift": 8, "mimo_dd_shift": 8},
    "mimo_acq_taps": 5, "mimo_acq_cross": 0, "mimo_dd_taps": MIMO_TAPS, "mimo_dd_cross": 1,
    "cma_threshold": 0.0, "cma_limit": 160, "blind_until": 0, "blind_settle": -1,
    "rde_threshold": 0.0, "rde_limit": 0,
    "measure_updates": 8,
    "eye_threshold": 0.0, "foe_min_blocks": 0, "track_eye": 0.0,
    "foe_block_log2": 8, "foe_blocks": 12,
    "track_shift": 1,
    "lock_limit": 200,
    "guard_updates": 60,
    "det_threshold": 0.0,
    "initial": ["identity", "rotation", "circular", "rotation_minus", "circular_minus"],
    "attempts": 5,
    "alias_margin": 0.01,
    "start_word": 0.0,
    **vn_twin_cal.DEFAULTS,
    "oracle": "",
    "timing_ramp_shift": 0,
    "timing_hold": 0,
    "timing_pull_blocks": 0,
    "bps_limit": None,
}

# oracle runs: the first stage loaded with the exact inverse of the channel's I-Q skew and
# imbalance, the frequency word held at the channel's offset, or both
ORACLES = {"": (False, False), "cal": (True, False), "freq": (False, True), "both": (True, True)}


# the timing loop in front of the adaptive path, part of the cache's file names
FRONT = "waitwalk"
HELD_FRONT = "waitheld"
TIMING = ("timing_ramp_shift", "timing_hold", "timing_pull_blocks")


def timing_front(filtered, ratio, blk, trace=None):
    return vn_twin_timing.timing_loop(filtered, ratio, blk, trace=trace)


def front_of(case):
    # resampler output of the first record of a case, with what the run needs of its channel
    return front_of_entry(vn_case.plan(case)[0])


def front_of_entry(entry):
    data, generated = vn_case.record_bytes(entry)
    cfg, blk = entry["rec_cfg"], entry["blk"]
    filtered = vn_twin.front_end(data, cfg)
    trace = {}
    x, outputs = timing_front(filtered, cfg["ratio"], blk, trace)
    channel = entry["channel"]
    walk_end = trace.get("walk_end")
    return {"x": x, "outputs": np.int64(outputs), "modulation": np.int64(cfg["modulation"]),
            "walk_end": np.int64(-1 if walk_end is None else walk_end),
            "prbs": np.array([cfg["prbs_x"], cfg["prbs_y"]]), "freq_offset": np.float64(channel["freq_offset"]),
            "ppm": np.float64(channel["ppm"])}


def front(seed, cache=None, timing=None):
    # resampler output of one acquisition case, kept in the cache folder when one is given; a ramp
    # shift other than 0 replaces the derived walk of the timing target, a held target replaces
    # the walk, and a number of pull-in sub-blocks other than 0 replaces the draw's
    timing = {name: int(value) for name, value in (timing or {}).items() if name in TIMING and value}
    stem = f"case_{seed}_" + (HELD_FRONT if timing.get("timing_hold") else FRONT)
    if timing.get("timing_ramp_shift") and not timing.get("timing_hold"):
        stem += f"_ramp{timing['timing_ramp_shift']}"
    if timing.get("timing_pull_blocks"):
        stem += f"_pull{timing['timing_pull_blocks']}"
    path = os.path.join(cache, stem + ".npz") if cache else None
    if path and os.path.exists(path):
        with np.load(path) as stored:
            return {name: stored[name] for name in stored.files}
    out = front_of_entry(vn_twin_timing.planned(seed, timing))
    if path:
        os.makedirs(cache, exist_ok=True)
        np.savez(path + ".tmp.npz", **out)
        os.replace(path + ".tmp.npz", path)
    return out


def inverse_hypothesis(a, b, levels, hypothesis):
    # source levels whose hypothesis levels are (a, b)
    top = levels - 1
    rotation = hypothesis & 3
    if rotation == 0:
        j_i, j_q = a, b
    elif rotation == 1:
        j_i, j_q = b, top - a
    elif rotation == 2:
        j_i, j_q = top - a, top - b
    else:
        j_i, j_q = top - b, a
    if (hypothesis >> 2) & 1:
        j_q = top - j_q
    return j_i, j_q


def phase_distances(v, levels, limit=None):
    # squared distance of each point to its decision in level units; a limit clips each error part
    # as the block does, in its units of 1/32 level unit
    top = levels - 1
    err_re = np.abs(v.real - np.clip(2 * np.floor(v.real / 2) + 1, -top, top))
    err_im = np.abs(v.imag - np.clip(2 * np.floor(v.imag / 2) + 1, -top, top))
    if limit is not None:
        err_re = np.minimum(err_re, limit / 32)
        err_im = np.minimum(err_im, limit / 32)
    return err_re ** 2 + err_im ** 2


class Checker:
    # the PRBS checker of vn_decide fed a vector at a time, with the reference bits it compares

    def __init__(self, poly, bits_per_dim, vectors):
        self.poly = poly
        self.degree, self.tap = vn_prbs.POLYNOMIALS[vn_prbs.poly_name(poly)]
        self.b = bits_per_dim
        self.per_vector = 8 * bits_per_dim
        self.streams = np.zeros((16, self.per_vector * vectors), dtype=np.uint8)
        self.reference = np.zeros(self.per_vector * vectors, dtype=np.uint8)
        self.locked = np.zeros(vectors, dtype=bool)
        self.hypothesis = np.zeros(vectors, dtype=np.int64)
        self.done = 0
        self.hunting = True
        self.lock_hyp = 0
        self.window_bits = 0
        self.window_counts = np.zeros(16, dtype=np.int64)
        self.block_bits = 0
        self.block_errors = 0
        self.pending = None
        self.ref_state = None
        self.constant = False

    def feed(self, streams):
        # one row of bits per hypothesis, whole vectors
        count = streams.shape[1] // self.per_vector
        first = self.done
        lo = first * self.per_vector
        hi = lo + streams.shape[1]
        self.streams[:, lo:hi] = streams
        start = max(lo, self.degree)
        mismatch = np.zeros((16, hi - lo), dtype=np.int64)
        if hi > start:
            t = np.arange(start, hi)
            s = self.streams
            mismatch[:, start - lo:] = s[:, t] ^ s[:, t - self.degree] ^ s[:, t - self.tap]
        per_vector = mismatch.reshape(16, count, self.per_vector).sum(axis=2)
        checked = np.clip(lo + (np.arange(count) + 1) * self.per_vector - np.maximum(
            lo + np.arange(count) * self.per_vector, self.degree), 0, None)
        for k in range(count):
            n = first + k
            if self.pending is not None and self.pending[0] == n:
                kind, value = self.pending[1], self.pending[2]
                self.pending = None
                if kind == "lock":
                    self.hunting = False
                    self.lock_hyp = value
                    begin = n * self.per_vector
                    self.ref_state = self.streams[value, begin - self.degree:begin].copy()
                    self.constant = self.constant or not self.ref_state.any()
                    self.block_bits = 0
                    self.block_errors = 0
                else:
                    self.hunting = True
                    self.window_bits = 0
                    self.window_counts[:] = 0
            if self.hunting:
                self.window_bits += int(checked[k])
                self.window_counts += per_vector[:, k]
                if self.window_bits >= vn_decide.WINDOW_BITS:
                    passing = np.nonzero(self.window_counts <= vn_decide.PASS_LIMIT)[0]
                    if len(passing) and self.pending is None:
                        self.pending = (n + vn_decide.DELAY, "lock", int(passing[0]))
                    self.window_bits = 0
                    self.window_counts[:] = 0
            else:
                begin = n * self.per_vector
                if self.ref_state.any():
                    bits = vn_prbs.prbs_bits(self.poly, self.per_vector + self.degree, self.ref_state)[self.degree:]
                else:
                    bits = np.zeros(self.per_vector, dtype=np.uint8)
                self.ref_state = np.concatenate([self.ref_state, bits])[-self.degree:]
                self.reference[begin:begin + self.per_vector] = bits
                errors = int(np.sum(bits ^ self.streams[self.lock_hyp, begin:begin + self.per_vector]))
                self.locked[n] = True
                self.hypothesis[n] = self.lock_hyp
                self.block_bits += self.per_vector
                self.block_errors += errors
                if self.block_bits >= vn_decide.WINDOW_BITS:
                    if self.block_errors > vn_decide.PASS_LIMIT and self.pending is None:
                        self.pending = (n + vn_decide.DELAY, "loss", 0)
                    self.block_bits = 0
                    self.block_errors = 0
        self.done += count


class Case:
    # one record through the staged acquisition in vector time, every value in double precision

    def __init__(self, record, settings=None):
        self.mod = int(record["modulation"])
        self.s = dict(DEFAULTS)
        self.s.update(settings or {})

        # the host programs a record's block registers knowing its modulation, so a format can
        # carry settings of its own
        self.s.update(self.s.get(FORMATS[self.mod], {}))
        s = self.s
        self.unit = vn_adapt.LEVEL_UNIT[self.mod]
        self.levels = vn_adapt.LEVELS[self.mod]
        self.b = vn_decide.BITS[self.mod]
        self.r2 = float(vn_adapt.CMA_R2[self.mod])
        self.rings = np.array(vn_adapt.RINGS[self.mod], dtype=float)
        self.ring_thresholds = np.array(vn_adapt.THRESHOLDS[self.mod], dtype=float)
        self.true_freq = float(record["freq_offset"])
        self.walk_end = int(record.get("walk_end", -1))
        self.channel = record.get("channel")
        self.oracle_cal, self.oracle_freq = ORACLES[s["oracle"]]
        if self.oracle_freq:
            s["start_word"] = self.true_freq
        self.interval = max(int(s["interval"]), 1)
        self.blind_interval = max(int(s["blind_interval"]), 1)
        self.short_loop = int(s["blind_delay"]) < int(s["delay"])
        self.last_end = -1
        x = np.asarray(record["x"], dtype=float)
        self.vectors = int(record["outputs"]) // 8
        samples = 8 * self.vectors
        self.x = np.zeros((4, samples + 2 * PAD))
        self.x[:, PAD:PAD + samples] = x[:, :samples]
        self.u = np.zeros((2, samples + 2 * PAD), dtype=complex)
        self.sym = np.zeros((2, 4 * self.vectors), dtype=complex)
        self.derot = np.zeros((2, 4 * self.vectors), dtype=complex)
        self.nco = np.zeros(4 * self.vectors)
        self.z = np.zeros((2, 4 * self.vectors), dtype=complex)
        self.bps = np.zeros((2, 4 * self.vectors), dtype=np.int64)
        self.checkers = [Checker(int(record["prbs"][p]), self.b, self.vectors) for p in range(2)]
        self.mimo_done = self.bfly_done = self.bps_done = self.check_done = 0
        self.theta = 0.0
        self.bps_previous = np.zeros(2, dtype=np.int64)
        self.bps_accumulated = np.zeros(2, dtype=np.int64)

        # first stage and the alias and initial-state schedules
        self.state = 0
        self.aliases = [()]
        self.alias_index = 0
        self.read_skew = [0.0, 0.0]
        self.weak = [False, False]
        self.cross, self.gain = [0.0, 0.0], [1.0, 1.0]
        self.cal_end = 0
        self.first = np.zeros((16, MIMO_TAPS))
        for trib in range(4):
            self.first[5 * trib, MIMO_CENTER] = 1.0
        if self.oracle_cal:
            self.first = vn_twin_cal.first_stage(*vn_twin_cal.channel_inverse(self.channel))

        # coefficients, frequency word and stage, each from the vector it takes effect at
        self.coef_at = [0]
        self.coef_values = [self.initial_coefficients(0)]
        self.loads = []
        self.freq_at = [0]
        self.freq_values = [float(s["start_word"])]
        self.stage_at = [0]
        self.stage_values = [(CMA, 0)]

        # controller
        self.attempt = 0
        self.stage = CMA
        self.stage_updates = 0
        self.blind_updates = 0
        self.measures = []
        self.eyes = []
        self.trace = []
        self.start_word = float(s["start_word"])
        self.foe_sum = 0j
        self.foe_blocks = 0
        self.foe_start = None
        self.coarse = None
        self.track_start = None
        self.guard = int(s["guard_updates"])
        self.guard_load = None
        self.updates_total = 0
        self.update_ends = []
        self.decided = []
        self.acquired = False
        self.history = [(0, 0, CMA)]
        self.restarts = []
        self.by_alias = False
        if s["cal"] and not self.oracle_cal:
            self.calibrate()

    # stage 0
    def calibrate(self):
        s = self.s
        samples = self.x[:, PAD:PAD + 8 * self.vectors]
        tones = vn_twin_cal.vector_tones(samples)
        power = (samples.reshape(4, -1, 8) ** 2).sum(axis=2).T
        self.read_skew, start, self.weak, self.strength = vn_twin_cal.read_skew(tones, power, 0, s)

        self.aliases = vn_twin_cal.alias_schedule(self.read_skew, s["alias_skew"])
        end = self.balance(start)
        self.schedule(self.coef_at, self.coef_values, end, self.initial_coefficients(self.state))
        self.stage_values[0] = (CAL, 0)
        self.schedule(self.stage_at, self.stage_values, end, (CMA, 0))
        self.history = [(0, 0, CAL), (end, 0, CMA)]
        self.cal_end = end

    def skews(self):
        # with alias_zero, a polarization whose read skew has a second candidate is loaded with
        # zero skew until the alias schedule flips it, leaving the pairing to the blind first stage
        flipped = self.aliases[self.alias_index]
        out = []
        for p in range(2):
            value = self.read_skew[p]
            if p in flipped:
                value -= np.sign(value)
            elif self.s["alias_zero"] and abs(value) > self.s["alias_skew"]:
                value = 0.0
            out.append(value)
        return out

    def balance(self, start):
        # imbalance step with the loaded delays from vector start, returns the vector after it
        self.cross, self.gain, end = vn_twin_cal.balance(self.x, self.skews(), start, self.s, self.cross, self.gain,
                                                         origin=PAD)
        self.first = vn_twin_cal.first_stage(self.skews(), self.cross, self.gain)
        return end

    # schedules
    @staticmethod
    def lookup(points, values, v):
        return values[bisect.bisect_right(points, v) - 1]

    def schedule(self, points, values, v, value):
        if v <= points[-1]:
            raise RuntimeError("schedules must grow")
        points.append(v)
        values.append(value)

    def load(self, v, values):
        # with the short loop a restart load waits until the updates that land before it are placed
        if v == self.coef_at[-1]:
            self.coef_values[-1] = values
        elif self.short_loop:
            self.loads.append((v, values))
        else:
            self.schedule(self.coef_at, self.coef_values, v, values)

    def flush(self, v):
        while self.loads and self.loads[0][0] <= v:
            at, values = self.loads.pop(0)
            if at == self.coef_at[-1]:
                self.coef_values[-1] = values
            else:
                self.schedule(self.coef_at, self.coef_values, at, values)

    def initial_coefficients(self, state):
        s = self.s
        mimo = self.first.copy()
        bfly = np.zeros((4, BFLY_TAPS), dtype=complex)
        a, b = INITIAL_ROWS[s["initial"][state % len(s["initial"])]]
        bfly[0, BFLY_CENTER], bfly[1, BFLY_CENTER] = a, b
        bfly[2, BFLY_CENTER], bfly[3, BFLY_CENTER] = -np.conj(b), np.conj(a)
        return mimo, bfly

    def tap_mask(self, stage, narrow=False):
        taps = self.s["acq_taps"] if stage < DD or narrow else self.s["bfly_taps"]
        return (np.abs(np.arange(BFLY_TAPS) - BFLY_CENTER) <= int(taps) // 2).astype(float)

    def mimo_mask(self, stage):
        # only the centered taps adapt, and only within a polarization unless cross terms are
        # enabled, because every free coefficient adds gradient noise to CMA
        kind = "acq" if stage < DD else "dd"
        if kind == "acq" and ((self.s["cal"] and self.s["cal_hold"]) or self.oracle_cal):
            return np.zeros((16, MIMO_TAPS))
        count = int(self.s[f"mimo_{kind}_taps"])
        taps = (np.abs(np.arange(MIMO_TAPS) - MIMO_CENTER) <= count // 2).astype(float)
        outputs, inputs = np.divmod(np.arange(16), 4)
        rows = (outputs // 2 == inputs // 2) | bool(self.s[f"mimo_{kind}_cross"])
        return rows[:, None] * taps[None, :]

    # stream one: filters and derotation
    def run_mimo(self, stop):
        stop = min(stop, self.vectors)
        while self.mimo_done < stop:
            v = self.mimo_done
            k = bisect.bisect_right(self.coef_at, v)
            end = min(stop, self.coef_at[k]) if k < len(self.coef_at) else stop
            coef = self.coef_values[k - 1][0]
            lo, hi = 8 * v, 8 * end
            window = np.lib.stride_tricks.sliding_window_view(self.x[:, PAD + lo - 7:PAD + hi + 7], MIMO_TAPS, axis=1)
            out = 2 * np.einsum("itj,oij->ot", window, coef.reshape(4, 4, MIMO_TAPS)[:, :, ::-1])
            self.u[0, PAD + lo:PAD + hi] = out[0] + 1j * out[1]
            self.u[1, PAD + lo:PAD + hi] = out[2] + 1j * out[3]
            self.mimo_done = end

    def run_bfly(self, stop):
        stop = min(stop, self.vectors if self.mimo_done >= self.vectors else self.mimo_done - 3)
        while self.bfly_done < stop:
            v = self.bfly_done
            k = bisect.bisect_right(self.coef_at, v)
            end = min(stop, self.coef_at[k]) if k < len(self.coef_at) else stop
            coef = self.coef_values[k - 1][1] * self.tap_mask(self.lookup(self.stage_at, self.stage_values, v)[0])
            lo, hi = 8 * v, 8 * end
            out = np.zeros((4 * (end - v), 2), dtype=complex)
            for q in range(2):
                window = np.lib.stride_tricks.sliding_window_view(
                    self.u[q, PAD + lo - 15:PAD + hi + 15], BFLY_TAPS)[0:hi - lo:2]
                out += window @ coef.reshape(2, 2, BFLY_TAPS)[:, q, ::-1].T
            self.sym[:, 4 * v:4 * end] = out.T
            self.derotate(v, end)
            self.bfly_done = end

    def derotate(self, first, stop):
        n = first
        while n < stop:
            k = bisect.bisect_right(self.freq_at, n)
            end = min(stop, self.freq_at[k]) if k < len(self.freq_at) else stop
            freq = self.freq_values[k - 1]
            t = np.arange(4 * (end - n))
            phase = self.theta + freq * t
            self.nco[4 * n:4 * end] = phase
            self.derot[:, 4 * n:4 * end] = self.sym[:, 4 * n:4 * end] * np.exp(-2j * np.pi * phase)[None, :]
            self.theta = (self.theta + 4 * (end - n) * freq) % 1.0
            n = end

    # stream two: phase search and PRBS checkers
    def run_bps(self, stop):
        limit = self.vectors if self.bfly_done >= self.vectors else self.bfly_done - BPS_HALF // 4
        stop = min(stop, limit)
        if stop <= self.bps_done:
            return
        s0, s1 = 4 * self.bps_done, 4 * stop
        lo, hi = max(0, s0 - BPS_HALF), min(4 * self.vectors, s1 + BPS_HALF)
        index = np.arange(32) * 2
        for p in range(2):
            v = self.derot[p, lo:hi][None, :] / self.unit * np.exp(-2j * np.pi * index / 256)[:, None]
            distance = phase_distances(v, self.levels, self.s["bps_limit"])
            cum = np.concatenate([np.zeros((32, 1)), np.cumsum(distance, axis=1)], axis=1)
            span = np.arange(s0, s1)
            upper = np.minimum(span + BPS_HALF + 1, 4 * self.vectors) - lo
            lower = np.maximum(span - BPS_HALF, 0) - lo
            estimate = index[np.argmin(cum[:, upper] - cum[:, lower], axis=0)]
            before = np.concatenate([[self.bps_previous[p]], estimate[:-1]])
            unwrapped = self.bps_accumulated[p] + np.cumsum(((estimate - before + 32) & 63) - 32)
            self.bps_previous[p] = estimate[-1]
            self.bps_accumulated[p] = unwrapped[-1]
            self.bps[p, s0:s1] = unwrapped
            self.z[p, s0:s1] = self.derot[p, s0:s1] * np.exp(-2j * np.pi * unwrapped / 256)
        self.bps_done = stop
        self.run_checkers(stop)

    def run_checkers(self, stop):
        first = self.check_done
        levels = self.levels
        thresholds = (2 * np.arange(levels - 1) - (levels - 2)) * self.unit
        zs = self.z[:, 4 * first:4 * stop]
        j_i = np.sum(zs.real[..., None] >= thresholds, axis=-1)
        j_q = np.sum(zs.imag[..., None] >= thresholds, axis=-1)
        for p, checker in enumerate(self.checkers):
            streams = []
            for h in range(16):
                source = p ^ (h >> 3)
                hi, hq = vn_decide.hypothesis_levels(j_i[source], j_q[source], levels, h)
                streams.append(vn_decide.serialize(vn_decide.gray(hi), vn_decide.gray(hq), self.b))
            checker.feed(np.array(streams, dtype=np.uint8))
        self.check_done = stop

    def advance(self, vector):
        # everything up to and including vector through the phase search and the checkers
        target = min(vector + 1, self.vectors)
        self.flush(vector + 16)
        self.run_mimo(target + 8)
        self.run_bfly(target + 5)
        self.run_bps(target)

    # adaptation
    def reference(self, v, slot):
        # data-aided reference per output polarization, None where no checker is locked to it
        out = [None, None]
        for p, checker in enumerate(self.checkers):
            if not checker.locked[v]:
                continue
            h = int(checker.hypothesis[v])
            begin = v * checker.per_vector + slot * 2 * self.b
            bits = checker.reference[begin:begin + 2 * self.b]
            gray_i = int("".join(str(int(bit)) for bit in bits[:self.b]), 2)
            gray_q = int("".join(str(int(bit)) for bit in bits[self.b:]), 2)
            a = int(vn_const.gray_to_level(gray_i, self.b))
            c = int(vn_const.gray_to_level(gray_q, self.b))
            j_i, j_q = inverse_hypothesis(a, c, self.levels, h)
            out[p ^ (h >> 3)] = complex(2 * j_i - (self.levels - 1), 2 * j_q - (self.levels - 1)) * self.unit
        return out

    def errors(self, vectors, slots, stage):
        t = 4 * vectors + slots
        y = self.sym[:, t]
        power = np.abs(y) ** 2
        radial = stage == RDE or (stage == FOE and self.s["rde_limit"] > 0)
        if radial and self.mod != 0:
            radius = self.rings[np.searchsorted(self.ring_thresholds, power, side="right")]
        else:
            radius = np.full(power.shape, self.r2)
        z = self.z[:, t]
        top = self.levels - 1
        d = self.unit * (np.clip(2 * np.floor(z.real / (2 * self.unit)) + 1, -top, top)
                         + 1j * np.clip(2 * np.floor(z.imag / (2 * self.unit)) + 1, -top, top))

        # decision error power after the phase search in squared level units, which tells an
        # open eye from a closed one where the dispersions do not
        eye = np.mean(np.abs(d - z) ** 2) / self.unit ** 2
        if stage < DD:
            e = y * (radius - power) / 2.0**23
            return e, np.mean(np.abs(radius - power)) / self.r2, np.zeros(2, dtype=int), eye
        aided = np.zeros(2, dtype=int)
        taken = np.zeros(d.shape, dtype=bool)
        for k, v in enumerate(vectors):
            reference = self.reference(int(v), int(slots[k]))
            for p in range(2):
                if reference[p] is not None:
                    d[p, k] = reference[p]
                    taken[p, k] = True
                    aided[p] += 1
        error = d - z

        # decisions far from their point are the likeliest to be wrong, so while the eye is
        # closed they can be left out of the gradient
        gate = float(self.s["dd_gate"])
        if gate > 0:
            error[~taken & (np.abs(error) ** 2 > gate * self.unit ** 2)] = 0
        if self.s["stop_go"]:
            error = np.where(taken, error, self.stop_and_go(z, error))
        phase = 2 * np.pi * (self.nco[t] + self.bps[:, t] / 256)
        e = error * np.exp(1j * phase)
        return e, np.mean(np.abs(d - z) ** 2) / self.unit ** 2, aided, eye

    def stop_and_go(self, z, error):
        # each part of the decision error is kept only where the Sato error has its sign
        levels = np.arange(1, self.levels, 2)
        gamma = np.mean(levels ** 2) / np.mean(levels) * self.unit
        sato = gamma * (np.sign(z.real) + 1j * np.sign(z.imag)) - z
        keep_re = np.sign(error.real) == np.sign(sato.real)
        keep_im = np.sign(error.imag) == np.sign(sato.imag)
        return np.where(keep_re, error.real, 0) + 1j * np.where(keep_im, error.imag, 0)

    def gradients(self, vectors, slots, e, centers):
        n = 8 * vectors + 2 * slots
        spot = PAD + n[:, None] - np.arange(BFLY_TAPS)[None, :] + BFLY_CENTER
        grad_b = np.zeros((4, BFLY_TAPS), dtype=complex)
        for p in range(2):
            for q in range(2):
                grad_b[2 * p + q] = e[p] @ np.conj(self.u[q, spot])
        f = np.array([np.conj(centers[:, 0]) * e[0] + np.conj(centers[:, 2]) * e[1],
                      np.conj(centers[:, 1]) * e[0] + np.conj(centers[:, 3]) * e[1]])
        r = np.array([f[0].real, f[0].imag, f[1].real, f[1].imag])
        spot = PAD + n[:, None] - np.arange(MIMO_TAPS)[None, :] + MIMO_CENTER
        grad_m = np.zeros((16, MIMO_TAPS))
        for o in range(4):
            for i in range(4):
                grad_m[4 * o + i] = r[o] @ self.x[i, spot]
        return grad_b, grad_m

    def centers(self, vectors):
        blocks = CAPTURE_BLOCK * (vectors // CAPTURE_BLOCK)
        return np.array([self.lookup(self.coef_at, self.coef_values, int(b))[1][:, BFLY_CENTER] for b in blocks])

    @staticmethod
    def stepped(shift, steps, count):
        # a step schedule is a list of [updates, shift], each taking over from that update count
        for start, value in steps:
            if count >= start:
                shift = value
        return shift

    def update(self, m):
        # the interval that ends with vector m, applied at m + D with the controller's decision
        s = self.s
        if self.short_loop:
            if self.guard_load is not None and m >= self.guard_load:
                self.guard = int(s["guard_updates"])
                self.guard_load = None
            stage, attempt = self.lookup(self.stage_at, self.stage_values, m)
            if stage == CAL:
                self.last_end = m
                return
            if stage < DD:
                self.short_update(m, stage, attempt)
                return
        elif m < self.cal_end:
            self.last_end = m
            return
        w = m + (int(s["blind_delay"]) if self.stage < DD and not self.short_loop else int(s["delay"]))
        self.flush(w)
        vectors = np.arange(self.last_end + 1, m + 1)
        self.last_end = m
        current = (self.stage, self.attempt)
        tags = [self.lookup(self.stage_at, self.stage_values, int(v)) for v in vectors]
        vectors = vectors[np.array([tag == current for tag in tags], dtype=bool)]
        if w <= self.coef_at[-1]:
            # a shorter blind delay after a decision-directed attempt: the interval holds only
            # vectors of the old attempt, so it changes nothing
            if len(vectors):
                raise RuntimeError("an update would overtake an earlier one")
            return
        # with the short loop an update with D = 96 that uses no vector sends nothing
        sends = len(vectors) or not self.short_loop
        mimo, bfly = self.coef_values[-1]
        mimo, bfly = mimo.copy(), bfly.copy()
        stage = self.stage
        measure = eye = None
        narrow = stage == DD and self.stage_updates < s["dd_narrow_updates"]
        if len(vectors):
            vectors, slots = self.slots(vectors)
            e, measure, aided, eye = self.errors(vectors, slots, stage)
            grad_b, grad_m = self.gradients(vectors, slots, e, self.centers(vectors))
            if stage < DD:
                radial = stage == RDE or (stage == FOE and s["rde_limit"] > 0)
                shift = s["rde_shift"] if radial else self.stepped(s["cma_shift"], s["cma_steps"], self.blind_updates)
                mimo_shift = self.stepped(s["mimo_shift"], s["mimo_steps"], self.blind_updates)
            else:
                shift = s["da_shift"] if aided.all() else self.stepped(s["dd_shift"], s["dd_steps"], self.stage_updates)
                mimo_shift = s["mimo_dd_shift"]
            bfly += grad_b / 2.0 ** (shift + 30) * self.tap_mask(stage, narrow)[None, :]
            mimo += grad_m / 2.0 ** (mimo_shift + 30) * self.mimo_mask(stage)
            if self.guard > 0:
                bfly[3] = np.conj(self.coef_values[-1][1][0][::-1])
                bfly[2] = -np.conj(self.coef_values[-1][1][1][::-1])
        self.updates_total += 1
        self.update_ends.append(m)
        guarded = self.guard > 0
        if guarded:
            self.guard -= 1
        if measure is not None:
            self.measures.append(measure)
            self.eyes.append(eye)
            self.trace.append((m, stage, self.attempt, measure, eye))
        self.stage_updates += 1
        if stage < DD:
            self.blind_updates += 1
        if sends:
            self.schedule(self.coef_at, self.coef_values, w, (mimo, bfly))
        self.control(m, w, bfly, guarded)

    def slots(self, vectors):
        # the block's engine takes the slot that rotates with the vector index, every slot is a
        # diagnostic of the update rate only
        if self.s["all_slots"]:
            return np.repeat(vectors, 4), np.tile(np.arange(4), len(vectors))
        return vectors, vectors % 4

    def short_update(self, m, stage, attempt):
        # a blind update of the short loop lands blind_delay after m and its decision the full delay
        # after m, and the controller passes over it while an earlier decision is still ahead of m
        s = self.s
        landing = m + int(s["blind_delay"])
        w = m + int(s["delay"])
        vectors = np.arange(self.last_end + 1, m + 1)
        self.last_end = m
        tags = [self.lookup(self.stage_at, self.stage_values, int(v)) for v in vectors]
        vectors = vectors[np.array([tag == (stage, attempt) for tag in tags], dtype=bool)]
        if any(m < point <= landing for point in self.decided):
            vectors = vectors[:0]
        passed = any(point > m for point in self.decided)
        self.flush(landing)
        mimo, bfly = self.coef_values[-1]
        mimo, bfly = mimo.copy(), bfly.copy()
        measure = eye = None
        if len(vectors):
            vectors, slots = self.slots(vectors)
            e, measure, _, eye = self.errors(vectors, slots, stage)
            grad_b, grad_m = self.gradients(vectors, slots, e, self.centers(vectors))

            # the step schedule counts every update since the latest restart in effect at m,
            # because the short loop cannot wait for the controller's count
            start = max([0] + [restart[0] for restart in self.restarts if restart[0] <= m])
            count = len(self.update_ends) - bisect.bisect_left(self.update_ends, start)
            radial = stage == RDE or (stage == FOE and s["rde_limit"] > 0)
            shift = s["rde_shift"] if radial else self.stepped(s["cma_shift"], s["cma_steps"], count)
            mimo_shift = self.stepped(s["mimo_shift"], s["mimo_steps"], count)
            bfly += grad_b / 2.0 ** (shift + 30) * self.tap_mask(stage)[None, :]
            mimo += grad_m / 2.0 ** (mimo_shift + 30) * self.mimo_mask(stage)
            if self.guard > 0:
                bfly[3] = np.conj(self.coef_values[-1][1][0][::-1])
                bfly[2] = -np.conj(self.coef_values[-1][1][1][::-1])
            if landing <= self.coef_at[-1]:
                raise RuntimeError("a short update would land behind an earlier one")
            self.schedule(self.coef_at, self.coef_values, landing, (mimo, bfly))
        self.updates_total += 1
        self.update_ends.append(m)
        guarded = self.guard > 0
        if guarded:
            self.guard -= 1
        if passed:
            return
        if measure is not None:
            self.measures.append(measure)
            self.eyes.append(eye)
            self.trace.append((m, stage, self.attempt, measure, eye))
        self.stage_updates += 1
        if self.stage < DD:
            self.blind_updates += 1
        self.control(m, w, bfly, guarded)

    def change(self, w, stage):
        self.stage = stage
        self.decided.append(w)
        self.stage_updates = 0
        self.measures = []
        self.eyes = []
        self.schedule(self.stage_at, self.stage_values, w, (stage, self.attempt))
        self.history.append((w, self.attempt, stage))
        if stage == FOE:
            self.foe_start = w
            self.foe_sum = 0j
            self.foe_blocks = 0
        if stage == DD:
            self.track_start = w
            self.coarse = self.lookup(self.freq_at, self.freq_values, w)

    def smoothed(self, values=None):
        values = self.measures if values is None else values
        count = int(self.s["measure_updates"])
        if len(values) < count:
            return None
        return float(np.mean(values[-count:]))

    def control(self, m, w, bfly, guarded):
        s = self.s
        locked = all(checker.locked[m] for checker in self.checkers)
        if self.stage == DD and locked:
            self.acquired = True
        det = bfly[0, BFLY_CENTER] * bfly[3, BFLY_CENTER] - bfly[1, BFLY_CENTER] * bfly[2, BFLY_CENTER]
        singular = (not guarded and abs(det.real) + abs(det.imag) < s["det_threshold"]
                    and not self.acquired)
        timed_out = self.stage == DD and not self.acquired and self.stage_updates >= s["lock_limit"]
        if (singular or timed_out) and self.attempt + 1 < s["attempts"]:
            self.restart(w, "singular" if singular else "timeout")
            return
        measure = self.smoothed()
        if self.stage == CMA:
            # the timing loop walks its target for up to about 8,000 vectors after the handover,
            # which the decision-directed stage cannot follow, so the blind stage can be held to a
            # vector of the record or to a number of vectors after the walk has ended
            ended = (measure is not None and measure < s["cma_threshold"]) or self.stage_updates >= s["cma_limit"]
            settling = s["blind_settle"] >= 0 and self.walk_end >= 0 and w < self.walk_end + s["blind_settle"]
            if ended and w >= s["blind_until"] and not settling:
                self.change(w, RDE if self.mod != 0 and s["rde_limit"] > 0 else FOE)
        elif self.stage == RDE:
            if (measure is not None and measure < s["rde_threshold"]) or self.stage_updates >= s["rde_limit"]:
                self.change(w, FOE)
        elif self.stage == FOE:
            eye = self.smoothed(self.eyes)
            opened = (s["eye_threshold"] > 0 and eye is not None and eye < s["eye_threshold"]
                      and self.foe_blocks >= s["foe_min_blocks"])
            if opened or self.foe_blocks >= s["foe_blocks"]:
                self.change(w, DD)

    def restart(self, w, reason):
        s = self.s
        word = self.lookup(self.freq_at, self.freq_values, w)
        alias = (reason == "timeout" and self.coarse is not None and not self.oracle_freq
                 and abs(self.coarse) > 0.125 - s["alias_margin"])
        self.start_word = (self.coarse - np.sign(self.coarse) * 0.25) if alias else float(s["start_word"])

        # an open eye without lock moves the skew alias schedule on and a closed eye the initial
        # butterfly state, except in an attempt that an alias restart began, which moves on to the
        # next combination while one is left; with alias_eye at 0 every timeout tries the next
        # combination and the initial state moves on once they have all been tried
        eye = self.smoothed(self.eyes)
        if s["alias_eye"] > 0:
            opened = eye is not None and eye < s["alias_eye"]
            trial = self.by_alias and self.alias_index + 1 < len(self.aliases)
            skewed = reason == "timeout" and len(self.aliases) > 1 and (opened or trial)
        else:
            skewed = reason == "timeout" and len(self.aliases) > 1
        self.by_alias = skewed
        self.restarts.append((w, reason, self.attempt, word, alias, skewed))
        if skewed:
            self.alias_index = (self.alias_index + 1) % len(self.aliases)
            if s["alias_eye"] <= 0 and self.alias_index == 0:
                self.state += 1
        else:
            self.state += 1
        self.attempt += 1
        self.coarse = None

        # with the short loop the guard counter loads at w, after the updates passed over before it
        if self.short_loop:
            self.guard_load = w
        else:
            self.guard = int(s["guard_updates"])
        self.blind_updates = 0
        self.acquired = False
        end = None
        if skewed:
            # the imbalance step reruns with the other delay, the cross factor measured at the
            # wrong pairing being meaningless
            for p in set(self.aliases[self.alias_index - 1]) ^ set(self.aliases[self.alias_index]):
                self.cross[p] = 0.0
            self.first = vn_twin_cal.first_stage(self.skews(), self.cross, self.gain)
            held = self.initial_coefficients(self.state)
            end = self.balance(w)
        staged = end is not None and end > w
        self.load(w, held if staged else self.initial_coefficients(self.state))
        if w > self.freq_at[-1]:
            self.schedule(self.freq_at, self.freq_values, w, self.start_word)
        else:
            self.freq_values[-1] = self.start_word
        self.change(w, CMA)
        if staged:
            self.load(end, self.initial_coefficients(self.state))
            self.stage_values[-1] = (CAL, self.attempt)
            self.history[-1] = (w, self.attempt, CAL)
            self.schedule(self.stage_at, self.stage_values, end, (CMA, self.attempt))
            self.history.append((end, self.attempt, CMA))
            self.cal_end = end

    # frequency
    def block_end(self, b):
        # frequency block that ends with vector b, its word taking effect at b + FOE_DELAY
        s = self.s
        size = 1 << int(s["foe_block_log2"])
        stage = self.lookup(self.stage_at, self.stage_values, b)[0]
        if stage == FOE and self.stage == FOE and self.foe_start is not None and b >= self.foe_start:
            lo = max(self.foe_start, b - size + 1)
            y = self.sym[:, 4 * lo - 1:4 * (b + 1)]
            pairs = y[:, 1:] * np.conj(y[:, :-1])
            power = np.abs(y) ** 2
            kept = vn_foe.kept_ring(power, self.mod)
            both = kept[:, 1:] & kept[:, :-1]
            if lo == 0:
                both[:, 0] = False
            # fixed scale in place of the per-pair power of two of norm16, whose weight depends on
            # the pair's angle and biases the estimate
            rotated = pairs * np.exp(-2j * np.pi * self.start_word) / self.unit ** 2
            self.foe_sum += np.sum(np.where(both, rotated ** 4, 0))
            if b - self.foe_start + 1 >= size * (self.foe_blocks + 1):
                self.foe_blocks += 1
                if self.foe_sum != 0:
                    word = self.start_word + np.angle(self.foe_sum) / (8 * np.pi)
                    self.write_freq(b + FOE_DELAY, word)
        elif stage == DD and self.stage == DD and self.track_start is not None and b - size + 1 >= self.track_start:
            # a closed eye slips the phase search, so tracking waits for the eye to open
            eye = self.smoothed(self.eyes)
            if s["track_eye"] > 0 and (eye is None or eye >= s["track_eye"]):
                return
            advance = np.mean(self.bps[:, 4 * b + 3] - self.bps[:, 4 * (b - size + 1)])
            step = advance / 256 / (4 * size - 1) * 2.0 ** -int(s["track_shift"])
            self.write_freq(b + FOE_DELAY, self.lookup(self.freq_at, self.freq_values, b + FOE_DELAY) + step)

    def write_freq(self, v, word):
        if self.oracle_freq:
            return
        word = (word + 0.5) % 1.0 - 0.5
        if v > self.freq_at[-1]:
            self.schedule(self.freq_at, self.freq_values, v, word)
        else:
            self.freq_values[-1] = word

    def current_interval(self):
        return self.blind_interval if self.stage < DD else self.interval

    def next_end(self, last):
        # with the short loop K follows the stage in effect at each vector, as in the block
        if not self.short_loop:
            return last + self.current_interval()
        v = last + 1
        while True:
            stage = self.lookup(self.stage_at, self.stage_values, v)[0]
            if v - last >= (self.blind_interval if stage < DD else self.interval):
                return v
            v += 1

    def run(self):
        size = 1 << int(self.s["foe_block_log2"])
        block = size - 1
        end = self.current_interval() - 1
        while True:
            blocks = block < self.vectors - FOE_DELAY
            updates = end < self.vectors - DELAY
            if not (blocks or updates):
                break
            if blocks and (not updates or block <= end):
                self.advance(block)
                self.block_end(block)
                block += size
            else:
                self.advance(end)
                self.update(end)
                end = self.next_end(end)
        self.advance(self.vectors - 1)
        return self.result()

    def result(self):
        both = self.checkers[0].locked & self.checkers[1].locked
        lock = None
        if len(both) and both[-1]:
            lock = 4 * (len(both) - int(np.argmin(both[::-1]))) if not both.all() else 0
        final = self.freq_values[-1]

        # the lock rule passes an all-zero stream, which a diverged equalizer produces, so such a
        # lock is not counted
        finite = all(np.all(np.isfinite(part)) for part in self.coef_values[-1])
        constant = any(checker.constant for checker in self.checkers)
        if not finite or constant:
            lock = None
        true_skew = vn_twin_cal.channel_inverse(self.channel)[0] if self.channel is not None else None
        loaded = true_skew if self.oracle_cal else self.skews() if self.s["cal"] else None
        eyes = [row[4] for row in self.trace[-int(self.s["measure_updates"]):]]
        readout = vn_twin_cal.tap_readout(self.coef_values[-1][0]) if finite else None
        return {"lock": lock, "diverged": not finite, "constant": constant, "stage": self.stage, "attempts": self.attempt + 1,
                "readout": readout,
                "skew_true": true_skew, "skew_loaded": loaded, "skew_read": self.read_skew, "weak": self.weak,
                "eye": float(np.mean(eyes)) if eyes else None,
                "freq_error": float((final - self.true_freq + 0.5) % 1.0 - 0.5),
                "history": self.history, "restarts": self.restarts, "symbols": 4 * self.vectors,
                "modulation": self.mod, "stages": self.stage_ends()}

    def stage_ends(self):
        # where stage 0 and each stage of each attempt end; an attempt that is still running at the
        # record's end gets the vector its lock timeout falls at, if it reached decision-directed
        s = self.s
        entries = list(self.history)
        stage0 = None
        if entries and entries[0][2] == CAL and entries[0][1] == 0:
            stage0 = entries[1][0] if len(entries) > 1 else self.vectors
            entries = entries[1:]
        attempts = []
        for w, attempt, stage in entries:
            if not attempts or attempts[-1]["attempt"] != attempt:
                attempts.append({"attempt": attempt, "start": w, "stages": []})
            attempts[-1]["stages"].append([STAGE_KEYS[stage], w, None])
        for k, item in enumerate(attempts):
            stages = item["stages"]
            for j in range(len(stages) - 1):
                stages[j][2] = stages[j + 1][1]
            ended = k + 1 < len(attempts)
            item["end"] = attempts[k + 1]["start"] if ended else None
            if ended:
                stages[-1][2] = item["end"]
                item["length"] = item["end"] - item["start"]
            elif stages[-1][0] == "dd":
                item["length"] = stages[-1][1] + int(s["lock_limit"]) * self.interval + int(s["delay"]) - item["start"]
            else:
                item["length"] = None
            item["ended"] = ended
        return {"stage0": stage0, "attempts": attempts}


def describe(seed, result):
    if result["diverged"] or result["constant"]:
        what = "coefficients not finite" if result["diverged"] else "checker locked on an all-zero stream"
        return f"case {seed}: no lock, {what}"
    if result["lock"] is not None and result["lock"] < vn_targets.ACQ_LIMIT:
        line = (f"case {seed}: locked at symbol {result['lock']} "
                f"(attempt {result['attempts']}, frequency error {result['freq_error']:.2e})")
        if result["skew_true"] is not None and result["readout"] is not None:
            line += ", I-Q skew X {:+.3f} Y {:+.3f} read from the first stage {:+.3f} {:+.3f}".format(
                *result["skew_true"], *result["readout"][0])
        return line
    line = (f"case {seed}: no lock within {vn_targets.ACQ_LIMIT} symbols, reached "
            f"{STAGE_NAMES[result['stage']]} in attempt {result['attempts']}, "
            f"frequency error {result['freq_error']:.2e} turn per symbol")
    if result["skew_true"] is not None:
        line += ", I-Q skew X {:+.2f} Y {:+.2f}".format(*result["skew_true"])
    if result["skew_loaded"] is not None:
        line += " loaded {:+.2f} {:+.2f}".format(*result["skew_loaded"])
    if result["eye"] is not None:
        line += f", eye {result['eye']:.2f}"
    return line


def stage_line(result):
    stages = result["stages"]
    parts = [] if stages["stage0"] is None else [f"stage 0 to {stages['stage0']}"]
    for item in stages["attempts"]:
        ends = " ".join(f"{name} {end}" for name, start, end in item["stages"] if end is not None)
        length = "" if item["length"] is None else f", {item['length']}" + ("" if item["ended"] else " to timeout")
        parts.append(f"attempt {item['attempt'] + 1} from {item['start']}" + (f": {ends}" if ends else "") + length)
    return "; ".join(parts)


def budget_summary(results):
    # stage 0 and attempt lengths of a run against the budget
    stage0 = [r["stages"]["stage0"] for r in results if r["stages"]["stage0"] is not None]
    ended = [item["length"] for r in results for item in r["stages"]["attempts"] if item["ended"]]
    planned = [item["length"] for r in results for item in r["stages"]["attempts"]
               if not item["ended"] and item["length"] is not None]
    lines = []
    if stage0:
        lines.append(f"stage 0 ends by vector {max(stage0)}, {sum(v > STAGE0_BUDGET for v in stage0)} "
                     f"of {len(stage0)} past {STAGE0_BUDGET}")
    if ended:
        lines.append(f"{len(ended)} attempts ended by a restart, {min(ended)} to {max(ended)} vectors, "
                     f"{sum(v > ATTEMPT_BUDGET for v in ended)} past {ATTEMPT_BUDGET}")
    if planned:
        lines.append(f"{len(planned)} last attempts in decision-directed, {min(planned)} to {max(planned)} "
                     f"vectors to their timeout, {sum(v > ATTEMPT_BUDGET for v in planned)} past {ATTEMPT_BUDGET}")
    counts = [len(r["stages"]["attempts"]) for r in results]
    lines.append("attempts per draw: " + ", ".join(f"{n} in {counts.count(n)}" for n in sorted(set(counts))))
    return lines


def cause(result):
    # what a miss is put down to, in this order: a skew loaded more than a quarter symbol from the
    # channel's (the wrong alias, or zero for an ambiguous read), the frequency word, then the eye
    # at the record's end
    if result["diverged"] or result["constant"]:
        return "diverged"
    if result["skew_loaded"] is not None and any(
            abs(loaded - true) > 0.25 for loaded, true in zip(result["skew_loaded"], result["skew_true"])):
        return "skew"
    if abs(result["freq_error"]) > 1e-3:
        return "frequency"
    if result["eye"] is not None and result["eye"] < 0.5:
        return "open eye"
    return "closed eye"


def run_case(seed, settings=None, cache=None):
    started = time.time()
    record = dict(front(seed, cache, settings), channel=vn_targets.random_case(seed)["records"][0]["channel"])
    result = Case(record, settings).run()
    result["seconds"] = time.time() - started
    return result


def main(argv=None):
    parser = argparse.ArgumentParser(prog="vn_twin_acq.py")
    parser.add_argument("--cases", type=int, default=4)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--cache", help="folder for the resampler output of every case")
    parser.add_argument("--settings", default="{}", help="JSON object of settings that replace the defaults")
    parser.add_argument("--seeds", help="comma-separated case numbers in place of --first and --cases")
    parser.add_argument("--stages", action="store_true", help="print where each stage of each attempt ends")
    parser.add_argument("--oracle", choices=sorted(name for name in ORACLES if name), default="",
                        help="first stage at the channel's inverse (cal), frequency word at its offset (freq) or both")
    args = parser.parse_args(argv)
    settings = dict(DEFAULTS)
    settings.update(json.loads(args.settings))
    if args.oracle:
        settings["oracle"] = args.oracle
    seeds = ([int(item) for item in args.seeds.split(",")] if args.seeds
             else list(range(args.first, args.first + args.cases)))
    print("settings: " + json.dumps(settings, sort_keys=True), flush=True)
    locked = {0: 0, 1: 0, 2: 0}
    total = {0: 0, 1: 0, 2: 0}
    misses = []
    causes = {}
    results = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_case, seed, settings, args.cache) for seed in seeds]
        for seed, future in zip(seeds, futures):
            result = future.result()
            line = describe(seed, result)
            print(f"{line} ({result['seconds']:.0f} s)", flush=True)
            if args.stages:
                print(f"  stages of case {seed}: {stage_line(result)}", flush=True)
            results.append(result)
            total[result["modulation"]] += 1
            if line.split(": ")[1].startswith("locked"):
                locked[result["modulation"]] += 1
            else:
                misses.append(line)
                key = (cause(result), result["modulation"])
                causes[key] = causes.get(key, 0) + 1
    names = {0: "QPSK", 1: "16-QAM", 2: "64-QAM"}
    count = sum(locked.values())
    per_format = ", ".join(f"{names[m]} {locked[m]} of {total[m]}" for m in total if total[m])
    print(f"{count} of {len(seeds)} cases locked within {vn_targets.ACQ_LIMIT} symbols ({per_format})")
    for line in budget_summary(results):
        print(line)
    if misses:
        print("misses:")
        for line in misses:
            print("  " + line)
        print("misses by cause: " + ", ".join(
            f"{what} {names[m]} {count}" for (what, m), count in sorted(causes.items())))
    required = len(seeds) - len(seeds) * 4 // 200
    return 0 if count >= required else 1


if __name__ == "__main__":
    sys.exit(main())
