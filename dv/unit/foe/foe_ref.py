import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import vn_resampler  # noqa: E402

DELAY = 48
HOLD = 96
LOG2_MIN = 4
AGE_MAX = 1 << 15
STAGED, COARSE, TRACK = 1, 2, 3
STAGE_FOE, STAGE_DD = 3, 4
LEVEL_UNIT = {0: 2048, 1: 916, 2: 447}
RING_LIMITS = {1: (6, 14), 2: (6, 14, 22, 86)}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def ru(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    return min(max(value, -(1 << (bits - 1))), (1 << (bits - 1)) - 1)


def kept(energy, modulation):
    if modulation not in RING_LIMITS:
        return True
    limits = [k * LEVEL_UNIT[modulation] ** 2 for k in RING_LIMITS[modulation]]
    if modulation == 1:
        return energy < limits[0] or energy >= limits[1]
    return energy < limits[0] or limits[1] <= energy < limits[2] or energy >= limits[3]


def fourth_power(now, prior):
    z_re = now[0] * prior[0] + now[1] * prior[1]
    z_im = now[1] * prior[0] - now[0] * prior[1]
    a, b = sat(ru(z_re, 11), 16), sat(ru(z_im, 11), 16)
    c, d = sat(ru(a * a - b * b, 13), 18), sat(ru(2 * a * b, 13), 18)
    return ru(c * c - d * d, 13), ru(2 * c * d, 13)


def coarse_word(acc, start):
    angle = int(vn_resampler.atan(*vn_resampler.norm16(np.array([acc], dtype=np.int64))[0]))
    offset = signed(angle * 65536 - 4 * start, 32)
    return signed(start + (offset >> 2), 32)


class FoeRef:
    # frequency word and coarse register of every vector, in the order the vectors enter

    def __init__(self, modulation):
        self.modulation = modulation
        self.cfg = {"mode": 0, "freq": 0, "log2": 0, "shift": 0, "margin": 0}
        self.in_record = False
        self.records = 0
        self.next = 0
        self.stage = 0
        self.attempt = 0
        self.epoch = 0
        self.age = 0
        self.start = self.coarse = self.freq = 0
        self.hold = HOLD
        self.events = []
        self.pending = {}
        self.acc = [0, 0]
        self.last = [(0, 0), (0, 0)]
        self.last_kept = [False, False]
        self.prior = [0, 0]
        self.span = 0

    def push_event(self, event, record):
        # an event of a record that has ended at the unit's input is dropped
        if record == self.records:
            self.events.append(event)

    def restart_word(self, timeout):
        c, margin, freq = self.coarse, self.cfg["margin"], self.cfg["freq"]
        if timeout and c + margin > 1 << 29:
            return signed(c - (1 << 30), 32)
        if timeout and margin - c > 1 << 29:
            return signed(c + (1 << 30), 32)
        return signed(freq, 32)

    def vector(self, side, sym, phases, act, pend):
        sor, commit, leadin = side["sor"], side["commit"], side["leadin"]
        indexed = sor or (self.in_record and not leadin)
        vidx = 0 if sor else self.next
        init = commit and pend["coef_load"]
        reload = sor or (commit and (pend["coef_load"] or pend["mode"] != STAGED))

        # restart words use the state before this vector
        words = {flag: self.restart_word(flag) for flag in (False, True)}
        if commit:
            self.cfg = dict(pend)
        elif sor:
            self.cfg = dict(act)
        if sor:
            self.events = []
            self.records += 1
        if init:
            self.hold = 0
        elif sor:
            self.hold = HOLD
        elif indexed and self.hold < HOLD:
            self.hold += 1

        event = None
        if indexed and self.events and self.events[0]["vidx"] == vidx:
            event = self.events.pop(0)
        apply = event is not None and not sor and self.hold == HOLD
        if sor or init:
            self.stage, self.attempt = 1, 0
        elif apply:
            self.stage, self.attempt = event["stage"], event["attempt"]
        staged = self.cfg["mode"] == STAGED
        restart = apply and staged and event["restart"]
        epoch_start = reload or (apply and staged)

        result = self.pending.pop(vidx, None) if indexed else None
        if reload:
            self.freq = self.start = self.coarse = signed(self.cfg["freq"], 32)
        elif restart:
            self.freq = self.start = self.coarse = words[bool(event["timeout"])]
        elif result is not None and result[0] == self.epoch and not epoch_start:
            kind, value = result[1], result[2]
            if kind == "coarse":
                self.freq = self.coarse = value
            else:
                self.freq = signed(self.freq + value, 32)
        if epoch_start:
            self.epoch += 1
            self.age = 0
            self.pending = {}
        elif indexed:
            self.age = min(self.age + 1, AGE_MAX)
        if indexed:
            self.next = vidx + 1
            self.in_record = True
        word, coarse = self.freq, self.coarse

        # fourth power of the pairs
        data = not leadin and not side["flush"]
        total = [0, 0]
        for p in range(2):
            slot_kept = [data and 2 * s < side["nvalid"] and kept(sym[p][s][0] ** 2 + sym[p][s][1] ** 2, self.modulation)
                         for s in range(4)]
            priors = [self.last[p]] + [sym[p][s] for s in range(3)]
            prior_kept = [self.last_kept[p] and not sor] + slot_kept[:3]
            for s in range(4):
                if slot_kept[s] and prior_kept[s]:
                    w_re, w_im = fourth_power(sym[p][s], priors[s])
                    total[0] += w_re
                    total[1] += w_im
            self.last[p] = sym[p][3]
            self.last_kept[p] = slot_kept[3]

        mode = self.cfg["mode"]
        coarse_kind = mode == COARSE or (mode == STAGED and self.stage == STAGE_FOE)
        track_kind = mode == TRACK or (mode == STAGED and self.stage == STAGE_DD)
        if epoch_start:
            self.acc = [0, 0]
        if indexed and coarse_kind:
            self.acc = [sat(self.acc[k] + total[k], 48) for k in range(2)]
        k = max(self.cfg["log2"], LOG2_MIN)
        size = 1 << k
        block_end = indexed and (vidx + 1) % size == 0
        ripe = self.age >= size - 1
        if block_end and ripe and coarse_kind and self.acc != [0, 0]:
            self.pending[vidx + DELAY] = (self.epoch, "coarse", coarse_word(self.acc, self.start))

        # unwrap steps of the phase search
        if indexed:
            if sor:
                self.prior = [0, 0]
                self.span = 0
            for p in range(2):
                before = self.prior[p]
                for s in range(4):
                    self.span += signed(phases[p][s] - before, 8)
                    before = phases[p][s]
                self.prior[p] = phases[p][3]
            if block_end:
                if ripe and track_kind:
                    shift = k + self.cfg["shift"]
                    step = signed(ru(self.span << 21, shift), 32)
                    self.pending[vidx + DELAY] = (self.epoch, "track", step)
                self.span = 0
        return word, coarse
