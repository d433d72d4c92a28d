#!/usr/bin/env python3
"""Write stimulus and expected files for the gradient engine testbench.

Usage: gen_grad_tests.py OUTDIR [SEED]

The errors come from the model's functions. The sums, the mapping through the center taps and the
scaling are computed here without the model.
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import vn_adapt  # noqa: E402
from vn_adapt import CMA, DD, FROZEN, RDE  # noqa: E402

DELAY = 96
MIN_INTERVAL = 88
FLUSH = 11
RS_BITS = 13
# reach of the interpolator for 12-bit input, one LSB of rounding included
RS_REACH = 2561
# center taps that saturate the error mapping
BIG_CENTERS = [[0x7FFF8000, 0x7FFF8000], [-(1 << 31), 0x7FFF0000], [0x7FFF8000, -(1 << 31)], [-(1 << 31), -(1 << 31)]]
ADAPT_FIELDS = ("adapt_mode", "adapt_mu_cma_shift", "adapt_mu_dd_shift", "adapt_mu_mimo_shift",
                "adapt_mu_rde_shift", "adapt_interval", "adapt_cma_updates", "adapt_rde_updates",
                "adapt_mimo_frozen")
BFLY_SHIFT = {CMA: "adapt_mu_cma_shift", RDE: "adapt_mu_rde_shift", DD: "adapt_mu_dd_shift"}
MODULATIONS = {"qpsk": 0, "qam16": 1, "qam64": 2}
BASE = {"adapt_mode": CMA, "adapt_mu_cma_shift": 14, "adapt_mu_dd_shift": 12, "adapt_mu_mimo_shift": 15,
        "adapt_mu_rde_shift": 13, "adapt_interval": 88, "adapt_cma_updates": 0, "adapt_rde_updates": 0,
        "adapt_mimo_frozen": 0}


def rnd(value, shift):
    if shift <= 0:
        return value
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return -magnitude if value < 0 else magnitude


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def pack(values, width):
    # element 0 in the least significant bits
    total = 0
    mask = (1 << width) - 1
    for index, value in enumerate(np.asarray(values).reshape(-1)):
        total |= (int(value) & mask) << (width * index)
    return total


def complex_pack(pairs, width):
    # real part above the imaginary part
    pairs = np.asarray(pairs).reshape(-1, 2)
    mask = (1 << width) - 1
    total = 0
    for index, (re, im) in enumerate(pairs):
        total |= (((int(re) & mask) << width) | (int(im) & mask)) << (2 * width * index)
    return total


def hex_of(value, bits):
    return f"{value:0{(bits + 3) // 4}x}"


class Coverage:
    def __init__(self):
        self.counts = {}

    def add(self, name, amount=1):
        self.counts[name] = self.counts.get(name, 0) + int(amount)

    def require(self, names, run):
        missing = [name for name in names if self.counts.get(name, 0) == 0]
        if missing:
            sys.exit(f"{run}: stimulus missed {', '.join(missing)}")


class Draw:
    # stage contents with some directed extremes

    def __init__(self, rng, style):
        self.rng = rng
        self.style = style

    def pick(self, low, high, size, edges, share=0.05):
        values = self.rng.integers(low, high + 1, size=size)
        mask = self.rng.random(size) < share
        values[mask] = self.rng.choice(edges, size=int(mask.sum()))
        return values

    def samples(self, width, size):
        top = (1 << (width - 1)) - 1
        if self.style == "sparse":
            values = np.zeros(size, dtype=np.int64)
            mask = self.rng.random(size) < 0.02
            magnitude = self.rng.choice([1, 3, 5], size=int(mask.sum())) << self.rng.integers(0, 6, int(mask.sum()))
            values[mask] = magnitude * self.rng.choice([-1, 1], size=int(mask.sum()))
            return values
        if self.style == "loud":
            # full scale, one sign per stretch
            sign = np.where((np.arange(size[0]) // 150) % 2 == 0, 1, -1).reshape((-1,) + (1,) * (len(size) - 1))
            values = np.where(sign > 0, top, -top - 1) * np.ones(size, dtype=np.int64)
            mask = self.rng.random(size) < 0.1
            values[mask] = self.rng.integers(-top - 1, top + 1, size=int(mask.sum()))
            return values
        return self.pick(-top - 1, top, size, [-top - 1, top, -1, 0, 1])

    def wide(self, size):
        # resampler output past the 12-bit range, up to the interpolator's reach
        return self.pick(-RS_REACH, RS_REACH, size, [-RS_REACH, RS_REACH, -2049, 2048, -2048, 2047], share=0.1)

    def corners(self, samples):
        # corners of the 14-bit square
        samples = samples // 4
        corners = [(-8192, -8192), (-8192, 8191), (8191, -8192), (8191, 8191), (-8192, 0), (0, -8192)]
        for position in range(samples.shape[0]):
            for pol in range(2):
                for slot in range(8):
                    if self.rng.random() < 0.02:
                        pair = corners[int(self.rng.integers(0, len(corners)))]
                        samples[position, 2 * pol, slot], samples[position, 2 * pol + 1, slot] = pair
        return samples

    def symbols(self, size, modulation):
        # near the rings or anywhere
        out = self.pick(-8192, 8191, size, [-8192, 8191, 0])
        if self.style == "loud":
            out[self.rng.random(size[:-1]) < 0.8] = [-8192, -8192]
            return out
        near = self.rng.random(size[:-1]) < 0.6
        rings = vn_adapt.RINGS[modulation]
        radius = np.sqrt(self.rng.choice(rings, size=size[:-1])) * (1 + 0.08 * self.rng.standard_normal(size[:-1]))
        angle = self.rng.random(size[:-1]) * 2 * np.pi
        ring = np.stack([radius * np.cos(angle), radius * np.sin(angle)], axis=-1)
        ring = np.clip(np.round(ring), -8192, 8191).astype(np.int64)
        out[near] = ring[near]
        # exactly on a ring threshold
        for threshold in vn_adapt.THRESHOLDS[modulation][:3]:
            for re in range(int(np.sqrt(threshold)) - 400, int(np.sqrt(threshold))):
                im = int(round(np.sqrt(threshold - re * re)))
                if re * re + im * im == threshold:
                    spot = tuple(self.rng.integers(0, limit) for limit in size[:-1])
                    out[spot] = [re, im]
                    break
        return out

    def decisions(self, size, modulation):
        # around the levels, on the thresholds and at the ends
        unit = vn_adapt.LEVEL_UNIT[modulation]
        levels = vn_adapt.LEVELS[modulation]
        if self.style == "sparse":
            level = unit * (2 * self.rng.integers(0, levels, size=size) - (levels - 1))
            error = self.rng.choice([1, 2, 3, 4, 8, 16, 32], size=size) * self.rng.choice([-1, 1], size=size)
            return level - error
        values = unit * (2 * self.rng.integers(0, levels, size=size) - (levels - 1))
        values = values + self.rng.integers(-unit, unit + 1, size=size)
        mask = self.rng.random(size) < 0.05
        values[mask] = self.rng.choice([-32768, 32767, 2 * unit, -2 * unit, 0], size=int(mask.sum()))
        return values

    def phases(self, size):
        if self.style == "sparse":
            return np.zeros(size, dtype=np.int64)
        values = self.rng.integers(0, 1 << 16, size=size)
        mask = self.rng.random(size) < 0.05
        values[mask] = self.rng.choice([0, 32, 31, 65535, 16384, 16416, 32768 + 32], size=int(mask.sum()))
        return values

    def registers(self, size):
        # registers with rounding ties and saturation
        values = self.rng.integers(-(1 << 31), 1 << 31, size=size)
        values = values >> self.rng.integers(0, 4, size=size)
        ties = self.rng.random(size) < 0.1
        values[ties] = (values[ties] & ~0xFFFF) | 0x8000
        top = self.rng.random(size) < 0.03
        values[top] = self.rng.choice([0x7FFF8000, 0x7FFFFFFF, -(1 << 31), -0x7FFF8000 - 1], size=int(top.sum()))
        return values


class Record:
    def __init__(self, rng, number, modulation, vectors, act, pend=None, commit_at=None, last_valid=8,
                 style="random", gap_share=0.3, centers=None, mimo_input="narrow"):
        self.number = number
        self.modulation = modulation
        self.vectors = vectors
        self.act = dict(BASE, **act)
        self.pend = dict(self.act, **(pend or {}))
        self.commit_at = commit_at
        self.last_valid = last_valid
        total = vectors + FLUSH
        draw = Draw(rng, style)
        self.gaps = np.where(rng.random(total) < gap_share, rng.integers(1, 4, total), 0)

        self.side = np.zeros((total, 7), dtype=np.int64)
        self.side[:, 6] = 8
        self.side[0, 0] = 1
        self.side[vectors - 1, 1] = 1
        self.side[vectors - 1, 6] = last_valid
        self.side[vectors:, 4] = 1
        self.side[vectors:, 6] = 0
        if commit_at is not None:
            self.side[commit_at, 2] = 1

        if mimo_input == "wide":
            self.x = draw.wide((total, 4, 8))
        elif mimo_input == "full":
            self.x = draw.samples(RS_BITS, (total, 4, 8))
        else:
            self.x = draw.samples(12, (total, 4, 8))
        self.x[vectors:] = 0
        self.x[vectors - 1, :, last_valid:] = 0
        self.butterfly_x = draw.samples(14, (total, 4, 8))
        self.y = draw.symbols((total, 2, 4, 2), modulation)
        self.foe = draw.pick(-8192, 8191, (total, 2, 4, 2), [0])
        self.pf = draw.phases((total, 4))
        self.z = draw.decisions((total, 2, 4, 2), modulation)
        self.pb = draw.phases((total, 2, 4))
        if centers is None:
            self.centers = draw.registers((total, 4, 2))
        else:
            self.centers = np.broadcast_to(np.asarray(centers, dtype=np.int64), (total, 4, 2)).copy()
        if style == "corner":
            self.butterfly_x = draw.corners(self.butterfly_x)
        self.base = draw.registers((4, 31, 2))
        self.padded_x = self.padded(self.x)
        self.padded_butterfly = self.padded(self.butterfly_x)
        self.events = []

    def move_corners(self):
        # imaginary part of -8192 - 8192j raised by one, the same draws otherwise
        for pol in range(2):
            corner = (self.butterfly_x[:, 2 * pol] == -8192) & (self.butterfly_x[:, 2 * pol + 1] == -8192)
            self.butterfly_x[:, 2 * pol + 1][corner] = -8191
        self.padded_butterfly = self.padded(self.butterfly_x)

    def side_word(self, position):
        sor, eor, commit, err, flush, leadin, nvalid = (int(v) for v in self.side[position])
        return (sor << 9) | (eor << 8) | (commit << 7) | (err << 6) | (flush << 5) | (leadin << 4) | nvalid

    def settings(self, v):
        return self.pend if self.commit_at is not None and v >= self.commit_at else self.act

    @staticmethod
    def padded(array):
        # zero before the record
        flat = array.transpose(1, 0, 2).reshape(4, -1)
        return np.concatenate([np.zeros((4, 32), dtype=np.int64), flat, np.zeros((4, 32), dtype=np.int64)], axis=1)

    def expected(self, cover):
        # errors, interval sums and updates
        updates = 0
        count = 0
        pending = []
        modes_seen = set()
        for v in range(self.vectors):
            settings = self.settings(v)
            mode = vn_adapt.mode_in_use(settings, 1)
            slot = v % 4
            nvalid = 8 if v < self.vectors - 1 else self.last_valid
            if mode != FROZEN and 2 * slot < nvalid:
                pending.append((v, slot, self.errors(v, slot, mode, cover)))
                modes_seen.add(mode)
            elif mode != FROZEN:
                cover.add("slots past nvalid")
            count += 1
            if count >= max(int(settings["adapt_interval"]), MIN_INTERVAL):
                count = 0
                if mode != FROZEN:
                    self.update(v, settings, mode, pending, cover)
                    updates += 1
                else:
                    cover.add("frozen interval ends")
                pending = []
        for mode in modes_seen:
            cover.add(f"mode {mode}")
        corner = (self.butterfly_x[:self.vectors, 0::2] == -8192) & (self.butterfly_x[:self.vectors, 1::2] == -8192)
        cover.add("samples at -8192 - 8192j", corner.sum())
        data = self.x[:self.vectors]
        cover.add("MIMO input past 12 bits", ((data < -2048) | (data > 2047)).sum())
        cover.add(f"MIMO input at {RS_REACH}", (np.abs(data) == RS_REACH).sum())
        cover.add("MIMO input at 13-bit full scale", ((data == -4096) | (data == 4095)).sum())
        return updates

    def errors(self, v, slot, mode, cover):
        out = []
        for pol in range(2):
            if mode in (CMA, RDE):
                y = [int(part) for part in self.y[v, pol, slot]]
                target = (vn_adapt.CMA_R2[self.modulation] if mode == CMA
                          else vn_adapt.ring_energy(y, self.modulation))
                g = rnd(target - (y[0] * y[0] + y[1] * y[1]), 9)
                if g != sat(g, 16):
                    cover.add("error gain saturated")
                out.append(vn_adapt.constant_modulus_error(vn_adapt.Fixed, y, target))
            else:
                z = [int(part) for part in self.z[v, pol, slot]]
                phase = (int(self.pf[v, slot]) + int(self.pb[v, pol, slot])) & 0xFFFF
                out.append(vn_adapt.decision_error(z, phase, self.modulation))
        return [(int(re), int(im)) for re, im in out]

    def center_taps(self, v):
        block = 64 * (v // 64)
        taps = []
        for f in range(4):
            pair = []
            for part in range(2):
                a = int(self.centers[block, f, part])
                c = sat(rnd(a, 16), 16)
                pair.append(c)
            taps.append(tuple(pair))
        return taps

    def update(self, m, settings, mode, pending, cover):
        # Every product and sum is exact in 64 bits, with at most 2**29 a product pair and 255 vectors.
        bfly = np.zeros((4, 31, 2), dtype=np.int64)
        mimo = np.zeros((16, 15), dtype=np.int64)
        taps_b = np.arange(31)
        taps_m = np.arange(15)
        for v, slot, errors in pending:
            n = 8 * v + 2 * slot
            spot = n - taps_b + 15 + 32
            regressors = [(self.padded_butterfly[0, spot], self.padded_butterfly[1, spot]),
                          (self.padded_butterfly[2, spot], self.padded_butterfly[3, spot])]
            for p in range(2):
                e_re, e_im = errors[p]
                for q in range(2):
                    s_re, s_im = regressors[q]
                    bfly[2 * p + q, :, 0] += e_re * s_re + e_im * s_im
                    bfly[2 * p + q, :, 1] += e_im * s_re - e_re * s_im

            c = self.center_taps(v)
            (ex_re, ex_im), (ey_re, ey_im) = errors
            # conj(c) e for each product
            fx = (c[0][0] * ex_re + c[0][1] * ex_im + c[2][0] * ey_re + c[2][1] * ey_im,
                  c[0][0] * ex_im - c[0][1] * ex_re + c[2][0] * ey_im - c[2][1] * ey_re)
            fy = (c[1][0] * ex_re + c[1][1] * ex_im + c[3][0] * ey_re + c[3][1] * ey_im,
                  c[1][0] * ex_im - c[1][1] * ex_re + c[3][0] * ey_im - c[3][1] * ey_re)
            r = []
            for value in (*fx, *fy):
                rounded = rnd(value, 14)
                if value % (1 << 14) == 1 << 13:
                    cover.add("mapping ties")
                if rounded != sat(rounded, 16):
                    cover.add(f"mapping saturated {'low' if rounded < 0 else 'high'}")
                r.append(sat(rounded, 16))
            spot = n - taps_m + 7 + 32
            for o in range(4):
                for i in range(4):
                    mimo[4 * o + i] += r[o] * self.padded_x[i, spot]

        bfly_shift = int(settings[BFLY_SHIFT[mode]])
        mimo_shift = int(settings["adapt_mu_mimo_shift"])
        inc_bfly = self.scale(bfly, bfly_shift, cover, "butterfly")
        inc_mimo = self.scale(mimo, mimo_shift, cover, "MIMO")
        w = m + DELAY
        if not settings["adapt_mimo_frozen"]:
            if w + 1 <= self.vectors + FLUSH - 1:
                self.events.append((w + 1, "mimo", w, hex_of(pack(inc_mimo, 32), 16 * 15 * 32)))
                cover.add("MIMO increments")
            else:
                cover.add("MIMO update past the record")
        else:
            cover.add("frozen MIMO updates")
        if w + 2 <= self.vectors + FLUSH - 2:
            self.events.append((w + 2, "bfly", w, hex_of(complex_pack(inc_bfly, 32), 4 * 31 * 64)))
            cover.add("butterfly increments")
        else:
            cover.add("butterfly update past the record")

    @staticmethod
    def scale(sums, shift, cover, name):
        out = np.zeros(sums.shape, dtype=np.int64)
        for spot, value in np.ndenumerate(sums):
            value = int(value)
            rounded = rnd(value, shift)
            if shift > 0 and abs(value) % (1 << shift) == 1 << (shift - 1):
                cover.add(f"{name} ties {'below' if value < 0 else 'above'} zero")
            if rounded != sat(rounded, 32):
                cover.add(f"{name} saturated {'low' if value < 0 else 'high'}")
            out[spot] = sat(rounded, 32)
        return out

    def settings_line(self):
        act = " ".join(str(int(self.act[name])) for name in ADAPT_FIELDS)
        pend = " ".join(str(int(self.pend[name])) for name in ADAPT_FIELDS)
        return f"s {self.modulation} {act} {pend}"

    def lines(self, idle):
        yield f"idle {idle}"
        yield self.settings_line()
        yield f"c {hex_of(complex_pack(self.base, 32), 4 * 31 * 64)}"
        for position in range(self.vectors + FLUSH):
            fields = [
                str(int(self.gaps[position])),
                hex_of(self.side_word(position), 10),
                hex_of(pack(self.x[position], RS_BITS), 32 * RS_BITS),
                hex_of(pack(self.butterfly_x[position], 14), 448),
                hex_of(complex_pack(self.y[position], 14), 224),
                hex_of(complex_pack(self.foe[position], 14), 224),
                hex_of(pack(self.pf[position], 16), 64),
                hex_of(complex_pack(self.z[position], 16), 256),
                hex_of(pack(self.pb[position], 16), 128),
                hex_of(complex_pack(self.centers[position], 32), 256),
            ]
            yield "v " + " ".join(fields)


def write(outdir, name, records, requires, moved=False):
    if moved:
        name += "_moved"
        for record in records:
            record.move_corners()
    cover = Coverage()
    stim = [f"m {hex_of(pack(np.arange(240) * 977 - 100000, 32), 16 * 15 * 32)}"]
    exp = []
    updates = 0
    for record in records:
        updates += record.expected(cover)
        stim.extend(record.lines(160))
        for _, kind, w, value in record.events:
            exp.append(f"{kind} {record.number} {w} {value}")
    cover.require(requires, name)
    (outdir / f"{name}.stim").write_text("\n".join(stim) + "\n")
    (outdir / f"{name}.exp").write_text("\n".join(exp) + "\n")
    vectors = sum(record.vectors + FLUSH for record in records)
    summary = ", ".join(f"{key} {value}" for key, value in sorted(cover.counts.items()))
    print(f"{name}: {len(records)} records, {vectors} vectors, {updates} updates, {len(exp)} increment sets; {summary}")


def random_run(outdir, seed, moved=False):
    rng = np.random.default_rng(seed)
    records = []
    number = 0
    plans = 3 * [
        ("qpsk", {"adapt_mode": CMA, "adapt_interval": 10}),
        ("qam16", {"adapt_mode": RDE}),
        ("qam64", {"adapt_mode": RDE, "adapt_interval": 130}),
        ("qpsk", {"adapt_mode": DD, "adapt_interval": 97}),
        ("qam16", {"adapt_mode": DD, "adapt_interval": 255}),
        ("qam64", {"adapt_mode": DD}),
        ("qam16", {"adapt_mode": CMA, "adapt_interval": 90}),
        ("qpsk", {"adapt_mode": RDE, "adapt_interval": 89}),
    ]
    for modulation, act in plans:
        shifts = {name: int(rng.integers(6, 24)) for name in
                  ("adapt_mu_cma_shift", "adapt_mu_dd_shift", "adapt_mu_rde_shift", "adapt_mu_mimo_shift")}
        records.append(Record(rng, number, MODULATIONS[modulation], int(rng.integers(560, 760)),
                              dict(shifts, **act), gap_share=0.0 if number % 3 == 0 else 0.3))
        number += 1
    write(outdir, "random", records,
          ["mode 1", "mode 2", "mode 3", "butterfly increments", "MIMO increments"], moved=moved)


def extremes_run(outdir, seed, moved=False):
    # saturation and shift extremes
    rng = np.random.default_rng(seed + 1)
    records = [
        Record(rng, 0, 0, 400, {"adapt_mode": CMA, "adapt_mu_cma_shift": 0, "adapt_mu_mimo_shift": 0},
               centers=BIG_CENTERS, style="loud"),
        Record(rng, 1, 2, 400, {"adapt_mode": DD, "adapt_mu_dd_shift": 31, "adapt_mu_mimo_shift": 31}),
        Record(rng, 2, 1, 400, {"adapt_mode": RDE, "adapt_mu_rde_shift": 1, "adapt_mu_mimo_shift": 1},
               gap_share=0.0),
        Record(rng, 3, 2, 420, {"adapt_mode": CMA, "adapt_mu_cma_shift": 2, "adapt_mu_mimo_shift": 3},
               centers=BIG_CENTERS, gap_share=0.6, style="loud"),
    ]
    write(outdir, "extremes", records,
          ["butterfly saturated high", "butterfly saturated low", "MIMO saturated high", "MIMO saturated low",
           "butterfly ties above zero", "butterfly ties below zero", "MIMO ties above zero",
           "MIMO ties below zero", "mapping saturated low", "mapping saturated high", "error gain saturated"], moved=moved)


def ties_run(outdir, seed):
    # Sparse samples and small decision errors at phase 0 put many sums exactly half way between
    # two steps. Center taps of one half do the same for the mapping.
    rng = np.random.default_rng(seed + 2)
    half = [[0x20000000, 0], [0, 0], [0, 0], [-0x20000000, 0x20000000]]
    records = []
    for number, shift in enumerate((2, 3, 5, 8)):
        records.append(Record(rng, number, number % 3, 380,
                              {"adapt_mode": DD, "adapt_mu_dd_shift": shift, "adapt_mu_mimo_shift": shift - 1},
                              style="sparse", centers=half if number % 2 else None))
    write(outdir, "ties", records,
          ["butterfly ties above zero", "butterfly ties below zero", "MIMO ties above zero",
           "MIMO ties below zero", "mapping ties"])


def edges_run(outdir, seed, moved=False):
    # commits, frozen stages, short last vectors and record ends
    rng = np.random.default_rng(seed + 3)
    records = [
        Record(rng, 0, 1, 700, {"adapt_mode": CMA, "adapt_interval": 100},
               pend={"adapt_mode": DD, "adapt_mu_dd_shift": 9, "adapt_interval": 90, "adapt_mimo_frozen": 1},
               commit_at=333),
        Record(rng, 1, 0, 600, {"adapt_mode": FROZEN}, pend={"adapt_mode": RDE, "adapt_mu_rde_shift": 11},
               commit_at=150, last_valid=5),
        Record(rng, 2, 2, 87, {"adapt_mode": CMA}),
        Record(rng, 3, 0, 88 * 3 + 87, {"adapt_mode": CMA}, last_valid=3),
        Record(rng, 4, 1, 88 * 3 + 89, {"adapt_mode": DD}, last_valid=1),
        Record(rng, 5, 2, 88 * 2 + 88, {"adapt_mode": RDE}, last_valid=7),
        Record(rng, 6, 1, 500, {"adapt_mode": DD, "adapt_mimo_frozen": 1},
               pend={"adapt_mode": FROZEN}, commit_at=200),
    ]
    write(outdir, "edges", records,
          ["frozen MIMO updates", "frozen interval ends", "slots past nvalid", "MIMO update past the record",
           "butterfly update past the record", "mode 1", "mode 2", "mode 3"], moved=moved)


def corner_run(outdir, seed):
    # full-scale butterfly inputs in every mode
    rng = np.random.default_rng(seed + 4)
    records = [Record(rng, number, modulation, 400, {"adapt_mode": mode, "adapt_mu_cma_shift": 10,
                                                     "adapt_mu_rde_shift": 10, "adapt_mu_dd_shift": 10},
                      style="corner")
               for number, (modulation, mode) in enumerate([(0, CMA), (1, RDE), (2, DD)])]
    write(outdir, "corner", records, ["samples at -8192 - 8192j", "butterfly increments", "mode 1", "mode 2", "mode 3"])


def wide_run(outdir, seed):
    # MIMO input past the old 12-bit range, within the interpolator's reach and at full 13-bit scale
    rng = np.random.default_rng(seed + 5)
    records = [
        Record(rng, 0, 0, 500, {"adapt_mode": CMA, "adapt_mu_mimo_shift": 12}, mimo_input="wide"),
        Record(rng, 1, 1, 500, {"adapt_mode": RDE, "adapt_mu_mimo_shift": 9, "adapt_interval": 255},
               mimo_input="wide", gap_share=0.0),
        Record(rng, 2, 2, 500, {"adapt_mode": DD, "adapt_mu_mimo_shift": 3}, mimo_input="wide", centers=BIG_CENTERS),
        Record(rng, 3, 0, 420, {"adapt_mode": CMA, "adapt_mu_mimo_shift": 0, "adapt_interval": 255},
               mimo_input="full", centers=BIG_CENTERS, style="loud"),
        Record(rng, 4, 2, 420, {"adapt_mode": DD, "adapt_mu_mimo_shift": 14}, mimo_input="full"),
    ]
    # the butterfly input stays off -8192 - 8192j, as in the moved runs
    for record in records:
        record.move_corners()
    write(outdir, "wide", records,
          ["MIMO increments", "MIMO input past 12 bits", f"MIMO input at {RS_REACH}",
           "MIMO input at 13-bit full scale", "MIMO saturated high", "MIMO saturated low", "mode 1", "mode 2",
           "mode 3"])


def main():
    outdir = pathlib.Path(sys.argv[1])
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    outdir.mkdir(parents=True, exist_ok=True)
    for make in (random_run, extremes_run, ties_run, edges_run, corner_run, wide_run):
        make(outdir, seed)

    # the same draws with no butterfly input at -8192 - 8192j, which the butterfly gradient gets
    # wrong, so that these runs still guard the rest of the arithmetic
    for make in (random_run, extremes_run, edges_run):
        make(outdir, seed, moved=True)


if __name__ == "__main__":
    main()
