import unittest

import numpy as np

import noise_budget
import vn_butterfly
import vn_channel
import vn_config
import vn_mimo
import vn_twin


def context(host):
    blk = vn_config.blk_settings(None, {"mimo_taps": 15, "bfly_taps": 31})
    rec = vn_config.rec_settings({"sps": 2.0, "modulation": "qam16"})
    return {"rec_cfg": rec, "coef_init": vn_config.COEF_INIT["host"], "blk_sets": [blk], "host_coef": [host]}


class FloatStagesTest(unittest.TestCase):
    # the budget's unrounded stages must be the units of the model less their rounding, sample
    # for sample, or every figure of the budget is wrong

    def setUp(self):
        rng = np.random.default_rng(5)
        self.samples = 64 * 8
        x = rng.integers(-1500, 1500, (4, self.samples + vn_twin.FLUSH_SAMPLES))
        x[:, self.samples:] = 0
        self.vin, _, _ = vn_twin.record_vectors(x, self.samples)
        self.host = {"mimo": rng.integers(-3000, 3000, (16, 15)).tolist(),
                     "bfly": rng.integers(-2000, 2000, (4, 31, 2)).tolist()}
        self.ctx = context(self.host)
        self.mimo_coef, self.bfly_coef = noise_budget.host_taps(self.host)

    def test_mimo(self):
        out = vn_mimo.Mimo().process(self.vin, self.ctx)
        fixed = noise_budget.record_samples(out)[:, :self.samples]
        exact = noise_budget.float_mimo(noise_budget.record_samples(self.vin)[:, :self.samples], self.mimo_coef)
        self.assertLess(np.max(np.abs(fixed - exact)[:, 8:-8]), 0.5 + 1e-9)
        self.assertGreater(np.max(np.abs(exact)), 100)

    def test_butterfly(self):
        out = vn_butterfly.Butterfly().process(self.vin, self.ctx)
        fixed = noise_budget.record_samples(out, "sym")[:, :self.samples // 2]
        y = noise_budget.record_samples(self.vin)[:, :self.samples].astype(float)
        exact = noise_budget.float_bfly(y, self.bfly_coef)
        error = np.abs(fixed - exact)[:, 16:-16]
        self.assertLess(np.max(error), 0.75)
        self.assertGreater(np.max(np.abs(exact)), 100)


class MeasureTest(unittest.TestCase):
    def test_unit_snr(self):
        rng = np.random.default_rng(9)
        exact = rng.normal(0.0, 10.0, 200_000)
        fixed = exact + rng.normal(0.0, 1.0, exact.shape)
        self.assertAlmostEqual(noise_budget.unit_snr(fixed, exact), 20.0, delta=0.05)

    def test_adc_input(self):
        channel = vn_channel.settings({"modulation": "qam64", "symbols": 600, "snr_db": 24.0, "seed": 3})
        generated, analog = noise_budget.adc_input(channel)
        top = 1 << (generated["adc_bits"] - 1)
        codes = np.clip(np.round(analog), -top, top - 1)
        self.assertTrue(np.array_equal(codes, generated["codes"].T))


if __name__ == "__main__":
    unittest.main()
