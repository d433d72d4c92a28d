import numpy as np

import vn_cal
import vn_decide
import vn_fixed
import vn_resampler
from vn_foe import COS_TABLE, SIN_TABLE

DELAY = 96
SHORT_DELAY = 32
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


def handover_vector(settings):
    # the timing loop's handover vector from the pull-in fields of a record's vector-0 copy
    return vn_resampler.PullIn(0, settings).handover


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


def stage_mode(stage, settings):
    if stage == 4:
        return DD
    if stage == 2 or (stage == 3 and int(settings["adapt_rde_updates"]) != 0):
        return RDE
    return CMA


def mode_in_use(settings, stage):
    mode = int(settings["adapt_mode"])
    if mode == AUTO:
        return stage_mode(stage, settings)
    return mode if mode < AUTO else FROZEN


def cma_shift(settings, blind_updates):
    # the CMA step of the automatic mode after the attempt's blind updates
    for count, shift in (("adapt_cma_step2_updates", "adapt_mu_cma_step2_shift"),
                         ("adapt_cma_step1_updates", "adapt_mu_cma_step1_shift")):
        if int(settings[count]) != 0 and blind_updates >= int(settings[count]):
            return int(settings[shift])
    return int(settings["adapt_mu_cma_shift"])


def increment_masks(settings, stage):
    # butterfly (31 taps) and MIMO (16 filters by 15 taps) masks of the automatic mode
    block = (np.arange(16)[:, None] // 4 // 2) == (np.arange(16)[:, None] % 4 // 2)
    if stage == 4:
        bfly = np.ones(31, dtype=np.int64)
        taps = np.ones(15, dtype=bool)
        cross = int(settings["adapt_mimo_dd_cross"])
    else:
        bfly = (np.abs(np.arange(31) - 15) <= int(settings["acq_bfly_taps"]) // 2).astype(np.int64)
        taps = np.abs(np.arange(15) - 7) <= int(settings["acq_mimo_taps"]) // 2
        cross = int(settings["acq_mimo_cross"])
        if settings["cal_enable"] and settings["cal_hold"]:
            taps = np.zeros(15, dtype=bool)
    mimo = (block | bool(cross)) & taps[None, :]
    return bfly[None, :, None], mimo.astype(np.int64)


def reference_symbol(levels, modulation):
    top = LEVELS[modulation] - 1
    unit = LEVEL_UNIT[modulation]
    return ((2 * levels[0] - top) * unit, (2 * levels[1] - top) * unit)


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


def slicer(z, modulation):
    return (slice_level(z[0], modulation), slice_level(z[1], modulation))


def decision_error(z, phase, modulation, reference=None):
    d = slicer(z, modulation) if reference is None else reference
    w = (d[0] - z[0], d[1] - z[1])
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
    # one record: errors of the data vectors in order, interval sums, the updates they make and
    # the acquisition controller that acts at the updates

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
        self.commit = side["commit"][front:]
        self.data_vectors = int(np.sum(self.flush == 0))
        self.active = any(int(blk["adapt_mode"]) != FROZEN for blk in self.sets)
        self.initializing = [int(c) for c in np.flatnonzero(self.commit)
                             if self.sets[int(self.which[c])]["coef_load"]]
        self.cal = vn_cal.Run(owner.cal, mimo_run, self.data_vectors)
        self.handover = handover_vector(self.settings(0)) if len(self.which) else 0
        self.entries = [e for e in [0] + self.initializing
                        if int(self.settings(e)["adapt_mode"]) == AUTO
                        and (self.settings(e)["cal_enable"] or e < self.handover)]
        self.cal_ends = {}
        self.cleared = []
        self.next = 0
        self.carrier = None
        self.carrier_valid = 0
        self.capture_block = -1
        self.capture = None
        self.count = 0
        self.pending = []
        self.short_vectors = set()
        self.foe = None
        self.reach = min([DELAY] + [int(blk["acq_blind_delay"]) for blk in self.sets
                                    if int(blk["adapt_mode"]) == AUTO])
        self.landed = set()

    def horizon(self):
        # no update can land closer than the shortest delay of the record's sets
        if not self.active or self.next >= self.data_vectors:
            return self.cal_limit(), NO_LIMIT
        return min(self.next + self.reach, self.cal_limit()), self.next + self.reach

    def cut(self, v):
        # the first initializing commit after vector v, which ends a running stage 0
        return min([c for c in self.initializing if c > v] + [NO_LIMIT])

    def cal_limit(self):
        # the MIMO stops at the next record start or initializing commit, which clears the stored
        # calibration and can enter stage 0, and ahead of a load that is not known yet
        ahead = [e for e in [0] + self.initializing if e not in self.cleared]
        return min([self.cal.limit()] + ahead)

    def calibrate(self):
        # stage 0 on the MIMO output computed so far, clearing and entering at the record start
        # and initializing commits that the MIMO reached
        while True:
            self.cal.consume()
            ahead = [e for e in [0] + self.initializing if e not in self.cleared and e <= self.mimo_run.done]
            if not ahead:
                return
            e = ahead[0]
            self.cleared.append(e)
            self.cal.clear(self.cut(e))
            if e in self.entries:
                self.cal_ends[e] = self.blind_start(e)

    def blind_start(self, e):
        # stage 1 of an entry takes effect at the end of its stage-0 run, and never before the
        # handover; an entry without calibration only waits. None when the record or a commit
        # comes first
        end = self.handover
        if self.settings(e)["cal_enable"]:
            end = self.cal.enter(e, self.settings(e), self.cut(e))
            if end is None:
                return None
            end = max(end, self.handover)
        return end if end < min(self.cut(e), self.data_vectors) else None

    def entry_edge(self, e):
        # the blind start of an entry that no commit cuts short
        if not self.settings(e)["cal_enable"]:
            return self.handover
        return max(self.run_end(e, self.settings(e), True), self.handover)

    def settings(self, v):
        return self.sets[int(self.which[v])]

    def needs_carrier(self, v):
        settings = self.settings(v)
        stage = self.owner.stage_at(v)[0]
        return (mode_in_use(settings, stage) == DD or stage >= 3
                or (int(settings["adapt_mode"]) == AUTO and self.owner.stage == 4))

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

    def references(self, v, slot):
        # data-aided reference levels per output polarization, the Y checker winning a tie
        out = [None, None]
        bits = 2 * vn_decide.BITS[self.modulation]
        for pol, checker in enumerate(self.carrier.checkers):
            if not checker.locked[v]:
                continue
            h = checker.hypotheses[v]
            first = checker.edges[v] + bits * slot
            out[pol ^ (h >> 3)] = vn_decide.reference_levels(checker.reference[first:first + bits], h, self.modulation)
        return out

    def error(self, v, slot, mode, aiding):
        # errors, dispersions, decision error powers and aided flags of both polarizations
        errors, dispersion, power, aided = [], [], [], [0, 0]
        carrier = self.carrier if v < self.carrier_valid else None
        references = self.references(v, slot) if aiding and carrier is not None else [None, None]
        
        for pol in range(2):
            y = [int(part) if self.arith is Fixed else float(part)
                 for part in self.bfly_run.out.data["sym"][self.bfly_run.front + v, pol, slot]]
            q = y[0] * y[0] + y[1] * y[1]
            target = ring_energy(y, self.modulation) if mode == RDE else CMA_R2[self.modulation]
            dispersion.append(abs(target - q))
            e_power = 0
            if carrier is not None and aiding is not None:
                z = [int(part) for part in carrier.bps_sym[carrier.start + v, pol, slot]]
                d = slicer(z, self.modulation)
                e_power = (d[0] - z[0]) ** 2 + (d[1] - z[1]) ** 2
            power.append(e_power)
            if mode == FROZEN:
                errors.append((0, 0))
            elif mode in (CMA, RDE):
                errors.append(constant_modulus_error(self.arith, y, target))
            else:
                if references[pol] is None:
                    errors.append(self.owner.dd_error(self, v, slot, pol))
                else:
                    reference = reference_symbol(references[pol], self.modulation)
                    aided[pol] = 1
                    errors.append(self.owner.dd_error(self, v, slot, pol, reference))
        return errors, dispersion, power, aided

    def step(self, v):
        owner = self.owner
        settings = self.settings(v)
        if v == 0:
            owner.start_record(settings)
            self.count = 0
            self.pending = []
            if 0 in self.cal_ends:
                owner.enter_cal(0, self.cal_ends[0], self.entry_edge(0))
        if self.commit[v] and settings["coef_load"]:
            owner.initializing_commit(v, settings)
            if int(settings["adapt_mode"]) == AUTO:
                self.pending = []
            if v in self.cal_ends:
                owner.enter_cal(v, self.cal_ends[v], self.entry_edge(v))
        if v == owner.cal_end:
            owner.end_cal(v)
        owner.restart_guard(v)
        stage, attempt, _ = owner.stage_at(v)
        mode = mode_in_use(settings, stage)
        slot = v % 4
        owner.mode = mode
        owner.shown = owner.stage_at(v)
        if self.flush[v] == 0 and 2 * slot < self.nvalid[v]:
            # the decision error power is formed in the automatic mode only, where the
            # controller reads it, so that other error models need no phase search
            aiding = (stage == 4) if int(settings["adapt_mode"]) == AUTO else None
            errors, dispersion, power, aided = self.error(v, slot, mode, aiding)
            owner.set_aided(v, aided)

            # the restart point is applied at the update, because a forced-mode initializing
            # commit that voids a decision lowers it again inside the interval
            if mode != FROZEN:
                self.pending.append((v, slot, errors, self.centers(v), dispersion, power, aided))
                if self.short(settings, stage):
                    self.short_vectors.add(v)
        self.count += 1
        interval = max(int(settings["adapt_interval"]), MIN_INTERVAL)
        if int(settings["adapt_mode"]) == AUTO and stage <= 3 and int(settings["acq_blind_interval"]):
            interval = int(settings["acq_blind_interval"])
        if self.count >= interval:
            self.count = 0
            # an interval that ends in stage 0 makes no update
            if mode != FROZEN and not (int(settings["adapt_mode"]) == AUTO and stage == 0):
                self.update(v, settings, mode, stage)
            self.pending = []

    @staticmethod
    def samples(run, lanes):
        # record samples at the input of a filter, with room for the reach of the taps
        data = run.vin.data["samp"][run.incoming:]
        flat = data.transpose(1, 0, 2).reshape(lanes, -1)
        return np.concatenate([np.zeros((lanes, 32), dtype=flat.dtype), flat,
                               np.zeros((lanes, 32), dtype=flat.dtype)], axis=1)

    def gradients(self, used):
        arith = self.arith
        mimo_in = self.samples(self.mimo_run, 4)
        bfly_in = self.samples(self.bfly_run, 4)
        bfly = arith.zeros((4, 31, 2))
        mimo = arith.zeros((16, 15))
        taps_b = np.arange(31)
        taps_m = np.arange(15)
        for v, slot, errors, centers, _, _, _ in used:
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

    def restart_image(self, decision):
        # an alias restart reruns the imbalance blocks of stage 0 from w, every other restart
        # loads the image as it stands
        owner = self.owner
        if not decision.get("alias"):
            return owner.cal.image.copy()
        w = decision["w"]
        regs, end = self.cal.alias_restart(w, decision["flips"], self.cut(w))
        owner.enter_alias(w, end, self.run_end(w, self.cal.settings, False))
        return regs

    @staticmethod
    def run_end(start, settings, entry):
        # end of a stage-0 run from an entry or alias restart at start that no commit cuts short
        return vn_cal.run_end(vn_cal.skew_load(start, settings) if entry else start, settings)

    def voided(self, m, w):
        # an initializing commit that overtakes the update's vector w
        for c in self.initializing:
            if m < c <= w:
                return c
        return None

    def short(self, settings, stage):
        # a blind update of the automatic mode at the blind delay of 32 runs in the short loop
        return (int(settings["adapt_mode"]) == AUTO and 1 <= stage <= 3
                and int(settings["acq_blind_delay"]) == SHORT_DELAY)

    def updates_since(self, m):
        # updates since the latest record start, initializing commit or restart in effect at m
        start = max([0] + [c for c in self.initializing if c <= m]
                    + [w for w, decision in self.owner.decisions if decision["restart"] and w <= m])
        return sum(1 for end in self.owner.ends if start <= end < m)

    def update(self, m, settings, mode, stage):
        owner = self.owner
        arith = self.arith
        auto = int(settings["adapt_mode"]) == AUTO
        short = self.short(settings, stage)
        delay = int(settings["acq_blind_delay"]) if short else DELAY
        point = owner.point(m + delay)
        if not short and point != owner.restart_point:
            raise RuntimeError(f"restart point {point} at update {m}, {owner.restart_point} expected")
        used = [entry for entry in self.pending if entry[0] > point]

        # the short loop forms the errors of its own vectors only, so a short update whose
        # interval began with the delay of 96 leaves those vectors out of its gradient
        summed = [entry for entry in used if entry[0] in self.short_vectors] if short else used
        grad_bfly, grad_mimo = self.gradients(summed)
        aided_all = all(any(entry[6][pol] for entry in used) for pol in range(2))

        # step shifts and masks
        if mode == CMA:
            blind = self.updates_since(m) if short else owner.blind_updates
            shift = cma_shift(settings, blind) if auto else int(settings["adapt_mu_cma_shift"])
        elif mode == RDE:
            shift = int(settings["adapt_mu_rde_shift"])
        elif auto and stage == 4 and aided_all:
            shift = int(settings["adapt_mu_da_shift"])
        else:
            shift = int(settings["adapt_mu_dd_shift"])
        mimo_shift = int(settings["adapt_mu_mimo_dd_shift" if auto and stage == 4 else "adapt_mu_mimo_shift"])
        inc_bfly = arith.sat(arith.rnd(grad_bfly, shift), 32)
        inc_mimo = arith.sat(arith.rnd(grad_mimo, mimo_shift), 32)
        if auto:
            mask_bfly, mask_mimo = increment_masks(settings, stage)
            inc_bfly = inc_bfly * mask_bfly
            inc_mimo = inc_mimo * mask_mimo
        owner.updates += 1
        owner.ends.append(m)
        owner.trace.append((m, len(used)))

        # guard and monitor
        guarded = owner.guard != 0
        if guarded:
            owner.guard -= 1
        owner.det = owner.monitor(self.centers(m))
        fired = False
        judged = not guarded and CAPTURE_BLOCK * (m // CAPTURE_BLOCK) > point
        if judged:
            if owner.det < int(settings["adapt_det_thresh"]):
                fired = True
                owner.singular = 1
                owner.guard_events += 1
                if settings["adapt_guard_rearm"]:
                    owner.guard = int(settings["adapt_guard_updates"])
            else:
                owner.singular = 0

        # a short update while the latest decision is still ahead of it is passed over by the
        # controller
        w = m + DELAY
        landing = m + delay
        decision = None
        restart = False
        passed = short and bool(owner.decisions) and owner.decisions[-1][0] > m
        if auto and not passed:
            measure = (sum(entry[4][0] + entry[4][1] for entry in used) if stage in (1, 2)
                       else sum(entry[5][0] + entry[5][1] for entry in used))
            locked = all(self.carrier.locked(m)) if owner.stage == 4 else False
            decision = owner.decide(m, w, settings, self.modulation, fired, locked, measure, len(used))

        # a commit that initializes the coefficients between m and w drops the decision, and in
        # the automatic mode one between m and the landing vector the increments and guard write
        if decision is not None:
            owner.accept(decision)
        if self.voided(m, w) is not None:
            decision = None
        commit = self.voided(m, landing)
        dropped = commit is not None and int(self.settings(commit)["adapt_mode"]) == AUTO
        if short and not dropped and landing not in self.landed:
            # the short loop has sent its increments before any decision lands, and gives way to
            # an update with D = 96 that uses vectors and lands on the same vector, which only a
            # commit that changes the delay or the mode can cause
            self.bfly_run.add_event(landing, "inc", inc_bfly)
            if guarded and used:
                lead = landing - GUARD_LEAD
                self.bfly_run.add_event(landing, "wr", lambda run: mirror(run.registers_at(lead)[1], arith))
        if dropped and not short:
            return
        if decision is not None:
            restart = bool(decision["restart"])
            if restart:
                decision["image"] = self.restart_image(decision)
            for run in (self.mimo_run, self.bfly_run):
                run.add_event(w, "acq", decision)
            if self.foe is not None:
                self.foe.add_event(w, decision)
        if restart or short:
            return
        if not settings["adapt_mimo_frozen"]:
            self.mimo_run.add_event(w, "inc", inc_mimo)
        self.bfly_run.add_event(w, "inc", inc_bfly)
        if used:
            self.landed.add(w)
        if guarded and used:
            lead = w - GUARD_LEAD
            self.bfly_run.add_event(w, "wr", lambda run: mirror(run.registers_at(lead)[1], arith))


class Adapt:
    # engine and controller state that the host reads, carried from record to record

    def __init__(self):
        self.snap_valid = 0
        self.snap_vidx = 0
        self.cal = vn_cal.Stored()
        self.reset()

    def reset(self, hardware=False):
        self.mode = 0
        self.guard = 0
        self.singular = 0
        self.updates = 0
        self.det = 0
        self.guard_events = 0
        self.controller_reset()
        self.shown = (1, 0, 0)
        self.aided = [0, 0]
        self.measure = 0
        self.effect = [(0, 1, 0)]
        self.decisions = []
        self.overtaken = []
        self.trace = []
        self.ends = []
        self.acq_fail_events = 0
        self.aided_history = [[(0, 0)], [(0, 0)]]
        self.cal.reset()
        self.cal_end = None
        self.cal_edge = None
        self.cal_ran = False
        if hardware:
            self.snap_valid = 0
            self.snap_vidx = 0

    def controller_reset(self):
        self.stage = 1
        self.attempt = 0
        self.stage_updates = 0
        self.blind_updates = 0
        self.foe_start = 0
        self.acquired = 0
        self.acq_failed = 0
        self.history = []
        self.restart_point = -1
        self.fixed_point = -1
        self.by_alias = False

    def start_record(self, settings):
        self.updates = 0
        self.singular = 0
        self.det = 0
        self.guard = int(settings["adapt_guard_updates"])
        self.controller_reset()
        self.measure = 0
        self.aided = [0, 0]
        self.effect = [(0, 1, 0)]
        self.decisions = []
        self.overtaken = []
        self.trace = []
        self.shown = (1, 0, 0)
        self.acq_fail_events = 0
        self.aided_history = [[(0, 0)], [(0, 0)]]
        self.cal_end = None
        self.cal_edge = None
        self.cal_ran = False
        self.ends = []

    def initializing_commit(self, c, settings):
        # stage 1, attempt 0 from the commit vector, and the decisions that it overtakes are void.
        # A change voided on the commit vector itself keeps its point c - 1, because the sums have
        # restarted after it before the commit arrives.
        kept = self.fixed_point
        if self.cal_edge == c or any(w == c for w, _ in self.decisions):
            kept = max(kept, c - 1)
        self.controller_reset()
        self.effect = [entry for entry in self.effect if entry[0] < c] + [(c, 1, 0)]
        self.overtaken += [(w, decision["stage"], decision["attempt"]) for w, decision in self.decisions if w >= c]
        self.decisions = [entry for entry in self.decisions if entry[0] < c]
        self.cal_end = None
        self.cal_edge = None
        self.cal_ran = False
        if int(settings["adapt_mode"]) == AUTO:
            self.restart_point = c
            self.fixed_point = c
            self.guard = int(settings["adapt_guard_updates"])
        else:
            # a commit of a forced mode keeps the points of earlier automatic commits, one on the
            # vector before it included
            self.fixed_point = kept
            self.restart_point = max([w - 1 for w, _ in self.decisions] + [kept])

    def enter_cal(self, e, end, edge=None):
        # stage 0 from vector e, stage 1 from end when the record reaches it. A commit on edge, the
        # end without the cut, still finds the sums restarted before it.
        self.stage = 0
        self.cal_ran = True
        self.effect[-1] = (e, 0, self.attempt)
        self.cal_end = end
        self.cal_edge = edge
        if end is not None:
            self.effect.append((end, 1, self.attempt))

    def enter_alias(self, w, end, edge=None):
        self.stage = 0
        self.effect[-1] = (w, 0, self.attempt)
        self.cal_end = end
        self.cal_edge = edge
        if end is not None:
            self.effect.append((end, 1, self.attempt))

    def end_cal(self, v):
        # the end of stage 0 is a change to stage 1 that sends no decision
        if self.stage == 0:
            self.stage = 1
        self.stage_updates = 0
        self.history = []
        self.restart_point = max(self.restart_point, v - 1)
        self.fixed_point = max(self.fixed_point, v - 1)
        self.cal_end = None
        self.cal_edge = None

    def point(self, limit):
        # restart point of an update whose increments land at limit: changes count from the
        # update that decided them only when they take effect at or before limit
        return max([self.fixed_point] + [w - 1 for w, _ in self.decisions if w <= limit])

    def restart_guard(self, v):
        # a restart loads the guard counter at its vector w, unless a commit has voided it
        for w, decision in self.decisions:
            if w == v and decision["restart"]:
                self.guard = decision["guard"]

    def stage_at(self, v):
        # stage, attempt and first vector of what is in effect at vector v
        found = self.effect[0]
        for entry in self.effect:
            if entry[0] > v:
                break
            found = entry
        return found[1], found[2], found[0]

    def set_aided(self, v, aided):
        for pol in range(2):
            if aided[pol] != self.aided[pol]:
                self.aided_history[pol].append((v, aided[pol]))
        self.aided = list(aided)

    def decide(self, m, w, settings, modulation, fired, locked, measure, count):
        # the controller's steps at an update of the automatic mode
        self.stage_updates += 1
        if 1 <= self.stage <= 3:
            self.blind_updates += 1
        if count:
            self.history.append((measure, count))
        span = int(settings["acq_measure_updates"])
        below = {}
        if len(self.history) >= span:
            total = sum(entry[0] for entry in self.history[-span:])
            vectors = sum(entry[1] for entry in self.history[-span:])
            self.measure = vectors | (min(total >> 16, (1 << 20) - 1) << 12)
            for name in ("acq_cma_thresh", "acq_rde_thresh", "acq_eye_thresh", "cal_alias_eye"):
                below[name] = total < int(settings[name]) * vectors * (1 << 9)
        if self.stage == 4 and locked:
            self.acquired = 1

        timeout = self.stage == 4 and self.stage_updates >= int(settings["adapt_lock_updates"])
        if not self.acquired and (fired or timeout):
            if self.attempt + 1 < int(settings["acq_attempts"]):
                # an eye that opened without a lock tries the next alias of the I-Q pairing, and
                # so does a closed eye of an attempt that an alias restart began, which rejects
                # the pairing on trial, up to the last entry of the list; anything else tries the
                # next initial state
                aliases = len(self.cal.aliases) if self.cal_ran else 1
                trial = self.by_alias and self.cal.alias + 1 < aliases
                alias = not fired and aliases > 1 and (bool(below.get("cal_alias_eye")) or trial)
                state = self.cal.state if alias else self.cal.state + 1
                return {"w": w, "stage": 1, "attempt": self.attempt + 1, "restart": 1, "timeout": int(not fired),
                        "initial": int(settings["acq_initial"][state]), "alias": int(alias),
                        "flips": self.cal.flips(), "guard": int(settings["adapt_guard_updates"])}
            if not self.acq_failed:
                self.acq_fail_events += 1
            self.acq_failed = 1

        n = self.stage_updates
        following = None
        if self.stage == 1:
            if below.get("acq_cma_thresh") or n >= int(settings["adapt_cma_updates"]):
                rde = int(settings["adapt_rde_updates"]) != 0 and modulation != 0
                following = 2 if rde else 3
        elif self.stage == 2:
            if below.get("acq_rde_thresh") or n >= int(settings["adapt_rde_updates"]):
                following = 3
        elif self.stage == 3:
            size = 1 << max(int(settings["foe_block_log2"]), 4)
            blocks = max((m + 1) // size - -(-self.foe_start // size), 0)
            if below.get("acq_eye_thresh") or blocks >= int(settings["acq_foe_blocks"]):
                following = 4
        if following is None:
            return None
        return {"w": w, "stage": following, "attempt": self.attempt, "restart": 0, "timeout": 0,
                "initial": int(settings["acq_initial"][self.cal.state])}

    def accept(self, decision):
        w = decision["w"]
        self.stage = decision["stage"]
        self.attempt = decision["attempt"]
        self.stage_updates = 0
        self.history = []
        self.restart_point = w - 1
        if decision["restart"]:
            self.blind_updates = 0
            self.acquired = 0
            self.by_alias = bool(decision["alias"])
            if decision["alias"]:
                self.cal.alias = (self.cal.alias + 1) % len(self.cal.aliases)
            else:
                self.cal.state += 1
        if self.stage == 3:
            self.foe_start = w
        self.effect.append((w, self.stage, self.attempt))
        self.decisions.append((w, decision))

    def start(self, ctx, mimo_run, bfly_run, carrier_prefix):
        self.guard_events = 0
        self.effect = [(0, 1, 0)]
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
    def dd_error(engine, v, slot, pol, reference=None):
        carrier = engine.carrier
        position = engine.bfly_run.front + v
        z = [int(part) for part in carrier.bps_sym[carrier.start + v, pol, slot]]
        phase_b = int(carrier.bps_phase[carrier.start + v, pol, slot])
        phase_f = int(carrier.foe_phase[position, slot]) >> 16
        return decision_error(z, (phase_f + phase_b) & 0xFFFF, engine.modulation, reference)

    def status(self):
        stage, attempt, stage_vidx = self.shown
        return {"mode": self.mode, "guard": int(self.guard != 0), "singular": self.singular,
                "snap_valid": self.snap_valid, "updates": self.updates, "det": self.det,
                "snap_vidx": self.snap_vidx, "guard_events": self.guard_events,
                "stage": stage, "attempt": attempt, "stage_vidx": stage_vidx, "aided": list(self.aided),
                "acq_failed": self.acq_failed, "acquired": self.acquired, "measure": self.measure,
                "acq_fail_events": self.acq_fail_events, "history": list(self.effect),
                **self.cal.readout(),
                "aided_history": [list(changes) for changes in self.aided_history],
                "trace": list(self.trace), "voided": list(self.overtaken)}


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
