import unittest

import numpy as np

import vn_fixed
import vn_prbs
import vn_const


class RoundingTest(unittest.TestCase):
    def test_ties_away_from_zero(self):
        values = np.array([5, 6, 7, -5, -6, -7, 0, 4, -4])
        self.assertEqual(vn_fixed.round_shift(values, 2).tolist(), [1, 2, 2, -1, -2, -2, 0, 1, -1])

    def test_ties_up(self):
        values = np.array([2, 6, -2, -6, -7, 3])
        self.assertEqual(vn_fixed.round_shift_half_up(values, 2).tolist(), [1, 2, 0, -1, -2, 1])

    def test_against_fractions(self):
        rng = np.random.default_rng(1)
        values = rng.integers(-10**9, 10**9, 2000)
        for shift in (1, 5, 13):
            exact = values / 2.0**shift
            expected = np.sign(exact) * np.floor(np.abs(exact) + 0.5)
            self.assertTrue(np.array_equal(vn_fixed.round_shift(values, shift), expected.astype(np.int64)))

    def test_saturate_and_wrap(self):
        self.assertEqual(vn_fixed.sat([3000, -3000, 5], 12).tolist(), [2047, -2048, 5])
        self.assertEqual(vn_fixed.wrap([2048, -2049, 4095], 12).tolist(), [-2048, 2047, -1])


class PrbsTest(unittest.TestCase):
    def test_recurrence(self):
        for poly, (degree, tap) in vn_prbs.POLYNOMIALS.items():
            seed = vn_prbs.state_from_seed(poly, 7)
            bits = vn_prbs.prbs_bits(poly, 20000, seed)
            expected = list(seed)
            for m in range(degree, 20000):
                expected.append(expected[m - degree] ^ expected[m - tap])
            self.assertTrue(np.array_equal(bits, np.array(expected, dtype=np.uint8)), poly)

    def test_periods(self):
        for poly, period in (("prbs7", 127), ("prbs15", 32767)):
            bits = vn_prbs.prbs_bits(poly, 2 * period + 50)
            self.assertTrue(np.array_equal(bits[:period + 50], bits[period:2 * period + 50]))
            self.assertFalse(np.array_equal(bits[:200], bits[period // 2:period // 2 + 200]))
            self.assertEqual(int(bits[:period].sum()), (period + 1) // 2)

    def test_zero_seed(self):
        for poly, (degree, _) in vn_prbs.POLYNOMIALS.items():
            bits = vn_prbs.prbs_bits(poly, 5000, np.zeros(degree, dtype=np.uint8))
            self.assertEqual((len(bits), int(bits.sum())), (5000, 0), poly)
        with self.assertRaises(ValueError):
            vn_prbs.prbs_bits("prbs15", 100, np.zeros(14, dtype=np.uint8))


class GrayTest(unittest.TestCase):
    def test_sixteen_qam_table(self):
        # gray pairs 00, 01, 11, 10 map to -3, -1, +1, +3
        bits = np.array([0, 0, 0, 1, 1, 1, 1, 0], dtype=np.uint8)
        i_level, q_level = vn_const.map_bits(bits, "qam16")
        self.assertEqual(i_level.tolist(), [-3, 1])
        self.assertEqual(q_level.tolist(), [-1, 3])

    def test_neighbours_differ_in_one_bit(self):
        for bits in (1, 2, 3):
            codes = vn_const.level_to_gray(np.arange(1 << bits))
            self.assertTrue(np.all([bin(a ^ b).count("1") == 1 for a, b in zip(codes[:-1], codes[1:])]))
            self.assertTrue(np.array_equal(vn_const.gray_to_level(codes, bits), np.arange(1 << bits)))


if __name__ == "__main__":
    unittest.main()
