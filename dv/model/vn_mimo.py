import numpy as np

import vn_fixed
from vn_vectors import Vectors, lookahead_frame, config_index

TAPS = 15
CENTER = 7
FILTERS = 16
LOOKAHEAD = 1
ONE = 1 << 30
ACC_W = 32

# segments shorter than SHORT_SEGMENT are filtered together with one coefficient set per vector,
# and longer ones in pieces of LONG_SEGMENT vectors to bound the memory
SHORT_SEGMENT = 32
LONG_SEGMENT = 4096


def center_registers():
    regs = np.zeros((FILTERS, TAPS), dtype=np.int64)
    for trib in range(4):
        regs[5 * trib, CENTER] = ONE
    return regs


def host_registers(host):
    return (np.asarray(host, dtype=np.int64).reshape(FILTERS, TAPS)) << 16


def active_taps(length, center, taps):
    return np.abs(np.arange(length) - center) <= int(taps) // 2


def multiplier_values(regs, taps):
    values = vn_fixed.sat(vn_fixed.round_shift(regs, 16), 16)
    return values * active_taps(TAPS, CENTER, taps)[None, :]


def sample_window(vin, incoming, start, stop):
    # samples start to stop - 1 of the record, zero outside the vectors that arrived
    data = vin.data["samp"]
    lanes = data.shape[1]
    available = 8 * (len(vin) - incoming)
    out = np.zeros((lanes, stop - start), dtype=data.dtype)
    low, high = max(start, 0), min(stop, available)
    if high > low:
        first, last = low // 8, -(-high // 8)
        flat = data[incoming + first:incoming + last].transpose(1, 0, 2).reshape(lanes, -1)
        out[:, low - start:high - start] = flat[:, low - 8 * first:high - 8 * first]
    return out


class FilterRun:
    # one record through a filter unit, computed vector by vector on request. The coefficient
    # registers follow the loads at sor and commit and the events added before a vector is
    # computed: ("acq", decision) sets the stage and loads the initial state of a restart,
    # ("cal", registers) is the first-stage load of the calibration, which drops the vector's
    # increments, ("wr", values) is the direct write of the unit and ("inc", increments) adds with
    # 32-bit saturation, applied in that order. Every change is kept in log as (vector index, registers,
    # tap count), increments and writes in history, and decisions in decisions.

    def __init__(self, unit, vin, ctx):
        self.unit = unit
        self.vin = vin
        self.ctx = ctx
        side, self.incoming, self.front, self.leaving = lookahead_frame(vin.side, unit.LOOKAHEAD)
        self.out = unit.empty_output(len(vin))
        self.out.side = side
        self.which = config_index({"commit": side["commit"][self.front:]}, len(ctx["blk_sets"]))
        self.commit = side["commit"][self.front:]
        self.regs = unit.regs.copy()
        self.taps = None
        self.stage = 1
        self.attempt = 0
        self.events = {}
        self.history = []
        self.decisions = []
        self.done = 0
        self.log = []
        self.loads = []

    def __len__(self):
        return self.leaving

    def add_event(self, vidx, kind, value):
        # value may be a function of the run, evaluated when the event is applied
        if vidx < self.done:
            raise ValueError(f"{self.unit.NAME}: event at vector {vidx} after vector {self.done} was computed")
        if vidx < self.leaving:
            if not callable(value) and kind != "acq":
                value = np.asarray(value)
            self.events.setdefault(int(vidx), []).append((kind, value))

    def registers_at(self, vidx):
        # registers and tap count in force for output vector vidx (already computed)
        found = None
        for entry in self.log:
            if entry[0] > vidx:
                break
            found = entry
        return found

    def settings(self, n):
        return self.ctx["blk_sets"][int(self.which[n])]

    def load(self, n):
        init = int(self.ctx["coef_init"])
        key = self.unit.HOST_KEY
        number = int(self.which[n])
        settings = self.settings(n)
        if n == 0:
            if init == 1:
                self.regs = self.unit.start_registers(settings)
            elif init == 2:
                self.regs = self.unit.host(self.ctx["host_coef"][0][key])
        if self.commit[n] and settings["coef_load"]:
            self.regs = self.unit.host(self.ctx["host_coef"][number][key])
        if n == 0 or (self.commit[n] and settings["coef_load"]):
            self.stage, self.attempt = 1, 0

    def apply(self, n, kind, value):
        if kind == "acq":
            self.decisions.append((n, value))
            self.stage, self.attempt = value["stage"], value["attempt"]
            if value["restart"]:
                image = value.get("image") if self.unit.NAME == "mimo" else None
                self.regs = self.unit.initial(value["initial"]) if image is None else np.array(image)
            self.taps = self.unit.tap_count(self.settings(n), self.stage)
            return
        if kind == "cal":
            # the first-stage load of the calibration, logged apart from increments and writes
            self.regs = np.array(value)
            self.loads.append((n, self.regs.copy()))
            return
        if callable(value):
            value = np.asarray(value(self))
        self.history.append((n, kind, value))
        if kind == "inc":
            # inactive taps take no increment
            self.regs = self.unit.add(self.regs, value.reshape(self.regs.shape) * self.unit.active(self.taps))
        elif kind == "wr":
            self.regs = self.unit.direct_write(self.regs, value)
        else:
            raise ValueError(f"unknown event {kind}")

    def advance(self, upto):
        upto = min(int(upto), self.leaving)
        if upto <= self.done:
            return
        marks = set(np.nonzero(self.commit[self.done:upto])[0] + self.done)
        marks |= {n for n in self.events if self.done <= n < upto}
        if self.done == 0:
            marks.add(0)
        segments = []
        start = self.done
        for n in sorted(marks):
            if n > start:
                segments.append((start, n, self.unit.multipliers(self.regs, self.taps)))
            if n == 0 or self.commit[n]:
                self.load(n)
            self.taps = self.unit.tap_count(self.settings(n), self.stage)
            events = self.events.pop(n, [])
            if any(kind == "cal" for kind, _ in events):
                events = [event for event in events if event[0] != "inc"]
            for kind, value in sorted(events, key=lambda event: {"acq": 0, "cal": 1}.get(event[0], 2)):
                self.apply(n, kind, value)
            self.log.append((n, self.regs.copy(), self.taps))
            start = n
        segments.append((start, upto, self.unit.multipliers(self.regs, self.taps)))

        batch = []
        for first, last, coef in segments:
            if last - first > LONG_SEGMENT:
                pieces = range(first, last, LONG_SEGMENT)
                segments_left = [(a, min(a + LONG_SEGMENT, last), coef) for a in pieces]
            else:
                segments_left = [(first, last, coef)]
            for first, last, coef in segments_left:
                batch = self.compute(batch, first, last, coef)
        self.flush_batch(batch)
        self.done = upto

    def compute(self, batch, first, last, coef):
        if last - first < SHORT_SEGMENT:
            batch.append((first, last, coef))
            if last - batch[0][0] >= LONG_SEGMENT:
                self.flush_batch(batch)
                batch = []
            return batch
        self.flush_batch(batch)
        self.out.data[self.unit.FIELD][self.front + first:self.front + last] = \
            self.unit.filter(self, first, last, coef[None])
        return []

    def flush_batch(self, batch):
        if not batch:
            return
        first, last = batch[0][0], batch[-1][1]
        coef = np.concatenate([np.repeat(c[None], b - a, axis=0) for a, b, c in batch])
        self.out.data[self.unit.FIELD][self.front + first:self.front + last] = \
            self.unit.filter(self, first, last, coef)

    def finish(self):
        self.advance(self.leaving)
        if self.leaving:
            self.unit.regs = self.regs
        return self.out


class Mimo:
    NAME = "mimo"
    LOOKAHEAD = LOOKAHEAD
    HOST_KEY = "mimo"
    TAPS_KEY = "mimo_taps"
    FIELD = "samp"

    def __init__(self):
        self.regs = center_registers()

    def reset(self):
        self.regs = center_registers()

    @staticmethod
    def center():
        return center_registers()

    def start_registers(self, settings):
        return self.center()

    def initial(self, code):
        return self.center()

    @staticmethod
    def tap_count(settings, stage):
        return int(settings["mimo_taps"])

    @staticmethod
    def host(value):
        return host_registers(value)

    @staticmethod
    def multipliers(regs, taps):
        return multiplier_values(regs, taps)

    @staticmethod
    def add(regs, value):
        return vn_fixed.sat(regs + value, ACC_W)

    @staticmethod
    def active(taps):
        return active_taps(TAPS, CENTER, taps)[None, :]

    @staticmethod
    def direct_write(regs, value):
        raise ValueError("the first stage has no direct write")

    @staticmethod
    def empty_output(count):
        return Vectors(count, samp=np.zeros((count, 4, 8), dtype=np.int64))

    @classmethod
    def filter(cls, run, first, last, coef):
        return vn_fixed.sat(vn_fixed.round_shift(cls.accumulate(run, first, last, coef), 13), 14)

    @staticmethod
    def accumulate(run, first, last, coef):
        # coef holds one set for all vectors or one set per vector
        x = sample_window(run.vin, run.incoming, 8 * first - CENTER, 8 * last + CENTER)
        vectors = last - first
        if coef.shape[0] == 1:
            acc = np.zeros((4, 8 * vectors), dtype=np.result_type(coef, x))
            for o in range(4):
                for i in range(4):
                    for k in range(TAPS):
                        c = coef[0, 4 * o + i, k]
                        if c:
                            acc[o] += c * x[i, 2 * CENTER - k:2 * CENTER - k + 8 * vectors]
            acc = acc.reshape(4, vectors, 8).transpose(1, 0, 2)
        else:
            spot = (8 * np.arange(vectors)[:, None, None] + np.arange(8)[None, :, None]
                    + 2 * CENTER - np.arange(TAPS)[None, None, :])
            windows = x[:, spot]
            acc = np.einsum("voik,ivsk->vos", coef.reshape(vectors, 4, 4, TAPS), windows)
        return acc

    def start(self, vin, ctx):
        return FilterRun(self, vin, ctx)

    def process(self, vin, ctx, events=()):
        run = self.start(vin, ctx)
        for vidx, kind, value in events:
            run.add_event(vidx, kind, value)
        return run.finish()
