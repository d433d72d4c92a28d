import itertools
import unittest

import numpy as np

import vn_config
import vn_ingest
import vn_resampler


def catmull_rom(x, position):
    index = int(np.floor(position))
    frac = position - index

    def at(k):
        return float(x[k]) if 0 <= k < len(x) else 0.0

    a, b, c, d = at(index - 1), at(index), at(index + 1), at(index + 2)
    return b + 0.5 * frac * (c - a + frac * (2 * a - 5 * b + 4 * c - d + frac * (3 * (b - c) + d - a)))


class IngestTest(unittest.TestCase):
    def test_unpack_eight_bit_masks_low_bits(self):
        data = bytes([0x7F, 0x83, 0x01, 0xFC] * 3)
        samples, counts = vn_ingest.unpack(data, 0, 6)
        self.assertEqual(samples[:, 0].tolist(), [0x7C << 4, (0x80 - 256) << 4, 0, -4 << 4])
        self.assertEqual(counts.tolist(), [3])

    def test_unpack_sixteen_bit(self):
        words = [0x7FFF, 0x8000, 0x0035, 0xFFC0]
        data = b"".join(w.to_bytes(2, "little") for w in words)
        samples, _ = vn_ingest.unpack(data, 1, 10)
        self.assertEqual(samples[:, 0].tolist(), [0x7FC, -2048, 0, -4])
        samples, _ = vn_ingest.unpack(data, 0, 10)
        self.assertEqual(samples.shape, (4, 2))

    def test_beat_counts(self):
        _, counts = vn_ingest.unpack(bytes(64 * 3 + 24), 0, 8)
        self.assertEqual(counts.tolist(), [16, 16, 16, 6])
        _, counts = vn_ingest.unpack(bytes(64 * 2 + 8), 1, 8)
        self.assertEqual(counts.tolist(), [8, 8, 1])

    def test_deskew(self):
        samples = np.tile(np.arange(1, 201), (4, 1))
        out = vn_ingest.deskew(samples, [64, 0, 0x80, 0xFC])
        self.assertEqual(out[0, :3].tolist(), [1, 2, 3])
        self.assertEqual(out[1, 63:66].tolist(), [0, 1, 2])
        self.assertEqual(out[2, 127:130].tolist(), [0, 1, 2])
        self.assertEqual(out[3, 67:69].tolist(), [0, 1])

    def test_dc_loop_settles_on_offset(self):
        cfg = vn_config.rec_settings({"dc_enable": 1, "dc_shift": 2})
        rng = np.random.default_rng(3)
        samples = rng.integers(-300, 300, (4, 16 * 400)) + np.array([[100], [-50], [7], [0]])
        out, state = vn_ingest.loops(samples, np.full(400, 16), cfg)
        self.assertTrue(np.all(np.abs(out[:, -3200:].mean(axis=1)) < 3))
        dc, _ = state.estimates(cfg)
        self.assertAlmostEqual(vn_ingest.signed(dc[0], 16) / 16, 100, delta=10)

    def test_gain_loop_reaches_target(self):
        cfg = vn_config.rec_settings({"gain_enable": 1, "gain_shift": 6, "gain_target": 600,
                                      "gain_preset": [4096, 0, 0, 0]})
        rng = np.random.default_rng(4)
        samples = rng.integers(-400, 401, (4, 16 * 600))
        out, _ = vn_ingest.loops(samples, np.full(600, 16), cfg)
        self.assertAlmostEqual(np.abs(out[:, -4800:]).mean(), 600, delta=15)

    def test_loops_off_pass_through(self):
        cfg = vn_config.rec_settings({"dc_preset": [100, 0, 0, 0], "gain_preset": [100, 0, 0, 0]})
        samples = np.arange(-80, 80).reshape(4, 40)
        out, _ = vn_ingest.loops(samples, np.array([16, 16, 8]), cfg)
        self.assertTrue(np.array_equal(out, samples))


class ResamplerTest(unittest.TestCase):
    def test_integer_positions_copy_input(self):
        x = np.random.default_rng(5).integers(-2048, 2048, (4, 203))
        vec = vn_resampler.process(x, 1 << 28)
        out = vec.data["samp"].transpose(1, 0, 2).reshape(4, -1)
        self.assertTrue(np.array_equal(out[:, :203], x))
        self.assertEqual(len(vec), 26 + 11)
        self.assertEqual(vec.side["nvalid"][25], 3)
        self.assertEqual(vec.side["eor"].tolist().index(1), 25)
        self.assertTrue(np.all(vec.side["flush"][26:] == 1))
        self.assertTrue(np.all(vec.data["samp"][25, :, 3:] == 0))

    def test_against_floating_point(self):
        rng = np.random.default_rng(6)
        x = rng.integers(-1500, 1500, (4, 500))
        for ratio in (0x0A00_0000, 0x1A66_6666, 0x3FF0_0000, 0x4000_0000):
            vec = vn_resampler.process(x, ratio)
            out = vec.data["samp"].transpose(1, 0, 2).reshape(4, -1)
            valid = vn_resampler.valid_outputs(500, ratio)
            for j in range(0, valid, 7):
                position = j * ratio / 2**28
                self.assertLess(abs(out[2, j] - catmull_rom(x[2], position)), 1.5)

    def test_full_scale_overshoot(self):
        # the output is linear in the four samples, so the corners of the 12-bit input range give
        # its extremes, and every fraction is taken
        m = np.arange(4096, dtype=np.int64)
        positions = (1 << 28) + (m << 16)
        low = high = 0
        for corner in itertools.product((-2048, 2047), repeat=4):
            x = np.array([corner], dtype=np.int64)
            y = vn_resampler.interpolate(x, positions)[0]
            exact = np.array([catmull_rom(x[0], 1 + k / 4096) for k in m])
            self.assertLess(np.max(np.abs(y - exact)), 0.55)
            low, high = min(low, int(y.min())), max(high, int(y.max()))
        self.assertEqual((low, high), (-2560, 2559))

    def test_thirteen_bit_input_saturates(self):
        # filtered input past the 12-bit range can take the output past 13 bits, where it
        # saturates
        m = np.arange(0, 4096, 7, dtype=np.int64)
        positions = (1 << 28) + (m << 16)
        for low, high in ((-3456, 3455), (-4096, 4095)):
            x = np.array([[low, high, high, low], [high, low, low, high]], dtype=np.int64)
            y = vn_resampler.interpolate(x, positions)
            exact = np.array([[catmull_rom(row, 1 + k / 4096) for k in m] for row in x])
            self.assertLess(np.max(np.abs(y - np.clip(exact, -4096, 4095))), 0.55)
            self.assertEqual((int(y.min()), int(y.max())), (-4096, 4095))

    def test_counts_and_credits(self):
        x = np.zeros((4, 1000), dtype=np.int64)
        for sps, s_min in ((1.25, 5), (2.0, 8), (8.0, 32), (3.3, 13)):
            ratio = vn_config.ratio_word(sps)
            vec = vn_resampler.process(x, ratio)
            self.assertEqual(vec.s_min, s_min)
            self.assertEqual(int(vec.data["retired"].sum()), 1000)
            data = vec.side["flush"] == 0
            self.assertEqual(int(vec.side["nvalid"][data].sum()), -(-1000 * 2**28 // ratio))
            self.assertTrue(np.all(vec.data["retired"][data][:-1] >= s_min))

    def test_empty_and_error_record(self):
        vec = vn_resampler.process(np.zeros((4, 0), dtype=np.int64), 1 << 28, input_error=True)
        self.assertEqual(len(vec), 12)
        self.assertEqual([vec.side[k][0] for k in ("sor", "eor", "err", "nvalid")], [1, 1, 1, 0])

    def test_commit_marks(self):
        vec = vn_resampler.process(np.zeros((4, 800), dtype=np.int64), 1 << 28, [64])
        self.assertEqual(np.nonzero(vec.side["commit"])[0].tolist(), [64])
        with self.assertRaises(ValueError):
            vn_resampler.process(np.zeros((4, 800), dtype=np.int64), 1 << 28, [100])


if __name__ == "__main__":
    unittest.main()
