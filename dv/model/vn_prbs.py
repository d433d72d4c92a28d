import numpy as np

# degree and tap of x**degree + x**tap + 1
POLYNOMIALS = {
    "prbs7": (7, 6),
    "prbs15": (15, 14),
    "prbs23": (23, 18),
    "prbs31": (31, 28),
}

POLY_CODES = {"prbs7": 0, "prbs15": 1, "prbs23": 2, "prbs31": 3}
POLY_NAMES = {code: name for name, code in POLY_CODES.items()}


def poly_name(value):
    if isinstance(value, str):
        name = value.lower().replace("_", "")
        if name not in POLYNOMIALS:
            raise ValueError(f"unknown PRBS polynomial {value}")
        return name
    return POLY_NAMES[int(value)]


def prbs_bits(poly, count, seed_state=None):
    # squaring the polynomial over GF(2) spreads its taps, so the recurrence can run in blocks of
    # tap * 2**j bits once the history is long enough
    degree, tap = POLYNOMIALS[poly_name(poly)]
    if seed_state is None:
        seed = np.ones(degree, dtype=np.uint8)
    else:
        seed = np.asarray(seed_state, dtype=np.uint8) & 1
        if seed.size != degree:
            raise ValueError("PRBS seed must be degree bits")
    total = max(count, degree)
    bits = np.zeros(total + degree, dtype=np.uint8)
    bits[:degree] = seed
    position = degree

    # plain recurrence until the doubled form has enough history
    scale = 1
    while degree * scale * 2 <= 4096 and degree * scale * 2 <= total:
        scale *= 2
    warm = min(total, degree * scale)
    while position < warm:
        step = min(tap, warm - position)
        bits[position:position + step] = (
            bits[position - degree:position - degree + step]
            ^ bits[position - tap:position - tap + step])
        position += step

    long_degree = degree * scale
    long_tap = tap * scale
    while position < total:
        step = min(long_tap, total - position)
        bits[position:position + step] = (
            bits[position - long_degree:position - long_degree + step]
            ^ bits[position - long_tap:position - long_tap + step])
        position += step
    return bits[:count].copy()


def state_from_seed(poly, seed):
    degree, _ = POLYNOMIALS[poly_name(poly)]
    rng = np.random.default_rng(seed)
    while True:
        state = rng.integers(0, 2, degree, dtype=np.uint8)
        if state.any():
            return state
