import numpy as np

import vn_config
import vn_fixed
from vn_vectors import Vectors

RATIO_FRAC = 28
STEP_MIN = 0x0A00_0000
STEP_MAX = 0x4000_0000
FLUSH_VECTORS = 11


def clamp_step(ratio):
    return min(max(int(ratio), STEP_MIN), STEP_MAX)


def valid_outputs(count, step, start=0):
    return max(0, -(-((count << RATIO_FRAC) - start) // step))


def start_position(step, blk_sets, commit_vidx=()):
    # a record closed at vector 0 starts half a symbol in
    if not blk_sets:
        return 0
    first = dict(vn_config.BLK_DEFAULTS, **settings_of(blk_sets, commit_vidx, 0))
    return step if first["timing_closed"] else 0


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
    return vn_fixed.sat(rnd(h0, 5), 13)


def process(samples, ratio, commit_vidx=(), input_error=False, blk_sets=None):
    samples = np.asarray(samples, dtype=np.int64)
    count = samples.shape[1]
    step = clamp_step(ratio)
    if blk_sets and any(blk["timing_closed"] for blk in blk_sets):
        return closed_loop(samples, step, commit_vidx, input_error, blk_sets)
    rate = open_rate(samples, step, commit_vidx, blk_sets) if blk_sets else 0
    start = start_position(step, blk_sets, commit_vidx)
    outputs = valid_outputs(count, step, start)
    data_vectors = max(1, -(-outputs // 8))
    total = data_vectors + FLUSH_VECTORS

    j = np.arange(8 * data_vectors, dtype=np.int64)
    positions = start + j * step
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

    starts = (start + np.arange(data_vectors + 1, dtype=np.int64) * 8 * step) >> RATIO_FRAC
    starts[0] = 0
    retired = np.diff(starts)
    retired[-1] = count - starts[data_vectors - 1]
    vec.data["retired"] = np.concatenate([retired, np.zeros(FLUSH_VECTORS, dtype=np.int64)])
    vec.s_min = (8 * step) >> RATIO_FRAC
    vec.step = step
    vec.start = start
    vec.data["step"] = np.where(side["flush"] == 0, step, 0)
    vec.timing = {"step": step, "integ": 0, "rate": rate}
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


# tributary pairs of the tone entries and the matrix elements each one stands for
PAIRS = ((0, 0), (1, 1), (2, 2), (3, 3), (0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3))
WEIGHTS = (1, 1, 1, 1, 2, 2, 2, 2, 2, 2)
LAG_SCALE = [0] + [int(np.floor(65536 / lag + 0.5)) for lag in range(1, 16)]
TURN_COS = np.floor(16384 * np.cos(2 * np.pi * np.arange(256) / 1024) + 0.5).astype(np.int64)
TURN_SIN = np.floor(16384 * np.sin(2 * np.pi * np.arange(256) / 1024) + 0.5).astype(np.int64)
HANDOVER = 63
HOLD = 16
CORRECTION_DELAY = 32
PROVISIONAL_DELAY = 64
PHASE_TURNS_W = 24
TARGET_W = 40
HELD_LIMIT = 3 << 29
TARGET_LOW = 0x4000
TARGET_HIGH = 0xC000
WALK_ROOM = 1 << 13


def tributary_tones(values, history):
    # T_e of each vector of a chunk, real parts in columns 0 to 9 and imaginary parts in 10 to 19
    full = np.concatenate([history, values], axis=1).astype(np.int64)
    a = full[:, 2:] - full[:, :-2]
    u_re, u_im = a[:, 1:], a[:, :-1]
    sign = np.where(np.arange(values.shape[1]) % 2 == 0, 1, -1)
    re = [((u_re[k] * u_re[l] - u_im[k] * u_im[l]) * sign).reshape(-1, 8).sum(axis=1) for k, l in PAIRS]
    im = [((u_re[k] * u_im[l] + u_im[k] * u_re[l]) * sign).reshape(-1, 8).sum(axis=1) for k, l in PAIRS]
    return np.stack(re + im, axis=1), full[:, -3:]


def wrap16(value):
    return ((value + (1 << 15)) & 0xFFFF) - (1 << 15)


def wrap(value, bits):
    return ((value + (1 << (bits - 1))) & ((1 << bits) - 1)) - (1 << (bits - 1))


def weighted_product(left, right, weights):
    # sum over e of w_e * left_e * conj(right_e) for each row of left, entries as 20 parts
    weights = np.asarray(weights, dtype=np.int64)
    a, b = left[..., :10], left[..., 10:]
    c, d = right[:10], right[10:]
    return (np.sum(weights * (a * c + b * d), axis=-1), np.sum(weights * (b * c - a * d), axis=-1))


def turn_back(index):
    # about 16384 * exp(-2j * pi * index / 1024) from the quarter-turn table
    c, s = int(TURN_COS[index % 256]), int(TURN_SIN[index % 256])
    return ((c, -s), (-s, -c), (-c, s), (s, c))[index // 256]


def angle(re, im):
    pair = norm16(np.stack([np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)], axis=-1))
    return atan(pair[..., 0], pair[..., 1])


class PullIn:
    # pull-in, handover and tracking of one record, with every setting but the loop fields taken
    # from the copy of vector 0

    def __init__(self, step, first):
        first = dict(vn_config.BLK_DEFAULTS, **first)
        self.step = step
        self.sub_log2 = int(first["timing_pull_sub_log2"])
        self.blocks = int(first["timing_pull_blocks"])
        self.lag = int(first["timing_pull_lag"])
        self.smooth_shift = int(first["timing_smooth_shift"])
        self.enable = int(first["timing_pull_enable"])
        self.closed = int(first["timing_closed"])
        self.hold = int(first["timing_hold"] and first["timing_closed"])
        self.weights = WEIGHTS[:4] + (0,) * 6 if first["timing_diagonal"] else WEIGHTS
        # the walk's end against a reference taken half a symbol in, when the record starts there,
        # with the target kept a quarter of a symbol from either end
        target = min(max(int(first["timing_target"]), TARGET_LOW), TARGET_HIGH)
        self.final = (target << 16) - (self.closed << 31)
        ramp_shift = int(first["timing_ramp_shift"])
        if ramp_shift == 0:
            clamp = int(first["timing_clamp"])
            ramp_shift = next((q for q in range(1, 32) if clamp << q >= 2 * step), 31)
        self.ramp = 1 << (32 - ramp_shift)
        self.pull = self.blocks << self.sub_log2
        self.handover = self.pull + HANDOVER

        # provisional rate from sub-blocks a and 0, acting from vector v_p, and the first
        # sub-block of the residual rate. A record whose loop is open at vector 0 takes the rate
        # from the lag sum over the whole pull-in, and every sub-block lies before v_p.
        self.lag_a = (self.lag + 1) >> 1
        if self.closed:
            self.provisional_start = ((self.lag_a + 1) << self.sub_log2) + PROVISIONAL_DELAY
            self.residual_first = self.lag_a + 1 + -(-PROVISIONAL_DELAY >> self.sub_log2)
        else:
            self.provisional_start = self.pull
            self.residual_first = 0
        self.smooth = np.zeros(20, dtype=np.int64)
        self.block = np.zeros(20, dtype=np.int64)
        self.sums = []
        self.provisional = 0
        self.residual = 0
        self.rate = 0
        self.reference = None
        self.goal = 0
        self.end = 0
        self.integ = 0
        self.room = True

    def lag_rate(self, pairs, lag):
        re = im = 0
        for b, c in pairs:
            part = weighted_product(self.sums[b], self.sums[c], self.weights)
            re, im = re + int(part[0]), im + int(part[1])
        rho = int(angle(re, im)) if self.enable else 0
        return (rho * LAG_SCALE[lag]) >> self.sub_log2

    def form_provisional(self):
        self.provisional = self.lag_rate([(self.lag_a, 0)], self.lag_a)

    def form_reference(self):
        sums = np.array(self.sums)
        first = self.residual_first + self.lag
        pairs = [(b, b - self.lag) for b in range(first, self.blocks)]
        self.residual = self.lag_rate(pairs, self.lag) if pairs else 0
        self.rate = self.provisional + self.residual

        total = np.zeros(20, dtype=np.int64)
        for b, index in self.turn_indices():
            w_re, w_im = turn_back(index)
            z_re, z_im = sums[b][:10], sums[b][10:]
            total += np.concatenate([z_re * w_re - z_im * w_im, z_re * w_im + z_im * w_re])
        self.reference = norm16(total)

    def turn_indices(self):
        # table index of each sub-block's turn back to vector 0, by the rate up to v_p and the
        # residual after it, leaving out a sub-block that holds v_p
        v_p = self.provisional_start
        indices = []
        for b in range(len(self.sums)):
            centre = (2 * b + 1) * (1 << self.sub_log2) - 1
            if (b + 1) << self.sub_log2 <= v_p:
                phase = (self.rate * centre) % (1 << 33)
            elif b << self.sub_log2 >= v_p:
                phase = (2 * self.provisional * v_p + self.residual * centre) % (1 << 33)
            else:
                continue
            indices.append((b, ((phase + (1 << 22)) >> 23) % 1024))
        return indices

    def detect(self, first, tones):
        # phase of every vector of a chunk from the smoother before it, then the smoother and the
        # pull-in sums with its tones
        before = np.zeros_like(tones)
        for k, tone in enumerate(tones):
            n = first + k
            before[k] = self.smooth
            self.smooth = self.smooth - (self.smooth >> self.smooth_shift) + tone
            if n < self.pull:
                self.block = self.block + tone
                if (n + 1) % (1 << self.sub_log2) == 0:
                    self.sums.append(norm16(self.block))
                    self.block = np.zeros(20, dtype=np.int64)
                    if self.closed and len(self.sums) == self.lag_a + 1:
                        self.form_provisional()
                if n + 1 == self.pull:
                    self.form_reference()
        if self.reference is None or first + len(tones) <= self.handover:
            return np.zeros(len(tones), dtype=np.int64)
        return angle(*weighted_product(norm16(before), self.reference, self.weights))

    def update(self, n, now, cfg):
        clamp = int(cfg["timing_clamp"])

        def lim(value):
            return min(max(value, -clamp), clamp)

        if n < self.handover:
            if n < self.provisional_start - CORRECTION_DELAY or not cfg["timing_closed"]:
                return 0
            return lim((-self.provisional * self.step) >> 34)
        if n == self.handover:
            middle = n - (1 << self.smooth_shift)
            predicted = self.provisional * min(middle, self.provisional_start) + self.residual * middle
            p = wrap(predicted >> 16, PHASE_TURNS_W)
            self.goal = wrap(p + wrap16(now - p), PHASE_TURNS_W) << 16
            # a held record walks back only from beyond three eighths of a turn
            self.end = min(max(self.goal, -HELD_LIMIT), HELD_LIMIT) if self.hold else self.final
            self.integ = lim((-self.rate * self.step) >> 34) if cfg["timing_closed"] else 0
            return self.integ
        error = 0
        if n >= self.handover + HOLD:
            # the walk waits while the loop lags it by an eighth of a turn or more
            if self.room:
                step = min(max(wrap(self.end - self.goal, TARGET_W), -self.ramp), self.ramp)
                self.goal = wrap(self.goal + step, TARGET_W)
            lag = wrap16((self.goal >> 16) - now)
            self.room = abs(lag) < WALK_ROOM
            error = lag << 12
        if not cfg["timing_closed"]:
            self.integ = 0
            return 0
        self.integ = lim(self.integ + (error >> int(cfg["timing_ki_shift"])))
        return lim((error >> int(cfg["timing_kp_shift"])) + self.integ)


def settings_of(blk_sets, commit_vidx, vector):
    return blk_sets[min(sum(1 for index in commit_vidx if index <= vector), len(blk_sets) - 1)]


def open_rate(samples, step, commit_vidx, blk_sets):
    # the pull-in of a record whose loop stays open still forms its rate (TIMING_RATE)
    count = samples.shape[1]
    loop = PullIn(step, settings_of(blk_sets, commit_vidx, 0))
    start = start_position(step, blk_sets, commit_vidx)
    vectors = min(loop.pull, max(0, ((count << RATIO_FRAC) - start - 1) // (8 * step)))
    if vectors < loop.pull:
        return 0
    positions = start + np.arange(8 * vectors, dtype=np.int64) * step
    last_sample = min(int(positions[-1] >> RATIO_FRAC) + 3, count)
    values = interpolate(samples[:, :last_sample], positions)
    tones, _ = tributary_tones(values, np.zeros((4, 3), dtype=np.int64))
    loop.detect(0, tones)
    return loop.rate


def closed_loop(samples, step, commit_vidx, input_error, blk_sets):
    count = samples.shape[1]
    first = blk_sets[0]
    margin = int(first["timing_clamp"]) if first["timing_closed"] else 0
    s_min = max(step - margin, STEP_MIN) >> 25

    loop = PullIn(step, settings_of(blk_sets, commit_vidx, 0))
    position = start_position(step, blk_sets, commit_vidx)
    steps, starts, blocks = [], [], []
    corrections = {}
    history = np.zeros((4, 3), dtype=np.int64)
    last_integ = 0
    n = 0
    while True:
        # steps of the next 32 vectors are known from the corrections of the 32 before them
        chunk_steps, chunk_starts = [], []
        chunk_position = position
        for k in range(n, n + CORRECTION_DELAY):
            if k > 0 and (chunk_position >> RATIO_FRAC) >= count:
                break
            if k < CORRECTION_DELAY:
                s_k = step
            else:
                s_k = min(max(step + corrections.get(k - CORRECTION_DELAY, 0), s_min << 25), STEP_MAX)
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
        blocks.append(values.reshape(4, chunk, 8).transpose(1, 0, 2))
        steps += chunk_steps
        starts += chunk_starts

        # detector and loop filter over the vectors of the chunk that are not the last
        tones, history = tributary_tones(values, history)
        ends = (np.array(chunk_starts, dtype=np.int64) + 8 * np.array(chunk_steps)) >> RATIO_FRAC
        used = int(np.sum(ends < count))
        phases = loop.detect(n, tones[:used])
        for k in range(used):
            vector = n + k
            corrections[vector] = loop.update(vector, int(phases[k]), settings_of(blk_sets, commit_vidx, vector))
        if used:
            last_integ = loop.integ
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
    whole[0] = 0
    retired = np.diff(whole)
    retired[-1] = count - whole[data_vectors - 1]
    vec.data["retired"] = np.concatenate([retired, np.zeros(FLUSH_VECTORS, dtype=np.int64)])
    vec.data["step"] = np.concatenate([steps, np.zeros(FLUSH_VECTORS, dtype=np.int64)])
    vec.s_min = s_min
    vec.step = step
    vec.start = int(starts[0])
    vec.timing = {"step": int(steps[-1]), "integ": int(last_integ), "rate": int(loop.rate)}
    return vec
