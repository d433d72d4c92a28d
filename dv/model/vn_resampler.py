import numpy as np

import vn_fixed
from vn_vectors import Vectors

RATIO_FRAC = 28
STEP_MIN = 0x0A00_0000
STEP_MAX = 0x4000_0000
FLUSH_VECTORS = 11
SAMP_W = 12


def clamp_step(ratio):
    return min(max(int(ratio), STEP_MIN), STEP_MAX)


def valid_outputs(count, step):
    return -(-(count << RATIO_FRAC) // step)


def interpolate(samples, positions):
    samples = np.asarray(samples, dtype=np.int64)
    count = samples.shape[-1]
    index = positions >> RATIO_FRAC
    frac = (positions >> (RATIO_FRAC - 12)) & 0xFFF
    padded = np.concatenate(
        [np.zeros(samples.shape[:-1] + (2,), dtype=np.int64), samples,
         np.zeros(samples.shape[:-1] + (3,), dtype=np.int64)], axis=-1)

    def tap(offset):
        spot = np.clip(index + offset, -2, count + 2) + 2
        return padded[..., spot]

    before, here, after, beyond = tap(-1), tap(0), tap(1), tap(2)
    d0 = 2 * here
    d1 = after - before
    d2 = 2 * before - 5 * here + 4 * after - beyond
    d3 = -before + 3 * here - 3 * after + beyond
    rnd = vn_fixed.round_shift_half_up
    h2 = 16 * d2 + rnd(d3 * frac, 8)
    h1 = 16 * d1 + rnd(h2 * frac, 12)
    h0 = 16 * d0 + rnd(h1 * frac, 12)
    return vn_fixed.sat(rnd(h0, 5), SAMP_W)


def process(samples, ratio, commit_vidx=(), input_error=False):
    samples = np.asarray(samples, dtype=np.int64)
    count = samples.shape[1]
    step = clamp_step(ratio)
    outputs = valid_outputs(count, step)
    data_vectors = max(1, -(-outputs // 8))
    total = data_vectors + FLUSH_VECTORS

    j = np.arange(8 * data_vectors, dtype=np.int64)
    positions = j * step
    values = interpolate(samples, positions)
    values[:, j >= outputs] = 0
    samp = np.zeros((total, 4, 8), dtype=np.int64)
    samp[:data_vectors] = values.reshape(4, data_vectors, 8).transpose(1, 0, 2)

    vec = Vectors(total, samp=samp)
    side = vec.side
    side["sor"][0] = 1
    side["nvalid"][:data_vectors] = 8
    side["eor"][data_vectors - 1] = 1
    side["nvalid"][data_vectors - 1] = outputs - 8 * (data_vectors - 1)
    side["err"][data_vectors - 1] = int(bool(input_error))
    side["flush"][data_vectors:] = 1
    for index in commit_vidx:
        if not 0 <= index < data_vectors:
            raise ValueError(f"commit vector {index} outside the data vectors 0..{data_vectors - 1}")
        side["commit"][index] = 1

    starts = (np.arange(data_vectors + 1, dtype=np.int64) * 8 * step) >> RATIO_FRAC
    retired = np.diff(starts)
    retired[-1] = count - starts[data_vectors - 1]
    vec.data["retired"] = np.concatenate([retired, np.zeros(FLUSH_VECTORS, dtype=np.int64)])
    vec.s_min = (8 * step) >> RATIO_FRAC
    vec.step = step
    return vec
