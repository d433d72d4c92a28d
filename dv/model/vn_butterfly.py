import numpy as np

import vn_fixed
from vn_mimo import register_sets
from vn_vectors import Vectors, lookahead_frame, config_index

TAPS = 31
CENTER = 15
FILTERS = 4
LOOKAHEAD = 2
ONE = 1 << 30


def center_registers():
    regs = np.zeros((FILTERS, TAPS, 2), dtype=np.int64)
    regs[0, CENTER, 0] = ONE
    regs[3, CENTER, 0] = ONE
    return regs


def host_registers(host):
    return np.asarray(host, dtype=np.int64).reshape(FILTERS, TAPS, 2) << 16


def multiplier_values(regs, taps):
    values = vn_fixed.sat(vn_fixed.round_shift(regs, 16), 16)
    active = np.abs(np.arange(TAPS) - CENTER) <= int(taps) // 2
    return values * active[None, :, None]


class Butterfly:
    def __init__(self):
        self.regs = center_registers()

    def reset(self):
        self.regs = center_registers()

    def process(self, vin, ctx):
        side, incoming, front, leaving = lookahead_frame(vin.side, LOOKAHEAD)
        count = len(vin)
        out = np.zeros((count, 2, 4, 2), dtype=np.int64)
        sets = register_sets(self.regs, ctx, "bfly", center_registers, host_registers)
        if leaving:
            y = vin.data["samp"][incoming:].transpose(1, 0, 2).reshape(4, -1)
            pad_front = CENTER
            padded = np.concatenate([np.zeros((4, pad_front), np.int64), y,
                                     np.zeros((4, TAPS), np.int64)], axis=1)
            pol_re = padded[0::2]
            pol_im = padded[1::2]
            which = config_index({"commit": side["commit"][front:]}, len(sets))
            for number in np.unique(which):
                coef = multiplier_values(sets[number], ctx["blk_sets"][number]["bfly_taps"])
                vectors = np.nonzero(which == number)[0]
                first, last = vectors[0], vectors[-1] + 1
                n = (8 * np.arange(first, last)[:, None] + 2 * np.arange(4)[None, :]).reshape(-1)
                acc_re = np.zeros((2, len(n)), dtype=np.int64)
                acc_im = np.zeros((2, len(n)), dtype=np.int64)
                for out_pol in range(2):
                    for in_pol in range(2):
                        f = 2 * out_pol + in_pol
                        for k in range(TAPS):
                            c_re, c_im = coef[f, k]
                            if c_re == 0 and c_im == 0:
                                continue
                            spot = n - k + 2 * CENTER
                            d_re = pol_re[in_pol, spot]
                            d_im = pol_im[in_pol, spot]
                            acc_re[out_pol] += c_re * d_re - c_im * d_im
                            acc_im[out_pol] += c_re * d_im + c_im * d_re
                sym_re = vn_fixed.sat(vn_fixed.round_shift(acc_re, 14), 14)
                sym_im = vn_fixed.sat(vn_fixed.round_shift(acc_im, 14), 14)
                block = np.stack([sym_re, sym_im], axis=-1).reshape(2, last - first, 4, 2)
                out[front + first:front + last] = block.transpose(1, 0, 2, 3)
            self.regs = sets[int(which[-1])]
        result = Vectors(count, sym=out)
        result.side = side
        return result
