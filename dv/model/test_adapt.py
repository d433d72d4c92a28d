import unittest

import numpy as np

import vn_adapt
import vn_butterfly
import vn_case
import vn_channel
import vn_config
import vn_mimo
import vn_model
import vn_resampler
import vn_pack
import vn_twin
from vn_vectors import Vectors


def round_away(value, shift):
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return -magnitude if value < 0 else magnitude


def clamp(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def context(blk_sets, hosts, coef_init=2):
    rec = vn_config.rec_settings({})
    return {"rec_cfg": rec, "coef_init": coef_init, "blk_sets": blk_sets, "host_coef": hosts}


def trajectory(start, loads, events, count, shape, writes=None, mask=None):
    # registers in force for each output vector, one plain step at a time
    regs = np.array(start, dtype=object).reshape(shape)
    out = []
    for n in range(count):
        if n in loads:
            regs = np.array(loads[n], dtype=object).reshape(shape)
        for kind, value in events.get(n, []):
            if kind == "inc":
                step = np.array(value, dtype=object).reshape(shape)
                if mask is not None:
                    step = step * mask(n)
                regs = regs + step
                regs = np.vectorize(lambda v: clamp(v, 32), otypes=[object])(regs)
            else:
                regs = writes(regs, value)
        out.append(regs.copy())
    return out


def multiplier(value, active):
    return clamp(round_away(int(value), 16), 16) if active else 0


class FilterEventTest(unittest.TestCase):
    def test_mimo_increments_after_loads(self):
        rng = np.random.default_rng(21)
        vectors = 40
        x = rng.integers(-2048, 2048, (4, 8 * vectors))
        first = rng.integers(-9000, 9000, (16, 15))
        second = rng.integers(-9000, 9000, (16, 15))
        blk0 = vn_config.blk_settings(None, {"mimo_taps": 15})
        blk1 = vn_config.blk_settings(None, {"mimo_taps": 9, "coef_load": 1})
        vin = vn_resampler.process(x, 1 << 28, [20])
        events = {}
        for n in (0, 3, 4, 5, 20, 33):
            scale = 1 << 31 if n == 33 else 1 << 22
            events[n] = [("inc", rng.integers(-scale, scale, (16, 15)))]
        flat = [(n, kind, value) for n, items in events.items() for kind, value in items]
        out = vn_mimo.Mimo().process(vin, context([blk0, blk1], [{"mimo": first}, {"mimo": second}]), flat)

        loads = {0: first * 65536, 20: second * 65536}
        def mask(n):
            taps = 15 if n < 20 else 9
            return np.array([[int(abs(k - 7) <= taps // 2) for k in range(15)]] * 16, dtype=object)

        regs = trajectory(first * 65536, loads, events, vectors, (16, 15), mask=mask)
        padded = np.concatenate([np.zeros((4, 7), dtype=np.int64), x,
                                 np.zeros((4, 8 * 12), dtype=np.int64)], axis=1)
        for vector in range(vectors):
            taps = 15 if vector < 20 else 9
            active = [abs(k - 7) <= taps // 2 for k in range(15)]
            coef = [[multiplier(regs[vector][f, k], active[k]) for k in range(15)] for f in range(16)]
            for slot in range(0, 8, 3):
                n = 8 * vector + slot
                for o in range(4):
                    total = sum(coef[4 * o + i][k] * int(padded[i, n - k + 14])
                                for i in range(4) for k in range(15))
                    self.assertEqual(out.data["samp"][1 + vector, o, slot], clamp(round_away(total, 13), 14),
                                     f"vector {vector} slot {slot} output {o}")

    def test_butterfly_increments_and_direct_writes(self):
        rng = np.random.default_rng(22)
        vectors = 24
        samples = rng.integers(-8192, 8192, (4, 8 * vectors))
        vin = Vectors(vectors + 10, samp=np.zeros((vectors + 10, 4, 8), dtype=np.int64))
        vin.side["leadin"][0] = 1
        vin.side["sor"][1] = 1
        vin.side["nvalid"][1:vectors + 1] = 8
        vin.side["flush"][vectors + 1:] = 1
        vin.data["samp"][1:vectors + 1] = samples.reshape(4, vectors, 8).transpose(1, 0, 2)
        blk = vn_config.blk_settings(None, {"bfly_taps": 31})
        events = {0: [("inc", rng.integers(-1 << 24, 1 << 24, (4, 31, 2)))],
                  7: [("inc", rng.integers(-1 << 24, 1 << 24, (4, 31, 2))),
                      ("wr", rng.integers(-1 << 29, 1 << 29, (2, 31, 2)))],
                  8: [("wr", rng.integers(-1 << 29, 1 << 29, (2, 31, 2)))],
                  15: [("inc", rng.integers(-1 << 24, 1 << 24, (4, 31, 2)))]}
        flat = [(n, kind, value) for n, items in events.items() for kind, value in items]
        out = vn_butterfly.Butterfly().process(vin, context([blk], [None], coef_init=1), flat)

        def write(regs, value):
            regs = regs.copy()
            regs[2:4] = np.array(value, dtype=object)
            return regs

        start = vn_butterfly.center_registers()
        regs = trajectory(start, {0: start}, events, vectors, (4, 31, 2), write)
        pol = samples[0::2] + 1j * samples[1::2]
        for vector in range(vectors):
            coef = np.array([[[multiplier(regs[vector][f, k, part], True) for part in range(2)]
                              for k in range(31)] for f in range(4)])
            taps = coef[..., 0] + 1j * coef[..., 1]
            for slot in range(4):
                n = 8 * vector + 2 * slot
                for o in range(2):
                    total = 0
                    for i in range(2):
                        for k in range(31):
                            m = n - k + 15
                            if 0 <= m < pol.shape[1]:
                                total += taps[2 * o + i, k] * pol[i, m]
                    expected = (clamp(round_away(int(total.real), 14), 14),
                                clamp(round_away(int(total.imag), 14), 14))
                    self.assertEqual(tuple(out.data["sym"][3 + vector, o, slot]), expected)

    def test_event_behind_computed_vector_refused(self):
        x = np.zeros((4, 8 * 10), dtype=np.int64)
        run = vn_mimo.Mimo().start(vn_resampler.process(x, 1 << 28, []),
                                   context([vn_config.blk_settings()], [None], coef_init=1))
        run.advance(5)
        with self.assertRaises(ValueError):
            run.add_event(4, "inc", np.zeros((16, 15), dtype=np.int64))


class ErrorTest(unittest.TestCase):
    def test_constant_modulus_error(self):
        rng = np.random.default_rng(31)
        for modulation in (0, 1, 2):
            for _ in range(300):
                y = rng.integers(-8192, 8192, 2)
                target = vn_adapt.CMA_R2[modulation]
                got = vn_adapt.constant_modulus_error(vn_adapt.Fixed, [int(y[0]), int(y[1])], target)
                ideal = (y[0] + 1j * y[1]) * (target - (y[0] ** 2 + y[1] ** 2)) / 2**23
                if abs(target - (y[0] ** 2 + y[1] ** 2)) / 2**9 < 32767:
                    self.assertLess(abs(complex(*got) - ideal), 1.5 * abs(ideal) / 2**9 + 1)

    def test_nearest_ring(self):
        rng = np.random.default_rng(32)
        for modulation in (1, 2):
            rings = np.array(vn_adapt.RINGS[modulation])
            for _ in range(500):
                y = [int(v) for v in rng.integers(-5000, 5000, 2)]
                q = y[0] ** 2 + y[1] ** 2
                nearest = rings[np.argmin(np.abs(rings - q))]
                self.assertEqual(vn_adapt.ring_energy(y, modulation), nearest)

    def test_decision_error_turns_back(self):
        rng = np.random.default_rng(33)
        for modulation in (0, 1, 2):
            unit = vn_adapt.LEVEL_UNIT[modulation]
            top = vn_adapt.LEVELS[modulation] - 1
            for _ in range(300):
                z = [int(v) for v in rng.integers(-(top + 1) * unit, (top + 1) * unit, 2)]
                phase = int(rng.integers(0, 1 << 16))
                levels = [unit * min(max(2 * int(np.floor(part / (2 * unit))) + 1, -top), top) for part in z]
                ideal = complex(levels[0] - z[0], levels[1] - z[1]) * np.exp(2j * np.pi * phase / 2**16)
                got = complex(*vn_adapt.decision_error(z, phase, modulation))
                self.assertLess(abs(got - ideal), abs(ideal) * 2 * np.pi / 1024 + 2)

    def test_guard_mirror(self):
        rng = np.random.default_rng(34)
        regs = rng.integers(-(1 << 31), 1 << 31, (4, 31, 2))
        regs[0, 3, 1] = -(1 << 31)
        out = vn_adapt.mirror(regs, vn_adapt.Fixed)
        xx = regs[0, :, 0] + 1j * regs[0, :, 1].astype(float)
        xy = regs[1, :, 0] + 1j * regs[1, :, 1].astype(float)
        for k in range(31):
            if k != 27:
                self.assertEqual(complex(*out[1, k]), np.conj(xx[30 - k]))
            self.assertEqual(complex(*out[0, k]), max(min(-xy[30 - k].real, 2**31 - 1), -2**31)
                             + 1j * xy[30 - k].imag)
        self.assertEqual(out[1, 27, 1], (1 << 31) - 1)

    def test_determinant(self):
        one = 16384
        self.assertEqual(vn_adapt.Adapt.monitor([(one, 0), (0, 0), (0, 0), (one, 0)]), 16384)
        self.assertEqual(vn_adapt.Adapt.monitor([(one, 0), (one, 0), (one, 0), (one, 0)]), 0)
        rng = np.random.default_rng(35)
        for _ in range(200):
            c = [complex(*rng.integers(-16384, 16384, 2)) for _ in range(4)]
            det = (c[0] * c[3] - c[1] * c[2]) / 2**14
            got = vn_adapt.Adapt.monitor([(int(v.real), int(v.imag)) for v in c])
            expected = min(abs(np.clip(det.real, -32768, 32767)) + abs(np.clip(det.imag, -32768, 32767)), 65535)
            self.assertLessEqual(abs(got - expected), 1.0)


def run_case(case):
    model = vn_model.Model()
    out = []
    for entry in vn_case.plan(case):
        data, generated = vn_case.record_bytes(entry)
        result = model.run(vn_case.model_record(entry, data, [], False))
        out.append((result, generated))
    return out


def dispersion(result, part):
    sym = vn_twin.model_symbols(result)
    count = sym.shape[1]
    piece = sym[:, part * count // 4:(part + 1) * count // 4]
    power = np.abs(piece) ** 2
    return np.std(power, axis=1) / np.mean(power, axis=1)


ACQUIRE = {"modulation": "qpsk", "symbols": 16000, "snr_db": 20, "pol_theta": 0.6, "pol_phi": 0.9,
           "dgd": 0.3, "prbs_x": "prbs15", "prbs_y": "prbs31"}
CMA = {"adapt_mode": 1, "adapt_mu_cma_shift": 3, "adapt_mu_mimo_shift": 9, "adapt_interval": 88,
       "adapt_guard_updates": 0}


class AcquisitionTest(unittest.TestCase):
    def test_cma_from_center_taps(self):
        case = {"seed": 5, "records": [{"channel": ACQUIRE, "blk": CMA}]}
        result, _ = run_case(case)[0]
        data = int(np.sum(result.streams["bfly"].data_mask()))
        self.assertEqual(result.adapt["updates"], data // 88)
        for pol in range(2):
            self.assertEqual(result.ber[pol]["lock"], 1, f"polarization {pol}")
        self.assertTrue(np.all(dispersion(result, 3) < 0.6 * dispersion(result, 0)))

    def test_singular_start_and_guard(self):
        # both outputs start on the X input, so CMA keeps them on one polarization unless the
        # guard mirrors the Y filters
        bfly = [[[0, 0]] * 31 for _ in range(4)]
        bfly[0][15] = [16384, 0]
        bfly[2][15] = [16384, 0]
        mimo = np.zeros((16, 15), dtype=int)
        for trib in range(4):
            mimo[5 * trib, 7] = 16384
        start = {"coef_init": "host", "host_coef": {"mimo": mimo.tolist(), "bfly": bfly}}
        base = dict(CMA, adapt_det_thresh=4000, adapt_mimo_frozen=1)
        off = run_case({"seed": 7, "records": [dict(start, channel=ACQUIRE, blk=base)]})[0][0]
        on = run_case({"seed": 7, "records": [dict(start, channel=ACQUIRE,
                                                    blk=dict(base, adapt_guard_updates=8))]})[0][0]
        self.assertEqual(off.adapt["singular"], 1)
        self.assertGreater(off.adapt["guard_events"], 0)
        self.assertLess(off.adapt["det"], 4000)
        self.assertFalse(off.ber[0]["lock"] and off.ber[1]["lock"])
        self.assertEqual(on.adapt["singular"], 0)
        self.assertEqual(on.adapt["guard_events"], 0)
        self.assertEqual(sum(1 for event in on.events["bfly"] if event[1] == "wr"), 8)
        for pol in range(2):
            self.assertEqual(on.ber[pol]["lock"], 1, f"polarization {pol}")


def aligned_snr(received, sent, start):
    # data-aided SNR of each output against the sent polarization and symbol delay that fit best,
    # because blind adaptation may settle on either polarization and a neighbouring tap
    figures = []
    for p in range(2):
        best = -np.inf
        for q in range(2):
            for delay in range(-2, 3):
                y = received[p, start:received.shape[1] - 2]
                s = sent[q, start + delay:start + delay + len(y)]
                gain = np.vdot(s, y) / np.vdot(s, s)
                noise = np.mean(np.abs(y - gain * s) ** 2)
                best = max(best, 10 * np.log10(np.mean(np.abs(gain * s) ** 2) / noise))
        figures.append(best)
    return np.array(figures)


class TwinTest(unittest.TestCase):
    def compare(self, channel, blk, label, final_mode, before=None):
        # before, when given, is the block-class set of a record run first, whose coefficients the
        # compared record keeps
        channel = vn_channel.settings(channel)
        generated = vn_channel.generate(channel)
        data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], 8)
        rec = vn_config.rec_settings({"modulation": "qpsk", "prbs_x": "prbs15", "prbs_y": "prbs31"})
        record = vn_model.Record(data, rec, 1 if before is None else 0, [vn_config.blk_settings(None, blk)], [None])
        model_unit = vn_model.Model()
        twin_unit = vn_twin.Twin()
        if before is not None:
            first = vn_model.Record(data, rec, 1, [vn_config.blk_settings(None, before)], [None])
            model_unit.run(first)
            twin_unit.run(first)
        result = model_unit.run(record)
        model = vn_twin.model_symbols(result)
        twin = twin_unit.run(record)
        count = min(model.shape[1], twin.shape[1])
        sent = generated["sent"]
        start = count // 2
        model_snr = aligned_snr(model[:, :count], sent, start)
        twin_snr = aligned_snr(twin[:, :count], sent, start)
        print(f"\n{label} after {start} symbols: model {model_snr[0]:.2f} / {model_snr[1]:.2f} dB, "
              f"twin {twin_snr[0]:.2f} / {twin_snr[1]:.2f} dB (X / Y)")
        self.assertEqual(result.adapt["mode"], final_mode)
        self.assertTrue(np.all(twin_snr > 14.0))
        self.assertTrue(np.all(np.abs(model_snr - twin_snr) < 0.3))

    def test_constant_modulus(self):
        self.compare(dict(ACQUIRE, seed=5), CMA, "CMA on QPSK at 20 dB", 1)

    def test_decision_directed(self):
        # the automatic mode is the staged controller, which the twin of vn_twin_acq covers, so
        # decision-directed adaptation continues here from the coefficients of a CMA record
        offset = 0.0005
        word = int(offset * 2**32)
        blk = dict(CMA, adapt_mode=3, adapt_mu_dd_shift=4, foe_freq=word)
        self.compare(dict(ACQUIRE, seed=9, linewidth=1e-5, freq_offset=offset), blk,
                     "DD after CMA on QPSK at 20 dB with phase noise and a frequency offset", 3,
                     before=dict(CMA, foe_freq=word))


def log_hex(values, pairs):
    values = np.asarray(values).reshape(-1, 2)[:, ::-1] if pairs else np.asarray(values).reshape(-1)
    total = 0
    for index, value in enumerate(np.asarray(values).reshape(-1)):
        total |= (int(value) & 0xFFFFFFFF) << (32 * index)
    return f"{total:x}"


class CoefficientLogTest(unittest.TestCase):
    def write_traces(self, folder, results, corrupt=False):
        for unit in ("mimo", "bfly"):
            lines = []
            for number, result in enumerate(results):
                for vidx, kind, value in result.events[unit]:
                    if kind == "wr":
                        full = np.zeros((4, 31, 2), dtype=np.int64)
                        full[2:4] = value
                        value = full
                    lines.append(f"{kind} {number} {vidx} 0 {log_hex(value, unit == 'bfly')}")
            if corrupt and unit == "bfly":
                words = lines[1].split()
                words[2] = str(int(words[2]) + 1)
                lines[1] = " ".join(words)
            with open(f"{folder}/mon_coef_{unit}.txt", "w") as handle:
                handle.write("\n".join(lines) + "\n")
        traces = {}
        for unit in ("mimo", "bfly"):
            fields = [vn_case.expected_fields(unit, result) for result in results]
            merged = {name: np.concatenate([f[name] for f in fields]) for name in fields[0]}
            traces[unit] = vn_pack.pack_fields(merged, vn_pack.LAYOUTS[unit])
        return traces

    def test_replay_of_the_log(self):
        import tempfile
        bfly = [[[0, 0]] * 31 for _ in range(4)]
        bfly[0][15] = [16384, 0]
        bfly[2][15] = [16384, 0]
        case = {"seed": 8, "records": [
            {"channel": dict(ACQUIRE, symbols=2400), "blk": dict(CMA, bfly_taps=21, mimo_taps=9)},
            {"channel": dict(ACQUIRE, symbols=2000), "coef_init": "host",
             "host_coef": {"mimo": "identity", "bfly": bfly}, "blk": dict(CMA, adapt_guard_updates=3)}]}
        model = vn_model.Model()
        records, results = [], []
        for entry in vn_case.plan(case):
            data, _ = vn_case.record_bytes(entry)
            records.append(vn_case.model_record(entry, data, [], False))
            results.append(model.run(records[-1]))
        self.assertGreater(sum(1 for event in results[1].events["bfly"] if event[1] == "wr"), 0)
        with tempfile.TemporaryDirectory() as folder:
            traces = self.write_traces(folder, results)
            report = vn_case.Report(0)
            vn_case.check_coef_log(report, folder, records, results, traces)
            self.assertEqual(report.count, 0)

            # an update logged one vector late must show in the log and in the replayed outputs
            traces = self.write_traces(folder, results, corrupt=True)
            report = vn_case.Report(0)
            vn_case.check_coef_log(report, folder, records, results, traces)
            self.assertGreater(report.count, 1)


if __name__ == "__main__":
    unittest.main()
