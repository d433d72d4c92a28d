import numpy as np

import vn_fixed
from vn_vectors import Vectors, lookahead_frame, config_index

TAPS = 15
CENTER = 7
FILTERS = 16
LOOKAHEAD = 1
ONE = 1 << 30


def center_registers():
    regs = np.zeros((FILTERS, TAPS), dtype=np.int64)
    for trib in range(4):
        regs[5 * trib, CENTER] = ONE
    return regs


def host_registers(host):
    return (np.asarray(host, dtype=np.int64).reshape(FILTERS, TAPS)) << 16


def multiplier_values(regs, taps):
    values = vn_fixed.sat(vn_fixed.round_shift(regs, 16), 16)
    active = np.abs(np.arange(TAPS) - CENTER) <= int(taps) // 2
    return values * active[None, :]


def register_sets(start_regs, ctx, host_key, init_fn, host_fn):
    init = int(ctx["coef_init"])
    if init == 1:
        regs = init_fn()
    elif init == 2:
        regs = host_fn(ctx["host_coef"][0][host_key])
    else:
        regs = start_regs.copy()
    sets = [regs]
    for number, blk in enumerate(ctx["blk_sets"][1:], start=1):
        if blk["coef_load"]:
            regs = host_fn(ctx["host_coef"][number][host_key])
        sets.append(regs)
    return sets


class Mimo:
    def __init__(self):
        self.regs = center_registers()

    def reset(self):
        self.regs = center_registers()

    def process(self, vin, ctx):
        side, incoming, front, leaving = lookahead_frame(vin.side, LOOKAHEAD)
        count = len(vin)
        out = np.zeros((count, 4, 8), dtype=np.int64)
        sets = register_sets(self.regs, ctx, "mimo", center_registers, host_registers)
        if leaving:
            x = vin.data["samp"][incoming:].transpose(1, 0, 2).reshape(4, -1)
            padded = np.concatenate([np.zeros((4, CENTER), np.int64), x,
                                     np.zeros((4, TAPS), np.int64)], axis=1)
            which = config_index({"commit": side["commit"][front:]}, len(sets))
            for number in np.unique(which):
                coef = multiplier_values(sets[number], ctx["blk_sets"][number]["mimo_taps"])
                vectors = np.nonzero(which == number)[0]
                first, last = vectors[0], vectors[-1] + 1
                n = np.arange(8 * first, 8 * last)
                acc = np.zeros((4, len(n)), dtype=np.int64)
                for o in range(4):
                    for i in range(4):
                        for k in range(TAPS):
                            if coef[4 * o + i, k]:
                                acc[o] += coef[4 * o + i, k] * padded[i, n - k + 2 * CENTER]
                y = vn_fixed.sat(vn_fixed.round_shift(acc, 13), 14)
                out[front + first:front + last] = y.reshape(4, last - first, 8).transpose(1, 0, 2)
            self.regs = sets[int(which[-1])]
        result = Vectors(count, samp=out)
        result.side = side
        return result
