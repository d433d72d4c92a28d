import unittest

import numpy as np

import vn_channel
import vn_config
import vn_targets
import vn_twin
import vn_twin_timing

SYMBOLS = 72_000
TARGET = vn_twin_timing.TARGET
BASE = {"modulation": "qam16", "snr_db": 18.0, "symbols": SYMBOLS, "sps": 2.0, "linewidth": 100e3 / 64e9,
        "freq_offset": 0.03, "iq_gain_db": [0.5, -0.5], "iq_phase_deg": [4.0, -3.0], "timing_offset": 0.3,
        "adc_bits": 8, "pack": 8, "seed": 11}
LOOP = {name: vn_targets.BLOCK[name] for name in ("timing_closed", "timing_kp_shift", "timing_ki_shift",
                                                   "timing_clamp")}


def run(channel, hold):
    # channel record through the front end of the twin and the pull-in loop, with the timing of
    # every vector in symbols against the channel's own clock
    channel = vn_channel.settings(dict(BASE, **channel))
    generated = vn_channel.generate(channel)
    data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], 8)
    cfg = vn_config.rec_settings({"sps": channel["sps"], "modulation": channel["modulation"],
                                  "adc_bits": generated["adc_bits"], "pack": 8})
    filtered = vn_twin.front_end(data, cfg)
    walk = {} if hold else {"timing_pull_blocks": 8}
    blk = vn_config.blk_settings(None, dict(LOOP, timing_hold=hold, **walk))
    trace = {}
    _, valid = vn_twin_timing.timing_loop(filtered, cfg["ratio"], blk, trace=trace)
    ratio = channel["sps"] * (1.0 + channel["ppm"] * 1e-6)
    timing = trace["starts"] / ratio - 4 * np.arange(len(trace["starts"]))
    return {"symbols": (valid + 1) // 2, "expected": filtered.shape[1] / ratio, "timing": timing[:-1]}


class PullInTest(unittest.TestCase):
    def check(self, channel):
        # both start half a symbol in. The walk with 8 sub-blocks, which leaves the rate to the
        # provisional one, ends at the target, and the held loop keeps the timing within half a
        # symbol of its start.
        for hold in (0, 1):
            result = run(channel, hold)
            count_error = result["symbols"] - result["expected"]
            label = f"hold {hold}: count off by {count_error:.2f} symbols"
            self.assertLessEqual(abs(count_error), 1.0, label)

            # a slip leaves the timing a whole symbol from the target, and the last quarter shows it
            tail = result["timing"][3 * len(result["timing"]) // 4:]
            label += f", timing {np.mean(tail):.3f} symbol at the end"
            self.assertLess(abs(np.mean(tail) - TARGET), 0.5 if hold else 0.2, label)
            self.assertLess(np.ptp(tail), 0.3, label)
            self.assertLess(np.std(tail), 0.05, label)

    def test_upper_end_with_half_symbol_skew(self):
        # the present loop ends this record one symbol off
        self.check({"ppm": 210.0, "skew": [0.25, -0.25, 0.0, 0.0]})

    def test_lower_end_with_dgd_and_rotation(self):
        self.check({"ppm": -210.0, "skew": [0.25, -0.25, 0.1, -0.1], "dgd": 0.5, "pol_theta": 0.4,
                    "pol_phi": 1.0, "pol_theta_out": np.pi / 4, "pol_phi_out": 0.3})

    def test_lowest_ratio(self):
        self.check({"sps": 1.25, "ppm": 340.0, "skew": [-0.2, 0.3, 0.1, -0.35], "dgd": 0.2})

    def test_reference_spreads_the_rate_error_over_the_sub_blocks(self):
        # a matrix turning at the rate R up to v_p = 256 and at s after it, with the provisional
        # rate put off by e, so the residual rate reads s and the rate R + e + s is off by d = e + s.
        # Sub-block b then sits -d * min(c_b, v_p) turn from the matrix at vector 0 once turned
        # back, with c_b its centre, and the reference is the sum of the twelve normalized sums.
        rng = np.random.default_rng(3)
        pattern = rng.uniform(0.3, 1.0, 10) * np.exp(2j * np.pi * rng.uniform(0, 1, 10))
        blk = vn_config.blk_settings(None, dict(LOOP, timing_pull_blocks=12))
        for rate, error, slope in ((2.0e-4, 3.0e-5, -1.0e-5), (-3.5e-4, -4.0e-5, 6.0e-5), (1.0e-4, 2.0e-5, -2.0e-5)):
            loop = vn_twin_timing.Loop(1.0, blk)
            self.assertEqual((loop.sub, loop.v_p, loop.pull), (64, 256, 768))
            vectors = np.arange(loop.pull)
            phase = np.where(vectors < 256, rate * vectors, rate * 256 + slope * (vectors - 256))
            for n in range(loop.pull):
                loop.update(pattern * np.exp(2j * np.pi * phase[n]))
                if n == 3 * 64 - 1:
                    self.assertAlmostEqual(loop.ra, rate, places=12)
                    loop.ra += error
            drift = error + slope
            self.assertAlmostEqual(loop.r2, slope, places=12)
            self.assertAlmostEqual(loop.rate, rate + drift, places=12)

            expected = 0j
            for b in range(12):
                rows = pattern * np.sum(np.exp(2j * np.pi * phase[64 * b:64 * (b + 1)]))
                largest = max(np.max(np.abs(rows.real)), np.max(np.abs(rows.imag)))
                centre = 64 * b + 31.5
                expected += abs(rows[0] / pattern[0]) / largest * np.exp(-2j * np.pi * drift * min(centre, 256))
            weights = vn_twin_timing.WEIGHTS
            turn = np.angle(np.sum(weights * loop.reference * np.conj(pattern))) / (2 * np.pi)
            label = (rate, error, slope)
            self.assertAlmostEqual(turn, np.angle(expected) / (2 * np.pi), places=9, msg=label)
            if drift:
                self.assertGreater(abs(turn + drift * 31.5), 100 * abs(drift), label)

    def test_tone_turns_with_delay(self):
        # one sample of delay, half a symbol, turns a tributary's tone by half a turn
        rows = np.zeros((4, 8 * 64))
        rows[0, ::4] = 1.0
        rows[2, 1::4] = 1.0
        entries, _ = vn_twin_timing.tones(rows, np.zeros((4, 3)))
        pair = vn_twin_timing.PAIRS.index((0, 2))
        self.assertTrue(np.allclose(entries[0, 1:], 8.0))
        self.assertTrue(np.allclose(entries[1, 1:], 0.0))
        self.assertTrue(np.allclose(entries[2, 1:], -8.0))
        self.assertTrue(np.allclose(entries[pair, 1:], -8.0j))

if __name__ == "__main__":
    unittest.main()
