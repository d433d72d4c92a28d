import unittest

import numpy as np

import noise_budget
import vn_aaf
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


class VerdictTest(unittest.TestCase):
    def losses(self, value):
        return {unit: [value, value / 2] for unit in noise_budget.SHARES}

    def test_shares_within_target(self):
        self.assertLessEqual(sum(noise_budget.SHARES.values()), noise_budget.vn_targets.SNR_MARGIN)
        self.assertEqual(set(noise_budget.STAGE_UNITS.values()) | {"adaptation arithmetic"},
                         set(noise_budget.SHARES))

    def test_all_within(self):
        rows = noise_budget.verdicts(self.losses(0.01))
        self.assertTrue(all(row["held"] for row in rows))
        self.assertAlmostEqual(rows[-1]["loss_db"][0], 0.01 * len(noise_budget.SHARES))

    def test_unit_beyond_its_share(self):
        losses = self.losses(0.001)
        losses["MIMO filter"] = [0.0, 0.021]
        rows = {row["unit"]: row["held"] for row in noise_budget.verdicts(losses)}
        self.assertFalse(rows["MIMO filter"])
        self.assertTrue(rows["whole chain"])
        self.assertEqual(sum(not held for held in rows.values()), 1)
        self.assertIn("BEYOND", "\n".join(noise_budget.budget_table(noise_budget.verdicts(losses))))

    def test_chain_beyond_target(self):
        shares = {"first": 0.2, "second": 0.2}
        rows = noise_budget.verdicts({"first": [0.15, 0.0], "second": [0.16, 0.0]}, shares)
        self.assertEqual([row["held"] for row in rows], [True, True, False])

    def test_missing_or_nan_figure_fails(self):
        losses = self.losses(0.0)
        losses["phase search"] = [float("nan"), 0.0]
        rows = {row["unit"]: row["held"] for row in noise_budget.verdicts(losses)}
        self.assertFalse(rows["phase search"])
        self.assertFalse(rows["whole chain"])
        del losses["resampler"]
        with self.assertRaises(KeyError):
            noise_budget.verdicts(losses)

    def test_unit_losses(self):
        names = ["none (the twin)"] + list(noise_budget.STAGE_UNITS)
        chain = [{"fixed": name, "snr_db": [20.0 - 0.01 * k, 21.0]} for k, name in enumerate(names)]
        adapted = [{"engine": "block", "snr_db": [19.0, 20.0]}, {"engine": "exact updates", "snr_db": [19.0, 20.0]},
                   {"engine": "exact errors", "snr_db": [19.1, 20.0]}]
        losses = noise_budget.unit_losses(chain, adapted)
        self.assertEqual(set(losses), set(noise_budget.SHARES))
        self.assertAlmostEqual(losses["phase search"][0], 0.01)
        self.assertAlmostEqual(losses["adaptation arithmetic"][0], 0.1)
        self.assertFalse({row["unit"]: row["held"] for row in noise_budget.verdicts(losses)}["adaptation arithmetic"])


class FrontEndRunTest(unittest.TestCase):
    # the front-end run must reach the ingest loops and an anti-alias set, or their shares are
    # checked on a pass-through only
    def test_settings(self):
        channel, entry = noise_budget.budget_channel(1, 600, run="front end")
        generated = vn_channel.generate(channel)
        host = {"mimo": [[0] * 15] * 16, "bfly": [[[0, 0]] * 31] * 4}
        blk = noise_budget.steady_block(channel, "qam64")
        record = noise_budget.record_of(entry, channel, generated, blk, host, "front end")
        cfg = record.rec_cfg
        self.assertGreater(vn_aaf.coefficient_set(cfg["ratio"]), 0)
        self.assertEqual((cfg["dc_enable"], cfg["gain_enable"]), (1, 1))
        self.assertGreater(cfg["gain_target"], 100)
        _, _, loops, filtered = noise_budget.front_fixed(record)
        self.assertFalse(np.array_equal(filtered, loops))
        accuracy = noise_budget.record_of(entry, dict(channel, sps=2.0), generated, blk, host)
        self.assertEqual(vn_aaf.coefficient_set(accuracy.rec_cfg["ratio"]), 0)


if __name__ == "__main__":
    unittest.main()
