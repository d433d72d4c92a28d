import numpy as np

import vn_fixed
import vn_resampler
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


# ring limits of the kept symbols in units of A**2: QPSK keeps all, the others the diagonal rings
RING_LIMITS = {1: (6, 14), 2: (6, 14, 22, 86)}
LEVEL_UNIT = {0: 2048, 1: 916, 2: 447}
DELAY = 24


def kept_ring(energy, modulation):
    if modulation not in RING_LIMITS:
        return np.ones(np.shape(energy), dtype=bool)
    limits = [k * LEVEL_UNIT[modulation] ** 2 for k in RING_LIMITS[modulation]]
    if modulation == 1:
        return (energy < limits[0]) | (energy >= limits[1])
    return ((energy < limits[0]) | ((energy >= limits[1]) & (energy < limits[2]))
            | (energy >= limits[3]))


def fourth_power(re, im, prev_re, prev_im):
    # w4 of pairs y(t) * conj(y(t-1)), real and imaginary parts
    w1 = vn_resampler.norm16(np.stack([re * prev_re + im * prev_im, im * prev_re - re * prev_im], axis=-1))
    w1_re, w1_im = w1[..., 0], w1[..., 1]
    w2_re = vn_fixed.round_shift_half_up(w1_re * w1_re - w1_im * w1_im, 15)
    w2_im = vn_fixed.round_shift_half_up(2 * w1_re * w1_im, 15)
    return (vn_fixed.round_shift_half_up(w2_re * w2_re - w2_im * w2_im, 17),
            vn_fixed.round_shift_half_up(2 * w2_re * w2_im, 17))


class Foe:
    # the loop state lives here and carries from record to record, so calls must follow the order
    # in which vectors enter the unit

    def __init__(self):
        self.reset()

    def reset(self):
        self.theta = 0
        self.freq = 0
        self.index = 0
        self.reload = 0
        self.commits = 0
        self.copy = (0, 0)
        self.deltas = {}
        self.prev = np.zeros((2, 2), dtype=np.int64)
        self.prev_kept = np.zeros(2, dtype=bool)

    def process(self, vin, ctx):
        side = vin.side
        count = len(vin)
        sets = ctx["blk_sets"]
        modulation = int(ctx["rec_cfg"]["modulation"])
        sym = vin.data["sym"]
        out = np.zeros_like(sym)
        phase = np.zeros((count, 4), dtype=np.int64)
        slots = np.arange(4)
        freq_out = np.zeros(count, dtype=np.int64)

        # the corrections of a vector reach 24 vectors on, so blocks of 24 run at once
        for start in range(0, count, DELAY):
            stop = min(start + DELAY, count)
            freqs = np.zeros(stop - start, dtype=np.int64)
            thetas = np.zeros(stop - start, dtype=np.int64)
            copies = []
            for n in range(start, stop):
                m = self.index + n - start
                if side["sor"][n]:
                    self.commits = 0
                if side["commit"][n]:
                    self.commits += 1
                    cfg = sets[min(self.commits, len(sets) - 1)]
                elif side["sor"][n]:
                    cfg = sets[0]
                else:
                    cfg = None
                if cfg is not None:
                    self.freq = int(vn_fixed.wrap(cfg["foe_freq"], 32))
                    self.copy = (int(cfg["foe_closed"]), int(cfg["foe_gain_shift"]))
                    self.reload = m
                delta = self.deltas.pop(m - DELAY, 0)
                if cfg is None and m - DELAY >= self.reload:
                    self.freq = int(vn_fixed.wrap(self.freq + delta, 32))
                if side["sor"][n]:
                    self.theta = 0
                freqs[n - start] = self.freq
                freq_out[n] = self.freq
                thetas[n - start] = self.theta
                copies.append(self.copy)
                self.theta = (self.theta + 4 * self.freq) & 0xFFFFFFFF
            block_phase = (thetas[:, None] + slots[None, :] * freqs[:, None]) & 0xFFFFFFFF
            phase[start:stop] = block_phase
            for pol in range(2):
                out[start:stop, pol, :, 0], out[start:stop, pol, :, 1] = derotate(
                    sym[start:stop, pol, :, 0], sym[start:stop, pol, :, 1], block_phase)
            self.estimator(out[start:stop], side, start, stop, copies, modulation)
            self.index += stop - start

        result = Vectors(count, sym=out)
        result.side = vin.copy_side()
        result.data["phase"] = phase
        result.data["freq"] = freq_out
        return result

    def estimator(self, y, side, start, stop, copies, modulation):
        re = y[:, :, :, 0].astype(np.int64)
        im = y[:, :, :, 1].astype(np.int64)
        data = (side["leadin"][start:stop] == 0) & (side["flush"][start:stop] == 0)
        valid = (2 * np.arange(4)[None, :] < side["nvalid"][start:stop, None]) & data[:, None]
        kept = kept_ring(re * re + im * im, modulation) & valid[:, None, :]

        # symbol t - 1 of slot 0 is slot 3 of the vector before, except after sor
        prev_re = np.concatenate([self.prev[None, :, 0], re[:-1, :, 3]])[:, :, None]
        prev_im = np.concatenate([self.prev[None, :, 1], im[:-1, :, 3]])[:, :, None]
        prev_re = np.concatenate([prev_re, re[:, :, :3]], axis=2)
        prev_im = np.concatenate([prev_im, im[:, :, :3]], axis=2)
        prev_kept = np.concatenate([self.prev_kept[None, :], kept[:-1, :, 3]])[:, :, None]
        prev_kept = np.concatenate([prev_kept, kept[:, :, :3]], axis=2)
        pair = kept & prev_kept
        pair[:, :, 0] &= side["sor"][start:stop, None] == 0
        w_re, w_im = fourth_power(re, im, prev_re, prev_im)
        sum_re = np.where(pair, w_re, 0).sum(axis=(1, 2))
        sum_im = np.where(pair, w_im, 0).sum(axis=(1, 2))
        self.prev = np.stack([re[-1, :, 3], im[-1, :, 3]], axis=1)
        self.prev_kept = kept[-1, :, 3].copy()

        turn = vn_resampler.atan(*vn_resampler.norm16(np.stack([sum_re, sum_im], axis=1)).T)
        for k in range(stop - start):
            closed, shift = copies[k]
            if data[k] and closed:
                self.deltas[self.index + k] = (int(turn[k]) << 14) >> shift
