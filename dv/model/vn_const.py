import numpy as np

MODULATIONS = {"qpsk": 0, "qam16": 1, "qam64": 2}
MOD_NAMES = {code: name for name, code in MODULATIONS.items()}

# bits per dimension and level unit A of the 14- and 16-bit symbol domains
BITS_PER_DIM = {"qpsk": 1, "qam16": 2, "qam64": 3}
LEVEL_UNIT = {"qpsk": 2048, "qam16": 916, "qam64": 447}


def mod_name(value):
    if isinstance(value, str):
        name = value.lower().replace("-", "").replace("_", "")
        if name not in MODULATIONS:
            raise ValueError(f"unknown modulation {value}")
        return name
    return MOD_NAMES[int(value)]


def bits_per_symbol(modulation):
    return 2 * BITS_PER_DIM[mod_name(modulation)]


def gray_to_level(gray, bits):
    gray = np.asarray(gray, dtype=np.int64)
    level = gray.copy()
    shift = 1
    while shift < bits:
        level ^= level >> shift
        shift <<= 1
    return level


def level_to_gray(level):
    level = np.asarray(level, dtype=np.int64)
    return level ^ (level >> 1)


def map_bits(bits, modulation):
    name = mod_name(modulation)
    per_dim = BITS_PER_DIM[name]
    width = 2 * per_dim
    count = len(bits) // width
    groups = np.asarray(bits[:count * width], dtype=np.int64).reshape(count, width)
    weights = 1 << np.arange(per_dim - 1, -1, -1)
    i_word = groups[:, :per_dim] @ weights
    q_word = groups[:, per_dim:] @ weights
    levels = 1 << per_dim
    i_level = 2 * gray_to_level(i_word, per_dim) - (levels - 1)
    q_level = 2 * gray_to_level(q_word, per_dim) - (levels - 1)
    return i_level, q_level


def mean_energy(modulation):
    levels = 1 << BITS_PER_DIM[mod_name(modulation)]
    amplitudes = np.arange(-(levels - 1), levels, 2)
    return 2 * np.mean(amplitudes.astype(float) ** 2)
