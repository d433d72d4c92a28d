import unittest

import numpy as np

import test_acq
import vn_config

R2_QPSK = 8388608
SHORT = dict(test_acq.STAGED, acq_bfly_taps=31, acq_blind_interval=8, acq_blind_delay=32, adapt_mimo_frozen=1,
             adapt_cma_updates=32, acq_foe_blocks=2, adapt_mu_cma_shift=4)
WAIT = test_acq.WAIT
FIRST = 71


def rnd(value, shift):
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return -magnitude if value < 0 else magnitude


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def record_rows(out, field):
    first = int(np.flatnonzero(out.side["sor"])[0])
    return out.data[field][first:]


def short_increment(result, vectors, shift, taps=31):
    # butterfly increments of a CMA update on QPSK from its vectors, worked out from the
    # butterfly's input and output streams
    x = record_rows(result.streams["mimo"], "samp")
    y = record_rows(result.streams["bfly"], "sym")
    lanes = x.transpose(1, 0, 2).reshape(4, -1)
    pol_in = [lanes[0] + 1j * lanes[1], lanes[2] + 1j * lanes[3]]
    grad = np.zeros((4, 31), dtype=object)
    for v in vectors:
        slot = v % 4
        n = 8 * v + 2 * slot
        errors = []
        for pol in range(2):
            re, im = (int(part) for part in y[v, pol, slot])
            g = sat(rnd(R2_QPSK - re * re - im * im, 9), 16)
            errors.append((rnd(re * g, 14), rnd(im * g, 14)))
        for p in range(2):
            for q in range(2):
                for k in range(31):
                    index = n - k + 15
                    sample = pol_in[q][index] if 0 <= index < pol_in[q].size else 0
                    x_re, x_im = int(sample.real), int(sample.imag)
                    e_re, e_im = errors[p]
                    grad[2 * p + q, k] += complex(e_re * x_re + e_im * x_im, e_im * x_re - e_re * x_im)
    out = np.zeros((4, 31, 2), dtype=np.int64)
    for f in range(4):
        for k in range(31):
            if abs(k - 15) <= taps // 2:
                out[f, k, 0] = sat(rnd(int(grad[f, k].real), shift), 32)
                out[f, k, 1] = sat(rnd(int(grad[f, k].imag), shift), 32)
    return out


def increments(result, unit="bfly"):
    return {vidx: value for vidx, kind, value in result.events[unit] if kind == "inc"}


class ShortLoopTest(unittest.TestCase):
    # QPSK through the short loop at interval 8, delay 32 and 31 acquisition taps: the wait for the
    # handover makes no update up to the interval end 63, stage 3 is decided at the 32nd update
    # (m = 319) for w = 415, stage 4 at m = 575 (two blocks of 64 from 448) for w = 671, and the
    # decision-directed updates run at K = 88 from the interval end 663

    @classmethod
    def setUpClass(cls):
        cls.result = test_acq.run_record(SHORT)
        cls.counts = dict(cls.result.adapt["trace"])

    def test_stages(self):
        adapt = self.result.adapt
        self.assertEqual(adapt["history"], WAIT + [(415, 3, 0), (671, 4, 0)])
        self.assertEqual([w for w, _ in self.result.decisions["bfly"]], [415, 671])
        self.assertEqual(adapt["acquired"], 1)

    def test_error_of_vector_n_lands_at_n_plus_delay(self):
        # every short update sends only butterfly increments, at m + 32, from the errors of its
        # own eight vectors
        found = increments(self.result)
        short = [m for m in self.counts if m < 671]
        self.assertEqual(short, list(range(FIRST, 671, 8)))
        self.assertEqual(self.counts[FIRST], FIRST - WAIT[1][0] + 1)
        for m in short:
            if self.counts[m]:
                self.assertIn(m + 32, found, m)
        self.assertFalse([vidx for vidx in increments(self.result, "mimo") if vidx < 671 + 96])
        for m in (FIRST + 8, 103, 375, 631):
            self.assertEqual(self.counts[m], 8, m)
            np.testing.assert_array_equal(found[m + 32], short_increment(self.result, range(m - 7, m + 1), 4),
                                          err_msg=f"update {m}")

    def test_updates_after_a_decision_before_it_takes_effect(self):
        # the change to stage 3 lands at 415: the updates up to 375 land before it with their
        # vectors, those from 383 to 407 land at or after it and use none, and 415 uses itself only
        self.assertEqual([self.counts[m] for m in range(327, 424, 8)], [8] * 7 + [0] * 4 + [1, 8])
        found = increments(self.result)
        for m in range(383, 408, 8):
            self.assertFalse(np.any(found.get(m + 32, 0)), m)
        np.testing.assert_array_equal(found[415 + 32], short_increment(self.result, [415], 4))

    def test_passed_over_updates_decide_nothing(self):
        # with n counted only at the updates that the controller takes, stage 3 lasts 2 blocks and
        # the decision to stage 4 comes at 575, not earlier
        self.assertEqual([d["stage"] for _, d in self.result.decisions["bfly"]], [3, 4])
        self.assertEqual(self.result.adapt["updates"], len(self.counts))

    def test_change_to_decision_directed(self):
        # short updates keep landing at m + 32 until the change at 671, the first decision-directed
        # interval ends at 751 with the vectors from 671 and lands at 751 + 96
        found = increments(self.result)
        self.assertEqual([self.counts[m] for m in (631, 639, 647, 655, 663, 751, 839)], [8, 0, 0, 0, 0, 81, 88])
        self.assertTrue(np.any(found[631 + 32]))
        landed = sorted(vidx for vidx in found if 663 < vidx < 751 + 96 and np.any(found[vidx]))
        self.assertEqual(landed, [])
        self.assertTrue(np.any(found[751 + 96]))
        self.assertEqual(increments(self.result, "mimo"), {})


class HeldFirstStageTest(unittest.TestCase):
    def test_short_updates_leave_the_held_first_stage(self):
        # with stage 0 held instead of frozen, only the decision-directed updates adapt the MIMO
        blk = dict(SHORT, adapt_mimo_frozen=0, cal_enable=1, cal_hold=1, cal_tone_log2=6, cal_tone_blocks=2,
                   cal_iq_log2=4, cal_iq_blocks=3)
        result = test_acq.run_record(blk)
        history = result.adapt["history"]
        self.assertEqual([entry[1] for entry in history], [0, 1, 3, 4])
        dd = history[3][0]
        found = increments(result, "mimo")
        self.assertFalse([vidx for vidx in found if vidx < dd + 96])
        self.assertTrue([vidx for vidx in found if np.any(found[vidx])])
        short = [m for m, count in result.adapt["trace"] if m < dd and count]
        self.assertTrue(short)
        self.assertTrue(all(m + 32 in increments(result) for m in short))


class StepShiftTest(unittest.TestCase):
    def test_short_step_counts_updates_in_vector_time(self):
        # the eleven updates from 327 to 407 that the controller passes over still count for the
        # step of the short loop: the update at 367 is the 38th since the record start (the first
        # at 71), so its shift is already step 1, while the controller's own count would reach 37
        # only at 447
        result = test_acq.run_record(dict(SHORT, adapt_cma_step1_updates=37, adapt_mu_cma_step1_shift=6))
        found = increments(result)
        np.testing.assert_array_equal(found[359 + 32], short_increment(result, range(352, 360), 4))
        np.testing.assert_array_equal(found[367 + 32], short_increment(result, range(360, 368), 6))


class CommitTest(unittest.TestCase):
    def test_initializing_commit_drops_updates_that_land_after_it(self):
        # a commit with a coefficient load at 512 during stage 3 (from 415): the short updates at
        # m < 512 <= m + 32 lose their increments, the change to stage 4 decided at 447 (blocks from
        # 448 are not complete before the commit) never comes, and stage 1 restarts at 512
        blk = dict(SHORT, acq_foe_blocks=1)
        result = test_acq.run_record(blk, commits=[{"blk": blk, "coef_load": 1, "host_coef": {}, "block_log2": 6}],
                                     commit_vidx=[512])
        found = increments(result)
        counts = dict(result.adapt["trace"])
        for m in range(487, 512, 8):
            self.assertEqual(counts[m], 8, m)
            self.assertNotIn(m + 32, found, m)
        self.assertTrue(np.any(found[479 + 32]))
        self.assertEqual(result.adapt["history"][:4], WAIT + [(415, 3, 0), (512, 1, 0)])


class LandingTest(unittest.TestCase):
    def test_update_with_long_delay_wins_a_shared_vector(self):
        # forced CMA at interval 185 ends an interval at 184, which lands at 280. A commit at 192
        # hands over to the short loop, whose updates end at 192 + 8 k, so the one at 248 lands at
        # 280 as well and gives way, guard write included.
        forced = dict(SHORT, adapt_mode=1, adapt_interval=185)
        result = test_acq.run_record(forced, commits=[{"blk": dict(SHORT, adapt_interval=185), "block_log2": 6}],
                                     commit_vidx=[192])
        counts = dict(result.adapt["trace"])
        self.assertEqual([counts.get(m) for m in (184, 192, 248, 256)], [185, 8, 8, 8])
        events = [(kind, value) for vidx, kind, value in result.events["bfly"] if vidx == 280]
        self.assertEqual([kind for kind, _ in events], ["inc", "wr"])
        np.testing.assert_array_equal(events[0][1], short_increment(result, range(0, 185), 4))
        found = increments(result)
        np.testing.assert_array_equal(found[256 + 32], short_increment(result, range(249, 257), 4))


class RestartTest(unittest.TestCase):
    def test_restart_out_of_decision_directed(self):
        # the X checker never locks, so stage 4 times out at its third update m. Up to the restart
        # at w = m + 96 stage 4 is in effect and the next interval ends at m + 88, an update that
        # uses no vector. From w the short loop runs again: the update at w uses that vector alone
        # and lands at w + 32 with the first step of the new attempt.
        blk = dict(SHORT, adapt_lock_updates=3, acq_attempts=2, acq_initial=[0, 2])
        result = test_acq.run_record(blk, rec={"prbs_x": "prbs31"})
        self.assertEqual(result.adapt["history"][:2], WAIT)
        history = result.adapt["history"][1:]
        self.assertEqual([entry[1:] for entry in history[:5]], [(1, 0), (3, 0), (4, 0), (1, 1), (3, 1)])
        w = history[3][0]
        m = w - 96
        counts = dict(result.adapt["trace"])
        self.assertEqual([counts.get(end) for end in (m, m + 88, w, w + 8)], [88, 0, 1, 8])
        found = increments(result)
        self.assertFalse([vidx for vidx in found if m + 96 <= vidx < w + 32 and np.any(found[vidx])])
        np.testing.assert_array_equal(found[w + 32], short_increment(result, [w], 4))

        # the update at m + 88 uses no vector, so the short update at w + 56 keeps the vector
        # w + 88 where both land, guard write included
        self.assertEqual(counts[w + 56], 8)
        kinds = [kind for vidx, kind, value in result.events["bfly"] if vidx == w + 88 and np.any(value)]
        self.assertEqual(kinds, ["inc", "wr"])
        np.testing.assert_array_equal(found[w + 88], short_increment(result, range(w + 49, w + 57), 4))


class CommitRuleTest(unittest.TestCase):
    def test_blind_delay_and_interval(self):
        frozen = {"adapt_mode": 4, "adapt_mimo_frozen": 1}
        for taps in range(3, 32, 2):
            self.assertEqual(vn_config.blind_interval_min(taps, 32), 8)
            self.assertEqual(vn_config.blind_interval_min(taps), 88)
        cases = [({"acq_blind_delay": 96, "acq_blind_interval": 87}, False),
                 ({"acq_blind_delay": 96, "acq_blind_interval": 88}, True),
                 ({"acq_blind_delay": 96, "acq_blind_interval": 0}, True),
                 ({"acq_blind_delay": 32, "acq_blind_interval": 8}, True),
                 ({"acq_blind_delay": 32, "acq_blind_interval": 7}, False),
                 ({"acq_blind_delay": 32, "acq_blind_interval": 0}, True),
                 ({"acq_blind_delay": 64, "acq_blind_interval": 8}, False),
                 ({"acq_blind_delay": 33, "acq_blind_interval": 8}, False),
                 ({"acq_blind_delay": 31, "acq_blind_interval": 8}, False),
                 ({"acq_blind_delay": 65, "acq_blind_interval": 8}, False),
                 ({"acq_blind_delay": 95, "acq_blind_interval": 88}, False),
                 ({"acq_blind_delay": 0, "acq_blind_interval": 0}, False)]
        for overrides, valid in cases:
            for taps in (3, 31):
                blk = vn_config.blk_settings(None, dict(frozen, acq_bfly_taps=taps, **overrides))
                self.assertEqual(vn_config.blk_valid(blk), valid, overrides)
                self.assertEqual(vn_config.commit_causes(blk), 0 if valid else vn_config.REJ_ADAPT_INTERVAL, overrides)

    def test_short_loop_needs_a_still_first_stage(self):
        short = {"adapt_mode": 4, "acq_blind_delay": 32, "acq_blind_interval": 8}
        for extra, valid in (({}, False), ({"adapt_mimo_frozen": 1}, True),
                             ({"cal_enable": 1, "cal_hold": 1}, True), ({"cal_enable": 1}, False),
                             ({"cal_hold": 1}, False), ({"adapt_mode": 1}, True)):
            blk = vn_config.blk_settings(None, dict(short, **extra))
            self.assertEqual(vn_config.commit_causes(blk), 0 if valid else vn_config.REJ_ADAPT_INTERVAL, extra)


if __name__ == "__main__":
    unittest.main()
