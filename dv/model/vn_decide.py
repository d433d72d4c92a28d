import numpy as np

import vn_prbs
from vn_vectors import Vectors

CNT_MAX = (1 << 48) - 1
WINDOW_BITS = 1024
PASS_LIMIT = 128
ONES_MIN = 256
SEED_BITS = 31
DELAY = 4
LEVEL_UNIT = {0: 2048, 1: 916, 2: 447}
BITS = {0: 1, 1: 2, 2: 3}


def modulation_code(value):
    value = int(value)
    return value if value in BITS else 0


def level_index(value, modulation):
    mod = modulation_code(modulation)
    levels = 1 << BITS[mod]
    unit = LEVEL_UNIT[mod]
    thresholds = (2 * np.arange(levels - 1) - (levels - 2)) * unit
    return np.sum(np.asarray(value)[..., None] >= thresholds, axis=-1)


def gray(level):
    return level ^ (level >> 1)


def decision_bytes(sym, modulation):
    b = BITS[modulation_code(modulation)]
    return (gray(level_index(sym[..., 0], modulation)) << b) | gray(level_index(sym[..., 1], modulation))


def hypothesis_levels(j_i, j_q, levels, hypothesis):
    rotation = hypothesis & 3
    if (hypothesis >> 2) & 1:
        j_q = levels - 1 - j_q
    top = levels - 1
    if rotation == 0:
        return j_i, j_q
    if rotation == 1:
        return top - j_q, j_i
    if rotation == 2:
        return top - j_i, top - j_q
    return j_q, top - j_i


def serialize(code_i, code_q, b):
    shifts = np.arange(b - 1, -1, -1)
    bits_i = (code_i[:, None] >> shifts[None, :]) & 1
    bits_q = (code_q[:, None] >> shifts[None, :]) & 1
    return np.concatenate([bits_i, bits_q], axis=1).reshape(-1).astype(np.uint8)


def segment_sums(values, edges):
    out = np.zeros(values.shape[:-1] + (len(edges) - 1,), dtype=np.int64)
    nonempty = edges[1:] > edges[:-1]
    if np.any(nonempty):
        out[..., nonempty] = np.add.reduceat(values, edges[:-1][nonempty], axis=-1, dtype=np.int64)
    return out


class Checker:

    def __init__(self):
        self.reset()

    def reset(self):
        self.lock = 0
        self.hypothesis = 0
        self.bits = 0
        self.errors = 0
        self.sync_attempts = 0
        self.lock_losses = 0
        self.slips = 0

    def stat(self):
        return {"lock": self.lock, "hypothesis": self.hypothesis, "bits": self.bits,
                "errors": self.errors, "sync_attempts": self.sync_attempts,
                "lock_losses": self.lock_losses, "slips": self.slips}

    def run(self, streams, per_vector, poly):
        degree, tap = vn_prbs.POLYNOMIALS[vn_prbs.poly_name(poly)]
        total = streams.shape[1]
        vectors = len(per_vector)
        edges = np.concatenate([[0], np.cumsum(per_vector)])
        mismatch = np.zeros_like(streams)
        if total > degree:
            mismatch[:, degree:] = streams[:, degree:] ^ streams[:, :-degree] ^ streams[:, degree - tap:total - tap]
        mismatch_prefix = np.zeros((16, vectors + 1), dtype=np.int64)
        np.cumsum(segment_sums(mismatch, edges), axis=1, out=mismatch_prefix[:, 1:])
        ones = np.zeros_like(streams)
        ones[:, degree:] = streams[:, degree:]
        ones_prefix = np.zeros((16, vectors + 1), dtype=np.int64)
        np.cumsum(segment_sums(ones, edges), axis=1, out=ones_prefix[:, 1:])
        checked = np.maximum(np.minimum(edges[1:], total) - np.maximum(edges[:-1], degree), 0)

        self.lock = 0
        self.hypothesis = 0
        locked = np.zeros(vectors, dtype=np.int64)
        hunting = True
        window_bits = 0
        window_start = 0
        block_bits = 0
        block_errors = 0
        pending = None
        reference = None
        error_prefix = None

        for n in range(vectors):
            if pending is not None and pending[0] == n:
                action = pending
                pending = None
                start = edges[n]
                if action[1] == "lock":
                    # an all-zero seed refuses the lock, and the window opened after the pass goes on
                    seed_bits = streams[action[2], max(start - SEED_BITS, 0):start]
                    if seed_bits.any():
                        hunting = False
                        self.lock = 1
                        self.hypothesis = action[2]
                        seed = streams[action[2], start - degree:start]
                        reference = vn_prbs.prbs_bits(poly, total - start + degree, seed)[degree:]
                        errors = np.zeros(total, dtype=np.uint8)
                        errors[start:] = streams[action[2], start:] ^ reference
                        error_prefix = np.zeros(vectors + 1, dtype=np.int64)
                        np.cumsum(segment_sums(errors[None, :], edges)[0], out=error_prefix[1:])
                        block_bits = 0
                        block_errors = 0
                else:
                    hunting = True
                    self.lock = 0
                    self.lock_losses = min(self.lock_losses + 1, CNT_MAX)
                    window_bits = 0
                    window_start = n
            lo, hi = edges[n], edges[n + 1]
            if hunting:
                window_bits += int(checked[n])
                if window_bits >= WINDOW_BITS:
                    self.sync_attempts = min(self.sync_attempts + 1, CNT_MAX)
                    counts = mismatch_prefix[:, n + 1] - mismatch_prefix[:, window_start]
                    ones_count = ones_prefix[:, n + 1] - ones_prefix[:, window_start]
                    passing = np.nonzero((counts <= PASS_LIMIT) & (ones_count >= ONES_MIN))[0]
                    if len(passing) and pending is None:
                        pending = (n + DELAY, "lock", int(passing[0]))
                    window_bits = 0
                    window_start = n + 1
            else:
                locked[n] = 1
                errors = int(error_prefix[n + 1] - error_prefix[n])
                self.bits = min(self.bits + (hi - lo), CNT_MAX)
                self.errors = min(self.errors + errors, CNT_MAX)
                block_bits += hi - lo
                block_errors += errors
                if block_bits >= WINDOW_BITS:
                    if block_errors > PASS_LIMIT and pending is None:
                        pending = (n + DELAY, "loss")
                    block_bits = 0
                    block_errors = 0
        return locked


class Decide:
    def __init__(self):
        self.checkers = [Checker(), Checker()]
        self.lock = [0, 0]

    def reset(self):
        for checker in self.checkers:
            checker.reset()
        self.lock = [0, 0]

    def process(self, vin, ctx):
        cfg = ctx["rec_cfg"]
        mod = modulation_code(cfg["modulation"])
        b = BITS[mod]
        levels = 1 << b
        side = vin.side
        count = len(vin)
        sym = vin.data["sym"]
        dec = decision_bytes(sym, mod)
        lock = np.zeros((count, 2), dtype=np.int64)

        data = np.nonzero((side["leadin"] == 0) & (side["flush"] == 0))[0]
        valid_symbols = (side["nvalid"][data] + 1) // 2
        slot_mask = np.arange(4)[None, :] < valid_symbols[:, None]
        j_i = level_index(sym[data, :, :, 0], mod)
        j_q = level_index(sym[data, :, :, 1], mod)
        per_vector = 2 * b * valid_symbols

        for pol, checker in enumerate(self.checkers):
            poly = cfg["prbs_x"] if pol == 0 else cfg["prbs_y"]
            streams = []
            for h in range(16):
                source = pol ^ (h >> 3)
                hi, hq = hypothesis_levels(j_i[:, source][slot_mask], j_q[:, source][slot_mask], levels, h)
                streams.append(serialize(gray(hi), gray(hq), b))
            streams = np.array(streams, dtype=np.uint8).reshape(16, -1)
            slips = vin.data["slip"][data, pol][slot_mask]
            checker.slips = min(checker.slips + int(np.sum(slips)), CNT_MAX)

            # slots outside the record keep the lock state at the time they pass
            before = data[0] if len(data) else count
            lock[:before, pol] = self.lock[pol]
            locked = checker.run(streams, per_vector, poly)
            lock[data, pol] = locked
            self.lock[pol] = checker.lock
            if len(data):
                lock[data[-1] + 1:, pol] = checker.lock

        result = Vectors(count, sym=sym.copy(), dec=dec, slip=vin.data["slip"].copy(), lock=lock)
        result.side = vin.copy_side()
        return result

    def stats(self):
        return [checker.stat() for checker in self.checkers]
