import unittest

import numpy as np

import vn_aaf
import vn_channel
import vn_config
import vn_ingest
import vn_model
import vn_twin

CHANNEL = {"modulation": "qam16", "pulse": "rc", "rolloff": 0.3, "symbols": 4096, "pack": 16,
           "adc_bits": 10, "seed": 3}


def catmull_rom(x, position):
    index = int(np.floor(position))
    frac = position - index

    def at(k):
        return float(x[k]) if 0 <= k < len(x) else 0.0

    a, b, c, d = at(index - 1), at(index), at(index + 1), at(index + 2)
    return (b * (2 - 5 * frac**2 + 3 * frac**3) + c * (frac + 4 * frac**2 - 3 * frac**3)
            + a * (-frac + 2 * frac**2 - frac**3) + d * (-frac**2 + frac**3)) / 2


class TwinTest(unittest.TestCase):
    def test_ingest_loops_settle_like_the_model(self):
        cfg = vn_config.rec_settings({"dc_enable": 1, "dc_shift": 2, "gain_enable": 1, "gain_shift": 6,
                                      "gain_target": 600, "gain_preset": [4096, 0, 0, 0]})
        rng = np.random.default_rng(3)
        samples = rng.integers(-400, 401, (4, 16 * 800)) + np.array([[100], [-50], [7], [0]])
        twin = vn_twin.loops(samples, np.full(800, 16), cfg)[:, -6400:]
        self.assertAlmostEqual(np.abs(twin).mean(), 600, delta=5)
        self.assertTrue(np.all(np.abs(twin.mean(axis=1)) < 6))
        model, _ = vn_ingest.loops(samples, np.full(800, 16), cfg)
        self.assertLess(np.max(np.abs(model[:, -6400:] - twin)), 3)

    def test_filter_is_the_unrounded_model_filter(self):
        x = np.random.default_rng(10).integers(-600, 600, (4, 300))
        for ratio in (0x1000_0000, 0x1C00_0000, 0x4000_0000):
            difference = vn_twin.antialias(x, ratio) - vn_aaf.filter_samples(x, ratio)
            self.assertTrue(np.all(difference > -0.5) and np.all(difference <= 0.5), hex(ratio))

    def test_resampler_is_the_cubic(self):
        x = np.random.default_rng(8).integers(-2048, 2048, (4, 90))
        ratio = vn_config.ratio_word(2.9)
        out, outputs = vn_twin.resample(x, ratio)
        self.assertEqual(outputs, -(-(90 << 28) // ratio))
        for j in (0, 1, 17, outputs - 1):
            self.assertAlmostEqual(out[2, j], catmull_rom(x[2], j * ratio / 2**28), places=9)
        self.assertTrue(np.all(out[:, outputs:] == 0))

    def test_phase_search_removes_a_constant_phase(self):
        rng = np.random.default_rng(9)
        levels = 447 * (2 * rng.integers(0, 8, (2, 600)) - 7)
        sym = (levels[0] + 1j * levels[1]) * np.exp(2j * np.pi * 5 / 256)
        blk = vn_config.blk_settings(None, {"phases": 64, "bps_window": 21})
        out = vn_twin.phase_search(sym, 2, blk)
        self.assertLess(np.max(np.abs(out - (levels[0] + 1j * levels[1]))), 1e-6)

    def test_noiseless_center_taps_match_the_model(self):
        # with center taps, a zero frequency word and whole sample positions every step of the
        # model is exact, so the two must agree to rounding of doubles
        generated = vn_channel.generate(CHANNEL)
        data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], 16)
        rec = vn_config.rec_settings({"modulation": "qam16", "pack": 16, "adc_bits": 10})
        record = vn_model.Record(data, rec, 1, [vn_config.blk_settings()], [None])
        model_out = vn_twin.model_symbols(vn_model.Model().run(record))
        twin_out = vn_twin.Twin().run(record)
        self.assertEqual(twin_out.shape, (2, 4096))
        self.assertLess(np.max(np.abs(model_out - twin_out)), 1e-6)

    def test_sixteen_qam_at_18_db(self):
        # center taps do not filter, so the noise of the whole band at 2 samples per symbol
        # reaches the symbols and the output SNR is the channel's 18 dB less 3.01 dB
        figures = vn_twin.output_snr(dict(CHANNEL, snr_db=18))
        print(f"\n16-QAM at 18 dB, center taps, loops open: model "
              f"{figures['model'][0]:.2f} / {figures['model'][1]:.2f} dB, twin "
              f"{figures['twin'][0]:.2f} / {figures['twin'][1]:.2f} dB (X / Y)")
        expected = 18 - 10 * np.log10(2)
        for name in ("model", "twin"):
            for value in figures[name]:
                self.assertAlmostEqual(value, expected, delta=0.3, msg=name)


if __name__ == "__main__":
    unittest.main()
