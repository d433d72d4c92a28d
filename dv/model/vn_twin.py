import numpy as np

import vn_aaf
import vn_adapt
import vn_bps
import vn_butterfly
import vn_channel
import vn_config
import vn_const
import vn_foe
import vn_ingest
import vn_mimo
import vn_model
import vn_resampler
from vn_vectors import Vectors

LEVEL_UNIT = {0: 2048, 1: 916, 2: 447}
LEVELS = {0: 2, 1: 4, 2: 8}
FLUSH_SAMPLES = 8 * vn_resampler.FLUSH_VECTORS
MIMO_TAPS, MIMO_CENTER = 15, 7
BFLY_TAPS, BFLY_CENTER = 31, 15


def loops(samples, counts, cfg):
    # the ingest loops of the specification with every state in samples and no truncation
    out = samples.astype(float)
    dc_on = bool(cfg["dc_enable"])
    gain_on = bool(cfg["gain_enable"])
    if not dc_on and not gain_on:
        return out

    dc = [vn_ingest.signed(cfg["dc_preset"][k], 16) / 16.0 for k in range(4)]
    presets = [(int(cfg["gain_preset"][k]) & 0xFFFF) / 4096.0 for k in range(4)]
    shared = not cfg["gain_per_trib"]
    gain = [presets[0]] * 4 if shared else presets
    dc_step = 2.0 ** -(int(cfg["dc_shift"]) + 6)
    gain_step = 2.0 ** -(int(cfg["gain_shift"]) + 13)
    target = float(int(cfg["gain_target"]) & 0xFFFF)
    dc_history = [list(dc) for _ in range(vn_ingest.DC_DELAY)]
    gain_history = [list(gain) for _ in range(vn_ingest.GAIN_DELAY)]
    starts = np.concatenate([[0], np.cumsum(counts)])

    for group, count in enumerate(counts):
        lo, hi = starts[group], starts[group + 1]
        x = samples[:, lo:hi].astype(float)

        # dc stage
        applied = np.array(dc_history[0]) if dc_on else np.zeros(4)
        y = x - applied[:, None]
        if dc_on and not cfg["dc_freeze"]:
            error = x.sum(axis=1) - count * applied
            dc = [dc[k] + error[k] * dc_step for k in range(4)]
        dc_history = dc_history[1:] + [list(dc)]

        # gain stage
        gains = np.array(gain_history[0]) if gain_on else np.ones(4)
        out[:, lo:hi] = y * gains[:, None]
        if gain_on and not cfg["gain_freeze"]:
            magnitude = np.abs(y).sum(axis=1)
            if shared:
                error = 4 * count * target - magnitude.sum() * gains[0]
                gain = [max(gain[0] + error * gain_step, 0.0)] * 4
            else:
                error = count * target - magnitude * gains
                gain = [max(gain[k] + error[k] * gain_step, 0.0) for k in range(4)]
        gain_history = gain_history[1:] + [list(gain)]
    return out


def antialias(samples, ratio):
    taps = vn_aaf.TAPS[vn_aaf.coefficient_set(ratio)] / float(vn_aaf.ONE)
    count = samples.shape[1]
    return np.array([np.convolve(row, taps)[vn_aaf.DELAY:vn_aaf.DELAY + count] for row in samples])


def resample(samples, ratio):
    # Catmull-Rom at the exact positions, flush samples appended as zeros
    samples = np.asarray(samples, dtype=float)
    count = samples.shape[1]
    step = vn_resampler.clamp_step(ratio)
    outputs = vn_resampler.valid_outputs(count, step)
    vectors = max(1, -(-outputs // 8))
    position = np.arange(8 * vectors, dtype=np.int64) * step
    index = position >> vn_resampler.RATIO_FRAC
    frac = (position & ((1 << vn_resampler.RATIO_FRAC) - 1)) / float(1 << vn_resampler.RATIO_FRAC)
    padded = np.concatenate([np.zeros((4, 2)), samples, np.zeros((4, 3))], axis=1)

    def tap(offset):
        return padded[:, np.clip(index + offset, -2, count + 2) + 2]

    a, b, c, d = tap(-1), tap(0), tap(1), tap(2)
    out = b + 0.5 * frac * (c - a + frac * (2 * a - 5 * b + 4 * c - d + frac * (3 * (b - c) + d - a)))
    out[:, np.arange(8 * vectors) >= outputs] = 0.0
    return np.concatenate([out, np.zeros((4, FLUSH_SAMPLES))], axis=1), outputs


def cubic(samples, positions):
    # Catmull-Rom at exact real positions, zero outside the record
    count = samples.shape[1]
    index = np.floor(positions).astype(np.int64)
    frac = positions - index
    padded = np.concatenate([np.zeros((4, 2)), samples, np.zeros((4, 3))], axis=1)

    def tap(offset):
        return padded[:, np.clip(index + offset, -2, count + 2) + 2]

    a, b, c, d = tap(-1), tap(0), tap(1), tap(2)
    out = b + 0.5 * frac * (c - a + frac * (2 * a - 5 * b + 4 * c - d + frac * (3 * (b - c) + d - a)))
    out[:, index >= count] = 0.0
    return out


def signed_turns(word):
    return int(vn_ingest.signed(int(word) & 0xFFFFFFFF, 32)) / 2.0**32


def wrapped(turns):
    return (turns + 0.5) % 1.0 - 0.5



def front_end(data, cfg):
    # unpack, deskew, the ingest loops and the anti-alias filter
    samples, counts = vn_ingest.unpack(data, int(cfg["pack"]), cfg["adc_bits"])
    aligned = vn_ingest.deskew(samples, cfg["deskew"])
    return antialias(loops(aligned, counts, cfg), cfg["ratio"])


def mimo_filter(x, coef):
    # 4x4 real filter, twice the input at a center tap of 1.0
    y = np.zeros(x.shape)
    for o in range(4):
        for i in range(4):
            full = np.convolve(x[i], coef[4 * o + i])
            y[o] += 2.0 * full[MIMO_CENTER:MIMO_CENTER + x.shape[1]]
    return y


def butterfly(y, coef):
    # 2x2 complex filter, symbols at the even samples
    pol = np.array([y[0] + 1j * y[1], y[2] + 1j * y[3]])
    sym = np.zeros((2, y.shape[1] // 2), dtype=complex)
    for out_pol in range(2):
        total = np.zeros(y.shape[1], dtype=complex)
        for in_pol in range(2):
            full = np.convolve(pol[in_pol], coef[2 * out_pol + in_pol])
            total += full[BFLY_CENTER:BFLY_CENTER + y.shape[1]]
        sym[out_pol] = total[0::2]
    return sym

class FrequencyLoop:
    # the frequency unit on real numbers: a fixed word, or the coarse estimate of foe_mode 2 from
    # the fourth powers of the kept pairs of its input, summed over every block since the epoch
    # started and written from D_foe vectors after each block end. Kept between calls, so that a
    # longer prefix of the same butterfly output continues where the previous call ended.

    def __init__(self, blk, modulation, sets=None, commit_vidx=()):
        self.sets = list(sets or [blk])
        self.commits = {int(index): number + 1 for number, index in enumerate(commit_vidx)}
        self.modulation = modulation
        self.theta = 0.0
        self.previous = np.zeros(2, dtype=complex)
        self.previous_kept = np.zeros(2, dtype=bool)
        self.sym = np.zeros((2, 0), dtype=complex)
        self.out = np.zeros((2, 0), dtype=complex)
        self.turn = np.zeros(0)
        self.load(blk, 0)

    def load(self, blk, n):
        mode = int(blk["foe_mode"])
        if mode == 3:
            raise ValueError("the twin tracks the frequency only in its staged acquisition")
        self.coarse = mode == 2
        self.size = 1 << max(int(blk["foe_block_log2"]), 4)
        self.freq = signed_turns(blk["foe_freq"])
        self.start = self.freq
        self.epoch = n
        self.total = 0j
        self.results = {}

    def extend(self, sym):
        done = self.sym.shape[1]
        if sym.shape[1] < done or not np.array_equal(sym[:, :done], self.sym):
            raise ValueError("the butterfly output changed under the frequency loop")
        out = np.zeros((2, sym.shape[1] - done), dtype=complex)
        turn = np.zeros(out.shape[1])
        for n in range(done // 4, sym.shape[1] // 4):
            # a commit that leaves the staged mode reloads the word and drops the results in flight
            if n in self.commits:
                blk = self.sets[self.commits[n]]
                if int(blk["foe_mode"]) != 1:
                    self.load(blk, n)
                else:
                    self.coarse = False
            if n in self.results:
                self.freq = self.results.pop(n)
            x = sym[:, 4 * n:4 * n + 4]
            phase = self.theta + self.freq * np.arange(4)
            k = 4 * n - done
            out[:, k:k + 4] = x * np.exp(-2j * np.pi * phase)[None, :]
            turn[k:k + 4] = 2 * np.pi * phase
            self.theta = (self.theta + 4 * self.freq) % 1.0

            # fourth power of the kept pairs of the input, every pair at one scale
            kept = vn_foe.kept_ring(np.abs(x) ** 2, self.modulation)
            before = np.concatenate([self.previous[:, None], x[:, :3]], axis=1)
            before_kept = np.concatenate([self.previous_kept[:, None], kept[:, :3]], axis=1)
            if n == 0:
                before_kept[:, 0] = False
            self.previous, self.previous_kept = x[:, 3], kept[:, 3]
            if not self.coarse:
                continue
            self.total += np.sum(np.where(kept & before_kept, (x * np.conj(before) / 2.0**11) ** 4, 0))
            if n % self.size == self.size - 1 and n - self.epoch + 1 >= self.size and self.total != 0:
                offset = wrapped(np.angle(self.total) / (2 * np.pi) - 4 * self.start) / 4
                self.results[n + vn_foe.DELAY] = wrapped(self.start + offset)
        self.sym = sym.copy()
        self.out = np.concatenate([self.out, out], axis=1)
        self.turn = np.concatenate([self.turn, turn])
        return self.out, self.turn


def frequency_loop(sym, blk, modulation):
    # derotation by the frequency unit of the twin over a whole record without commits
    out, _ = FrequencyLoop(blk, modulation).extend(sym)
    return out


def active(taps, length, center):
    return (np.abs(np.arange(length) - center) <= int(taps) // 2).astype(float)


def record_vectors(x, outputs):
    # the resampler output of one record as vectors, data first and flush after
    count = x.shape[1] // 8
    data_vectors = max(1, -(-outputs // 8))
    vin = Vectors(count, samp=x.reshape(4, count, 8).transpose(1, 0, 2))
    vin.side["sor"][0] = 1
    vin.side["nvalid"][:data_vectors] = 8
    vin.side["nvalid"][data_vectors - 1] = outputs - 8 * (data_vectors - 1)
    vin.side["eor"][data_vectors - 1] = 1
    vin.side["flush"][data_vectors:] = 1
    return vin, count, data_vectors


class Twin:
    # coefficient registers as real numbers, carried from record to record

    def __init__(self):
        self.reset()

    def reset(self):
        self.adapt = TwinAdapt()
        self.mimo = np.zeros((16, MIMO_TAPS))
        for trib in range(4):
            self.mimo[5 * trib, MIMO_CENTER] = 1.0
        self.bfly = np.zeros((4, BFLY_TAPS), dtype=complex)
        self.bfly[0, BFLY_CENTER] = 1.0
        self.bfly[3, BFLY_CENTER] = 1.0

    def load(self, record):
        if record.commit_vidx:
            raise ValueError("the twin runs records without commits")
        if record.coef_init == 1:
            self.reset()
        elif record.coef_init == 2:
            host = record.host_coef[0]
            self.mimo = np.asarray(host["mimo"], dtype=float).reshape(16, MIMO_TAPS) / 2**14
            bfly = np.asarray(host["bfly"], dtype=float).reshape(4, BFLY_TAPS, 2) / 2**14
            self.bfly = bfly[..., 0] + 1j * bfly[..., 1]

    def adaptive(self, record, x, outputs, mod):
        # the filters and the adaptation engine of the model on real numbers, open loops only
        blk = record.blk_sets[0]
        if int(blk["foe_mode"]) >= 2 or blk["timing_closed"]:
            raise ValueError("the twin adapts with open loops only")
        if int(blk["foe_mode"]) == 1 and any(int(item["adapt_mode"]) == 4 for item in record.blk_sets):
            raise ValueError("the staged acquisition runs in the twin of vn_twin_acq")
        vin, count, data_vectors = record_vectors(x, outputs)
        ctx = record.context()
        mimo, bfly = TwinMimo(), TwinButterfly()
        mimo.regs = self.mimo * 2.0**30
        bfly.regs = np.stack([self.bfly.real, self.bfly.imag], axis=-1) * 2.0**30
        mimo_run = mimo.start(vin, ctx)
        bfly_run = bfly.start(mimo_run.out, ctx)

        def carrier(bfly_out, positions, ctx):
            return twin_carrier(bfly_out, bfly_run.front, positions - bfly_run.front, blk, mod)

        vn_model.equalize(self.adapt, ctx, mimo_run, bfly_run, carrier)
        mimo_run.finish()
        out = bfly_run.finish()
        self.mimo = mimo.regs / 2.0**30
        self.bfly = (bfly.regs[..., 0] + 1j * bfly.regs[..., 1]) / 2.0**30
        data_symbols = (outputs + 1) // 2
        return twin_carrier(out, bfly_run.front, count, blk, mod)["z"][:, :data_symbols]

    def run(self, record):
        # returns the phase search output of the data symbols, complex, per polarization
        self.load(record)
        cfg = record.rec_cfg
        blk = record.blk_sets[0]
        mod = vn_bps.modulation_code(cfg["modulation"])

        # ingest and resampler
        samples, counts = vn_ingest.unpack(record.data, int(cfg["pack"]), cfg["adc_bits"])
        if record.error:
            counts = np.concatenate([counts, [0]]) if len(record.data) else np.array([0])
        aligned = vn_ingest.deskew(samples, cfg["deskew"])
        filtered = antialias(loops(aligned, counts, cfg), cfg["ratio"])
        if blk["timing_closed"]:
            import vn_twin_timing

            x, outputs = vn_twin_timing.timing_loop(filtered, cfg["ratio"], blk)
            x = np.concatenate([x, np.zeros((4, FLUSH_SAMPLES))], axis=1)
        else:
            x, outputs = resample(filtered, cfg["ratio"])

        if any(int(item["adapt_mode"]) for item in record.blk_sets):
            return self.adaptive(record, x, outputs, mod)

        y = mimo_filter(x, self.mimo * active(blk["mimo_taps"], MIMO_TAPS, MIMO_CENTER)[None, :])
        sym = butterfly(y, self.bfly * active(blk["bfly_taps"], BFLY_TAPS, BFLY_CENTER)[None, :])

        # frequency derotation with the exact NCO phase
        if int(blk["foe_mode"]) >= 2:
            sym = frequency_loop(sym, blk, mod)
        else:
            freq = int(vn_ingest.signed(blk["foe_freq"], 32))
            t = np.arange(sym.shape[1], dtype=np.int64)
            phase = ((t * freq) & 0xFFFFFFFF) / 2.0**32
            sym = sym * np.exp(-2j * np.pi * phase)[None, :]

        # phase search without distance quantization
        data_symbols = (outputs + 1) // 2
        out = np.zeros((2, data_symbols), dtype=complex)
        for p in range(2):
            out[p] = phase_search(sym[p], mod, blk)[:data_symbols]
        return out


class Exact:
    # the adaptation engine without rounding or saturation

    @staticmethod
    def rnd(value, shift):
        return value / 2.0**shift

    @staticmethod
    def sat(value, width):
        return value

    @staticmethod
    def coefficient(value):
        return float(value) / 2.0**16

    @staticmethod
    def zeros(shape):
        return np.zeros(shape)


class TwinAdapt(vn_adapt.Adapt):
    @staticmethod
    def monitor(centers):
        a, b, c, d = (complex(*pair) for pair in centers)
        det = (a * d - b * c) / 2.0**14
        return abs(det.real) + abs(det.imag)

    @staticmethod
    def dd_error(engine, v, slot, pol):
        t = 4 * v + slot
        z = engine.carrier["z"][pol, t]
        unit = LEVEL_UNIT[engine.modulation]
        top = LEVELS[engine.modulation] - 1
        d = complex(*(unit * np.clip(2 * np.floor(part / (2 * unit)) + 1, -top, top) for part in (z.real, z.imag)))
        e = (d - z) * np.exp(1j * engine.carrier["phase"][pol, t])
        return (e.real, e.imag)

    def start(self, ctx, mimo_run, bfly_run, carrier_prefix):
        self.guard_events = 0
        return vn_adapt.Engine(self, ctx, mimo_run, bfly_run, carrier_prefix, arith=Exact)


def twin_carrier(bfly_out, front, vectors, blk, mod):
    # exact derotation and the unquantized phase search over the first vectors of a record, with
    # the phase that each symbol lost
    sym = bfly_out.data["sym"][front:front + vectors]
    pol = (sym[..., 0] + 1j * sym[..., 1]).transpose(1, 0, 2).reshape(2, -1)
    freq = int(vn_ingest.signed(blk["foe_freq"], 32))
    t = np.arange(pol.shape[1], dtype=np.int64)
    turn = 2 * np.pi * ((t * freq) & 0xFFFFFFFF) / 2.0**32
    pol = pol * np.exp(-1j * turn)[None, :]
    z = np.zeros_like(pol)
    phase = np.zeros(pol.shape)
    for p in range(2):
        z[p], removed = phase_search(pol[p], mod, blk, with_phase=True)
        phase[p] = turn + removed
    return {"z": z, "phase": phase}


def phase_search(sym, mod, blk, with_phase=False):
    phases = vn_bps.phases_of(blk["bps_phases"])
    half = vn_bps.half_window(blk["bps_window"])
    top = LEVELS[mod] - 1
    index = np.arange(phases) * (64 // phases)
    v = sym[None, :] / LEVEL_UNIT[mod] * np.exp(-2j * np.pi * index / 256)[:, None]

    def error(part):
        level = np.clip(2 * np.floor(part / 2) + 1, -top, top)
        return part - level

    distance = error(v.real) ** 2 + error(v.imag) ** 2
    cum = np.concatenate([np.zeros((phases, 1)), np.cumsum(distance, axis=1)], axis=1)
    span = np.arange(len(sym))
    upper = np.minimum(span + half + 1, len(sym))
    lower = np.maximum(span - half, 0)
    estimate = index[np.argmin(cum[:, upper] - cum[:, lower], axis=0)]
    previous = np.concatenate([[0], estimate[:-1]])
    unwrapped = np.cumsum(((estimate - previous + 32) & 63) - 32) & 255
    if with_phase:
        return sym * np.exp(-2j * np.pi * unwrapped / 256), 2 * np.pi * unwrapped / 256
    return sym * np.exp(-2j * np.pi * unwrapped / 256)


class TwinMimo(vn_mimo.Mimo):
    # the registers as real numbers on the model's scale, every sum unrounded and unsaturated

    def __init__(self):
        self.regs = self.center()

    def reset(self):
        self.regs = self.center()

    @staticmethod
    def center():
        return vn_mimo.center_registers().astype(float)

    @staticmethod
    def host(value):
        return vn_mimo.host_registers(value).astype(float)

    @staticmethod
    def multipliers(regs, taps):
        return regs / 2.0**16 * vn_mimo.active_taps(MIMO_TAPS, MIMO_CENTER, taps)[None, :]

    @staticmethod
    def add(regs, value):
        return regs + value

    @staticmethod
    def empty_output(count):
        return Vectors(count, samp=np.zeros((count, 4, 8)))

    @classmethod
    def filter(cls, run, first, last, coef):
        return cls.accumulate(run, first, last, coef) / 2.0**13


class TwinButterfly(vn_butterfly.Butterfly):
    def __init__(self):
        self.regs = self.center()

    def reset(self):
        self.regs = self.center()

    @staticmethod
    def center():
        return vn_butterfly.center_registers().astype(float)

    @staticmethod
    def host(value):
        return vn_butterfly.host_registers(value).astype(float)

    @staticmethod
    def multipliers(regs, taps):
        return regs / 2.0**16 * vn_mimo.active_taps(BFLY_TAPS, BFLY_CENTER, taps)[None, :, None]

    @staticmethod
    def add(regs, value):
        return regs + value

    @staticmethod
    def empty_output(count):
        return Vectors(count, sym=np.zeros((count, 2, 4, 2)))

    @classmethod
    def filter(cls, run, first, last, coef):
        acc_re, acc_im = cls.accumulate(run, first, last, coef)
        return np.stack([acc_re, acc_im], axis=-1) / 2.0**14


def model_symbols(result):
    sym = result.entries["sym"]
    valid = result.valid_slots()
    out = []
    for p in range(2):
        out.append((sym[:, p, :, 0] + 1j * sym[:, p, :, 1])[valid])
    return np.array(out)


def snr_db(received, sent, skip):
    # data-aided, with the complex gain that fits best
    stop = min(received.shape[1], sent.shape[1]) - skip
    figures = []
    for p in range(2):
        y = received[p, skip:stop]
        s = sent[p, skip:stop]
        gain = np.vdot(s, y) / np.vdot(s, s)
        noise = np.mean(np.abs(y - gain * s) ** 2)
        figures.append(10 * np.log10(np.mean(np.abs(gain * s) ** 2) / noise))
    return figures


def output_snr(channel, rec=None, blk=None, coef_init="center", host_coef=None, skip=64):
    # output SNR in dB per polarization of the bit-exact model and of the twin for one record
    channel = vn_channel.settings(channel)
    generated = vn_channel.generate(channel)
    data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], int(channel["pack"]))
    derived = {"sps": channel["sps"], "modulation": channel["modulation"], "prbs_x": channel["prbs_x"],
               "prbs_y": channel["prbs_y"], "adc_bits": generated["adc_bits"],
               "pack": int(channel["pack"])}
    derived.update(rec or {})
    rec_cfg = vn_config.rec_settings(derived)
    blk_set = vn_config.blk_settings(None, blk or {})
    record = vn_model.Record(data, rec_cfg, vn_config.COEF_INIT[coef_init], [blk_set], [host_coef])
    model_out = model_symbols(vn_model.Model().run(record))
    twin_out = Twin().run(record)
    sent = generated["sent"]
    return {"model": snr_db(model_out, sent, skip), "twin": snr_db(twin_out, sent, skip),
            "symbols": int(model_out.shape[1])}
