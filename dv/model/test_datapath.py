import unittest

import numpy as np

import vn_bps
import vn_butterfly
import vn_channel
import vn_config
import vn_decide
import vn_foe
import vn_mimo
import vn_model
import vn_prbs
import vn_resampler
from vn_vectors import Vectors


def rs_vectors(samples, commits=()):
    return vn_resampler.process(samples, 1 << 28, commits)


def round_away(value, shift):
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return -magnitude if value < 0 else magnitude


def clamp(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def context(blk_sets, hosts, coef_init=2, modulation=0):
    rec = vn_config.rec_settings({"modulation": modulation})
    return {"rec_cfg": rec, "coef_init": coef_init, "blk_sets": blk_sets, "host_coef": hosts}


def host(mimo=None, bfly=None):
    return {"mimo": mimo, "bfly": bfly}


class MimoTest(unittest.TestCase):
    def direct(self, x, coef, taps, n, out):
        total = 0
        for i in range(4):
            for k in range(15):
                if abs(k - 7) <= taps // 2 and 0 <= n - k + 7 < x.shape[1]:
                    total += int(coef[4 * out + i][k]) * int(x[i, n - k + 7])
        return clamp(round_away(total, 13), 14)

    def test_random_coefficients_and_tap_change(self):
        rng = np.random.default_rng(7)
        x = rng.integers(-2048, 2048, (4, 8 * 30))
        first = rng.integers(-9000, 9000, (16, 15))
        second = rng.integers(-9000, 9000, (16, 15))
        blk0 = vn_config.blk_settings(None, {"mimo_taps": 15})
        blk1 = vn_config.blk_settings(None, {"mimo_taps": 5, "coef_load": 1})
        vin = rs_vectors(x, [12])
        out = vn_mimo.Mimo().process(vin, context([blk0, blk1], [host(first), host(second)]))
        self.assertEqual(out.side["leadin"][0], 1)
        self.assertEqual(out.side["sor"][1], 1)
        self.assertEqual(out.side["commit"][13], 1)
        padded = np.concatenate([x, np.zeros((4, 8 * 11), dtype=np.int64)], axis=1)
        for vector in range(1, len(out)):
            for slot in range(8):
                n = 8 * (vector - 1) + slot
                coef, taps = (first, 15) if vector - 1 < 12 else (second, 5)
                for o in range(4):
                    self.assertEqual(out.data["samp"][vector, o, slot], self.direct(padded, coef, taps, n, o))

    def test_center_doubles_and_keeps(self):
        x = np.random.default_rng(8).integers(-2048, 2048, (4, 64))
        unit = vn_mimo.Mimo()
        blk = vn_config.blk_settings()
        out = unit.process(rs_vectors(x), context([blk], [None], coef_init=1))
        got = out.data["samp"][1:9].transpose(1, 0, 2).reshape(4, -1)
        self.assertTrue(np.array_equal(got, 2 * x))
        out = unit.process(rs_vectors(x), context([blk], [None], coef_init=0))
        self.assertTrue(np.array_equal(out.data["samp"][1:9].transpose(1, 0, 2).reshape(4, -1), 2 * x))


class ButterflyTest(unittest.TestCase):
    def test_against_complex_convolution(self):
        rng = np.random.default_rng(9)
        samples = rng.integers(-8192, 8192, (4, 8 * 20))
        coef = rng.integers(-5000, 5000, (4, 31, 2))
        vin = Vectors(20 + 10, samp=np.zeros((30, 4, 8), dtype=np.int64))
        vin.side["leadin"][0] = 1
        vin.side["sor"][1] = 1
        vin.side["nvalid"][1:21] = 8
        vin.side["flush"][21:] = 1
        vin.data["samp"][1:21] = samples.reshape(4, 20, 8).transpose(1, 0, 2)
        blk = vn_config.blk_settings(None, {"bfly_taps": 21})
        out = vn_butterfly.Butterfly().process(vin, context([blk], [host(bfly=coef)]))
        self.assertEqual(out.side["leadin"][:3].tolist(), [1, 1, 1])
        self.assertEqual(out.side["sor"][3], 1)
        pol = samples[0::2] + 1j * samples[1::2]
        taps = coef[..., 0] + 1j * coef[..., 1]
        for vector in range(20):
            for slot in range(4):
                n = 8 * vector + 2 * slot
                for o in range(2):
                    total = 0
                    for i in range(2):
                        for k in range(5, 26):
                            m = n - k + 15
                            if 0 <= m < pol.shape[1]:
                                total += taps[2 * o + i, k] * pol[i, m]
                    expected = (clamp(round_away(int(total.real), 14), 14), clamp(round_away(int(total.imag), 14), 14))
                    self.assertEqual(tuple(out.data["sym"][3 + vector, o, slot]), expected)


class CarrierTest(unittest.TestCase):
    def test_derotation_follows_frequency(self):
        rng = np.random.default_rng(10)
        count = 40
        sym = rng.integers(-6000, 6000, (count, 2, 4, 2))
        vin = Vectors(count, sym=sym)
        vin.side["sor"][0] = 1
        freq = 0x0123_4567
        blk = vn_config.blk_settings(None, {"foe_freq": freq})
        out = vn_foe.Foe().process(vin, context([blk], [None]))
        t = 4 * np.arange(count)[:, None] + np.arange(4)[None, :]
        turn = np.exp(-2j * np.pi * ((t * freq) % 2**32) / 2**32)
        for pol in range(2):
            ideal = (sym[:, pol, :, 0] + 1j * sym[:, pol, :, 1]) * turn
            got = out.data["sym"][:, pol, :, 0] + 1j * out.data["sym"][:, pol, :, 1]
            self.assertLess(np.max(np.abs(got - ideal)), 6000 * 2 * np.pi / 1024 / 2 + 2)

    def test_quarter_turns_exact(self):
        re, im = vn_foe.quarter_turn(np.array([3, 3, 3, 3]), np.array([5, 5, 5, 5]), np.arange(4))
        self.assertEqual(list(zip(re.tolist(), im.tolist())), [(3, 5), (5, -3), (-3, -5), (-5, 3)])

    def scalar_distance(self, x_re, x_im, k, modulation):
        scale = {0: 1024, 1: 2289, 2: 4691}[modulation]
        top = {0: 1, 1: 3, 2: 7}[modulation]
        lane, step = divmod(k, 2)

        def rnd(value):
            return int(np.floor(value + 0.5))

        def ru(value, shift):
            return (value + (1 << (shift - 1))) >> shift

        kc, ks = rnd(scale * np.cos(step * np.pi / 128)), rnd(scale * np.sin(step * np.pi / 128))
        v_re, v_im = ru(x_re * kc + x_im * ks, 16), ru(x_im * kc - x_re * ks, 16)
        cl, sl = rnd(1024 * np.cos(2 * np.pi * 2 * lane / 256)), rnd(1024 * np.sin(2 * np.pi * 2 * lane / 256))
        r_re, r_im = ru(v_re * cl + v_im * sl, 10), ru(v_im * cl - v_re * sl, 10)
        i_re = min(max(2 * (r_re // 64) + 1, -top), top)
        i_im = min(max(2 * (r_im // 64) + 1, -top), top)
        a, b = min(abs(r_re - 32 * i_re), 127), min(abs(r_im - 32 * i_im), 127)
        return a * a + b * b

    def test_distances(self):
        rng = np.random.default_rng(12)
        re = rng.integers(-8192, 8192, 40)
        im = rng.integers(-8192, 8192, 40)
        for modulation in (0, 1, 2):
            got = vn_bps.distances(re, im, modulation)
            for t in range(0, 40, 3):
                for k in range(0, 64, 5):
                    self.assertEqual(got[k, t], self.scalar_distance(int(re[t]), int(im[t]), k, modulation))

    def test_phase_search_removes_constant_phase(self):
        rng = np.random.default_rng(11)
        count = 60
        levels = rng.choice([-3, -1, 1, 3], (count, 2, 4, 2)) * 916
        angle = 2 * np.pi * 10.3 / 256
        rotated = (levels[..., 0] + 1j * levels[..., 1]) * np.exp(1j * angle)
        sym = np.stack([np.round(rotated.real), np.round(rotated.imag)], axis=-1).astype(np.int64)
        sym[count - 8:] = 0
        vin = Vectors(count + 3, sym=np.concatenate([np.zeros((3, 2, 4, 2), dtype=np.int64), sym]))
        vin.side["leadin"][:3] = 1
        vin.side["sor"][3] = 1
        vin.side["nvalid"][3:3 + count - 8] = 8
        vin.side["flush"][3 + count - 8:] = 1
        for phases in (8, 32, 64):
            blk = vn_config.blk_settings(None, {"phases": phases, "bps_window": 65})
            out = vn_bps.Bps().process(vin, context([blk], [None], modulation=1))
            data = out.side["leadin"] == 0
            self.assertEqual(int(data.sum()), count - 8)

            # the lowest test index with the smallest window sum, from the scalar distances
            t = 100
            pol = 0
            flat = sym[:, pol].reshape(-1, 2)
            stride = 64 // phases
            sums = [sum(self.scalar_distance(int(flat[u, 0]), int(flat[u, 1]), k, 1)
                        for u in range(t - 32, t + 33)) for k in range(0, 64, stride)]
            expected = stride * int(np.argmin(sums))
            got = out.data["phase"][data][:, pol].reshape(-1)
            self.assertEqual(got[t], 256 * expected)
            turned = (flat[:len(got), 0] + 1j * flat[:len(got), 1]) * np.exp(-2j * np.pi * got / 65536)
            derotated = out.data["sym"][data][:, pol].reshape(-1, 2)
            self.assertLess(np.max(np.abs(derotated[:, 0] + 1j * derotated[:, 1] - turned[:len(derotated)])), 4)

    def test_unwrap_step_and_slip(self):
        estimate = np.array([0, 31, 32, 0, 63, 20])
        previous = np.concatenate([[0], estimate[:-1]])
        step = ((estimate - previous + 32) & 63) - 32
        self.assertEqual(step.tolist(), [0, 31, 1, -32, -1, 21])


class DecideTest(unittest.TestCase):
    def test_thresholds(self):
        values = np.array([-2 * 916 - 1, -2 * 916, -1, 0, 2 * 916, 9000])
        self.assertEqual(vn_decide.level_index(values, 1).tolist(), [0, 1, 1, 2, 3, 3])
        self.assertEqual(vn_decide.level_index(np.array([-1, 0]), 0).tolist(), [0, 1])
        self.assertEqual(vn_decide.gray(np.arange(8)).tolist(), [0, 1, 3, 2, 6, 7, 5, 4])

    def test_decision_byte(self):
        sym = np.array([[3 * 447, -7 * 447]])
        self.assertEqual(vn_decide.decision_bytes(sym, 2).tolist(), [(0b111 << 3) | 0b000])

    def checker_run(self, bits_per_vector, stream, poly="prbs15"):
        checker = vn_decide.Checker()
        streams = np.tile(stream, (16, 1))
        streams[1:] ^= 1
        per_vector = np.full(len(stream) // bits_per_vector, bits_per_vector)
        locked = checker.run(streams, per_vector, poly)
        return checker, locked

    def test_lock_timing_and_loss(self):
        stream = vn_prbs.prbs_bits("prbs15", 8 * 600)
        checker, locked = self.checker_run(8, stream)
        self.assertEqual(checker.sync_attempts, 1)
        first_lock = int(np.argmax(locked))
        # bits from 15 on are checked, so the window reaches 1,024 on vector 129
        self.assertEqual(first_lock, 133)
        self.assertEqual(checker.bits, 8 * (600 - 133))
        self.assertEqual(checker.errors, 0)

        # 320 errors in the block of vectors 261 to 388, loss at 392, a new window to 519
        damaged = stream.copy()
        damaged[8 * 300:8 * 340] ^= 1
        checker, locked = self.checker_run(8, damaged)
        self.assertEqual((checker.lock_losses, checker.sync_attempts, checker.lock, checker.hypothesis), (1, 2, 1, 0))
        self.assertEqual(checker.errors, 320)
        self.assertEqual(checker.bits, 8 * (392 - 133) + 8 * (600 - 523))
        self.assertEqual(locked[391], 1)
        self.assertEqual(locked[392], 0)
        self.assertEqual(locked[523], 1)

    def window_counts(self, stream, poly="prbs15", first=15, end=1040):
        degree, tap = vn_prbs.POLYNOMIALS[poly]
        mismatches = sum(int(stream[m] ^ stream[m - degree] ^ stream[m - tap]) for m in range(first, end))
        return mismatches, int(stream[first:end].sum())

    def test_zero_stream_never_locks(self):
        checker = vn_decide.Checker()
        locked = checker.run(np.zeros((16, 8 * 600), dtype=np.uint8), np.full(600, 8), "prbs15")
        # windows end at vectors 129, 257, 385 and 513
        self.assertEqual(int(locked.sum()), 0)
        self.assertEqual((checker.lock, checker.sync_attempts, checker.bits, checker.errors), (0, 4, 0, 0))

    def test_ones_threshold(self):
        # zeros, then the sequence from bit start on, placed so that the first window's checked
        # bits (15 to 1,039) hold 255 or 256 ones and only the mismatches of the junction
        prbs = vn_prbs.prbs_bits("prbs15", 8 * 600)
        length = int(np.argmax(np.cumsum(prbs) == 256)) + 1
        for ones, first_lock in ((255, 261), (256, 133)):
            start = 1040 - length + (256 - ones)
            stream = np.zeros(8 * 600, dtype=np.uint8)
            stream[start:] = prbs[:8 * 600 - start]
            mismatches, counted = self.window_counts(stream)
            self.assertEqual(counted, ones)
            self.assertLessEqual(mismatches, 128)
            checker, locked = self.checker_run(8, stream)
            self.assertEqual(int(np.argmax(locked)), first_lock, ones)
            self.assertEqual((checker.lock, checker.hypothesis, checker.errors), (1, 0, 0))
            self.assertEqual(checker.sync_attempts, 1 if ones == 256 else 2)
            self.assertEqual(checker.bits, 8 * (600 - first_lock))

    def test_zero_seed_refused(self):
        # the first window passes, the 31 bits ahead of vector 133 (bits 1,033 to 1,063) are zero,
        # and the window that vector 130 opened passes at 257
        stream = vn_prbs.prbs_bits("prbs15", 8 * 600)
        stream[1000:1100] = 0
        mismatches, ones = self.window_counts(stream)
        self.assertLessEqual(mismatches, 128)
        self.assertGreaterEqual(ones, 256)
        checker, locked = self.checker_run(8, stream)
        self.assertEqual(int(np.argmax(locked)), 261)
        self.assertEqual((checker.lock, checker.sync_attempts, checker.lock_losses, checker.errors), (1, 2, 0, 0))
        self.assertEqual(checker.bits, 8 * (600 - 261))

        # with the stream zero from there on, no later window passes
        stream[1100:] = 0
        checker, locked = self.checker_run(8, stream)
        self.assertEqual(int(locked.sum()), 0)
        self.assertEqual((checker.lock, checker.sync_attempts, checker.bits), (0, 4, 0))

    def test_seed_of_31_bits(self):
        # the 15 bits that seed the generator are zero, the 31 seed bits are not
        stream = vn_prbs.prbs_bits("prbs15", 8 * 600)
        stream[1049:] = 0
        self.assertTrue(stream[1033:1064].any())
        checker, locked = self.checker_run(8, stream)
        self.assertEqual(int(np.argmax(locked)), 133)
        self.assertEqual((checker.lock, checker.errors, checker.bits), (1, 0, 8 * (600 - 133)))


class RecordRulesTest(unittest.TestCase):
    CHANNEL = {"modulation": "qpsk", "pulse": "rc", "rolloff": 0.3, "symbols": 1200, "snr_db": 30,
               "pack": 16, "adc_bits": 10, "prbs_x": "prbs15", "prbs_y": "prbs23"}

    def record(self, **changes):
        channel = vn_channel.settings(dict(self.CHANNEL, **changes))
        generated = vn_channel.generate(channel)
        data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], 16)
        rec = vn_config.rec_settings({"modulation": 0, "pack": 1, "adc_bits": 10,
                                      "prbs_x": channel["prbs_x"], "prbs_y": channel["prbs_y"]})
        blk = vn_config.blk_settings(None, {"phases": 32, "bps_window": 17})
        return vn_model.Record(data, rec, 1, [blk], [host()])

    def test_equal_polynomials_take_lowest_hypothesis(self):
        # with one polynomial on both polarizations the unswapped hypothesis also passes
        for prbs_y, expected in (("prbs15", 1), ("prbs23", 9)):
            result = vn_model.Model().run(self.record(hypothesis=9, prbs_y=prbs_y))
            for pol in range(2):
                stat = result.ber[pol]
                self.assertEqual((stat["lock"], stat["hypothesis"], stat["errors"]), (1, expected, 0), prbs_y)

    def test_constant_record(self):
        # a PRBS started from an all-zero state sends one constellation point throughout
        result = vn_model.Model().run(self.record(prbs_seed_x=0, prbs_seed_y=0))
        for pol in range(2):
            stat = result.ber[pol]
            self.assertEqual((stat["lock"], stat["bits"], stat["errors"], stat["sync_attempts"]), (0, 0, 0, 2))
        self.assertEqual(int(result.streams["dec"].data["lock"].sum()), 0)

    def test_lock_on_slots_ahead_of_a_record(self):
        model = vn_model.Model()
        model.run(self.record(seed=5))
        out = model.run(self.record(seed=6)).streams["dec"]
        ahead = int(np.argmax(out.side["sor"]))
        self.assertEqual(ahead, 11)
        self.assertTrue(np.all(out.data["lock"][:ahead] == 1))
        self.assertEqual(out.data["lock"][ahead].tolist(), [0, 0])

        model.clear()
        out = model.run(self.record(seed=7)).streams["dec"]
        self.assertTrue(np.all(out.data["lock"][:11] == 0))
        self.assertTrue(np.all(out.data["lock"][-1] == 1))


if __name__ == "__main__":
    unittest.main()
