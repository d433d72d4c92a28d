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


def process(samples, ratio, commit_vidx=(), input_error=False, blk_sets=None):
    samples = np.asarray(samples, dtype=np.int64)
    count = samples.shape[1]
    step = clamp_step(ratio)
    if blk_sets and any(blk["timing_closed"] for blk in blk_sets):
        return closed_loop(samples, step, commit_vidx, input_error, blk_sets)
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
    vec.data["step"] = np.where(side["flush"] == 0, step, 0)
    vec.timing = {"step": step, "integ": 0}
    return vec


# arctangent shared by the timing loop and the frequency estimator, full turn 2**16
ATAN_STEPS = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81]


def atan(x, y):
    x = np.asarray(x, dtype=np.int64).copy()
    y = np.asarray(y, dtype=np.int64).copy()
    zero = (x == 0) & (y == 0)
    left = x < 0
    x = np.where(left, -x - 1, x)
    y = np.where(left, -y - 1, y)
    z = np.where(left, (1 << 19) + 8, 8)
    for i, angle in enumerate(ATAN_STEPS):
        up = y >= 0
        x, y, z = (np.where(up, x + (y >> i), x - (y >> i)), np.where(up, y - (x >> i), y + (x >> i)),
                   np.where(up, z + angle, z - angle) & 0xFFFFF)
    return np.where(zero, 0, vn_fixed.wrap(z >> 4, 16))


def width(values):
    # two's complement width of each value
    values = np.asarray(values, dtype=np.int64)
    magnitude = np.where(values < 0, -values - 1, values)
    return np.frexp(magnitude.astype(float))[1] + 1


def norm16(values):
    # one shift for each row, so that its widest value takes exactly 16 bits
    values = np.asarray(values, dtype=np.int64)
    shift = np.max(width(values), axis=-1, keepdims=True) - 16
    return np.where(shift > 0, values >> np.maximum(shift, 0), values << np.maximum(-shift, 0))


def timing_tones(x, history):
    # T_pq of each vector for pq = xx, xy, yx, yy, real and imaginary parts as 8 columns
    full = np.concatenate([history, x], axis=-1)
    now, one, two, three = full[..., 3:], full[..., 2:-1], full[..., 1:-2], full[..., :-3]
    u_re = now.real - one.imag - two.real + three.imag
    u_im = now.imag + one.real - two.imag - three.real
    l_re = now.real + one.imag - two.real - three.imag
    l_im = now.imag - one.real - two.imag + three.real
    u_re, u_im, l_re, l_im = (part.astype(np.int64) for part in (u_re, u_im, l_re, l_im))
    sign = np.where(np.arange(x.shape[-1]) % 2 == 0, 1, -1)
    columns = []
    for p in range(2):
        for q in range(2):
            re = (u_re[p] * l_re[q] + u_im[p] * l_im[q]) * sign
            im = (u_im[p] * l_re[q] - u_re[p] * l_im[q]) * sign
            columns += [re.reshape(-1, 8).sum(axis=1), im.reshape(-1, 8).sum(axis=1)]
    return np.stack(columns, axis=1)


def timing_errors(smooth):
    # E for each row of smoothed tones (xx, xy, yx, yy as re, im pairs)
    g = norm16(smooth)
    det_re = g[:, 0] * g[:, 6] - g[:, 1] * g[:, 7] - (g[:, 2] * g[:, 4] - g[:, 3] * g[:, 5])
    det_im = g[:, 0] * g[:, 7] + g[:, 1] * g[:, 6] - (g[:, 2] * g[:, 5] + g[:, 3] * g[:, 4])
    det = norm16(np.stack([det_re, det_im], axis=1))
    return -atan(det[:, 0], det[:, 1]) * (1 << 11)


def closed_loop(samples, step, commit_vidx, input_error, blk_sets):
    count = samples.shape[1]
    first = blk_sets[0]
    margin = int(first["timing_clamp"]) if first["timing_closed"] else 0
    s_min = max(step - margin, STEP_MIN) >> 25

    position = 0
    steps, starts, blocks = [], [], []
    corrections = {}
    smooth = [0] * 8
    history = np.zeros((2, 3), dtype=complex)
    integ = 0
    last_integ = 0
    n = 0
    while True:
        # steps of the next 32 vectors are known from the corrections of the 32 before them
        chunk_steps, chunk_starts = [], []
        chunk_position = position
        for k in range(n, n + 32):
            if k > 0 and (chunk_position >> RATIO_FRAC) >= count:
                break
            if k < 32:
                s_k = step
            else:
                s_k = min(max(step + corrections.get(k - 32, 0), s_min << 25), STEP_MAX)
            chunk_steps.append(s_k)
            chunk_starts.append(chunk_position)
            chunk_position += 8 * s_k
        if not chunk_steps:
            break
        chunk = len(chunk_steps)
        offsets = np.arange(8, dtype=np.int64)
        positions = np.array(chunk_starts, dtype=np.int64)[:, None] + offsets[None, :] * np.array(chunk_steps)[:, None]
        # only the input samples around the chunk, so a block costs the same anywhere in the record
        first_sample = max(int(positions[0, 0] >> RATIO_FRAC) - 1, 0)
        last_sample = min(int(positions[-1, -1] >> RATIO_FRAC) + 3, count)
        window = samples[:, first_sample:last_sample]
        values = interpolate(window, positions.reshape(-1) - (first_sample << RATIO_FRAC))
        values[:, (positions.reshape(-1) >> RATIO_FRAC) >= count] = 0
        values = values.reshape(4, chunk, 8)
        blocks.append(values.transpose(1, 0, 2))
        steps += chunk_steps
        starts += chunk_starts

        # detector over the vectors of the chunk that are not the last
        x = (values[0::2] + 1j * values[1::2]).reshape(2, chunk * 8)
        tones = timing_tones(x, history)
        history = np.concatenate([history, x], axis=-1)[:, -3:]
        ends = (np.array(chunk_starts, dtype=np.int64) + 8 * np.array(chunk_steps)) >> RATIO_FRAC
        used = int(np.sum(ends < count))
        rows = np.zeros((used, 8), dtype=np.int64)
        for k in range(used):
            smooth = [value - (value >> 4) + int(tones[k, part]) for part, value in enumerate(smooth)]
            rows[k] = smooth
        errors = timing_errors(rows) if used else []

        # loop filter with the settings copy of each vector
        for k in range(used):
            vector = n + k
            cfg = blk_sets[min(sum(1 for index in commit_vidx if index <= vector), len(blk_sets) - 1)]
            if cfg["timing_closed"]:
                error = int(errors[k])
                clamp = int(cfg["timing_clamp"])
                integ = min(max(integ + (error >> int(cfg["timing_ki_shift"])), -clamp), clamp)
                corrections[vector] = min(max((error >> int(cfg["timing_kp_shift"])) + integ, -clamp), clamp)
            else:
                integ = 0
                corrections[vector] = 0
        if used:
            last_integ = integ
        position = chunk_position
        n += chunk

    data_vectors = len(steps)
    total = data_vectors + FLUSH_VECTORS
    samp = np.zeros((total, 4, 8), dtype=np.int64)
    samp[:data_vectors] = np.concatenate(blocks)
    vec = Vectors(total, samp=samp)
    side = vec.side
    starts = np.array(starts, dtype=np.int64)
    steps = np.array(steps, dtype=np.int64)
    valid = ((starts[:, None] + np.arange(8)[None, :] * steps[:, None]) >> RATIO_FRAC) < count
    side["sor"][0] = 1
    side["nvalid"][:data_vectors] = valid.sum(axis=1)
    side["eor"][data_vectors - 1] = 1
    side["err"][data_vectors - 1] = int(bool(input_error))
    side["flush"][data_vectors:] = 1
    for index in commit_vidx:
        if not 0 <= index < data_vectors:
            raise ValueError(f"commit vector {index} outside the data vectors 0..{data_vectors - 1}")
        side["commit"][index] = 1

    whole = np.concatenate([starts, [starts[-1] + 8 * steps[-1]]]) >> RATIO_FRAC
    retired = np.diff(whole)
    retired[-1] = count - whole[data_vectors - 1]
    vec.data["retired"] = np.concatenate([retired, np.zeros(FLUSH_VECTORS, dtype=np.int64)])
    vec.data["step"] = np.concatenate([steps, np.zeros(FLUSH_VECTORS, dtype=np.int64)])
    vec.s_min = s_min
    vec.step = step
    vec.timing = {"step": int(steps[-1]), "integ": int(last_integ)}
    return vec
