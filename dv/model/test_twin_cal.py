import unittest

import numpy as np

import vn_channel
import vn_twin_acq
import vn_twin_cal

IMPAIRED = {"skew": [0.45, -0.25, -0.3, 0.1], "iq_gain_db": [0.8, -0.6], "iq_phase_deg": [6.0, -5.0], "freq_offset": 0.013}


def record(overrides):
    settings = {"modulation": "qam16", "symbols": 12000, "sps": 2.0, "adc_bits": 10, "pack": 16}
    settings.update(overrides)
    return vn_channel.generate(settings)


def padded(generated):
    return np.pad(generated["codes"].T.astype(float), ((0, 0), (vn_twin_cal.CENTER + 1, vn_twin_cal.CENTER + 1)))


class TwinCalibrationTest(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.impaired = record(IMPAIRED)

        # the same symbols with each polarization's I and Q at their mean skew and no imbalance
        skew = IMPAIRED["skew"]
        middle = [(skew[0] + skew[1]) / 2] * 2 + [(skew[2] + skew[3]) / 2] * 2
        cls.clean = record({"skew": middle, "freq_offset": IMPAIRED["freq_offset"]})

    def test_fractional_delay(self):
        rng = np.random.default_rng(3)
        spectrum = np.fft.rfft(rng.normal(size=4096))
        frequency = np.fft.rfftfreq(4096)
        spectrum[frequency > vn_twin_cal.BAND - 0.03] = 0
        for delay in (-1.0, -0.37, 0.0, 0.5, 0.81):
            signal = np.fft.irfft(spectrum, 4096)
            exact = np.fft.irfft(spectrum * np.exp(-2j * np.pi * frequency * delay), 4096)
            taps = vn_twin_cal.fractional_delay(delay)
            out = np.convolve(signal, taps)[vn_twin_cal.CENTER:vn_twin_cal.CENTER + 4096]
            middle = slice(100, -100)
            error = np.mean((out - exact)[middle] ** 2) / np.mean(exact[middle] ** 2)
            self.assertLess(10 * np.log10(error), -40, delay)

    def test_channel_inverse_restores_the_field(self):
        x = padded(self.impaired)
        vectors = x.shape[1] // 8 - 2
        for name, values, floor in (("inverse", vn_twin_cal.channel_inverse(self.impaired["settings"]), 30),
                                    ("identity", ([0, 0], [0, 0], [1, 1]), None)):
            y = vn_twin_cal.outputs(x, vn_twin_cal.first_stage(*values), 1, vectors)
            reference = self.clean["codes"].T[:, :y.shape[1]].astype(float)
            for pol in range(2):
                z = (y[2 * pol] + 1j * y[2 * pol + 1])[200:-200]
                w = (reference[2 * pol] + 1j * reference[2 * pol + 1])[200:-200]
                fit = np.vdot(w, z) / np.vdot(w, w)
                snr = 10 * np.log10(np.mean(np.abs(fit * w) ** 2) / np.mean(np.abs(z - fit * w) ** 2))
                if floor is None:
                    self.assertLess(snr, 20, (name, pol))
                else:
                    self.assertGreater(snr, floor, (name, pol))

    def test_skew_read_from_the_tones(self):
        x = self.impaired["codes"].T.astype(float)
        tones = vn_twin_cal.vector_tones(x)
        power = (x.reshape(4, -1, 8) ** 2).sum(axis=2).T
        settings = dict(vn_twin_cal.DEFAULTS, cal_block_log2=9, cal_blocks=5)
        skew, end, weak, _ = vn_twin_cal.read_skew(tones, power, 100, settings)
        self.assertEqual(end, 100 + 5 * 512)
        self.assertEqual(weak, [False, False])

        # 0.7 symbol in X reads as the alias -0.3, -0.4 in Y as itself
        expected = [0.7 - 1.0, -0.4]
        for pol in range(2):
            self.assertLess(abs(vn_twin_cal.wrapped(skew[pol] - expected[pol])), 0.03, pol)
        self.assertEqual(vn_twin_cal.alias_schedule(skew, 0.2), [(), (1,), (0,), (1, 0)])

        # a record without tones reads as weak and loads zero skew
        silent = np.zeros_like(tones)
        skew, _, weak, _ = vn_twin_cal.read_skew(silent, power, 0, settings)
        self.assertEqual(weak, [True, True])
        self.assertEqual(skew, [0.0, 0.0])

    def test_balance_converges_to_the_channel_factors(self):
        x = padded(self.impaired)
        skew, cross, gain = vn_twin_cal.channel_inverse(self.impaired["settings"])
        settings = dict(vn_twin_cal.DEFAULTS, cal_iq_log2=9, cal_iq_blocks=5, cal_iq_shift=1)
        found_cross, found_gain, end = vn_twin_cal.balance(x, skew, 1, settings)
        self.assertEqual(end, 1 + 5 * 512)
        # the record's own I and Q powers differ by up to 3% at these lengths, which the gain
        # factor follows
        for pol in range(2):
            self.assertLess(abs(found_cross[pol] - cross[pol]), 0.03, pol)
            self.assertLess(abs(found_gain[pol] / gain[pol] - 1), 0.05, pol)

    def test_tap_readout_returns_the_loaded_factors(self):
        skew, cross, gain = [0.37, -0.62], [0.12, -0.05], [1.08, 0.93]
        found = vn_twin_cal.tap_readout(vn_twin_cal.first_stage(skew, cross, gain))
        for pol in range(2):
            self.assertLess(abs(found[0][pol] - skew[pol]), 1 / 128, pol)
            self.assertLess(abs(found[1][pol] - cross[pol]), 1e-3, pol)
            self.assertLess(abs(found[2][pol] / gain[pol] - 1), 1e-3, pol)

    def test_alias_schedule(self):
        self.assertEqual(vn_twin_cal.alias_schedule([0.1, -0.15], 0.2), [()])
        self.assertEqual(vn_twin_cal.alias_schedule([0.3, 0.1], 0.2), [(), (0,)])
        self.assertEqual(vn_twin_cal.alias_schedule([0.45, -0.3], 0.2), [(), (0,), (1,), (0, 1)])


class TwinStageZeroTest(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        case = vn_twin_acq.vn_targets.random_case(4)
        channel = case["records"][0]["channel"]
        channel.update({"modulation": "qpsk", "snr_db": 14.0, "freq_offset": 0.01, "ppm": 0.0, "symbols": 24000})
        cls.record = dict(vn_twin_acq.front_of(case), channel=channel)
        cls.settings = {"cal": 1, "cma_limit": 12, "foe_block_log2": 7, "foe_blocks": 4, "lock_limit": 40,
                        "cal_block_log2": 9, "cal_blocks": 3, "cal_iq_log2": 6, "cal_iq_blocks": 4}
        cls.case = vn_twin_acq.Case(cls.record, cls.settings)
        cls.result = cls.case.run()

    def test_stage_zero_ahead_of_the_butterfly(self):
        end = 3 * 512 + 4 * 64
        self.assertEqual(self.case.cal_end, end)
        self.assertEqual(self.result["history"][:2], [(0, 0, vn_twin_acq.CAL), (end, 0, vn_twin_acq.CMA)])

        # no butterfly update applies before the first blind update after stage 0
        first = [at for at in self.case.coef_at if at > end]
        self.assertGreaterEqual(first[0], end + vn_twin_acq.DELAY)
        initial = self.case.coef_values[0][1]
        for at, (_, bfly) in zip(self.case.coef_at, self.case.coef_values):
            if at <= end:
                self.assertTrue(np.array_equal(bfly, initial))

    def test_first_stage_loaded_from_the_results(self):
        index = self.case.coef_at.index(self.case.cal_end)
        mimo = self.case.coef_values[index][0]
        expected = vn_twin_acq.vn_twin_cal.first_stage(self.case.skews(), self.case.cross, self.case.gain)
        self.assertTrue(np.array_equal(mimo, expected))
        true = vn_twin_acq.vn_twin_cal.channel_inverse(self.record["channel"])[0]
        for pol in range(2):
            self.assertLess(abs(vn_twin_cal.wrapped(self.case.read_skew[pol] - true[pol])), 0.1, pol)

    def test_short_case_locks_after_stage_zero(self):
        self.assertIsNotNone(self.result["lock"])
        self.assertGreater(self.result["lock"], 4 * self.case.cal_end)

    def test_alias_restart_of_the_short_loop(self):
        # a timeout that advances the alias enters stage 0 at its w, and the short loop resumes
        # only at the end of the imbalance step
        settings = dict(self.settings, cal_hold=1, cma_limit=48, foe_blocks=2, lock_limit=4, blind_interval=8,
                        blind_delay=32, attempts=3, alias_eye=0)
        case = vn_twin_acq.Case(dict(self.record, prbs=np.array([0, 1])), settings)
        case.aliases = [(), (0,), (1,), (0, 1)]
        result = case.run()
        w, reason, _, _, _, skewed = result["restarts"][0]
        self.assertEqual((reason, skewed), ("timeout", True))
        end = w + 4 * 64
        self.assertIn((w, 1, vn_twin_acq.CAL), result["history"])
        self.assertIn((end, 1, vn_twin_acq.CMA), result["history"])
        landed = [at for at in case.coef_at if w - vn_twin_acq.INTERVAL < at < end + 40]
        self.assertEqual(landed, [w, end, end + 32])


if __name__ == "__main__":
    unittest.main()
