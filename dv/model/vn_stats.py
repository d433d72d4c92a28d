import numpy as np

from vn_decide import BITS, LEVEL_UNIT, modulation_code
from vn_vectors import config_index

ACC_MAX = (1 << 48) - 1
BIN_MAX = (1 << 32) - 1
BINS = 4096
SNAP_VECTORS = 1024
SLOTS = 4
TRIG_SOR, TRIG_SLIP, TRIG_LOSS, TRIG_HOST = range(4)
SETTINGS = ("stats_hist_run", "stats_snap_arm", "stats_snap_trig")


def inverse_gray(code):
    level = np.array(code, dtype=np.int64)
    shift = level >> 1
    while np.any(shift):
        level ^= shift
        shift >>= 1
    return level


def reference_points(dec, modulation):
    # the constellation point of each decision byte, I and Q in the last axis
    b = BITS[modulation_code(modulation)]
    levels = 1 << b
    unit = LEVEL_UNIT[modulation_code(modulation)]
    code_i = (np.asarray(dec, dtype=np.int64) >> b) & (levels - 1)
    code_q = np.asarray(dec, dtype=np.int64) & (levels - 1)
    point_i = (2 * inverse_gray(code_i) - levels + 1) * unit
    point_q = (2 * inverse_gray(code_q) - levels + 1) * unit
    return np.stack([point_i, point_q], axis=-1)


def bins(sym):
    i = np.clip(np.floor_divide(sym[..., 0], 128), -32, 31) + 32
    q = np.clip(np.floor_divide(sym[..., 1], 128), -32, 31) + 32
    return 64 * i + q


class Stats:
    # the histogram, the snapshot and its state outlive a record, so records run in order

    def __init__(self):
        self.reset()

    def reset(self):
        # hardware reset and clear_i, which also forget the lock history and the settings copy
        self.clear()
        self.lock = [0, 0]
        self.settings = None

    def clear(self):
        # STATS_CLEAR: accumulators, RAMs, snapshot state and a pending host trigger
        self.acc = [[0, 0, 0], [0, 0, 0]]
        self.hist = np.zeros((2, BINS), dtype=np.int64)
        self.snap = np.zeros((SNAP_VECTORS, 2, SLOTS, 2), dtype=np.int64)
        self.state = "idle"
        self.full = 0
        self.snap_vidx = 0
        self.stored = 0
        self.host_pending = False

    def host_trigger(self):
        self.host_pending = True

    def process(self, vout, ctx):
        side = vout.side
        sets = ctx["blk_sets"]
        modulation = ctx["rec_cfg"]["modulation"]
        choice = config_index(side, len(sets))
        data = np.nonzero(vout.data_mask())[0]
        sym = np.asarray(vout.data["sym"], dtype=np.int64)
        points = reference_points(vout.data["dec"], modulation)
        events = {"lock": [0, 0], "loss": [0, 0], "slip": [0, 0], "snap_done": 0}
        counted = 0
        vidx = 0

        for v in data:
            cfg = sets[int(choice[v])]
            self.settings = {name: int(cfg[name]) for name in SETTINGS}
            sor = bool(side["sor"][v])
            if sor:
                vidx = 0
            valid = np.arange(SLOTS) < (int(side["nvalid"][v]) + 1) // 2
            count = int(np.sum(valid))

            # accumulators
            for pol in range(2):
                y = sym[v, pol][valid]
                r = points[v, pol][valid]
                error = int(np.sum((y - r) ** 2))
                power = int(np.sum(r ** 2))
                add = [count, (power + 8) // 16, (error + 8) // 16]
                base = [0, 0, 0] if sor else self.acc[pol]
                self.acc[pol] = [min(base[i] + add[i], ACC_MAX) for i in range(3)]

            # histogram
            if self.settings["stats_hist_run"]:
                for pol in range(2):
                    for b in bins(sym[v, pol][valid]):
                        self.hist[pol, b] = min(self.hist[pol, b] + 1, BIN_MAX)
                counted += count

            # lock, loss and slip events, and the triggers they give
            lock = [int(vout.data["lock"][v, pol]) for pol in range(2)]
            slip = [bool(np.any(np.asarray(vout.data["slip"][v, pol])[valid])) for pol in range(2)]
            lost = False
            for pol in range(2):
                before = 0 if sor else self.lock[pol]
                events["lock"][pol] |= int(lock[pol] and not before)
                events["loss"][pol] |= int(before and not lock[pol])
                lost |= bool(before and not lock[pol])
                events["slip"][pol] |= int(slip[pol])
                self.lock[pol] = lock[pol]

            # snapshot
            if sor and self.state == "done":
                self.state = "idle"
            fired = {TRIG_SOR: sor, TRIG_SLIP: any(slip), TRIG_LOSS: lost,
                     TRIG_HOST: self.host_pending}[self.settings["stats_snap_trig"]]
            self.host_pending = False
            if self.state == "idle" and self.settings["stats_snap_arm"] and fired:
                self.state = "capturing"
                self.full = 0
                self.stored = 0
                self.snap_vidx = vidx
                self.snap[:] = 0
            if self.state == "capturing":
                self.snap[self.stored] = np.where(valid[None, :, None], sym[v], 0)
                self.stored += 1
                if self.stored == SNAP_VECTORS:
                    self.state = "done"
                    self.full = 1
                    events["snap_done"] = 1
            vidx += 1

        return self.result(events, counted)

    def status(self):
        settings = self.settings or {name: 0 for name in SETTINGS}
        armed = self.state == "idle" and settings["stats_snap_arm"]
        return (settings["stats_hist_run"] | (int(armed) << 1)
                | (int(self.state == "capturing") << 2) | (self.full << 3))

    def hist_words(self):
        return np.minimum(self.hist, BIN_MAX).reshape(-1)

    def snap_words(self):
        # word 2 s + p with s = 4 m + t, I in bits 15:0 and Q in bits 31:16
        words = (self.snap[..., 0] & 0xFFFF) | ((self.snap[..., 1] & 0xFFFF) << 16)
        return words.transpose(0, 2, 1).reshape(-1)

    def result(self, events, counted):
        return {"acc": [list(values) for values in self.acc], "status": self.status(),
                "snap_vidx": self.snap_vidx, "events": events, "counted": counted,
                "hist": self.hist_words().copy(), "snap": self.snap_words().copy()}
