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


def reference_levels(bits, hypothesis, modulation):
    # level indices in the received frame of the reference symbol carried by 2b reference bits
    b = BITS[modulation_code(modulation)]
    top = (1 << b) - 1
    codes = [int("".join(str(int(bit)) for bit in part), 2) for part in (bits[:b], bits[b:2 * b])]
    a_i, a_q = (g ^ (g >> 1) ^ (g >> 2) for g in codes)
    rotation = hypothesis & 3
    j_i, j_q = [(a_i, a_q), (a_q, top - a_i), (top - a_i, top - a_q), (top - a_q, a_i)][rotation]
    if (hypothesis >> 2) & 1:
        j_q = top - j_q
    return j_i, j_q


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


def hypothesis_streams(sym, nvalid, pol, modulation):
    # the 16 bit streams of checker pol over data vectors, valid slots only, and bits per vector
    mod = modulation_code(modulation)
    b = BITS[mod]
    levels = 1 << b
    valid_symbols = (np.asarray(nvalid) + 1) // 2
    slot_mask = np.arange(4)[None, :] < valid_symbols[:, None]
    j_i = level_index(sym[:, :, :, 0], mod)
    j_q = level_index(sym[:, :, :, 1], mod)
    streams = []
    for h in range(16):
        source = pol ^ (h >> 3)
        hi, hq = hypothesis_levels(j_i[:, source][slot_mask], j_q[:, source][slot_mask], levels, h)
        streams.append(serialize(gray(hi), gray(hq), b))
    return np.array(streams, dtype=np.uint8).reshape(16, -1), 2 * b * valid_symbols


class Checker:
    # the checker of one polarization. start() opens a record and feed() runs whole data vectors
    # as they arrive, so lock, hypothesis and reference bits are known per vector while the record
    # is still being equalized.

    def __init__(self):
        self.reset()
        self.start("prbs7", 0)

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

    def start(self, poly, capacity):
        # capacity is the number of stream bits of the record, or more
        self.poly = poly
        self.degree, self.tap = vn_prbs.POLYNOMIALS[vn_prbs.poly_name(poly)]
        self.lock = 0
        self.hypothesis = 0
        self.streams = np.zeros((16, capacity), dtype=np.uint8)
        self.reference = np.zeros(capacity, dtype=np.uint8)
        self.edges = [0]
        self.locked = []
        self.hypotheses = []
        self.hunting = True
        self.window_bits = 0
        self.window_offset = np.zeros((2, 16), dtype=np.int64)
        self.block_bits = 0
        self.block_errors = 0
        self.pending = None
        self.reference_end = 0
        self.reference_state = None

    def run(self, streams, per_vector, poly):
        self.start(poly, streams.shape[1])
        self.feed(streams, per_vector)
        return np.array(self.locked, dtype=np.int64)

    def generate(self, stop):
        # reference bits from the end of the generated part up to bit stop
        first = self.reference_end
        if stop <= first:
            return
        bits = vn_prbs.prbs_bits(self.poly, stop - first + self.degree, self.reference_state)[self.degree:]
        self.reference[first:stop] = bits
        self.reference_state = np.concatenate([self.reference_state, bits])[-self.degree:]
        self.reference_end = stop

    def feed(self, streams, per_vector):
        degree, tap = self.degree, self.tap
        first = len(self.locked)
        count = len(per_vector)
        lo = self.edges[-1]
        hi = lo + streams.shape[1]
        if hi != lo + int(np.sum(per_vector)):
            raise ValueError("stream bits and vector sizes disagree")
        self.streams[:, lo:hi] = streams
        edges = lo + np.concatenate([[0], np.cumsum(per_vector)]).astype(np.int64)
        self.edges.extend(int(edge) for edge in edges[1:])
        local = edges - lo

        # mismatches and one bits per vector among the checked bits (index degree and up)
        begin = max(lo, degree)
        mismatch = np.zeros((16, hi - lo), dtype=np.uint8)
        ones = np.zeros((16, hi - lo), dtype=np.uint8)
        if hi > begin:
            s = self.streams
            mismatch[:, begin - lo:] = s[:, begin:hi] ^ s[:, begin - degree:hi - degree] ^ s[:, begin - tap:hi - tap]
            ones[:, begin - lo:] = s[:, begin:hi]
        sums = np.zeros((2, 16, count + 1), dtype=np.int64)
        np.cumsum(segment_sums(mismatch, local), axis=1, out=sums[0, :, 1:])
        np.cumsum(segment_sums(ones, local), axis=1, out=sums[1, :, 1:])
        checked = np.maximum(edges[1:] - np.maximum(edges[:-1], degree), 0)
        vector_errors = None

        for k in range(count):
            n = first + k
            start, stop = int(edges[k]), int(edges[k + 1])
            if self.pending is not None and self.pending[0] == n:
                action = self.pending
                self.pending = None
                if action[1] == "lock":
                    # an all-zero seed refuses the lock, and the window opened after the pass goes on
                    if self.streams[action[2], max(start - SEED_BITS, 0):start].any():
                        self.hunting = False
                        self.lock = 1
                        self.hypothesis = action[2]
                        self.reference_state = self.streams[action[2], start - degree:start].copy()
                        self.reference_end = start
                        self.generate(hi)
                        errors = self.reference[start:hi] ^ self.streams[action[2], start:hi]
                        vector_errors = np.zeros(count, dtype=np.int64)
                        vector_errors[k:] = segment_sums(errors, local[k:] - local[k])
                        self.block_bits = 0
                        self.block_errors = 0
                else:
                    self.hunting = True
                    self.lock = 0
                    self.lock_losses = min(self.lock_losses + 1, CNT_MAX)
                    self.window_bits = 0
                    self.window_offset = -sums[:, :, k]
            if self.hunting:
                self.locked.append(0)
                self.window_bits += int(checked[k])
                if self.window_bits >= WINDOW_BITS:
                    self.sync_attempts = min(self.sync_attempts + 1, CNT_MAX)
                    counts = self.window_offset + sums[:, :, k + 1]
                    passing = np.nonzero((counts[0] <= PASS_LIMIT) & (counts[1] >= ONES_MIN))[0]
                    if len(passing) and self.pending is None:
                        self.pending = (n + DELAY, "lock", int(passing[0]))
                    self.window_bits = 0
                    self.window_offset = -sums[:, :, k + 1]
            else:
                if vector_errors is None:
                    self.generate(hi)
                    errors = self.reference[lo:hi] ^ self.streams[self.hypothesis, lo:hi]
                    vector_errors = segment_sums(errors, local)
                self.locked.append(1)
                errors = int(vector_errors[k])
                self.bits = min(self.bits + (stop - start), CNT_MAX)
                self.errors = min(self.errors + errors, CNT_MAX)
                self.block_bits += stop - start
                self.block_errors += errors
                if self.block_bits >= WINDOW_BITS:
                    if self.block_errors > PASS_LIMIT and self.pending is None:
                        self.pending = (n + DELAY, "loss")
                    self.block_bits = 0
                    self.block_errors = 0
            self.hypotheses.append(self.hypothesis)
        self.window_offset = self.window_offset + sums[:, :, count]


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
        side = vin.side
        count = len(vin)
        sym = vin.data["sym"]
        dec = decision_bytes(sym, mod)
        lock = np.zeros((count, 2), dtype=np.int64)

        data = np.nonzero((side["leadin"] == 0) & (side["flush"] == 0))[0]
        slot_mask = np.arange(4)[None, :] < ((side["nvalid"][data] + 1) // 2)[:, None]
        for pol, checker in enumerate(self.checkers):
            poly = cfg["prbs_x"] if pol == 0 else cfg["prbs_y"]
            streams, per_vector = hypothesis_streams(sym[data], side["nvalid"][data], pol, mod)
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
