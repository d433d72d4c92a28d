import numpy as np

import vn_bps
import vn_decide
import vn_ingest
import vn_resampler
from vn_adapt import Adapt
from vn_bps import Bps
from vn_butterfly import Butterfly
from vn_decide import Decide
from vn_foe import Foe
from vn_mimo import Mimo
from vn_stats import Stats
from vn_vectors import Vectors, config_index

UNITS = ("rs", "mimo", "bfly", "foe", "bps", "dec")


class Record:
    # blk_sets[0] is the active set at the record start and blk_sets[k] the pending set of commit k,
    # placed on vector commit_vidx[k - 1]. host_coef[k] holds the windows at the same points.

    def __init__(self, data, rec_cfg, coef_init, blk_sets, host_coef, commit_vidx=(), error=False):
        self.data = bytes(data)
        self.rec_cfg = rec_cfg
        self.coef_init = int(coef_init)
        self.blk_sets = list(blk_sets)
        self.host_coef = list(host_coef)
        self.commit_vidx = list(commit_vidx)
        self.error = bool(error)
        if len(self.blk_sets) != len(self.commit_vidx) + 1:
            raise ValueError("one pending set is needed for every commit")

    def context(self):
        return {"rec_cfg": self.rec_cfg, "coef_init": self.coef_init,
                "blk_sets": self.blk_sets, "host_coef": self.host_coef}


class Model:
    # coefficient registers, the frequency NCO and the decision counters carry over from one record
    # to the next, so records must be run in order.

    def __init__(self):
        self.mimo = Mimo()
        self.bfly = Butterfly()
        self.foe = Foe()
        self.bps = Bps()
        self.decide = Decide()
        self.adapt = Adapt()
        self.stats = Stats()

    def clear(self):
        for unit in (self.mimo, self.bfly, self.foe, self.bps, self.decide, self.adapt, self.stats):
            unit.reset()

    def run(self, record):
        ctx = record.context()
        ingest = vn_ingest.process(record.data, record.rec_cfg, record.error)
        streams = {}
        streams["rs"] = vn_resampler.process(ingest["samples"], record.rec_cfg["ratio"],
                                             record.commit_vidx, record.error, record.blk_sets)
        mimo_run = self.mimo.start(streams["rs"], ctx)
        bfly_run = self.bfly.start(mimo_run.out, ctx)
        carrier = Carrier(self.foe, bfly_run.out, ctx)
        equalize(self.adapt, ctx, mimo_run, bfly_run, carrier.extend, carrier.foe)
        streams["mimo"] = mimo_run.finish()
        streams["bfly"] = bfly_run.finish()
        streams["foe"] = carrier.extend(streams["bfly"], len(streams["bfly"]), ctx, search=False).foe_out
        streams["bps"] = self.bps.process(streams["foe"], ctx)
        streams["dec"] = self.decide.process(streams["bps"], ctx)
        carrier.agree(streams["dec"])
        result = RecordResult(ingest, streams, self.decide.stats())
        result.events = {"mimo": mimo_run.history, "bfly": bfly_run.history}
        result.coef_log = {"mimo": mimo_run.log, "bfly": bfly_run.log}
        result.cal_loads = list(mimo_run.loads)
        result.decisions = {"mimo": mimo_run.decisions, "bfly": bfly_run.decisions}
        result.adapt = self.adapt.status()
        result.adapt["foe_coarse"] = self.foe.coarse
        result.stats = self.stats.process(streams["dec"], ctx)
        return result


class Carrier:
    # frequency unit, phase search and PRBS checkers over the butterfly output computed so far, in
    # vector time. None of them depends on a later vector, so every call runs only the vectors
    # added since the last one. The frequency unit is the model's own, so its output here is the
    # record's frequency stream.

    def __init__(self, foe, bfly_out, ctx):
        self.foe = foe
        self.foe.start(ctx)
        self.foe_done = 0
        count = len(bfly_out)
        self.foe_out = Vectors(count, sym=np.zeros_like(bfly_out.data["sym"]),
                               phase=np.zeros((count, 4), dtype=np.int64), freq=np.zeros(count, dtype=np.int64))
        self.foe_out.side = bfly_out.copy_side()
        self.foe_sym = self.foe_out.data["sym"]
        self.foe_phase = self.foe_out.data["phase"]

        # settings of the phase search per record symbol
        side = bfly_out.side
        self.incoming = int(np.sum(side["leadin"]))
        record = {name: value[self.incoming:] for name, value in side.items()}
        sets = ctx["blk_sets"]
        which = config_index(record, len(sets))
        self.phases = np.repeat([vn_bps.phases_of(sets[w]["bps_phases"]) for w in which], 4)
        self.halves = np.repeat([vn_bps.half_window(sets[w]["bps_window"]) for w in which], 4)
        self.modulation = vn_bps.modulation_code(ctx["rec_cfg"]["modulation"])
        marks = np.flatnonzero(record["sor"])
        self.first_sor = int(marks[0]) if len(marks) else len(record["sor"])

        self.bps_done = 0
        self.previous = [0, 0]
        self.accumulated = [0, 0]
        self.bps_sym = np.zeros((count, 2, 4, 2), dtype=np.int64)
        self.bps_phase = np.zeros((count, 2, 4), dtype=np.int64)
        self.start = 0

        # checkers of the record's data vectors
        self.data_nvalid = record["nvalid"][record["flush"] == 0]
        self.data_vectors = len(self.data_nvalid)
        bits = 2 * vn_decide.BITS[vn_decide.modulation_code(self.modulation)]
        self.checkers = [vn_decide.Checker(), vn_decide.Checker()]
        for pol, checker in enumerate(self.checkers):
            checker.start(ctx["rec_cfg"]["prbs_x" if pol == 0 else "prbs_y"], 4 * bits * self.data_vectors)
        self.checked = 0

    def extend(self, bfly_out, vectors, ctx, search=True):
        count = min(len(bfly_out), vectors)
        while self.foe_done < count:
            stop = min(count, self.foe.horizon(self))
            if stop <= self.foe_done:
                raise RuntimeError("frequency unit made no progress")
            part = Vectors(0)
            part.side = {name: value[self.foe_done:stop] for name, value in bfly_out.side.items()}
            part.data = {"sym": bfly_out.data["sym"][self.foe_done:stop]}
            out = self.foe.process(part, ctx)
            for name in ("sym", "phase", "freq"):
                self.foe_out.data[name][self.foe_done:stop] = out.data[name]
            self.foe_done = stop
            if search or self.foe.needs_phases():
                self.phase_search(stop)
        return self

    def phase_search(self, count):
        # the phase search emits record vector v once vector v + LOOKAHEAD has arrived
        incoming = min(count, self.incoming)
        front = min(count, incoming + vn_bps.LOOKAHEAD)
        leaving = count - front
        for start in range(4 * self.bps_done, 4 * leaving, vn_bps.CHUNK):
            self.search(incoming, front, start, min(start + vn_bps.CHUNK, 4 * leaving), 4 * (count - incoming))
        if self.first_sor < leaving:
            self.start = front + self.first_sor
            first = max(self.bps_done - self.first_sor, 0)
            self.foe.track(self.bps_phase[self.start + first:front + leaving])
            self.check(min(leaving - self.first_sor, self.data_vectors))
        self.bps_done = max(self.bps_done, leaving)

    def check(self, stop):
        if stop <= self.checked:
            return
        rows = slice(self.start + self.checked, self.start + stop)
        nvalid = self.data_nvalid[self.checked:stop]
        for pol, checker in enumerate(self.checkers):
            streams, per_vector = vn_decide.hypothesis_streams(self.bps_sym[rows], nvalid, pol, self.modulation)
            checker.feed(streams, per_vector)
        self.checked = stop

    def agree(self, out):
        # the checkers run in vector time must see what the decision unit sees
        data = np.flatnonzero(out.data_mask())[:self.checked]
        for pol, checker in enumerate(self.checkers):
            if not np.array_equal(out.data["lock"][data, pol], checker.locked[:self.checked]):
                raise RuntimeError(f"checker {pol} in vector time disagrees with the decision unit")

    def locked(self, v):
        # lock of both checkers with data vector v
        return [checker.locked[v] for checker in self.checkers]

    def search(self, incoming, front, start, stop, total):
        low = max(0, start - 32)
        for pol in range(2):
            symbols = self.foe_sym[incoming + low // 4:incoming + total // 4, pol].reshape(-1, 2)
            re = symbols[:, 0]
            im = symbols[:, 1]
            estimate = vn_bps.estimates(re, im, self.modulation, self.phases[low:total], self.halves[low:total],
                                        start - low, stop - low)
            _, unwrapped = vn_bps.unwrap(estimate, self.previous[pol], self.accumulated[pol])
            self.previous[pol] = int(estimate[-1])
            self.accumulated[pol] = int(unwrapped[-1])
            y_re, y_im = vn_bps.derotate(re[start - low:stop - low], im[start - low:stop - low], unwrapped)
            first, last = front + start // 4, front + stop // 4
            self.bps_sym[first:last, pol, :, 0] = y_re.reshape(-1, 4)
            self.bps_sym[first:last, pol, :, 1] = y_im.reshape(-1, 4)
            self.bps_phase[first:last, pol] = (256 * unwrapped).reshape(-1, 4)


def equalize(adapt, ctx, mimo_run, bfly_run, carrier_prefix, foe=None):
    # both filters advance only as far as the adaptation engine has settled their events. An event
    # derived from output vector n lands at n + D or later, so every step moves forward.
    engine = adapt.start(ctx, mimo_run, bfly_run, carrier_prefix)
    engine.foe = foe
    engine.calibrate()
    while bfly_run.done < len(bfly_run):
        mimo_limit, bfly_limit = engine.horizon()
        mimo_run.advance(mimo_limit)
        engine.calibrate()
        if mimo_run.done < len(mimo_run):
            bfly_limit = min(bfly_limit, mimo_run.done - bfly_run.unit.LOOKAHEAD)
        before = bfly_run.done
        bfly_run.advance(bfly_limit)
        engine.consume(bfly_run.done)
        if bfly_run.done == before and engine.horizon() == (mimo_limit, bfly_limit):
            raise RuntimeError("adaptation made no progress")


class RecordResult:
    def __init__(self, ingest, streams, ber):
        self.ingest = ingest
        self.streams = streams
        self.ber = ber
        out = streams["dec"]
        keep = out.data_mask()
        self.entries = {
            "sor": out.side["sor"][keep],
            "eor": out.side["eor"][keep],
            "err": out.side["err"][keep],
            "nvalid": out.side["nvalid"][keep],
            "lock": out.data["lock"][keep],
            "slip": out.data["slip"][keep],
            "sym": out.data["sym"][keep],
            "dec": out.data["dec"][keep],
        }

    def valid_slots(self):
        count = (self.entries["nvalid"] + 1) // 2
        return np.arange(4)[None, :] < count[:, None]

    def symbol_region(self):
        sym = self.entries["sym"].transpose(0, 2, 1, 3)[self.valid_slots()]
        return sym.reshape(-1).astype("<i2").tobytes()

    def decision_region(self):
        dec = self.entries["dec"].transpose(0, 2, 1)[self.valid_slots()]
        return dec.reshape(-1).astype(np.uint8).tobytes()

    def stream_beats(self):
        beats = []
        e = self.entries
        for v in range(len(e["sor"])):
            slots = (int(e["nvalid"][v]) + 1) // 2
            data = bytearray(64)
            data[0:32] = e["sym"][v].transpose(1, 0, 2).reshape(-1).astype("<i2").tobytes()
            data[32:40] = e["dec"][v].T.reshape(-1).astype(np.uint8).tobytes()
            keep = ((1 << (8 * slots)) - 1) | (((1 << (2 * slots)) - 1) << 32)
            valid = np.arange(4) < slots
            slip_x = int(np.any(e["slip"][v, 0] & valid))
            slip_y = int(np.any(e["slip"][v, 1] & valid))
            user = (int(e["sor"][v]) | (int(e["eor"][v]) << 1) | (int(e["err"][v]) << 2)
                    | (int(e["lock"][v, 0]) << 4) | (int(e["lock"][v, 1]) << 5)
                    | (slip_x << 6) | (slip_y << 7))
            beats.append((bytes(data), keep, int(e["eor"][v]), user))
        return beats

    def symbols(self):
        return int(np.sum(self.valid_slots()))
