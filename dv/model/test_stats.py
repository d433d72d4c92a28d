import unittest

import numpy as np

import vn_stats
from vn_vectors import Vectors


def stream(symbols, dec, sor=True, nvalid_last=8, lock=None, slip=None):
    # data vectors of one record from per-vector symbols (n x 2 x 4 x 2) and decisions (n x 2 x 4)
    count = len(symbols)
    out = Vectors(count, sym=np.asarray(symbols, dtype=np.int64), dec=np.asarray(dec),
                  lock=np.zeros((count, 2), dtype=np.int64) if lock is None else np.asarray(lock),
                  slip=np.zeros((count, 2, 4), dtype=np.int64) if slip is None else np.asarray(slip))
    out.side["sor"][0] = int(sor)
    out.side["eor"][-1] = 1
    out.side["nvalid"][:] = 8
    out.side["nvalid"][-1] = nvalid_last
    return out


def context(modulation=0, **settings):
    blk = {"stats_hist_run": 1, "stats_snap_arm": 0, "stats_snap_trig": 0}
    blk.update(settings)
    return {"rec_cfg": {"modulation": modulation}, "blk_sets": [blk]}


class StatsTest(unittest.TestCase):

    def test_bins_span_and_edges(self):
        sym = np.array([[-4096, -4096], [4095, 4095], [-1, 0], [-9000, 9000], [127, -128]])
        self.assertEqual(list(vn_stats.bins(sym)), [0, 4095, 31 * 64 + 32, 63, 32 * 64 + 31])

    def test_reference_points_follow_the_gray_code(self):
        # 16-QAM: Gray codes 0, 1, 3, 2 stand for levels 0 to 3
        points = vn_stats.reference_points([0b0000, 0b0101, 0b1111, 0b1010], 1)
        self.assertEqual(points[:, 0].tolist(), [-3 * 916, -916, 916, 3 * 916])
        self.assertEqual(points[:, 1].tolist(), [-3 * 916, -916, 916, 3 * 916])

    def test_accumulators_round_once_per_vector_and_restart_at_sor(self):
        stats = vn_stats.Stats()
        sym = np.full((3, 2, 4, 2), 2048 + 1)
        dec = np.full((3, 2, 4), 0b11)
        result = stats.process(stream(sym, dec), context())
        # each vector holds an error power of 8, which rounds to 1, where the record's 24 would
        # round to 2
        self.assertEqual(result["acc"][0], [12, 3 * ((4 * 2 * 2048 ** 2 + 8) // 16), 3])
        result = stats.process(stream(sym[:1], dec[:1], nvalid_last=3), context())
        self.assertEqual(result["acc"][1][0], 2)

    def test_histogram_counts_every_valid_slot_and_stops_at_its_limit(self):
        stats = vn_stats.Stats()
        sym = np.zeros((3, 2, 4, 2), dtype=np.int64)
        dec = np.zeros((3, 2, 4), dtype=np.int64)
        stats.hist[0, 32 * 64 + 32] = vn_stats.BIN_MAX - 5
        result = stats.process(stream(sym, dec, nvalid_last=1), context())
        self.assertEqual(result["hist"][32 * 64 + 32], vn_stats.BIN_MAX)
        self.assertEqual(result["hist"][4096 + 32 * 64 + 32], 9)
        self.assertEqual(result["counted"], 9)
        result = stats.process(stream(sym, dec), context(stats_hist_run=0))
        self.assertEqual(result["hist"][4096 + 32 * 64 + 32], 9)

    def test_snapshot_runs_across_a_record_end_and_blocks_the_next_capture(self):
        stats = vn_stats.Stats()
        count = 700
        sym = np.arange(count * 16).reshape(count, 2, 4, 2) % 4000
        dec = np.zeros((count, 2, 4), dtype=np.int64)
        first = stats.process(stream(sym, dec), context(stats_snap_arm=1))
        self.assertEqual(first["status"] & 0xE, 0x4)
        second = stats.process(stream(sym, dec, nvalid_last=2), context(stats_snap_arm=1))
        self.assertTrue(second["events"]["snap_done"])
        self.assertEqual(second["status"] & 0xE, 0x8)
        self.assertEqual(second["snap_vidx"], 0)
        words = second["snap"]
        self.assertEqual(words[0], int(sym[0, 0, 0, 0]) | (int(sym[0, 0, 0, 1]) << 16))
        self.assertEqual(words[2 * 4 * 700 + 1],
                         int(sym[0, 1, 0, 0]) | (int(sym[0, 1, 0, 1]) << 16))

    def test_host_trigger_is_used_or_dropped_by_the_next_data_vector(self):
        stats = vn_stats.Stats()
        sym = np.ones((4, 2, 4, 2), dtype=np.int64)
        dec = np.zeros((4, 2, 4), dtype=np.int64)
        stats.host_trigger()
        result = stats.process(stream(sym, dec), context(stats_snap_arm=0, stats_snap_trig=3))
        self.assertEqual(result["status"] & 0x4, 0)
        result = stats.process(stream(sym, dec), context(stats_snap_arm=1, stats_snap_trig=3))
        self.assertEqual(result["status"] & 0x4, 0)
        stats.host_trigger()
        result = stats.process(stream(sym, dec), context(stats_snap_arm=1, stats_snap_trig=3))
        self.assertEqual(result["status"] & 0x4, 0x4)

    def test_loss_event_needs_lock_on_the_previous_vector_of_the_record(self):
        stats = vn_stats.Stats()
        sym = np.ones((3, 2, 4, 2), dtype=np.int64)
        dec = np.zeros((3, 2, 4), dtype=np.int64)
        lock = np.array([[1, 0], [1, 0], [0, 0]])
        result = stats.process(stream(sym, dec, lock=lock), context())
        self.assertEqual(result["events"]["lock"], [1, 0])
        self.assertEqual(result["events"]["loss"], [1, 0])
        # a record that starts unlocked after a locked one reports no loss
        result = stats.process(stream(sym, dec, lock=np.zeros((3, 2))), context())
        self.assertEqual(result["events"]["loss"], [0, 0])


if __name__ == "__main__":
    unittest.main()
