import numpy as np

import vn_fixed
from vn_mimo import ACC_W, FilterRun, active_taps, sample_window
from vn_vectors import Vectors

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


# tap 15 of h_xx, h_xy, h_yx and h_yy for the initial states of the acquisition attempts
HALF = 759250125
INITIAL = {
    0: ((ONE, 0), (0, 0), (0, 0), (ONE, 0)),
    1: ((HALF, 0), (HALF, 0), (-HALF, 0), (HALF, 0)),
    2: ((HALF, 0), (0, HALF), (0, HALF), (HALF, 0)),
    3: ((HALF, 0), (-HALF, 0), (HALF, 0), (HALF, 0)),
    4: ((HALF, 0), (0, -HALF), (0, -HALF), (HALF, 0)),
}
AUTO = 4


def initial_registers(code):
    regs = np.zeros((FILTERS, TAPS, 2), dtype=np.int64)
    regs[:, CENTER] = INITIAL.get(int(code), INITIAL[0])
    return regs


def host_registers(host):
    return np.asarray(host, dtype=np.int64).reshape(FILTERS, TAPS, 2) << 16


def multiplier_values(regs, taps):
    values = vn_fixed.sat(vn_fixed.round_shift(regs, 16), 16)
    return values * active_taps(TAPS, CENTER, taps)[None, :, None]


class Butterfly:
    NAME = "bfly"
    LOOKAHEAD = LOOKAHEAD
    HOST_KEY = "bfly"
    TAPS_KEY = "bfly_taps"
    FIELD = "sym"

    def __init__(self):
        self.regs = center_registers()

    def reset(self):
        self.regs = center_registers()

    @staticmethod
    def center():
        return center_registers()

    def start_registers(self, settings):
        # the automatic mode starts a record from the initial state of attempt 0
        if int(settings["adapt_mode"]) == AUTO:
            return initial_registers(settings["acq_initial"][0])
        return self.center()

    @staticmethod
    def initial(code):
        return initial_registers(code)

    @staticmethod
    def tap_count(settings, stage):
        if int(settings["adapt_mode"]) == AUTO and 1 <= stage <= 3:
            return int(settings["acq_bfly_taps"])
        return int(settings["bfly_taps"])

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
        return active_taps(TAPS, CENTER, taps)[None, :, None]

    @staticmethod
    def direct_write(regs, value):
        # the singularity guard writes h_yx and h_yy
        out = regs.copy()
        out[2:4] = np.asarray(value).reshape(2, TAPS, 2)
        return out

    @staticmethod
    def empty_output(count):
        return Vectors(count, sym=np.zeros((count, 2, 4, 2), dtype=np.int64))

    @classmethod
    def filter(cls, run, first, last, coef):
        acc_re, acc_im = cls.accumulate(run, first, last, coef)
        sym_re = vn_fixed.sat(vn_fixed.round_shift(acc_re, 14), 14)
        sym_im = vn_fixed.sat(vn_fixed.round_shift(acc_im, 14), 14)
        return np.stack([sym_re, sym_im], axis=-1)

    @staticmethod
    def accumulate(run, first, last, coef):
        # output slot s of vector v is the filter output at sample 8 v + 2 s
        y = sample_window(run.vin, run.incoming, 8 * first - CENTER, 8 * last + CENTER)
        pol_re, pol_im = y[0::2], y[1::2]
        vectors = last - first
        c = coef.reshape(-1, 2, 2, TAPS, 2)
        if c.shape[0] == 1:
            acc_re = np.zeros((2, 4 * vectors), dtype=np.result_type(coef, y))
            acc_im = np.zeros((2, 4 * vectors), dtype=np.result_type(coef, y))
            for out_pol in range(2):
                for in_pol in range(2):
                    for k in range(TAPS):
                        c_re, c_im = c[0, out_pol, in_pol, k]
                        if c_re == 0 and c_im == 0:
                            continue
                        spot = slice(2 * CENTER - k, 2 * CENTER - k + 8 * vectors, 2)
                        d_re = pol_re[in_pol, spot]
                        d_im = pol_im[in_pol, spot]
                        acc_re[out_pol] += c_re * d_re - c_im * d_im
                        acc_im[out_pol] += c_re * d_im + c_im * d_re
            acc_re = acc_re.reshape(2, vectors, 4).transpose(1, 0, 2)
            acc_im = acc_im.reshape(2, vectors, 4).transpose(1, 0, 2)
        else:
            spot = (8 * np.arange(vectors)[:, None, None] + 2 * np.arange(4)[None, :, None]
                    + 2 * CENTER - np.arange(TAPS)[None, None, :])
            d_re, d_im = pol_re[:, spot], pol_im[:, spot]
            c_re, c_im = c[..., 0], c[..., 1]
            acc_re = np.einsum("vpqk,qvsk->vps", c_re, d_re) - np.einsum("vpqk,qvsk->vps", c_im, d_im)
            acc_im = np.einsum("vpqk,qvsk->vps", c_re, d_im) + np.einsum("vpqk,qvsk->vps", c_im, d_re)
        return acc_re, acc_im

    def start(self, vin, ctx):
        return FilterRun(self, vin, ctx)

    def process(self, vin, ctx, events=()):
        run = self.start(vin, ctx)
        for vidx, kind, value in events:
            run.add_event(vidx, kind, value)
        return run.finish()
