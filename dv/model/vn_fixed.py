import numpy as np


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return np.clip(np.asarray(value, dtype=np.int64), low, high)


# ties away from zero
def round_shift(value, shift):
    value = np.asarray(value, dtype=np.int64)
    if shift <= 0:
        return value << (-shift)
    half = np.int64(1) << (shift - 1)
    magnitude = (np.abs(value) + half) >> shift
    return np.where(value < 0, -magnitude, magnitude)


# ties toward plus infinity
def round_shift_half_up(value, shift):
    value = np.asarray(value, dtype=np.int64)
    if shift <= 0:
        return value << (-shift)
    return (value + (np.int64(1) << (shift - 1))) >> shift


def wrap(value, width):
    value = np.asarray(value, dtype=np.int64)
    mask = (np.int64(1) << width) - 1
    value = value & mask
    return np.where(value >= (np.int64(1) << (width - 1)), value - (np.int64(1) << width), value)

