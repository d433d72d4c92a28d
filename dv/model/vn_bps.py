import numpy as np

import vn_fixed
from vn_foe import quarter_turn, rnd_table
from vn_vectors import Vectors, lookahead_frame, config_index

LOOKAHEAD = 8
SCALE = {0: 1024, 1: 2289, 2: 4691}
LEVELS = {0: 2, 1: 4, 2: 8}
CHUNK = 1 << 15
ERROR_LIMIT = 127
SUM_MASK = (1 << 21) - 1

PASS = np.arange(2)
LANE = np.arange(32)
KC = {mod: rnd_table(k * np.cos(PASS * np.pi / 128)) for mod, k in SCALE.items()}
KS = {mod: rnd_table(k * np.sin(PASS * np.pi / 128)) for mod, k in SCALE.items()}
LANE_COS = rnd_table(1024 * np.cos(2 * np.pi * 2 * LANE / 256))
LANE_SIN = rnd_table(1024 * np.sin(2 * np.pi * 2 * LANE / 256))
FINE = np.arange(64)
DEROT_COS = rnd_table(16384 * np.cos(2 * np.pi * FINE / 256))
DEROT_SIN = rnd_table(16384 * np.sin(2 * np.pi * FINE / 256))


def modulation_code(value):
    value = int(value)
    return value if value in SCALE else 0


def distances(re, im, modulation):
    mod = modulation_code(modulation)
    top = LEVELS[mod] - 1
    out = np.zeros((64, len(re)), dtype=np.int64)
    for p in range(2):
        kc, ks = KC[mod][p], KS[mod][p]
        v_re = vn_fixed.round_shift_half_up(re * kc + im * ks, 16)
        v_im = vn_fixed.round_shift_half_up(im * kc - re * ks, 16)
        r_re = vn_fixed.round_shift_half_up(
            v_re[None, :] * LANE_COS[:, None] + v_im[None, :] * LANE_SIN[:, None], 10)
        r_im = vn_fixed.round_shift_half_up(
            v_im[None, :] * LANE_COS[:, None] - v_re[None, :] * LANE_SIN[:, None], 10)
        i_re = np.clip(2 * (r_re >> 6) + 1, -top, top)
        i_im = np.clip(2 * (r_im >> 6) + 1, -top, top)
        a = np.minimum(np.abs(r_re - 32 * i_re), ERROR_LIMIT)
        b = np.minimum(np.abs(r_im - 32 * i_im), ERROR_LIMIT)
        out[p::2] = a * a + b * b
    return out


def estimates(re, im, mod, phases, halves, start, stop):
    # test phase of least distance for symbols start to stop - 1, windows cut at the end of re
    total = len(re)
    low = max(0, start - 32)
    high = min(total, stop + 32)
    dist = distances(re[low:high], im[low:high], mod)
    narrow = phases[low:high] != 64
    dist[1::2, narrow] = dist[0::2, narrow]
    cum = np.zeros((64, high - low + 1), dtype=np.int64)
    np.cumsum(dist, axis=1, out=cum[:, 1:])
    cum &= SUM_MASK
    span = np.arange(start, stop)
    h = halves[span]
    upper = np.minimum(span + h + 1, high) - low
    lower = np.maximum(span - h, 0) - low
    sums = (cum[:, upper] - cum[:, lower]) & SUM_MASK
    chosen = np.zeros(stop - start, dtype=np.int64)
    for b in np.unique(phases[span]):
        stride = 64 // b
        pick = phases[span] == b
        chosen[pick] = stride * np.argmin(sums[::stride][:, pick], axis=0)
    return chosen


def unwrap(estimate, previous, accumulated):
    # P mod 64 follows the estimate, so only the quarter count accumulates
    before = np.concatenate([[previous], estimate[:-1]])
    step = ((estimate - before + 32) & 63) - 32
    return step, (accumulated + np.cumsum(step)) & 255


def derotate(re, im, unwrapped):
    quadrant = unwrapped >> 6
    fine = unwrapped & 63
    u_re, u_im = quarter_turn(re, im, quadrant)
    y_re = vn_fixed.sat(vn_fixed.round_shift(u_re * DEROT_COS[fine] + u_im * DEROT_SIN[fine], 14), 16)
    y_im = vn_fixed.sat(vn_fixed.round_shift(u_im * DEROT_COS[fine] - u_re * DEROT_SIN[fine], 14), 16)
    return y_re, y_im


def phases_of(code):
    return 8 << (int(code) & 3)


def half_window(window):
    return min(max(int(window), 9), 65) // 2


class Bps:
    def __init__(self):
        pass

    def reset(self):
        pass

    def process(self, vin, ctx):
        side, incoming, front, leaving = lookahead_frame(vin.side, LOOKAHEAD)
        count = len(vin)
        sym_out = np.zeros((count, 2, 4, 2), dtype=np.int64)
        phase_out = np.zeros((count, 2, 4), dtype=np.int64)
        slip_out = np.zeros((count, 2, 4), dtype=np.int64)
        result = Vectors(count, sym=sym_out, phase=phase_out, slip=slip_out)
        result.side = side
        if not leaving:
            return result

        sets = ctx["blk_sets"]
        mod = modulation_code(ctx["rec_cfg"]["modulation"])
        record = {name: value[incoming:] for name, value in vin.side.items()}
        which = config_index(record, len(sets))
        phases = np.array([phases_of(sets[w]["bps_phases"]) for w in which])
        halves = np.array([half_window(sets[w]["bps_window"]) for w in which])
        symbols = vin.data["sym"][incoming:]
        per_symbol_phases = np.repeat(phases, 4)
        per_symbol_half = np.repeat(halves, 4)
        out_symbols = 4 * leaving
        t = np.arange(out_symbols)

        # nominal validity and slip masks of the leaving vectors
        nvalid = record["nvalid"][:leaving]
        data = (record["leadin"][:leaving] == 0) & (record["flush"][:leaving] == 0)
        valid_slot = (np.arange(4)[None, :] < ((nvalid + 1) // 2)[:, None]) & data[:, None]

        for pol in range(2):
            re = symbols[:, pol, :, 0].reshape(-1)
            im = symbols[:, pol, :, 1].reshape(-1)
            estimate = np.zeros(out_symbols, dtype=np.int64)
            for start in range(0, out_symbols, CHUNK):
                stop = min(start + CHUNK, out_symbols)
                estimate[start:stop] = estimates(re, im, mod, per_symbol_phases, per_symbol_half, start, stop)
            step, unwrapped = unwrap(estimate, 0, 0)
            y_re, y_im = derotate(re[:out_symbols], im[:out_symbols], unwrapped)
            slip = (np.abs(step) >= 16) & (t > 0)
            slip = slip.reshape(leaving, 4) & valid_slot

            sym_out[front:, pol, :, 0] = y_re.reshape(leaving, 4)
            sym_out[front:, pol, :, 1] = y_im.reshape(leaving, 4)
            phase_out[front:, pol, :] = (256 * unwrapped).reshape(leaving, 4)
            slip_out[front:, pol, :] = slip
        return result
