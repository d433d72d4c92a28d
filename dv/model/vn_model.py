import copy

import numpy as np

import vn_ingest
import vn_resampler
from vn_adapt import Adapt
from vn_bps import Bps
from vn_butterfly import Butterfly
from vn_decide import Decide
from vn_foe import Foe
from vn_mimo import Mimo
from vn_stats import Stats
from vn_vectors import Vectors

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
        equalize(self.adapt, ctx, mimo_run, bfly_run, self.carrier_prefix)
        streams["mimo"] = mimo_run.finish()
        streams["bfly"] = bfly_run.finish()
        streams["foe"] = self.foe.process(streams["bfly"], ctx)
        streams["bps"] = self.bps.process(streams["foe"], ctx)
        streams["dec"] = self.decide.process(streams["bps"], ctx)
        result = RecordResult(ingest, streams, self.decide.stats())
        result.events = {"mimo": mimo_run.history, "bfly": bfly_run.history}
        result.coef_log = {"mimo": mimo_run.log, "bfly": bfly_run.log}
        result.adapt = self.adapt.status()
        result.stats = self.stats.process(streams["dec"], ctx)
        return result

    def carrier_prefix(self, bfly_out, vectors, ctx):
        # frequency unit and phase search over the first vectors of the butterfly output, on copies
        # of the units so that their state is left for the full run
        head = Vectors(0)
        count = min(len(bfly_out), vectors)
        head.side = {name: value[:count].copy() for name, value in bfly_out.side.items()}
        head.data = {name: value[:count].copy() for name, value in bfly_out.data.items()}
        out = {"bfly": head}
        out["foe"] = copy.deepcopy(self.foe).process(head, ctx)
        out["bps"] = copy.deepcopy(self.bps).process(out["foe"], ctx)
        return out


def equalize(adapt, ctx, mimo_run, bfly_run, carrier_prefix):
    # both filters advance only as far as the adaptation engine has settled their events. An event
    # derived from output vector n lands at n + D or later, so every step moves forward.
    engine = adapt.start(ctx, mimo_run, bfly_run, carrier_prefix)
    while bfly_run.done < len(bfly_run):
        mimo_limit, bfly_limit = engine.horizon()
        mimo_run.advance(mimo_limit)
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
