import numpy as np

import vn_fixed
from vn_foe import COS_TABLE, SIN_TABLE

DELAY = 96
MIN_INTERVAL = 88
CAPTURE_BLOCK = 64
GUARD_LEAD = 8
BPS_LOOKAHEAD = 8
NO_LIMIT = 1 << 62

FROZEN, CMA, RDE, DD, AUTO = 0, 1, 2, 3, 4
LEVEL_UNIT = {0: 2048, 1: 916, 2: 447}
LEVELS = {0: 2, 1: 4, 2: 8}
CMA_R2 = {0: 8388608, 1: 11075539, 2: 11588922}
RINGS = {
    0: [8388608],
    1: [1678112, 8390560, 15103008],
    2: [399618, 1998090, 3596562, 5195034, 6793506, 9990450, 11588922, 14785866, 19581282],
}
THRESHOLDS = {
    0: [],
    1: [5034336, 11746784],
    2: [1198854, 2797326, 4395798, 5994270, 8391978, 10789686, 13187394, 17183574],
}
BFLY_SHIFT = {CMA: "adapt_mu_cma_shift", RDE: "adapt_mu_rde_shift", DD: "adapt_mu_dd_shift"}


def modulation_code(value):
    value = int(value)
    return value if value in LEVEL_UNIT else 0


class Fixed:
    # the arithmetic of the specification

    @staticmethod
    def rnd(value, shift):
        if isinstance(value, np.ndarray):
            return vn_fixed.round_shift(value, shift)
        if shift <= 0:
            return value
        magnitude = (abs(value) + (1 << (shift - 1))) >> shift
        return -magnitude if value < 0 else magnitude

    @staticmethod
    def sat(value, width):
        if isinstance(value, np.ndarray):
            return vn_fixed.sat(value, width)
        return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))

    @staticmethod
    def coefficient(value):
        return Fixed.sat(Fixed.rnd(int(value), 16), 16)

    @staticmethod
    def zeros(shape):
        return np.zeros(shape, dtype=np.int64)


def mode_in_use(settings, updates, modulation):
    mode = int(settings["adapt_mode"])
    if mode != AUTO:
        return mode if mode < AUTO else FROZEN
    cma = int(settings["adapt_cma_updates"])
    rde = int(settings["adapt_rde_updates"])
    if updates < cma:
        return CMA
    if modulation != 0 and updates < cma + rde:
        return RDE
    return DD


def constant_modulus_error(arith, y, target):
    q = y[0] * y[0] + y[1] * y[1]
    g = arith.sat(arith.rnd(target - q, 9), 16)
    return (arith.rnd(y[0] * g, 14), arith.rnd(y[1] * g, 14))


def ring_energy(y, modulation):
    q = y[0] * y[0] + y[1] * y[1]
    ring = sum(1 for threshold in THRESHOLDS[modulation] if q >= threshold)
    return RINGS[modulation][ring]


def slice_level(value, modulation):
    unit = LEVEL_UNIT[modulation]
    top = LEVELS[modulation] - 1
    return unit * min(max(2 * (value // (2 * unit)) + 1, -top), top)


def decision_error(z, phase, modulation):
    w = (slice_level(z[0], modulation) - z[0], slice_level(z[1], modulation) - z[1])
    k = ((phase + 32) >> 6) & 1023
    quadrant, fine = k >> 8, k & 255
    u = [w, (-w[1], w[0]), (-w[0], -w[1]), (w[1], -w[0])][quadrant]
    c, s = int(COS_TABLE[fine]), int(SIN_TABLE[fine])
    return (Fixed.sat(Fixed.rnd(u[0] * c - u[1] * s, 14), 16),
            Fixed.sat(Fixed.rnd(u[1] * c + u[0] * s, 14), 16))


def mirror(regs, arith):
    # guard write of h_yx and h_yy from the X filters, taps reversed
    out = arith.zeros((2, 31, 2))
    xx = regs[0][::-1]
    xy = regs[1][::-1]
    out[1, :, 0] = xx[:, 0]
    out[1, :, 1] = arith.sat(-xx[:, 1], 32)
    out[0, :, 0] = arith.sat(-xy[:, 0], 32)
    out[0, :, 1] = xy[:, 1]
    return out


class Engine:
    # one record: errors of the data vectors in order, interval sums and the updates they make

    def __init__(self, owner, ctx, mimo_run, bfly_run, carrier_prefix, arith=Fixed):
        self.owner = owner
        self.ctx = ctx
        self.mimo_run = mimo_run
        self.bfly_run = bfly_run
        self.carrier_prefix = carrier_prefix
        self.arith = arith
        self.sets = ctx["blk_sets"]
        self.modulation = modulation_code(ctx["rec_cfg"]["modulation"])
        side = bfly_run.out.side
        front = bfly_run.front
        self.which = bfly_run.which
        self.flush = side["flush"][front:]
        self.nvalid = side["nvalid"][front:]
        self.data_vectors = int(np.sum(self.flush == 0))
        self.active = any(int(blk["adapt_mode"]) != FROZEN for blk in self.sets)
        self.next = 0
        self.carrier = None
        self.carrier_valid = 0
        self.capture_block = -1
        self.capture = None
        self.count = 0
        self.pending = []

    def horizon(self):
        if not self.active or self.next >= self.data_vectors:
            return NO_LIMIT, NO_LIMIT
        return self.next + DELAY, self.next + DELAY

    def settings(self, v):
        return self.sets[int(self.which[v])]

    def needs_carrier(self, v):
        return mode_in_use(self.settings(v), self.owner.updates, self.modulation) == DD

    def refresh_carrier(self, bfly_done):
        complete = bfly_done >= len(self.bfly_run)
        valid = self.data_vectors if complete else bfly_done - BPS_LOOKAHEAD
        if valid > self.carrier_valid:
            self.carrier = self.carrier_prefix(self.bfly_run.out, self.bfly_run.front + bfly_done, self.ctx)
            self.carrier_valid = valid

    def consume(self, bfly_done):
        limit = min(bfly_done, self.data_vectors)
        while self.next < limit:
            v = self.next
            if self.active and self.needs_carrier(v) and v >= self.carrier_valid:
                self.refresh_carrier(bfly_done)
                if v >= self.carrier_valid:
                    return
            self.step(v)
            self.next += 1

    def centers(self, v):
        block = CAPTURE_BLOCK * (v // CAPTURE_BLOCK)
        if block != self.capture_block:
            regs = self.bfly_run.registers_at(block)[1]
            self.capture = [(self.arith.coefficient(regs[f, 15, 0]), self.arith.coefficient(regs[f, 15, 1]))
                            for f in range(4)]
            self.capture_block = block
        return self.capture

    def error(self, v, slot, mode):
        arith = self.arith
        out = []
        for pol in range(2):
            y = [int(part) if arith is Fixed else float(part)
                 for part in self.bfly_run.out.data["sym"][self.bfly_run.front + v, pol, slot]]
            if mode == CMA:
                out.append(constant_modulus_error(arith, y, CMA_R2[self.modulation]))
            elif mode == RDE:
                out.append(constant_modulus_error(arith, y, ring_energy(y, self.modulation)))
            else:
                out.append(self.owner.dd_error(self, v, slot, pol))
        return out

    def step(self, v):
        owner = self.owner
        settings = self.settings(v)
        if v == 0:
            owner.start_record(settings)
            self.count = 0
            self.pending = []
        mode = mode_in_use(settings, owner.updates, self.modulation)
        slot = v % 4
        if self.flush[v] == 0 and 2 * slot < self.nvalid[v]:
            owner.mode = mode
            if mode != FROZEN:
                errors = self.error(v, slot, mode)
                self.pending.append((v, slot, errors, self.centers(v)))
        self.count += 1
        if self.count >= max(int(settings["adapt_interval"]), MIN_INTERVAL):
            self.count = 0
            if mode != FROZEN:
                self.update(v, settings, mode)
            self.pending = []

    @staticmethod
    def samples(run, lanes):
        # record samples at the input of a filter, with room for the reach of the taps
        data = run.vin.data["samp"][run.incoming:]
        flat = data.transpose(1, 0, 2).reshape(lanes, -1)
        return np.concatenate([np.zeros((lanes, 32), dtype=flat.dtype), flat,
                               np.zeros((lanes, 32), dtype=flat.dtype)], axis=1)

    def gradients(self):
        arith = self.arith
        mimo_in = self.samples(self.mimo_run, 4)
        bfly_in = self.samples(self.bfly_run, 4)
        bfly = arith.zeros((4, 31, 2))
        mimo = arith.zeros((16, 15))
        taps_b = np.arange(31)
        taps_m = np.arange(15)
        for v, slot, errors, centers in self.pending:
            n = 8 * v + 2 * slot
            spot = n - taps_b + 15 + 32
            regressor = [(bfly_in[0, spot], bfly_in[1, spot]), (bfly_in[2, spot], bfly_in[3, spot])]
            for p in range(2):
                e_re, e_im = errors[p]
                for q in range(2):
                    x_re, x_im = regressor[q]
                    bfly[2 * p + q, :, 0] += e_re * x_re + e_im * x_im
                    bfly[2 * p + q, :, 1] += e_im * x_re - e_re * x_im

            (xx_re, xx_im), (xy_re, xy_im), (yx_re, yx_im), (yy_re, yy_im) = centers
            (ex_re, ex_im), (ey_re, ey_im) = errors
            fx_re = xx_re * ex_re + xx_im * ex_im + yx_re * ey_re + yx_im * ey_im
            fx_im = xx_re * ex_im - xx_im * ex_re + yx_re * ey_im - yx_im * ey_re
            fy_re = xy_re * ex_re + xy_im * ex_im + yy_re * ey_re + yy_im * ey_im
            fy_im = xy_re * ex_im - xy_im * ex_re + yy_re * ey_im - yy_im * ey_re
            r = [arith.sat(arith.rnd(value, 14), 16) for value in (fx_re, fx_im, fy_re, fy_im)]
            spot = n - taps_m + 7 + 32
            for o in range(4):
                for i in range(4):
                    mimo[4 * o + i] += r[o] * mimo_in[i, spot]
        return bfly, mimo

    def update(self, m, settings, mode):
        owner = self.owner
        arith = self.arith
        grad_bfly, grad_mimo = self.gradients()
        inc_bfly = arith.sat(arith.rnd(grad_bfly, int(settings[BFLY_SHIFT[mode]])), 32)
        inc_mimo = arith.sat(arith.rnd(grad_mimo, int(settings["adapt_mu_mimo_shift"])), 32)
        owner.updates += 1

        guarded = owner.guard != 0
        if guarded:
            owner.guard -= 1
        owner.det = owner.monitor(self.centers(m))
        if not guarded:
            if owner.det < int(settings["adapt_det_thresh"]):
                owner.singular = 1
                owner.guard_events += 1
                if settings["adapt_guard_rearm"]:
                    owner.guard = int(settings["adapt_guard_updates"])
            else:
                owner.singular = 0

        w = m + DELAY
        if not settings["adapt_mimo_frozen"]:
            self.mimo_run.add_event(w, "inc", inc_mimo)
        self.bfly_run.add_event(w, "inc", inc_bfly)
        if guarded:
            lead = w - GUARD_LEAD
            self.bfly_run.add_event(w, "wr", lambda run: mirror(run.registers_at(lead)[1], arith))


class Adapt:
    # engine state that the host reads, carried from record to record

    def __init__(self):
        self.snap_valid = 0
        self.snap_vidx = 0
        self.reset()

    def reset(self, hardware=False):
        self.mode = 0
        self.guard = 0
        self.singular = 0
        self.updates = 0
        self.det = 0
        self.guard_events = 0
        if hardware:
            self.snap_valid = 0
            self.snap_vidx = 0

    def start_record(self, settings):
        self.updates = 0
        self.singular = 0
        self.det = 0
        self.guard = int(settings["adapt_guard_updates"])

    def start(self, ctx, mimo_run, bfly_run, carrier_prefix):
        self.guard_events = 0
        return Engine(self, ctx, mimo_run, bfly_run, carrier_prefix)

    @staticmethod
    def monitor(centers):
        (a_re, a_im), (b_re, b_im), (c_re, c_im), (d_re, d_im) = centers
        det_re = a_re * d_re - a_im * d_im - (b_re * c_re - b_im * c_im)
        det_im = a_re * d_im + a_im * d_re - (b_re * c_im + b_im * c_re)
        t_re = Fixed.sat(Fixed.rnd(det_re, 14), 16)
        t_im = Fixed.sat(Fixed.rnd(det_im, 14), 16)
        return min(abs(t_re) + abs(t_im), 65535)

    @staticmethod
    def dd_error(engine, v, slot, pol):
        carrier = engine.carrier
        position = engine.bfly_run.front + v
        z = [int(part) for part in carrier.bps_sym[carrier.start + v, pol, slot]]
        phase_b = int(carrier.bps_phase[carrier.start + v, pol, slot])
        phase_f = int(carrier.foe_phase[position, slot]) >> 16
        return decision_error(z, (phase_f + phase_b) & 0xFFFF, engine.modulation)

    def status(self):
        return {"mode": self.mode, "guard": int(self.guard != 0), "singular": self.singular,
                "snap_valid": self.snap_valid, "updates": self.updates, "det": self.det,
                "snap_vidx": self.snap_vidx, "guard_events": self.guard_events}


def snapshot(coef_log, vidx):
    # the readout copy of a snapshot at vector vidx: upper 16 bits of every register
    out = {}
    for unit in ("mimo", "bfly"):
        found = None
        for entry in coef_log[unit]:
            if entry[0] > vidx:
                break
            found = entry
        out[unit] = np.asarray(found[1]) >> 16
    return out
