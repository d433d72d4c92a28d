import json
import math
import os
import unittest

import numpy as np

import vn_case
import vn_channel
import vn_config
import vn_foe
import vn_ingest
import vn_resampler
import vn_twin
from vn_vectors import Vectors

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
CHANNEL = {"modulation": "qpsk", "pulse": "rc", "rolloff": 0.3, "symbols": 8000, "sps": 2.0,
           "snr_db": 20, "adc_bits": 8, "pack": 8, "seed": 3}


def ingest_samples(channel):
    channel = vn_channel.settings(channel)
    generated = vn_channel.generate(channel)
    data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], int(channel["pack"]))
    rec = vn_config.rec_settings({"sps": channel["sps"], "adc_bits": generated["adc_bits"],
                                  "pack": channel["pack"]})
    return vn_ingest.process(data, rec, False)["samples"], rec["ratio"]


def timing(closed=1, kp=10, ki=16, clamp=65535):
    return vn_config.blk_settings(None, {"timing_closed": closed, "timing_kp_shift": kp,
                                         "timing_ki_shift": ki, "timing_clamp": clamp})


def errors_of(samples, ratio, blk_sets, commit_vidx=()):
    # the resampler output and the timing error E of every vector that updates the loop
    seen = []
    original = vn_resampler.timing_errors

    def spy(rows):
        values = original(rows)
        seen.extend(int(v) for v in values)
        return values

    vn_resampler.timing_errors = spy
    try:
        vec = vn_resampler.process(samples, ratio, commit_vidx, False, blk_sets)
    finally:
        vn_resampler.timing_errors = original
    return vec, np.array(seen, dtype=float) / 2**28


def symbols_of(vec):
    return (int(np.sum(vec.side["nvalid"][vec.side["flush"] == 0])) + 1) // 2


class ArctangentTest(unittest.TestCase):
    def test_table(self):
        table = [math.floor(2**20 * math.atan(2.0**-i) / (2 * math.pi) + 0.5) for i in range(12)]
        self.assertEqual(table, vn_resampler.ATAN_STEPS)

    def test_against_atan2(self):
        # twelve steps without guard bits: a few LSB at full scale, coarser for short vectors
        rng = np.random.default_rng(4)
        for magnitude, limit in ((32000, 8), (4096, 16), (1024, 40)):
            angle = rng.uniform(-np.pi, np.pi, 5000)
            x = np.round(magnitude * np.cos(angle)).astype(np.int64)
            y = np.round(magnitude * np.sin(angle)).astype(np.int64)
            want = np.arctan2(y, x) / (2 * np.pi) * 2**16
            error = (vn_resampler.atan(x, y) - want + 2**15) % 2**16 - 2**15
            self.assertLess(np.max(np.abs(error)), limit, magnitude)
            self.assertLess(abs(np.mean(error)), 1.0, magnitude)
        self.assertEqual(int(vn_resampler.atan(0, 0)), 0)
        axes = vn_resampler.atan([1000, 0, -1000, 0], [0, 1000, 0, -1000])
        error = (axes - np.array([0, 16384, -32768, -16384]) + 2**15) % 2**16 - 2**15
        self.assertTrue(np.all(np.abs(error) < 8), axes.tolist())

    def test_norm16(self):
        rows = np.array([[2**15 - 1, -2**15, 3], [2**15, 0, 0], [-(2**20), 5, 2**19]])
        out = vn_resampler.norm16(rows)
        self.assertEqual(out[0].tolist(), [2**15 - 1, -2**15, 3])
        self.assertEqual(out[1].tolist(), [2**14, 0, 0])
        self.assertEqual(out[2].tolist(), [-(2**15), 0, 2**14])
        small = vn_resampler.norm16(np.array([[0, -1], [0, 0], [100, -3]]))
        self.assertEqual(small.tolist(), [[0, -(2**15)], [0, 0], [25600, -768]])


class TimingLoopTest(unittest.TestCase):
    def test_open_loop_path_matches(self):
        # the vector-time path with every set open must give the open-loop record exactly
        samples, ratio = ingest_samples(dict(CHANNEL, symbols=900, ppm=300))
        open_vec = vn_resampler.process(samples, ratio, [64])
        sets = [timing(closed=0), timing(closed=0, clamp=100)]
        vec = vn_resampler.closed_loop(samples, vn_resampler.clamp_step(ratio), [64], False, sets)
        self.assertEqual(len(vec), len(open_vec))
        for name in vec.side:
            self.assertTrue(np.array_equal(vec.side[name], open_vec.side[name]), name)
        for name in ("samp", "retired", "step"):
            self.assertTrue(np.array_equal(vec.data[name], open_vec.data[name]), name)
        self.assertEqual(vec.s_min, open_vec.s_min)

    def test_offset_at_the_ends_of_the_range(self):
        # the range is plus or minus the clamp, 244 ppm at 2 and 61 ppm at 8 samples per symbol, and
        # at 1.25 and 8 samples per symbol the step can only move away from the limit
        for sps, ppm, clamp in ((2.0, 220, 65535), (2.0, -220, 65535), (1.25, 350, 65535),
                                (1.26, -350, 65535), (8.0, -55, 65535), (7.99, 55, 65535),
                                (2.0, 55, 16384)):
            symbols = 8000 if abs(ppm) > 100 else 40000
            samples, ratio = ingest_samples(dict(CHANNEL, sps=sps, ppm=ppm, symbols=symbols))
            count = samples.shape[1]
            want = count / (sps * (1 + ppm * 1e-6))
            vec = vn_resampler.process(samples, ratio, (), False, [timing(clamp=clamp)])
            open_vec = vn_resampler.process(samples, ratio)
            label = f"{sps} samples per symbol, {ppm} ppm"
            self.assertGreater(abs(symbols_of(open_vec) - want), 1.0, label)
            self.assertLessEqual(abs(symbols_of(vec) - want), 1.0, label)
            data = vec.side["flush"] == 0
            self.assertEqual(int(vec.data["retired"].sum()), count)
            self.assertTrue(np.all(vec.data["retired"][data][:-1] >= vec.s_min), label)
            self.assertTrue(np.all(vec.data["step"][data] >= vec.s_min << 25), label)
            self.assertTrue(np.all(vec.data["step"][data] <= vn_resampler.STEP_MAX), label)
            self.assertTrue(np.all(np.abs(vec.data["step"][data] - vec.step) <= clamp), label)

    def test_locks_through_dgd_and_rotation(self):
        # half a symbol of DGD nulls the summed self-polarization tones, not the determinant
        with open(os.path.join(CASES, "loop_dgd.json")) as handle:
            case = json.load(handle)
        for entry in vn_case.plan(case):
            data, _ = vn_case.record_bytes(entry)
            ingest = vn_ingest.process(data, entry["rec_cfg"], False)
            ppm = float(entry["channel"]["ppm"])
            vec, error = errors_of(ingest["samples"], entry["rec_cfg"]["ratio"], [entry["blk"]])
            steps = vec.data["step"][vec.side["flush"] == 0]
            half = len(steps) // 2
            offset = (np.mean(steps[half:]) / vec.step - 1) * 1e6
            label = f"record {entry['index']}: step offset {offset:.1f} ppm, error {np.mean(error[half:]):.4f}"
            self.assertLess(abs(offset - ppm), 25.0, label)
            self.assertLess(abs(np.mean(error[half:])), 0.02, label)
            self.assertLess(np.std(error[half:]), 0.06, label)
            want = ingest["samples"].shape[1] / (2.0 * (1 + ppm * 1e-6))
            self.assertLessEqual(abs(symbols_of(vec) - want), 1.0, label)

    def test_commit_keeps_s_min(self):
        # a loop closed by commit, or a clamp raised by one, stops at the S_min of the record start
        samples, ratio = ingest_samples(dict(CHANNEL, ppm=-200, symbols=4000))
        for first in (timing(closed=0), timing(clamp=2000)):
            sets = [first, timing(clamp=65535)]
            vec = vn_resampler.process(samples, ratio, [64], False, sets)
            data = vec.side["flush"] == 0
            floor = vec.s_min << 25
            self.assertEqual(vec.s_min, 8 if not first["timing_closed"] else 7)
            self.assertTrue(np.all(vec.data["step"][data] >= floor))
            settle = 32 if first["timing_closed"] else 96
            self.assertTrue(np.all(vec.data["step"][data][:settle] == ratio))
            if vec.s_min == 8:
                self.assertEqual(int(np.min(vec.data["step"][data])), floor)
            self.assertTrue(np.all(vec.data["retired"][data][:-1] >= vec.s_min))

    def test_correction_delay(self):
        # the first 32 vectors run at the record's step, and a correction lands 32 vectors on
        samples, ratio = ingest_samples(dict(CHANNEL, ppm=200, symbols=1000, timing_offset=0.3))
        vec, error = errors_of(samples, ratio, [timing(kp=4, ki=31)])
        steps = vec.data["step"][vec.side["flush"] == 0]
        self.assertTrue(np.all(steps[:32] == ratio))
        expected = [min(max(ratio + min(max((int(e * 2**28) >> 4), -65535), 65535), 7 << 25),
                        vn_resampler.STEP_MAX) for e in error[:len(steps) - 32]]
        self.assertEqual(steps[32:].tolist(), expected)


def foe_vectors(symbols, sides=None):
    count = symbols.shape[0]
    vec = Vectors(count, sym=symbols)
    vec.side["sor"][0] = 1
    vec.side["nvalid"][:] = 8
    vec.side["eor"][-1] = 1
    for name, index in (sides or []):
        vec.side[name][index] = 1
    return vec


def constellation(modulation, count, rng, offset, snr_db):
    levels = {0: 2, 1: 4, 2: 8}[modulation]
    unit = vn_foe.LEVEL_UNIT[modulation]
    points = unit * ((2 * rng.integers(0, levels, (2, 4 * count)) - levels + 1)
                     + 1j * (2 * rng.integers(0, levels, (2, 4 * count)) - levels + 1))
    power = np.mean(np.abs(points) ** 2)
    turned = points * np.exp(2j * np.pi * offset * np.arange(4 * count))
    turned += math.sqrt(power / 10 ** (snr_db / 10) / 2) * (rng.normal(size=turned.shape)
                                                              + 1j * rng.normal(size=turned.shape))
    sym = np.zeros((count, 2, 4, 2), dtype=np.int64)
    sym[..., 0] = np.round(turned.real).reshape(2, count, 4).transpose(1, 0, 2)
    sym[..., 1] = np.round(turned.imag).reshape(2, count, 4).transpose(1, 0, 2)
    return sym


def foe_context(modulation, *sets):
    return {"rec_cfg": {"modulation": modulation}, "blk_sets": list(sets)}


class FrequencyLoopTest(unittest.TestCase):
    def test_kept_rings(self):
        a = vn_foe.LEVEL_UNIT[1]
        energy = np.array([2, 5.99, 6, 10, 13.99, 14, 18]) * a * a
        self.assertEqual(vn_foe.kept_ring(np.floor(energy), 1).tolist(),
                         [True, True, False, False, False, True, True])
        a = vn_foe.LEVEL_UNIT[2]
        energy = np.floor(np.array([2, 10, 18, 34, 50, 58, 98]) * a * a)
        self.assertEqual(vn_foe.kept_ring(energy, 2).tolist(),
                         [True, False, True, False, False, False, True])
        self.assertEqual([k * a * a for k in (6, 14, 22, 86)], [1198854, 2797326, 4395798, 17183574])

    def test_open_loop_unchanged(self):
        rng = np.random.default_rng(2)
        sym = constellation(0, 200, rng, 0.01, 20)
        blk = vn_config.blk_settings(None, {"foe_freq": 42949673})
        closed_off = vn_config.blk_settings(blk, {"foe_gain_shift": 3})
        first = vn_foe.Foe().process(foe_vectors(sym), foe_context(0, blk))
        second = vn_foe.Foe().process(foe_vectors(sym), foe_context(0, closed_off))
        self.assertTrue(np.all(first.data["freq"] == 42949673))
        self.assertTrue(np.array_equal(first.data["sym"], second.data["sym"]))

    def test_estimate_of_one_vector(self):
        # a noiseless QPSK vector turning by f per symbol gives 4 f as the phase of its sum
        offset = 0.02
        sym = constellation(0, 20, np.random.default_rng(3), offset, 200)
        vec = foe_vectors(sym)
        vec.side["eor"][-1] = 0
        foe = vn_foe.Foe()
        blk = vn_config.blk_settings(None, {"foe_closed": 1, "foe_gain_shift": 0})
        foe.process(vec, foe_context(0, blk))
        self.assertEqual(sorted(foe.deltas), list(range(20)))
        for m in range(20):
            self.assertLess(abs(foe.deltas[m] / 2**32 - offset), 2e-4, m)

    def test_correction_delay_and_reload(self):
        # corrections land 24 vectors on, and a commit reloads foe_freq and drops older ones
        rng = np.random.default_rng(5)
        sym = constellation(0, 120, rng, 0.01, 30)
        blk = vn_config.blk_settings(None, {"foe_closed": 1, "foe_gain_shift": 4})
        pend = vn_config.blk_settings(blk, {"foe_freq": 1 << 20})
        out = vn_foe.Foe().process(foe_vectors(sym, [("commit", 60)]), foe_context(0, blk, pend))
        freq = out.data["freq"]
        self.assertTrue(np.all(freq[:24] == 0))
        self.assertNotEqual(int(freq[24]), 0)
        self.assertTrue(np.all(freq[60:84] == 1 << 20))
        self.assertNotEqual(int(freq[84]), 1 << 20)

    def test_converges_on_qpsk(self):
        # 2 GHz at 64 GBd and offsets near plus and minus one eighth of the symbol rate
        for offset in (0.03125, 0.115, -0.115):
            sym = constellation(0, 2000, np.random.default_rng(7), offset, 14)
            blk = vn_config.blk_settings(None, {"foe_closed": 1, "foe_gain_shift": 6})
            out = vn_foe.Foe().process(foe_vectors(sym), foe_context(0, blk))
            freq = vn_resampler.vn_fixed.wrap(out.data["freq"][-500:], 32) / 2**32
            self.assertLess(abs(np.mean(freq) - offset), 1e-3, offset)
            self.assertLess(np.std(freq), 2e-3, offset)

    def test_converges_on_qam(self):
        # fewer symbols lie on the diagonal rings, so the estimate is noisier and settles later
        for modulation, snr in ((1, 18), (2, 24)):
            sym = constellation(modulation, 8000, np.random.default_rng(8), 0.03125, snr)
            blk = vn_config.blk_settings(None, {"foe_closed": 1, "foe_gain_shift": 8})
            out = vn_foe.Foe().process(foe_vectors(sym), foe_context(modulation, blk))
            freq = vn_resampler.vn_fixed.wrap(out.data["freq"][-2000:], 32) / 2**32
            self.assertLess(abs(np.mean(freq) - 0.03125), 1e-3, modulation)
            self.assertLess(np.std(freq), 2e-3, modulation)


class TwinTest(unittest.TestCase):
    def test_closed_loops_against_twin(self):
        # both loops tracking, the frequency loop from a start at the offset, center taps
        channel = {"pulse": "rc", "rolloff": 0.3, "symbols": 8192, "pack": 16, "adc_bits": 10,
                   "seed": 7, "linewidth": 1e5 / 64e9}
        timing_blk = {"timing_closed": 1, "timing_kp_shift": 10, "timing_ki_shift": 18,
                      "timing_clamp": 65535}
        foe_blk = {"foe_closed": 1, "foe_gain_shift": 10, "foe_freq": 1 << 27}
        runs = [("qpsk", 14, {"ppm": 100}, timing_blk), ("qam16", 18, {"ppm": -100}, timing_blk),
                ("qpsk", 14, {"freq_offset": 0.03125}, foe_blk),
                ("qam16", 18, {"freq_offset": 0.03125}, foe_blk),
                ("qam64", 24, {"freq_offset": 0.03125}, foe_blk)]
        lines, costs = [], []
        for modulation, snr, impairment, blk in runs:
            figures = vn_twin.output_snr(dict(channel, modulation=modulation, snr_db=snr, **impairment),
                                         blk=blk, skip=1000)
            lines.append(f"{modulation:6s} {snr} dB {impairment}: model {figures['model'][0]:.2f} / "
                         f"{figures['model'][1]:.2f} dB, twin {figures['twin'][0]:.2f} / "
                         f"{figures['twin'][1]:.2f} dB")
            costs += [(figures["twin"][pol] - figures["model"][pol], lines[-1]) for pol in range(2)]
        print("\n" + "\n".join(lines))
        for cost, line in costs:
            self.assertLess(cost, 0.3, line)


class CountCheckTest(unittest.TestCase):
    def test_count_follows_the_channel_with_the_loop_closed(self):
        case = {"seed": 1, "defaults": {"channel": {"symbols": 100, "sps": 2.0, "ppm": 300}},
                "records": [{"blk": {"timing_closed": 1}}, {}]}
        closed, open_entry = vn_case.plan(case)
        report = vn_case.Report(0)
        vn_case.check_count(report, closed, 4 * 20000, 9997)
        vn_case.check_count(report, open_entry, 4 * 20000, 10000)
        self.assertEqual(report.count, 0)
        vn_case.check_count(report, closed, 4 * 20000, 10000)
        vn_case.check_count(report, open_entry, 4 * 20000, 9997)
        self.assertEqual(report.count, 2)


if __name__ == "__main__":
    unittest.main()
