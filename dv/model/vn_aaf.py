import numpy as np


DELAY = 7
ONE = 1 << 14
RATIO_ONE = 1 << 28

# h[0] to h[7] of every set, h[7] is the center tap
HALF_TAPS = np.array([
    [0, 0, 0, 0, 0, 0, 0, 16384],
    [183, 125, -607, 669, 288, -2209, 4184, 11118],
    [-125, -392, 396, 694, -1266, -947, 5130, 9404],
    [-266, 158, 672, -213, -1497, 253, 5127, 7916],
    [218, 497, 70, -936, -967, 1301, 4772, 6474],
    [363, 309, -376, -1057, -491, 1813, 4656, 5950],
    [240, -112, -735, -915, 96, 2278, 4567, 5546],
    [-81, -525, -853, -545, 699, 2604, 4358, 5070],
    [-300, -671, -751, -204, 1047, 2682, 4077, 4624],
    [-410, -671, -583, 62, 1242, 2646, 3790, 4232],
    [-455, -596, -385, 294, 1365, 2556, 3491, 3844],
    [-441, -464, -165, 502, 1440, 2424, 3171, 3450],
    [-372, -290, 60, 680, 1474, 2264, 2847, 3058],
], dtype=np.int64)
TAPS = np.concatenate([HALF_TAPS, HALF_TAPS[:, 6::-1]], axis=1)


def coefficient_set(ratio):
    ratio = int(ratio) & 0xFFFFFFFF
    if ratio <= RATIO_ONE:
        return 0
    return min(-(-ratio // (1 << 26)) - 4, 12)


def filter_samples(samples, ratio):
    samples = np.asarray(samples, dtype=np.int64)
    count = samples.shape[1]
    taps = TAPS[coefficient_set(ratio)]
    padded = np.concatenate([samples, np.zeros((4, DELAY), dtype=np.int64)], axis=1)
    z = np.zeros((4, count), dtype=np.int64)
    for j, tap in enumerate(taps):
        if tap:
            # z[t + 7] needs x[t + 7 - j]
            shift = DELAY - j
            if shift >= 0:
                z += tap * padded[:, shift:shift + count]
            elif count + shift > 0:
                z[:, -shift:] += tap * samples[:, :count + shift]
    return (z + (ONE >> 1)) >> 14


def group_counts(counts):
    # output groups trail the input by D samples, and a flush group carries the last ones
    counts = np.asarray(counts, dtype=np.int64)
    ends = np.cumsum(counts)
    starts = ends - counts
    out = np.maximum(ends - DELAY, 0) - np.maximum(starts - DELAY, 0)
    flush = min(int(ends[-1]) if len(ends) else 0, DELAY)
    return np.concatenate([out, [flush]])


def process(ingest, ratio):
    out = dict(ingest)
    out["samples"] = filter_samples(ingest["samples"], ratio)
    out["counts"] = group_counts(ingest["counts"])
    return out
