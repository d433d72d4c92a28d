import numpy as np

import vn_fixed
from vn_vectors import Vectors


def rnd_table(values):
    return np.floor(np.asarray(values) + 0.5).astype(np.int64)


FINE = np.arange(256)
COS_TABLE = rnd_table(16384 * np.cos(2 * np.pi * FINE / 1024))
SIN_TABLE = rnd_table(16384 * np.sin(2 * np.pi * FINE / 1024))


def quarter_turn(re, im, quadrant):
    quadrant = np.asarray(quadrant) & 3
    out_re = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [re, im, -re], -im)
    out_im = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [im, -re, -im], re)
    return out_re, out_im


def derotate(re, im, phase):
    index = ((phase + (1 << 21)) >> 22) & 1023
    u_re, u_im = quarter_turn(re, im, index >> 8)
    c = COS_TABLE[index & 255]
    s = SIN_TABLE[index & 255]
    y_re = vn_fixed.sat(vn_fixed.round_shift(u_re * c + u_im * s, 14), 14)
    y_im = vn_fixed.sat(vn_fixed.round_shift(u_im * c - u_re * s, 14), 14)
    return y_re, y_im


class Foe:
    def __init__(self):
        self.theta = 0
        self.freq = 0

    def reset(self):
        self.theta = 0
        self.freq = 0

    def process(self, vin, ctx):
        side = vin.side
        count = len(vin)
        freqs = np.zeros(count, dtype=np.int64)
        thetas = np.zeros(count, dtype=np.int64)
        theta, freq = self.theta, self.freq
        sets = ctx["blk_sets"]
        commits = 0
        for n in range(count):
            if side["commit"][n]:
                commits += 1
                freq = int(vn_fixed.wrap(sets[min(commits, len(sets) - 1)]["foe_freq"], 32))
            elif side["sor"][n]:
                freq = int(vn_fixed.wrap(sets[0]["foe_freq"], 32))
            if side["sor"][n]:
                theta = 0
            freqs[n] = freq
            thetas[n] = theta
            theta = (theta + 4 * freq) & 0xFFFFFFFF
        self.theta, self.freq = theta, freq
        phase = (thetas[:, None] + np.arange(4)[None, :] * freqs[:, None]) & 0xFFFFFFFF
        sym = vin.data["sym"]
        out = np.zeros_like(sym)
        for pol in range(2):
            out[:, pol, :, 0], out[:, pol, :, 1] = derotate(sym[:, pol, :, 0], sym[:, pol, :, 1], phase)
        result = Vectors(count, sym=out)
        result.side = vin.copy_side()
        result.data["phase"] = phase
        return result
