"""Timing pull-in and closed timing loop of the twin, on tones formed per tributary.

Status: all 200 acquisition draws keep the count within one symbol without a slip.
"""

import argparse
import concurrent.futures
import json
import sys

import numpy as np

import vn_case
import vn_resampler
import vn_targets
import vn_twin

PAIRS = ((0, 0), (1, 1), (2, 2), (3, 3), (0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3))
WEIGHTS = np.array([1.0, 1.0, 1.0, 1.0, 2.0, 2.0, 2.0, 2.0, 2.0, 2.0])
DELAY = 32
HELD_LIMIT = 0.375
TARGET_LOW = 0.25
TARGET_HIGH = 0.75
WALK_ROOM = 0.125

# pull-in and tracking settings, which a block-class set can override
TARGET = 0.5
DEFAULTS = {"timing_pull_sub": 64, "timing_pull_lag": 4, "timing_pull_blocks": 8, "timing_target": TARGET,
            "timing_ramp_shift": None, "timing_diagonal": 0, "timing_smooth_shift": 6, "timing_hold": 0}
TWIN_ONLY = ("timing_hold",)


def settings(blk, step):
    # the block-class fields come in register units: the sub-block as a power of two, the target
    # in 2**-16 turn and a ramp shift of 0 for the derived walk
    cfg = {name: blk.get(name, value) for name, value in DEFAULTS.items()}
    if "timing_pull_sub_log2" in blk:
        cfg["timing_pull_sub"] = 1 << int(blk["timing_pull_sub_log2"])
    if "timing_target" in blk:
        cfg["timing_target"] = int(blk["timing_target"]) / 65536
    if not cfg["timing_ramp_shift"]:
        cfg["timing_ramp_shift"] = None
    if cfg["timing_ramp_shift"] is None:
        # an eighth of the drift that the clamp can take out, as a power of two
        drift = 4 * int(blk["timing_clamp"]) / 2.0**28 / step
        cfg["timing_ramp_shift"] = int(np.ceil(np.log2(8 / max(drift, 2.0**-30))))
    return cfg


def band_edge(rows, history):
    # plus half the symbol rate of every real tributary, over the samples of a chunk
    full = np.concatenate([history, rows], axis=1)
    now, one, two, three = full[:, 3:], full[:, 2:-1], full[:, 1:-2], full[:, :-3]
    return (now - two) + 1j * (one - three), full[:, -3:]


def tones(rows, history):
    # symmetric 4x4 tone matrix of each vector, the ten entries k <= l as rows
    upper, history = band_edge(rows, history)
    sign = np.where(np.arange(rows.shape[1]) % 2 == 0, 1.0, -1.0)
    entries = np.array([(upper[k] * upper[l] * sign).reshape(-1, 8).sum(axis=1) for k, l in PAIRS])
    return entries, history


def turns(value):
    return np.angle(value) / (2 * np.pi)


def wrap(value):
    return (value + 0.5) % 1.0 - 0.5


def normalized(entries):
    # the twin's norm16: every set of entries scaled to the same largest part
    largest = max(np.max(np.abs(entries.real)), np.max(np.abs(entries.imag)))
    return entries / largest if largest > 0 else entries


class Loop:
    # pull-in with a provisional rate part-way through and a residual rate after it, then the
    # second-order loop on the phase of the smoothed tone matrix against the matrix referred back
    # to vector 0, with the target held at the phase of the handover or walked to its final value
    # (a held target walks back only from beyond three eighths of a turn)

    def __init__(self, step, blk):
        self.cfg = settings(blk, step)
        self.step = step
        self.kp = 2.0 ** -int(blk["timing_kp_shift"])
        self.ki = 2.0 ** -int(blk["timing_ki_shift"])
        self.clamp = int(blk["timing_clamp"]) / 2.0**28
        self.weights = WEIGHTS * (np.arange(len(PAIRS)) < 4) if self.cfg["timing_diagonal"] else WEIGHTS
        self.sub = self.cfg["timing_pull_sub"]
        self.pull = self.sub * self.cfg["timing_pull_blocks"]
        self.hold = bool(self.cfg["timing_hold"])
        lag = int(self.cfg["timing_pull_lag"])
        self.lag1 = (lag + 1) // 2
        self.v_p = (self.lag1 + 1) * self.sub + 64
        self.b_q = -(-self.v_p // self.sub)
        self.handover = self.pull + 63

        # the record starts half a symbol in, so the final target lies half a turn behind the
        # sampling point that TARGET names, which is kept a quarter of a symbol from either end
        self.final = min(max(self.cfg["timing_target"], TARGET_LOW), TARGET_HIGH) - 0.5
        self.smooth = np.zeros(len(PAIRS), dtype=complex)
        self.block = np.zeros(len(PAIRS), dtype=complex)
        self.sums = []
        self.reference = None
        self.integ = 0.0
        self.vector = 0
        self.ra = 0.0
        self.r2 = 0.0
        self.rate = None
        self.target = 0.0
        self.walk_end = None
        self.room = True
        self.errors = []

    def limit(self, value):
        return min(max(value, -self.clamp), self.clamp)

    def product(self, b, a):
        return np.sum(self.weights * self.sums[b] * np.conj(self.sums[a]))

    def update(self, tone):
        n = self.vector
        self.vector += 1
        shift = self.cfg["timing_smooth_shift"]
        previous = self.smooth
        self.smooth = self.smooth * (1 - 2.0 ** -shift) + tone
        if n < self.pull:
            self.block += tone
            if (n + 1) % self.sub == 0:
                self.sums.append(normalized(self.block))
                self.block = np.zeros(len(PAIRS), dtype=complex)
                if len(self.sums) == self.lag1 + 1:
                    self.ra = turns(self.product(self.lag1, 0)) / (self.lag1 * self.sub)
                if len(self.sums) == self.cfg["timing_pull_blocks"]:
                    self.pulled()
        if n < self.handover:
            return self.limit(-self.ra * self.step / 4) if n >= self.v_p - DELAY else 0.0

        # vector n is measured on the smoothed matrix before its own tones
        now = turns(np.sum(self.weights * previous * np.conj(self.reference)))
        if n == self.handover:
            middle = n - 2 ** shift
            predicted = self.ra * min(middle, self.v_p) + self.r2 * middle
            self.target = predicted + wrap(now - predicted)
            if self.hold:
                self.final = min(max(self.target, -HELD_LIMIT), HELD_LIMIT)
                if self.final == self.target:
                    self.walk_end = n
            self.integ = self.limit(-self.rate * self.step / 4)
            return self.integ
        error = 0.0
        if n >= self.handover + 16:
            # the walk waits while the loop lags it by an eighth of a turn or more
            if self.walk_end is None and self.room:
                self.walk(n)
            error = wrap(self.target - now)
            self.room = abs(error) < WALK_ROOM
        self.errors.append(error)
        self.integ = self.limit(self.integ + error * self.ki)
        return self.limit(error * self.kp + self.integ)

    def walk(self, n):
        # in turns since vector 0 and slowly enough for the loop to follow, so the wrapped error
        # never needs a turn count
        ramp = 2.0 ** -self.cfg["timing_ramp_shift"]
        if abs(self.final - self.target) <= ramp:
            self.target = self.final
            self.walk_end = n
        else:
            self.target += np.copysign(ramp, self.final - self.target)

    def pulled(self):
        # residual rate from the sub-blocks wholly after v_p, and the reference at vector 0 from
        # the sub-blocks turned back by the piecewise phase of the two rates
        lag = int(self.cfg["timing_pull_lag"])
        blocks = len(self.sums)
        residual = sum(self.product(b, b - lag) for b in range(self.b_q + lag, blocks))
        self.r2 = turns(residual) / (lag * self.sub) if blocks > self.b_q + lag else 0.0
        self.rate = self.ra + self.r2
        reference = np.zeros(len(PAIRS), dtype=complex)
        for b in range(blocks):
            center = b * self.sub + (self.sub - 1) / 2
            if (b + 1) * self.sub <= self.v_p:
                phase = self.rate * center
            elif b * self.sub >= self.v_p:
                phase = self.ra * self.v_p + self.r2 * center
            else:
                continue
            reference += self.sums[b] * np.exp(-2j * np.pi * phase)
        self.reference = normalized(reference)


def timing_loop(samples, ratio, blk, trace=None):
    # returns the samples of the data vectors and the number of valid ones, as vn_twin.timing_loop
    samples = np.asarray(samples, dtype=float)
    count = samples.shape[1]
    step_word = vn_resampler.clamp_step(ratio)
    s_min = max(step_word - int(blk["timing_clamp"]), vn_resampler.STEP_MIN) >> 25
    step, low, high = step_word / 2.0**28, s_min / 8.0, vn_resampler.STEP_MAX / 2.0**28
    loop = Loop(step, blk)
    blocks, corrections, starts_all, steps_all = [], [], [], []
    history = np.zeros((4, 3))

    # the loop is closed from vector 0, so the record starts half a symbol in
    position, valid = step, 0
    while not blocks or np.floor(position) < count:
        starts, steps = [], []
        n = len(starts_all)
        for k in range(n, n + DELAY):
            if k > 0 and np.floor(position) >= count:
                break
            s_k = step if k < DELAY else min(max(step + corrections[k - DELAY], low), high)
            starts.append(position)
            steps.append(s_k)
            position += 8 * s_k
        positions = (np.array(starts)[:, None] + np.arange(8)[None, :] * np.array(steps)[:, None]).reshape(-1)
        values = vn_twin.cubic(samples, positions)
        valid += int(np.sum(np.floor(positions) < count))
        blocks.append(values)
        starts_all += starts
        steps_all += steps

        # the last data vector updates nothing
        entries, history = tones(values, history)
        for k in range(len(starts)):
            if np.floor(starts[k] + 8 * steps[k]) >= count:
                break
            corrections.append(loop.update(entries[:, k]))
    if trace is not None:
        trace.update({"starts": np.array(starts_all), "steps": np.array(steps_all), "rate": loop.rate,
                      "errors": np.array(loop.errors), "pull": loop.pull, "walk_end": loop.walk_end,
                      "provisional": loop.ra, "residual": loop.r2, "v_p": loop.v_p, "handover": loop.handover})
    return np.concatenate(blocks, axis=1), valid


def front_end(entry):
    # channel record of a planned case through unpack, deskew, the ingest loops and the anti-alias
    # filter of the twin
    data, generated = vn_case.record_bytes(entry)
    cfg = entry["rec_cfg"]
    return vn_twin.front_end(data, cfg), cfg


def planned(seed, blk=None):
    # first record of an acquisition draw with block settings that replace the draw's, the
    # settings that only the twin has applied after planning
    blk = dict(blk or {})
    own = {name: blk.pop(name) for name in TWIN_ONLY if name in blk}
    case = vn_targets.random_case(seed)
    case["defaults"]["blk"].update(blk)
    entry = vn_case.plan(case)[0]
    entry["blk"] = dict(entry["blk"], **{"timing_hold": DEFAULTS["timing_hold"], **own})
    return entry


def study(seed, blk=None):
    # count error, timing against the channel's clock and rate error of one acquisition draw, with
    # block settings that replace those of the draw
    entry = planned(seed, blk)
    filtered, cfg = front_end(entry)
    channel = entry["channel"]
    ratio = float(channel["sps"]) * (1.0 + float(channel["ppm"]) * 1e-6)
    trace = {}
    _, valid = timing_loop(filtered, cfg["ratio"], entry["blk"], trace=trace)
    timing = (trace["starts"] / ratio - 4 * np.arange(len(trace["starts"])))[:-1]
    tail = timing[3 * len(timing) // 4:]
    true_rate = -4 * (ratio / float(channel["sps"]) - 1.0) / (ratio / float(channel["sps"]))
    return {"seed": seed, "ppm": float(channel["ppm"]), "count": (valid + 1) // 2 - filtered.shape[1] / ratio,
            "final": float(np.mean(tail)), "jitter": float(np.std(tail)), "wander": float(np.ptp(tail)),
            "rate": (trace["rate"] - true_rate) / 4e-6}


def main(argv=None):
    parser = argparse.ArgumentParser(prog="vn_twin_timing.py")
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--cases", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--settings", default="{}", help="JSON object of block settings that replace the draws'")
    args = parser.parse_args(argv)
    seeds = range(args.first, args.first + args.cases)
    blk = json.loads(args.settings)
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(study, seeds, [blk] * len(seeds)))
    for item in results:
        print(f"case {item['seed']}: {item['ppm']:+7.1f} ppm, count {item['count']:+.3f}, timing "
              f"{item['final']:.3f} symbol, jitter {item['jitter']:.4f}, wander {item['wander']:.3f}, "
              f"rate error {item['rate']:+.1f} ppm")
    misses = [item["seed"] for item in results
              if abs(item["count"]) > 1.0 or abs(item["final"] - TARGET) >= 0.5]
    print(f"{len(results) - len(misses)} of {len(results)} cases within one symbol and without a slip; "
          f"worst count {max(abs(item['count']) for item in results):.3f}, worst jitter "
          f"{max(item['jitter'] for item in results):.4f} symbol rms")
    if misses:
        print("misses: " + ", ".join(str(seed) for seed in misses))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
