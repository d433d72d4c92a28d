import unittest

import numpy as np

import vn_aaf
import vn_config
import vn_ingest


def scalar_filter(x, taps):
    out = []
    for t in range(len(x)):
        total = 0
        for j in range(15):
            spot = t + 7 - j
            if 0 <= spot < len(x):
                total += int(taps[j]) * int(x[spot])
        out.append((total + 8192) // 16384)
    return out


def scalar_groups(counts):
    # sample indices of every output group, written from the table of the specification
    groups = []
    before = 0
    for count in counts:
        groups.append(list(range(max(before - 7, 0), max(before + count - 7, 0))))
        before += count
    groups.append(list(range(max(before - 7, 0), before)))
    return groups


class AntiAliasTest(unittest.TestCase):
    def test_sets_are_symmetric_with_unit_gain(self):
        for taps in vn_aaf.TAPS:
            self.assertEqual(len(taps), 15)
            self.assertEqual(taps.tolist(), taps[::-1].tolist())
            self.assertEqual(int(taps.sum()), 16384)
        self.assertEqual(vn_aaf.TAPS[0].tolist(), [0] * 7 + [16384] + [0] * 7)

    def test_set_selection(self):
        cases = {0x0A00_0000: 0, 0x1000_0000: 0, 0x1000_0001: 1, 0x1400_0000: 1, 0x1400_0001: 2,
                 vn_config.ratio_word(3.3): 3, 0x3C00_0000: 11, 0x3C00_0001: 12, 0x4000_0000: 12,
                 0x5000_0000: 12}
        for ratio, expected in cases.items():
            self.assertEqual(vn_aaf.coefficient_set(ratio), expected, hex(ratio))

    def test_against_scalar_filter(self):
        rng = np.random.default_rng(12)
        for number in (0, 1, 5, 12):
            # steps between the ends of the input range take a low-pass output past them
            x = rng.integers(-2048, 2048, (4, 120))
            x[1, 40:60] = 2047
            x[1, 60:64] = -2048
            x[2, 70:90] = -2048
            x[2, 90:94] = 2047
            ratio = 0x1000_0000 + (number << 26)
            out = vn_aaf.filter_samples(x, ratio)
            for k in range(4):
                self.assertEqual(out[k].tolist(), scalar_filter(x[k], vn_aaf.TAPS[number]), (number, k))
            if number:
                self.assertGreater(out.max(), 2047)
                self.assertLess(out.min(), -2048)
        self.assertTrue(np.array_equal(vn_aaf.filter_samples(x, 0x1000_0000), x))

    def test_output_bound(self):
        # each output is linear in 15 inputs, so the input of the tap signs gives its extremes
        low = high = 0
        for number, taps in enumerate(vn_aaf.TAPS):
            ratio = 0x1000_0000 + (number << 26) if number else 0x1000_0000
            for sign in (1, -1):
                x = np.zeros(29, dtype=np.int64)
                x[7:22] = np.where(sign * taps[::-1] > 0, 2047, -2048)
                out = vn_aaf.filter_samples(np.tile(x, (4, 1)), ratio)
                self.assertEqual(out[0].tolist(), scalar_filter(x, taps))
                low, high = min(low, int(out.min())), max(high, int(out.max()))
        self.assertEqual((low, high), (-3456, 3455))

    def test_ties_round_up(self):
        rng = np.random.default_rng(14)
        x = rng.integers(-2048, 2048, 200000)
        taps = vn_aaf.TAPS[12]
        z = np.convolve(x, taps)[7:7 + len(x)]
        ties = np.nonzero(z % 16384 == 8192)[0]
        spots = [ties[z[ties] < 0][0], ties[z[ties] > 0][0]]
        out = vn_aaf.filter_samples(np.tile(x, (4, 1)), 0x4000_0000)[0]
        for t in spots:
            window = x[t - 7:t + 8]
            self.assertEqual(out[t], scalar_filter(window, taps)[7], t)

    def test_short_records(self):
        rng = np.random.default_rng(13)
        for length in (0, 1, 3, 7, 8, 15):
            x = rng.integers(-2048, 2048, (4, length))
            out = vn_aaf.filter_samples(x, 0x4000_0000)
            self.assertEqual(out.shape, (4, length))
            self.assertEqual(out[3].tolist(), scalar_filter(x[3], vn_aaf.TAPS[12]))

    def test_group_split(self):
        for counts in ([16, 16, 16, 5], [3, 2, 16, 0], [0], [16, 0], [8, 8, 1], [4]):
            expected = [len(group) for group in scalar_groups(counts)]
            self.assertEqual(vn_aaf.group_counts(counts).tolist(), expected, counts)
            self.assertEqual(sum(expected), sum(counts))

    def test_ingest_groups(self):
        data = bytes(range(256)) + bytes(40)
        cfg = vn_config.rec_settings({"sps": 8})
        result = vn_ingest.process(data, cfg)
        self.assertEqual(result["counts"].tolist(), [9, 16, 16, 16, 10, 7])
        plain = vn_ingest.process(data, cfg, antialias=False)
        self.assertEqual(plain["counts"].tolist(), [16, 16, 16, 16, 10])
        for k in range(4):
            self.assertEqual(result["samples"][k].tolist(), scalar_filter(plain["samples"][k], vn_aaf.TAPS[12]))
        errored = vn_ingest.process(data[:128], cfg, error=True)
        self.assertEqual(errored["counts"].tolist(), [9, 16, 0, 7])

    def test_response(self):
        # stop band from 1.4 times the symbol rate at the highest ratio of a set, pass band to
        # the roll-off edge at its lowest ratio
        f = np.linspace(0, 0.5, 2001)
        for number in range(1, 13):
            taps = vn_aaf.TAPS[number] / 16384
            gain = 20 * np.log10(np.abs(np.exp(-2j * np.pi * np.outer(f, np.arange(15))) @ taps))
            low, high = 1 + (number - 1) / 4, 1 + number / 4
            stop = f >= 0.7 / high
            if np.any(stop):
                self.assertLess(np.max(gain[stop]), -24, number)
            self.assertGreater(np.min(gain[f <= 0.3 / low]), -3.3, number)


if __name__ == "__main__":
    unittest.main()
