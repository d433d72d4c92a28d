import os
import tempfile
import unittest

import numpy as np

import vn_channel


class ChannelTest(unittest.TestCase):
    def test_clean_symbols_at_symbol_instants(self):
        record = vn_channel.generate({"symbols": 600, "modulation": "qam64", "pulse": "rc", "rolloff": 0.5,
                                      "adc_bits": 10, "pack": 16, "adc_rms": 0.2})
        codes = record["codes"]
        received = (codes[::2, 0] + 1j * codes[::2, 1]) / record["scale"]
        error = np.abs(received[40:-40] - record["sent"][0, 40:-40])
        self.assertLess(error.max(), 1.5 / record["scale"])

    def test_unit_energy_pulse(self):
        grid = np.arange(-60000, 60001) / 1000.0
        for shape in ("rrc",):
            energy = np.sum(vn_channel.pulse(grid, shape, 0.2) ** 2) / 1000.0
            self.assertAlmostEqual(energy, 1.0, places=3)
        self.assertTrue(np.all(np.isfinite(vn_channel.pulse(np.array([1.0, -1.0, 0.0]), "rrc", 0.25))))

    def test_seeded(self):
        settings = {"symbols": 300, "snr_db": 10, "linewidth": 1e-3, "sps": 3.3, "seed": 9}
        first = vn_channel.generate(settings)["codes"]
        second = vn_channel.generate(settings)["codes"]
        third = vn_channel.generate(dict(settings, seed=10))["codes"]
        self.assertTrue(np.array_equal(first, second))
        self.assertFalse(np.array_equal(first, third))
        self.assertEqual(first.shape, (990, 4))

    def test_cut_record(self):
        settings = {"symbols": 500, "ppm": 150, "snr_db": 14, "pulse": "line", "seed": 4}
        full = vn_channel.generate(settings)["codes"]
        cut = vn_channel.generate(dict(settings, samples=999))["codes"]
        self.assertEqual(full.shape, (1000, 4))
        self.assertTrue(np.array_equal(cut, full[:999]))
        with self.assertRaises(ValueError):
            vn_channel.generate(dict(settings, samples=1001))

    def test_skew_moves_one_tributary(self):
        base = vn_channel.generate({"symbols": 400, "pulse": "rc", "adc_bits": 10, "pack": 16})["codes"]
        lagged = vn_channel.generate({"symbols": 400, "pulse": "rc", "adc_bits": 10, "pack": 16,
                                      "skew": [-3.0, 0, 0, 0]})["codes"]
        self.assertTrue(np.array_equal(lagged[100:300, 0], base[94:294, 0]))
        self.assertTrue(np.array_equal(lagged[:, 1:], base[:, 1:]))

    def test_byte_layout(self):
        codes = np.array([[1, -1, 2, -2], [3, -3, 4, -4]])
        data8 = vn_channel.pack_record(codes, 6, 8)
        self.assertEqual(list(data8[:4]), [0x04, 0xFC, 0x08, 0xF8])
        data16 = vn_channel.pack_record(codes, 10, 16)
        self.assertEqual(list(data16[:4]), [0x40, 0x00, 0xC0, 0xFF])
        self.assertTrue(np.array_equal(vn_channel.unpack_record(data16, 10, 16), codes))

    def test_hex_beats(self):
        data = bytes(range(70))
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "record.hex")
            vn_channel.write_hex(path, data)
            with open(path) as handle:
                lines = handle.read().split()
            self.assertEqual(len(lines), 2)
            self.assertEqual(lines[0][-2:], "00")
            self.assertEqual(lines[0][:2], "3f")
            self.assertEqual(lines[1], "0" * 116 + "454443424140")
            self.assertEqual(vn_channel.read_hex(path, 70), data)


if __name__ == "__main__":
    unittest.main()
