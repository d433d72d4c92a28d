import os
import sys

import numpy as np

from foe_ref import FoeRef

LEVELS = {0: 2, 1: 4, 2: 8}
LEVEL_UNIT = {0: 2048, 1: 916, 2: 447}


class Stream:
    # stimulus lines for the testbench and the expected word and coarse register of every vector

    def __init__(self):
        self.lines = []
        self.expected = []
        self.ref = FoeRef(0)
        self.act = self.settings()
        self.pend = self.settings()

    @staticmethod
    def settings(mode=0, freq=0, log2=8, shift=1, margin=42949673, coef_load=0):
        return {"mode": mode, "freq": freq, "log2": log2, "shift": shift, "margin": margin,
                "coef_load": coef_load}

    def set_act(self, **fields):
        self.act = self.settings(**fields)
        self.lines.append("A " + self.words(self.act))

    def set_pend(self, **fields):
        self.pend = self.settings(**fields)
        self.lines.append("P " + self.words(self.pend))

    @staticmethod
    def words(cfg):
        return " ".join(str(cfg[name] & 0xFFFFFFFF) for name in ("mode", "freq", "log2", "shift", "margin", "coef_load"))

    def modulation(self, value):
        self.ref.modulation = value
        self.lines.append(f"M {value}")

    def gap(self, clocks):
        if clocks:
            self.lines.append(f"G {clocks}")

    def clear(self, offset):
        # clear_i offset clocks after the next coarse estimate enters the arctangent
        self.lines.append(f"C {offset}")
        self.ref = FoeRef(self.ref.modulation)

    def event(self, vidx, stage, attempt=0, restart=0, timeout=0, earlier=False):
        # earlier marks a decision of the record before the one entering
        self.ref.push_event({"vidx": vidx, "stage": stage, "attempt": attempt, "restart": restart,
                             "timeout": timeout}, self.ref.records - int(earlier))
        self.lines.append(f"E {vidx} {stage} {attempt} {restart} {timeout}")

    def vector(self, side, sym, phases):
        fields = [side[name] for name in ("sor", "eor", "commit", "err", "flush", "leadin", "nvalid")]
        values = [int(sym[p][s][k]) for p in range(2) for s in range(4) for k in range(2)]
        steps = [int(phases[p][s]) for p in range(2) for s in range(4)]
        self.lines.append("V " + " ".join(str(v) for v in fields + values + steps))
        word, coarse = self.ref.vector(side, sym, phases, self.act, self.pend)
        self.expected.append(f"{word & 0xFFFFFFFF} {coarse & 0xFFFFFFFF}")

    def write(self, folder, name):
        with open(os.path.join(folder, name + ".stim"), "w") as stim:
            stim.write("\n".join(self.lines) + "\n")
        with open(os.path.join(folder, name + ".exp"), "w") as exp:
            exp.write("\n".join(self.expected) + "\n")


def side(**fields):
    out = {"sor": 0, "eor": 0, "commit": 0, "err": 0, "flush": 0, "leadin": 0, "nvalid": 8}
    out.update(fields)
    return out


def symbols(rng, count, modulation, offset, snr_db, outliers=0.0):
    # butterfly output with a carrier offset in turns per symbol
    levels = LEVELS[modulation]
    unit = LEVEL_UNIT[modulation]
    points = 2 * rng.integers(0, levels, size=(2, 4 * count, 2)) - (levels - 1)
    clean = unit * (points[..., 0] + 1j * points[..., 1])
    t = np.arange(4 * count)
    turn = np.exp(2j * np.pi * (offset * t + rng.random()))
    power = np.mean(np.abs(clean) ** 2)
    noise = np.sqrt(power / 2 * 10 ** (-snr_db / 10)) * (rng.standard_normal(clean.shape)
                                                           + 1j * rng.standard_normal(clean.shape))
    x = clean * turn[None, :] + noise
    wild = rng.random(x.shape) < outliers
    x = np.where(wild, 8191 * (np.sign(rng.standard_normal(x.shape)) + 1j * np.sign(rng.standard_normal(x.shape))), x)
    re = np.clip(np.round(x.real), -8192, 8191).astype(int)
    im = np.clip(np.round(x.imag), -8192, 8191).astype(int)
    out = np.stack([re, im], axis=-1).reshape(2, count, 4, 2)
    return out.transpose(1, 0, 2, 3)


def phase_walk(rng, count, drift):
    # unwrapped phase-search phases in 1/256 turn, steps within what the search takes
    steps = np.clip(np.round(rng.normal(drift, 3.0, size=(2, 4 * count))), -32, 31).astype(int)
    walk = np.cumsum(steps, axis=1) & 255
    return walk.reshape(2, count, 4).transpose(1, 0, 2)


def record(stream, rng, data, modulation, offset, snr_db=18, leadin=2, flush=10, gaps=0.3, drift=0.5,
           commits=None, events=None, outliers=0.0, last_nvalid=8, cut=None):
    # events maps a vector index to the events pushed just before that vector enters
    # cut (vector, offset) ends the record after that vector with a clear, offset clocks after the
    # next coarse estimate enters the arctangent
    commits = commits or {}
    events = events or {}
    count = data + flush
    sym = symbols(rng, count, modulation, offset, snr_db, outliers)
    phases = phase_walk(rng, count, drift)
    zero = np.zeros((2, 4, 2), dtype=int)
    for _ in range(leadin):
        stream.gap(int(rng.random() < gaps) * int(rng.integers(1, 3)))
        stream.vector(side(leadin=1), zero, np.zeros((2, 4), dtype=int))
    for v in range(count):
        for event in events.get(v, []):
            stream.event(**event)
        if v in commits:
            stream.set_pend(**commits[v])
        stream.gap(int(rng.random() < gaps) * int(rng.integers(1, 4)))
        fields = side(sor=int(v == 0), commit=int(v in commits), eor=int(v == data - 1),
                      flush=int(v >= data), nvalid=last_nvalid if v == data - 1 else 8)
        stream.vector(fields, sym[v] if v < data else zero, phases[v])
        if cut is not None and v == cut[0]:
            stream.clear(cut[1])
            return
    # the next record starts after this one has drained
    stream.gap(80)


def coarse_test(rng):
    stream = Stream()
    stream.modulation(0)
    stream.set_act(mode=2, freq=0, log2=4)
    record(stream, rng, 300, 0, 0.013)
    stream.modulation(1)
    stream.set_act(mode=2, freq=(-200000) & 0xFFFFFFFF, log2=5)
    record(stream, rng, 400, 1, -0.021, snr_db=20, outliers=0.01)
    stream.modulation(2)
    stream.set_act(mode=2, freq=0, log2=4)
    record(stream, rng, 300, 2, 0.004, snr_db=30, commits={150: {"mode": 2, "freq": 1000, "log2": 6}})
    return stream


def staged_test(rng):
    stream = Stream()
    stream.modulation(1)
    stream.set_act(mode=1, freq=0, log2=5, shift=1)
    events = {
        50: [{"vidx": 60, "stage": 3}],
        190: [{"vidx": 200, "stage": 4}],
        400: [{"vidx": 420, "stage": 1, "attempt": 1, "restart": 1, "timeout": 1}],
        480: [{"vidx": 500, "stage": 3, "attempt": 1}],
        640: [{"vidx": 650, "stage": 4, "attempt": 1}, {"vidx": 700, "stage": 4, "attempt": 1}],
        760: [{"vidx": 800, "stage": 1, "attempt": 2, "restart": 1, "timeout": 1}],
    }
    commits = {600: {"mode": 1, "freq": 5000, "log2": 5, "shift": 2, "coef_load": 1},
               560: {"mode": 1, "freq": 7, "log2": 5, "shift": 1}}
    record(stream, rng, 900, 1, 0.1232, snr_db=22, events=events, commits=commits)
    stream.set_act(mode=1, freq=0, log2=4, shift=0, margin=1 << 30)
    events = {
        50: [{"vidx": 60, "stage": 3}],
        100: [{"vidx": 110, "stage": 4}],
        140: [{"vidx": 150, "stage": 1, "attempt": 1, "restart": 1, "timeout": 0}],
        160: [{"vidx": 170, "stage": 3, "attempt": 1}],
        190: [{"vidx": 200, "stage": 4, "attempt": 1}],
        210: [{"vidx": 220, "stage": 1, "attempt": 2, "restart": 1, "timeout": 1}],
    }
    record(stream, rng, 300, 1, -0.05, snr_db=25, events=events, last_nvalid=3)
    return stream


def track_test(rng):
    stream = Stream()
    stream.modulation(2)
    stream.set_act(mode=3, freq=12345, log2=4, shift=2)
    commits = {200: {"mode": 0, "freq": 777, "log2": 4}, 260: {"mode": 3, "freq": 99, "log2": 7, "shift": 0},
               600: {"mode": 1, "freq": 5, "log2": 4}}
    record(stream, rng, 800, 2, 0.0003, gaps=0.0, drift=1.5, commits=commits)
    stream.set_act(mode=3, freq=0, log2=15, shift=31)
    record(stream, rng, 200, 0, 0.0, gaps=0.0, drift=-6.0)
    stream.set_act(mode=3, freq=0, log2=0, shift=0)
    record(stream, rng, 200, 0, 0.0, gaps=0.5, drift=9.0)
    return stream


def records_test(rng):
    # Records back to back with blocks of 16 vectors. The next record's lead-in slots push the
    # flush vectors of a short record out of the phase search after its own block end 15 is queued.
    stream = Stream()
    stream.modulation(0)
    for shift in range(4):
        stream.set_act(mode=3, freq=3000 * shift, log2=4, shift=shift)
        record(stream, rng, 13, 0, 0.0, leadin=3, flush=8, gaps=0.0, drift=2.5, last_nvalid=6)
        record(stream, rng, 100, 0, 0.0, leadin=3, flush=8, gaps=0.0, drift=-1.5)

    # flush vector 15 of a record with blocks of 32 vectors is no block end of its own
    stream.set_act(mode=3, freq=0, log2=5, shift=2)
    record(stream, rng, 13, 0, 0.0, leadin=3, flush=8, gaps=0.0, drift=2.0)
    stream.set_act(mode=3, freq=0, log2=4, shift=2)
    record(stream, rng, 100, 0, 0.0, leadin=3, flush=8, gaps=0.0, drift=-1.0)

    # flush vectors 28 to 30 leave after that block end, and block end 31 never leaves
    stream.set_act(mode=3, freq=0, log2=0, shift=1)
    record(stream, rng, 28, 0, 0.0, leadin=3, flush=8, gaps=0.0, drift=3.0)
    record(stream, rng, 100, 0, 0.0, leadin=3, flush=8, gaps=0.0, drift=-2.0)
    record(stream, rng, 60, 0, 0.0, leadin=3, flush=8, gaps=0.2, drift=1.0)
    return stream


def events_test(rng):
    # Each record's last decision reaches the unit after the next record has begun to enter, and
    # before that record's sor leaves the phase search, as the controller sends it.
    stream = Stream()
    stream.modulation(0)
    stream.set_act(mode=1, freq=0, log2=4, shift=1)
    events = {80: [{"vidx": 120, "stage": 3}], 200: [{"vidx": 240, "stage": 4}]}
    record(stream, rng, 300, 0, 0.02, snr_db=20, gaps=0.0, events=events)

    events = {3: [{"vidx": 390, "stage": 1, "attempt": 1, "restart": 1, "earlier": True}],
              90: [{"vidx": 130, "stage": 3}], 220: [{"vidx": 260, "stage": 4}]}
    record(stream, rng, 400, 0, -0.03, snr_db=20, gaps=0.0, events=events)

    stream.set_act(mode=1, freq=1 << 20, log2=5, shift=1)
    events = {5: [{"vidx": 480, "stage": 1, "attempt": 1, "restart": 1, "timeout": 1, "earlier": True}],
              100: [{"vidx": 140, "stage": 3}], 250: [{"vidx": 290, "stage": 4}]}
    record(stream, rng, 500, 0, 0.05, snr_db=20, gaps=0.3, events=events)
    return stream


def clears_test(rng):
    # Records cut by a clear while the estimate of block end 63 is in the arctangent, in each
    # clock from the one in which it enters to the one in which it leaves, and a whole record
    # after them. The estimate of block end 15 applies at vector 63 before each clear.
    stream = Stream()
    stream.modulation(0)
    stream.set_act(mode=2, freq=0, log2=4)
    for offset in range(8):
        record(stream, rng, 100, 0, 0.007 * (offset - 3), snr_db=20, cut=(63, offset))
    record(stream, rng, 300, 0, -0.012, snr_db=20)
    return stream


def main(folder):
    os.makedirs(folder, exist_ok=True)
    for name, build in (("coarse", coarse_test), ("staged", staged_test), ("track", track_test),
                        ("records", records_test), ("events", events_test), ("clears", clears_test)):
        build(np.random.default_rng(len(name) * 7919)).write(folder, name)


if __name__ == "__main__":
    main(sys.argv[1])
