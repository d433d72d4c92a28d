import functools

import numpy as np

import vn_mimo
import vn_resampler
import vn_twin_cal

STEPS = 64
UNIT = 1 << 14
TURN = 1 << 16
LOAD_GAP = 32
NO_LIMIT = 1 << 62


def rnd(value, shift):
    # nearest, ties away from zero
    if shift <= 0:
        return value
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return -magnitude if value < 0 else magnitude


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


@functools.lru_cache(maxsize=None)
def table():
    # FD[d + STEPS][k], 1.0 is 2**14
    rows = []
    for step in range(-STEPS, STEPS + 1):
        taps = vn_twin_cal.table_entry(step) * UNIT
        rows.append([int(np.copysign(np.floor(abs(tap) + 0.5), tap)) for tap in taps])
    return np.array(rows, dtype=np.int64)


def delay_taps(d):
    return table()[d + STEPS]


def image(index, cross, gain):
    # MIMO registers of the first stage from the table indices and factors of both polarizations
    regs = np.zeros((16, vn_mimo.TAPS), dtype=np.int64)
    for pol in range(2):
        i, q = 2 * pol, 2 * pol + 1
        d = index[pol]
        regs[4 * i + i] = delay_taps(d) << 16
        regs[4 * q + q] = np.clip(delay_taps(-d) * gain[pol] * 4, -(1 << 31), (1 << 31) - 1)
        regs[4 * q + i] = np.clip(-delay_taps(d) * cross[pol] * 4, -(1 << 31), (1 << 31) - 1)
    return regs


def vector_tones(samples):
    # diagonal tone entries of every data vector (real, imaginary) and the sample power of every
    # tributary, from the resampler's output with no history before the record
    samples = np.asarray(samples, dtype=np.int64)
    entries, _ = vn_resampler.tributary_tones(samples, np.zeros((4, 3), dtype=np.int64))
    power = (samples.reshape(4, -1, 8) ** 2).sum(axis=2).T
    return entries[:, 0:4], entries[:, 10:14], power


def skew_load(start, settings):
    # vector of the skew load of a run entered at start
    return start + (int(settings["cal_tone_blocks"]) << int(settings["cal_tone_log2"])) - 1 + LOAD_GAP


def run_end(w, settings):
    # vector at which stage 1 follows the imbalance blocks of a load at w
    return w + int(settings["cal_iq_blocks"]) * ((1 << int(settings["cal_iq_log2"])) + LOAD_GAP - 1)


def read_skew(tones_re, tones_im, power, start, settings):
    # tone blocks from vector start; None when the record ends first
    size = 1 << int(settings["cal_tone_log2"])
    blocks = int(settings["cal_tone_blocks"])
    if start + blocks * size > len(tones_re):
        return None
    s_re, s_im, q_sum = [0, 0], [0, 0], [0, 0]
    for block in range(blocks):
        lo, hi = start + block * size, start + (block + 1) * size
        a_re = tones_re[lo:hi].sum(axis=0)
        a_im = tones_im[lo:hi].sum(axis=0)
        p = power[lo:hi].sum(axis=0)
        for pol in range(2):
            i, q = 2 * pol, 2 * pol + 1
            values = np.array([a_re[i], a_im[i], a_re[q], a_im[q], p[i], p[q]], dtype=np.int64)
            ai_re, ai_im, aq_re, aq_im, pi, pq = (int(v) for v in vn_resampler.norm16(values))
            s_re[pol] += ai_re * aq_re + ai_im * aq_im
            s_im[pol] += ai_im * aq_re - ai_re * aq_im
            q_sum[pol] += pi * pq

    tone_min = int(settings["cal_tone_min"])
    alias_skew = int(settings["cal_alias_skew"])
    phi, weak, candidate = [0, 0], [False, False], [False, False]
    for pol in range(2):
        phase = int(vn_resampler.angle(s_re[pol], s_im[pol]))
        high, low = max(abs(s_re[pol]), abs(s_im[pol])), min(abs(s_re[pol]), abs(s_im[pol]))
        magnitude = high + low // 2
        weak[pol] = magnitude * (1 << 12) <= tone_min * q_sum[pol]
        phi[pol] = 0 if weak[pol] else phase
        candidate[pol] = not weak[pol] and abs(phi[pol]) > 256 * alias_skew
    return {"phi": phi, "weak": weak, "candidate": candidate, "end": start + blocks * size - 1,
            "sums": (s_re, s_im, q_sum)}


def alias_list(phi, candidate):
    found = [pol for pol in range(2) if candidate[pol]]
    if len(found) < 2:
        return [()] + [(pol,) for pol in found]
    first = 0 if abs(phi[0]) >= abs(phi[1]) else 1
    return [(), (first,), (1 - first,), (0, 1)]


def loaded_skew(phi, flips):
    # the read skew itself unless flipped to the candidate a symbol away
    out = []
    for pol in range(2):
        value = phi[pol]
        if pol in flips:
            value = value - TURN if value > 0 else value + TURN
        out.append(value)
    return out


def exponent(power):
    # log2 of the power, rounded by comparison with 1.421875 times the leading power of two
    top = power.bit_length() - 1
    return top + 1 if power >= 182 << (top - 7) else top


def nudge(cross, gain, y_i, y_q, shift):
    # one imbalance block of one polarization, 14-bit first-stage outputs
    y_i = np.asarray(y_i, dtype=np.int64)
    y_q = np.asarray(y_q, dtype=np.int64)
    r = int(np.sum(y_i * y_q))
    p_i = int(np.sum(y_i * y_i))
    p_q = int(np.sum(y_q * y_q))
    if p_i < (1 << 14):
        return cross, gain
    s = shift + exponent(p_i) - 14
    cross = sat(cross + rnd(r, s), 16)
    gain = min(max(gain - rnd(p_q - p_i, s + 1), 0), 32767)
    return cross, gain


class Stored:
    # results of the latest stage 0, the image that every restart loads and the readout of the
    # latest load taken, all cleared at every record start and initializing commit

    def __init__(self):
        self.reset()

    def reset(self):
        self.phi = [0, 0]
        self.weak = [False, False]
        self.candidate = [False, False]
        self.aliases = [()]
        self.alias = 0
        self.state = 0
        self.cross = [0, 0]
        self.gain = [UNIT, UNIT]
        self.index = [0, 0]
        self.image = vn_mimo.center_registers()
        self.done = 0
        self.taken = self.loaded()

    def flips(self):
        return self.aliases[self.alias]

    def form(self):
        lam = loaded_skew(self.phi, self.flips())
        self.index = [rnd(value, 10) for value in lam]
        self.image = image(self.index, self.cross, self.gain)
        return self.image.copy()

    def loaded(self):
        return {"done": self.done, "weak": list(self.weak), "candidate": list(self.candidate),
                "phi": list(self.phi), "cross": list(self.cross), "gain": list(self.gain)}

    def readout(self):
        # CAL_STATUS, CAL_SKEW, CAL_X and CAL_Y
        taken = self.taken
        flips = self.flips()
        status = (taken["done"] | (int(taken["weak"][0]) << 1) | (int(taken["weak"][1]) << 2)
                  | (int(taken["candidate"][0]) << 3) | (int(taken["candidate"][1]) << 4)
                  | (int(0 in flips) << 5) | (int(1 in flips) << 6)
                  | ((self.alias & 3) << 8) | ((self.state & 7) << 12))
        skew = (taken["phi"][0] & 0xFFFF) | ((taken["phi"][1] & 0xFFFF) << 16)
        factors = [(taken["cross"][pol] & 0xFFFF) | ((taken["gain"][pol] & 0xFFFF) << 16) for pol in range(2)]
        return {"cal_status": status, "cal_skew": skew, "cal_x": factors[0], "cal_y": factors[1]}


class Run:
    # stage 0 within one record: tone read, skew load and imbalance blocks, each load scheduled on
    # the MIMO run before it computes the vector the load takes effect at. A nudge or read is
    # stored only together with its load.

    def __init__(self, stored, mimo_run, data_vectors):
        self.stored = stored
        self.mimo_run = mimo_run
        self.data_vectors = data_vectors
        self.tones = None
        self.settings = None
        self.run = None
        self.cut = NO_LIMIT

    def samples(self):
        if self.tones is None:
            first = self.mimo_run.incoming
            data = self.mimo_run.vin.data["samp"][first:first + self.data_vectors]
            self.tones = vector_tones(data.transpose(1, 0, 2).reshape(4, -1))
        return self.tones

    def load(self, w, regs):
        self.mimo_run.add_event(w, "cal", regs)
        self.stored.taken = self.stored.loaded()

    def clear(self, cut):
        # a record start or initializing commit stops a running stage 0 and resets the results
        self.stored.reset()
        self.run = None
        self.cut = cut

    def enter(self, e, settings, cut):
        # entry at vector e with the settings copy taken there, until the initializing commit at
        # cut. Returns the vector at which stage 1 follows, None when the record ends first
        stored = self.stored
        self.settings = dict(settings)
        self.cut = cut
        read = read_skew(*self.samples(), e, settings)
        if read is None:
            return None
        w = read["end"] + LOAD_GAP
        if w >= min(cut, len(self.mimo_run)):
            return None
        stored.phi, stored.weak, stored.candidate = read["phi"], read["weak"], read["candidate"]
        stored.aliases = alias_list(read["phi"], read["candidate"])
        stored.done = 1
        self.load(w, stored.form())
        return self.blocks(w)

    def blocks(self, w):
        size = 1 << int(self.settings["cal_iq_log2"])
        count = int(self.settings["cal_iq_blocks"])
        self.run = {"block": 0, "count": count, "size": size, "w": w} if count else None
        end = run_end(w, self.settings)
        return end if end < min(self.cut, self.data_vectors) else None

    def alias_restart(self, w, old, cut):
        # the restart at w loads the image with the new flip set, and the imbalance blocks rerun
        stored = self.stored
        for pol in set(old) ^ set(stored.flips()):
            stored.cross[pol] = 0
        regs = stored.form()
        self.cut = cut
        if w >= len(self.mimo_run):
            self.run = None
            return regs, None
        stored.taken = stored.loaded()
        return regs, self.blocks(w)

    def limit(self):
        # the MIMO must not compute the vector of a load that is not known yet
        if self.run is None:
            return NO_LIMIT
        return self.run["w"] + self.run["size"] + LOAD_GAP - 1

    def consume(self):
        # imbalance blocks whose MIMO outputs are all computed
        run = self.run
        while run is not None and self.mimo_run.done >= run["w"] + run["size"]:
            last = run["w"] + run["size"] - 1
            w = last + LOAD_GAP
            if last >= self.data_vectors or w >= min(self.cut, len(self.mimo_run)):
                self.run = None
                return
            front = self.mimo_run.front
            y = self.mimo_run.out.data["samp"][front + run["w"]:front + last + 1].transpose(1, 0, 2).reshape(4, -1)
            stored = self.stored
            shift = int(self.settings["cal_iq_shift"])
            for pol in range(2):
                stored.cross[pol], stored.gain[pol] = nudge(stored.cross[pol], stored.gain[pol],
                                                             y[2 * pol], y[2 * pol + 1], shift)
            self.load(w, stored.form())
            run["block"] += 1
            run["w"] = w
            if run["block"] == run["count"]:
                self.run = None
                return
