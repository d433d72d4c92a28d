"""Phase search reference and stimulus for the unit testbench.

Written from the carrier recovery section of the interface specification. The tables are
evaluated here from their formulas, independently of the RTL table generator.
"""

import math

import numpy as np

LOOKAHEAD = 8
SLOTS = 4
POLS = 2
PHASES = 64
LEVEL_UNIT = {0: 2048, 1: 916, 2: 447}
LEVELS = {0: 2, 1: 4, 2: 8}
SCALE = {0: 1024, 1: 2289, 2: 4691}
ERROR_LIMIT = 127
SUM_BITS = 21
SIDE_FIELDS = ("sor", "eor", "commit", "err", "flush", "leadin", "nvalid")


def rnd(value):
    return int(math.floor(value + 0.5))


def ru(value, shift):
    return (np.asarray(value, dtype=np.int64) + (1 << (shift - 1))) >> shift


def ra(value, shift):
    value = np.asarray(value, dtype=np.int64)
    magnitude = (np.abs(value) + (1 << (shift - 1))) >> shift
    return np.where(value < 0, -magnitude, magnitude)


def sat(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def half_width(window):
    return min(max(window, 9), 65) // 2


def quarter_turn(re, im, quadrant):
    if quadrant == 0:
        return re, im
    if quadrant == 1:
        return im, -re
    if quadrant == 2:
        return -re, -im
    return -im, re


def distances(sym, modulation, double):
    """D(k, t) for one polarization, sym is an int array of shape (n, 2)."""
    re = sym[:, 0].astype(np.int64)
    im = sym[:, 1].astype(np.int64)
    scale = SCALE[modulation]
    top = LEVELS[modulation] - 1
    out = np.zeros((len(sym), PHASES), dtype=np.int64)
    for p in range(2):
        kc = rnd(scale * math.cos(p * math.pi / 128))
        ks = rnd(scale * math.sin(p * math.pi / 128))
        v_re = ru(re * kc + im * ks, 16)
        v_im = ru(im * kc - re * ks, 16)
        for lane in range(32):
            cl = rnd(1024 * math.cos(2 * math.pi * 2 * lane / 256))
            sl = rnd(1024 * math.sin(2 * math.pi * 2 * lane / 256))
            r_re = ru(v_re * cl + v_im * sl, 10)
            r_im = ru(v_im * cl - v_re * sl, 10)
            i_re = np.clip(2 * np.floor_divide(r_re, 64) + 1, -top, top)
            i_im = np.clip(2 * np.floor_divide(r_im, 64) + 1, -top, top)
            a = np.minimum(np.abs(r_re - 32 * i_re), ERROR_LIMIT)
            b = np.minimum(np.abs(r_im - 32 * i_im), ERROR_LIMIT)
            out[:, 2 * lane + p] = a**2 + b**2
    odd = np.arange(1, PHASES, 2)
    single = ~np.repeat(np.asarray(double, dtype=bool), SLOTS)
    out[np.ix_(single, odd)] = out[np.ix_(single, odd - 1)]
    return out


def estimates(dist, halves, phases):
    """Argmin per symbol, halves and phases given per symbol."""
    n = dist.shape[0]
    # prefixes wrap at the width of the window history, their difference is still exact
    modulus = 1 << SUM_BITS
    prefix = np.vstack([np.zeros((1, PHASES), dtype=np.int64), np.cumsum(dist, axis=0) % modulus])
    result = np.zeros(n, dtype=np.int64)
    for t in range(n):
        h = halves[t]
        upper = min(t + h, n - 1)
        lower = max(t - h, 0)
        sums = (prefix[upper + 1] - prefix[lower]) % modulus
        step = PHASES // phases[t]
        allowed = sums[::step]
        result[t] = int(np.argmin(allowed)) * step
    return result


def derotate(sym, unwrapped):
    out = np.zeros_like(sym)
    for t, (re, im) in enumerate(sym):
        u_re, u_im = quarter_turn(int(re), int(im), unwrapped[t] // 64)
        m = unwrapped[t] % 64
        cd = rnd(16384 * math.cos(2 * math.pi * m / 256))
        sd = rnd(16384 * math.sin(2 * math.pi * m / 256))
        out[t, 0] = sat(ra(u_re * cd + u_im * sd, 14), 16)
        out[t, 1] = sat(ra(u_im * cd - u_re * sd, 14), 16)
    return out


class Vector:
    def __init__(self, side, sym, modulation=0, phases=8, window=9, pend=None, gap=0):
        self.side = dict(side)
        self.modulation = modulation
        self.sym = np.asarray(sym, dtype=np.int64)  # (POLS, SLOTS, 2)
        self.act = (phases, window)
        self.pend = pend if pend is not None else (phases, window)
        self.gap = gap


def side(**fields):
    base = {name: 0 for name in SIDE_FIELDS}
    base["nvalid"] = 8
    base.update(fields)
    return base


LEADIN = {name: 0 for name in SIDE_FIELDS}
LEADIN["leadin"] = 1


def run(vectors):
    """Expected output vectors for an input vector stream that starts with a record start."""
    count = len(vectors)
    copies = []
    current = (8, 9)
    for vec in vectors:
        if vec.side["commit"]:
            current = vec.pend
        elif vec.side["sor"]:
            current = vec.act
        copies.append(current)

    starts = [k for k, vec in enumerate(vectors) if vec.side["sor"]]
    segment_of = np.zeros(count, dtype=np.int64)
    for index, start in enumerate(starts):
        segment_of[start:] = index

    computed = {}
    for index, start in enumerate(starts):
        stop = starts[index + 1] if index + 1 < len(starts) else count
        seg = range(start, stop)
        modulation = vectors[start].modulation
        double = [copies[k][0] == 64 for k in seg]
        halves = np.repeat([half_width(copies[k][1]) for k in seg], SLOTS)
        phases = np.repeat([copies[k][0] for k in seg], SLOTS)
        for pol in range(POLS):
            sym = np.concatenate([vectors[k].sym[pol] for k in seg])
            est = estimates(distances(sym, modulation, double), halves, phases)
            computed[(start, pol)] = (sym, est)

    outputs = []
    last = [0] * POLS
    for k in range(count):
        if any(vectors[j].side["sor"] for j in range(max(0, k - LOOKAHEAD + 1), k + 1)):
            outputs.append({"side": dict(LEADIN), "sym": np.zeros((POLS, SLOTS, 2), np.int64),
                            "phase": np.zeros((POLS, SLOTS), np.int64),
                            "slip": np.zeros((POLS, SLOTS), np.int64)})
            continue
        if k < LOOKAHEAD:
            raise ValueError("the stream must start with a record start")
        n = k - LOOKAHEAD
        vec = vectors[n]
        start = starts[segment_of[n]]
        out = {"side": dict(vec.side), "sym": np.zeros((POLS, SLOTS, 2), np.int64),
               "phase": np.zeros((POLS, SLOTS), np.int64),
               "slip": np.zeros((POLS, SLOTS), np.int64)}
        for pol in range(POLS):
            sym, est = computed[(start, pol)]
            base = (n - start) * SLOTS
            prev = 0 if vec.side["sor"] else last[pol]
            unwrapped = []
            for s in range(SLOTS):
                q = int(est[base + s])
                d = ((q - prev + 32) % 64) - 32
                prev = (prev + d) % 256
                unwrapped.append(prev)
                valid = (not vec.side["eor"]) or (2 * s < vec.side["nvalid"])
                first = vec.side["sor"] and s == 0
                flag = abs(d) >= 16 and valid and not vec.side["flush"] and not first
                out["slip"][pol, s] = int(flag)
            last[pol] = prev
            out["phase"][pol] = np.asarray(unwrapped) * 256
            out["sym"][pol] = derotate(sym[base:base + SLOTS], unwrapped)
        outputs.append(out)
    return outputs


def qam_points(modulation, count, rng):
    levels = LEVELS[modulation]
    unit = LEVEL_UNIT[modulation]
    re = 2 * rng.integers(0, levels, count) - (levels - 1)
    im = 2 * rng.integers(0, levels, count) - (levels - 1)
    return unit * (re + 1j * im)


def impaired(modulation, count, rng, snr_db, linewidth, offset=0.0, gain=1.0):
    """Symbols with Wiener phase noise (linewidth as variance per symbol) and AWGN, the
    signal scaled by gain after the noise power is set."""
    points = qam_points(modulation, count, rng)
    power = np.mean(np.abs(points) ** 2)
    phase = offset + np.cumsum(rng.normal(0.0, math.sqrt(linewidth), count))
    noise = math.sqrt(power / 10 ** (snr_db / 10) / 2)
    sig = gain * points * np.exp(1j * phase) + noise * (rng.normal(size=count) + 1j * rng.normal(size=count))
    re = np.clip(np.round(sig.real), -8192, 8191).astype(np.int64)
    im = np.clip(np.round(sig.imag), -8192, 8191).astype(np.int64)
    return np.stack([re, im], axis=1)
