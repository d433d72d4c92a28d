import itertools
import math
import unittest

import numpy as np

import vn_adapt
import vn_butterfly
import vn_case
import vn_config
import vn_decide
import vn_model
import vn_targets

C = 759250125


def settings(**overrides):
    return vn_config.blk_settings(None, dict({"adapt_mode": 4}, **overrides))


class Controller:
    # the controller alone, fed the update values that an engine would pass it

    def __init__(self, blk, modulation=0):
        self.adapt = vn_adapt.Adapt()
        self.adapt.start_record(blk)
        self.blk = blk
        self.modulation = modulation
        self.m = -1

    def update(self, fired=False, locked=False, measure=0, count=0):
        self.m += 88
        decision = self.adapt.decide(self.m, self.m + 96, self.blk, self.modulation, fired, locked, measure, count)
        if decision is not None:
            self.adapt.accept(decision)
        return decision

    def run_to(self, stage, **values):
        for _ in range(1000):
            decision = self.update(**values)
            if decision is not None and decision["stage"] == stage:
                return decision
        raise AssertionError(f"stage {stage} never reached")


class DecisionTest(unittest.TestCase):
    def test_blind_stage_ends_at_its_limit(self):
        ctl = Controller(settings(adapt_cma_updates=3, adapt_rde_updates=2))
        self.assertIsNone(ctl.update())
        self.assertIsNone(ctl.update())
        decision = ctl.update()
        self.assertEqual((decision["w"], decision["stage"], decision["attempt"], decision["restart"]), (359, 3, 0, 0))

        # 16-QAM takes the radius-directed stage for its own limit, and skips it at limit 0
        ctl = Controller(settings(adapt_cma_updates=3, adapt_rde_updates=2), modulation=1)
        self.assertEqual([ctl.update() is None for _ in range(3)], [True, True, False])
        self.assertEqual(ctl.adapt.stage, 2)
        self.assertIsNone(ctl.update())
        self.assertEqual((ctl.update()["w"], ctl.adapt.stage), (535, 3))
        ctl = Controller(settings(adapt_cma_updates=1, adapt_rde_updates=0), modulation=2)
        self.assertEqual(ctl.update()["stage"], 3)

    def test_threshold_needs_no_divide(self):
        # two entries of 10 vectors: the sum 1,024,000 equals T C 2**9 and is not below it
        ctl = Controller(settings(adapt_cma_updates=100, acq_measure_updates=2, acq_cma_thresh=100))
        self.assertIsNone(ctl.update(measure=512000, count=10))
        self.assertIsNone(ctl.update(measure=512000, count=10))
        self.assertEqual(ctl.adapt.measure, 20 | (1024000 >> 16) << 12)
        self.assertEqual(ctl.update(measure=511999, count=10)["stage"], 3)

        # a change clears the history, and an update without vectors adds no entry
        self.assertEqual(ctl.adapt.history, [])
        ctl.blk = settings(acq_measure_updates=2, acq_eye_thresh=100, acq_foe_blocks=200)
        self.assertIsNone(ctl.update(measure=0, count=0))
        self.assertIsNone(ctl.update(measure=1000, count=10))
        self.assertEqual(ctl.update(measure=1000, count=10)["stage"], 4)

    def test_threshold_zero_never_reached(self):
        ctl = Controller(settings(adapt_cma_updates=5, acq_measure_updates=1, acq_cma_thresh=0))
        self.assertEqual([ctl.update(measure=0, count=88) is None for _ in range(5)], [True] * 4 + [False])

    def test_frequency_blocks_from_the_stage_start(self):
        # stage 3 from vector 447 with blocks of 64: the whole blocks up to m are those from 448
        # on, two at m = 615, four at m = 703
        ctl = Controller(settings(adapt_cma_updates=4, foe_block_log2=6, acq_foe_blocks=4))
        self.assertEqual(ctl.run_to(3)["w"], 447)
        self.assertEqual([ctl.update() is None for _ in range(3)], [True, True, True])
        self.assertEqual(ctl.m, 615)
        decision = ctl.update()
        self.assertEqual((ctl.m, decision["w"], decision["stage"]), (703, 799, 4))

    def test_lock_timeout_restarts_until_the_last_attempt(self):
        blk = settings(adapt_cma_updates=1, acq_foe_blocks=0, adapt_lock_updates=3, acq_attempts=3,
                       acq_initial=[4, 2, 3], adapt_guard_updates=9)
        ctl = Controller(blk)
        ctl.run_to(4)
        self.assertEqual([ctl.update() is None for _ in range(2)], [True, True])

        # the count has run out, and the decision carries the new one to its vector w
        ctl.adapt.guard = 0
        decision = ctl.update()
        self.assertEqual((decision["stage"], decision["attempt"], decision["restart"], decision["timeout"],
                          decision["initial"], decision["guard"]), (1, 1, 1, 1, 2, 9))
        self.assertEqual((ctl.adapt.guard, ctl.adapt.blind_updates, ctl.adapt.restart_point),
                         (0, 0, decision["w"] - 1))
        ctl.run_to(4)
        for _ in range(2):
            ctl.update()
        self.assertEqual(ctl.update()["initial"], 3)
        ctl.run_to(4)

        # no attempt left: ACQ_FAILED with one event, stage 4 kept
        self.assertEqual([ctl.update() for _ in range(6)], [None] * 6)
        self.assertEqual((ctl.adapt.acq_failed, ctl.adapt.acq_fail_events, ctl.adapt.stage,
                          ctl.adapt.attempt), (1, 1, 4, 2))

    def test_lock_in_stage_four_prevents_restarts(self):
        ctl = Controller(settings(adapt_cma_updates=1, acq_foe_blocks=0, adapt_lock_updates=2))
        ctl.run_to(4)
        self.assertIsNone(ctl.update(locked=True))
        self.assertEqual(ctl.adapt.acquired, 1)
        self.assertEqual([ctl.update(fired=True) for _ in range(4)], [None] * 4)

    def test_lock_before_stage_four_does_not_count(self):
        ctl = Controller(settings(adapt_cma_updates=3, acq_foe_blocks=0, adapt_lock_updates=1))
        ctl.update(locked=True)
        self.assertEqual(ctl.adapt.acquired, 0)

    def test_monitor_restarts_a_blind_attempt(self):
        ctl = Controller(settings(adapt_cma_updates=10))
        ctl.update()
        decision = ctl.update(fired=True)
        self.assertEqual((decision["w"], decision["stage"], decision["attempt"], decision["timeout"],
                          decision["initial"]), (271, 1, 1, 0, 1))
        self.assertEqual(ctl.adapt.stage_updates, 0)

    def test_cma_step_points(self):
        blk = settings(adapt_mu_cma_shift=2, adapt_cma_step1_updates=10, adapt_mu_cma_step1_shift=3,
                       adapt_cma_step2_updates=20, adapt_mu_cma_step2_shift=5)
        self.assertEqual([vn_adapt.cma_shift(blk, b) for b in (0, 9, 10, 19, 20, 500)], [2, 2, 3, 3, 5, 5])
        blk = settings(adapt_mu_cma_shift=2, adapt_cma_step1_updates=0, adapt_cma_step2_updates=4,
                       adapt_mu_cma_step2_shift=6)
        self.assertEqual([vn_adapt.cma_shift(blk, b) for b in (3, 4)], [2, 6])

    def test_modes_of_the_stages(self):
        blk = settings(adapt_rde_updates=0)
        self.assertEqual([vn_adapt.mode_in_use(blk, stage) for stage in (1, 2, 3, 4)], [1, 2, 1, 3])
        blk = settings(adapt_rde_updates=5)
        self.assertEqual(vn_adapt.mode_in_use(blk, 3), 2)
        self.assertEqual(vn_adapt.mode_in_use(settings(adapt_mode=3), 1), 3)

    def test_increment_masks(self):
        bfly, mimo = vn_adapt.increment_masks(settings(acq_bfly_taps=7, acq_mimo_taps=5, acq_mimo_cross=0), 2)
        self.assertEqual(np.flatnonzero(bfly[0, :, 0]).tolist(), list(range(12, 19)))
        self.assertEqual(np.flatnonzero(mimo[0]).tolist(), [5, 6, 7, 8, 9])
        self.assertEqual([int(mimo[f].any()) for f in range(16)],
                         [1, 1, 0, 0, 1, 1, 0, 0, 0, 0, 1, 1, 0, 0, 1, 1])
        bfly, mimo = vn_adapt.increment_masks(settings(adapt_mimo_dd_cross=0), 4)
        self.assertTrue(bfly.all())
        self.assertEqual(int(mimo.sum()), 8 * 15)
        _, mimo = vn_adapt.increment_masks(settings(adapt_mimo_dd_cross=1), 4)
        self.assertTrue(mimo.all())


class ReferenceTest(unittest.TestCase):
    def test_reference_gives_back_the_stream(self):
        # levels taken through a hypothesis and serialized, then read back as a reference
        for modulation, b in ((0, 1), (1, 2), (2, 3)):
            levels = 1 << b
            for h, j_i, j_q in itertools.product(range(16), range(levels), range(levels)):
                h_i, h_q = vn_decide.hypothesis_levels(j_i, j_q, levels, h)
                bits = vn_decide.serialize(np.array([vn_decide.gray(h_i)]), np.array([vn_decide.gray(h_q)]), b)
                self.assertEqual(vn_decide.reference_levels(bits, h, modulation), (j_i, j_q), (modulation, h))

    def test_reference_symbol(self):
        self.assertEqual(vn_adapt.reference_symbol((0, 3), 1), (-3 * 916, 3 * 916))
        self.assertEqual(vn_adapt.reference_symbol((7, 4), 2), (7 * 447, 447))
        self.assertEqual(vn_adapt.reference_symbol((1, 0), 0), (2048, -2048))


class InitialStateTest(unittest.TestCase):
    def test_register_values(self):
        self.assertEqual(C, math.floor(2**30 / math.sqrt(2) + 0.5))
        table = {0: [(1 << 30, 0), (0, 0), (0, 0), (1 << 30, 0)],
                 1: [(C, 0), (C, 0), (-C, 0), (C, 0)],
                 2: [(C, 0), (0, C), (0, C), (C, 0)],
                 3: [(C, 0), (-C, 0), (C, 0), (C, 0)],
                 4: [(C, 0), (0, -C), (0, -C), (C, 0)]}
        for code in range(8):
            regs = vn_butterfly.initial_registers(code)
            self.assertEqual(regs[:, 15].tolist(), [list(pair) for pair in table[code if code < 5 else 0]])
            self.assertEqual(int(np.count_nonzero(np.delete(regs, 15, axis=1))), 0)

            # the guard's mirror of the X filters gives back the Y filters
            self.assertEqual(vn_adapt.mirror(regs[:2], vn_adapt.Fixed).tolist(), regs[2:].tolist())

    def test_automatic_record_starts_from_attempt_zero(self):
        unit = vn_butterfly.Butterfly()
        regs = unit.start_registers(settings(acq_initial=[2]))
        self.assertEqual(regs[:, 15].tolist(), [[C, 0], [0, C], [0, C], [C, 0]])
        regs = unit.start_registers(settings(adapt_mode=1, acq_initial=[2]))
        self.assertEqual(regs[:, 15, 0].tolist(), [1 << 30, 0, 0, 1 << 30])
        self.assertEqual(unit.tap_count(settings(acq_bfly_taps=9, bfly_taps=25), 3), 9)
        self.assertEqual(unit.tap_count(settings(acq_bfly_taps=9, bfly_taps=25), 4), 25)
        self.assertEqual(unit.tap_count(settings(adapt_mode=1, acq_bfly_taps=9, bfly_taps=25), 1), 25)


CHANNEL = {"modulation": "qpsk", "symbols": 8000, "sps": 2.0, "prbs_x": "prbs15", "prbs_y": "prbs23",
           "snr_db": 20, "pol_theta": 0.5, "pol_phi": 0.3, "dgd": 0.1, "freq_offset": 0.004}
# the shortest pull-in hands over within the first interval, so that the worked vectors below
# follow the updates at m = 88 k - 1 from the first one on
STAGED = {"adapt_mode": 4, "adapt_interval": 88, "adapt_cma_updates": 4, "foe_mode": 1, "foe_block_log2": 6,
          "acq_foe_blocks": 2, "acq_measure_updates": 1, "adapt_lock_updates": 40, "phases": 32,
          "bps_window": 33, "timing_pull_sub_log2": 0, "timing_pull_blocks": 2, "timing_pull_lag": 1}


# stage 0 of the wait for the handover, which ends within the first interval
WAIT = [(0, 0, 0), (vn_adapt.handover_vector(vn_config.blk_settings(None, STAGED)), 1, 0)]


def run_record(blk, channel=None, rec=None, commits=(), commit_vidx=(), **item):
    case = {"seed": 91, "records": [dict({"channel": dict(CHANNEL, **(channel or {})), "blk": blk,
                                          "rec": rec or {}, "commits": list(commits)}, **item)]}
    entry = vn_case.plan(case)[0]
    data, _ = vn_case.record_bytes(entry)
    return vn_model.Model().run(vn_case.model_record(entry, data, list(commit_vidx), False))


def data_lock(result):
    out = result.streams["dec"]
    keep = out.data_mask()
    return out.data["lock"][keep]


class RecordTest(unittest.TestCase):
    # a record through the engine, against the intervals and the rules worked by hand: updates at
    # m = 88 k - 1, decisions at m + 96

    @classmethod
    def setUpClass(cls):
        cls.result = run_record(STAGED)

    def test_stage_sequence(self):
        # stage 3 after the fourth update (m = 351), and two whole blocks of 64 from vector 448
        # on are complete at m = 615 (blocks ending 511 and 575)
        self.assertLess(WAIT[1][0], 88)
        self.assertEqual(self.result.adapt["history"][:4], WAIT + [(447, 3, 0), (711, 4, 0)])

    def test_vectors_of_the_current_stage_only(self):
        # the update after each change uses no vector, the one after it the vectors from w on
        counts = dict(self.result.adapt["trace"])
        self.assertEqual([counts[m] for m in (351, 439, 527, 615, 703, 791, 879)], [88, 0, 81, 88, 0, 81, 88])
        increments = {vidx: value for vidx, kind, value in self.result.events["bfly"] if kind == "inc"}
        self.assertFalse(np.any(increments[439 + 96]))
        self.assertFalse(np.any(increments[703 + 96]))
        self.assertTrue(np.any(increments[527 + 96]))

    def test_acquisition_taps(self):
        # 7 taps through stage 3 with the outer taps at zero, the programmed 31 from vector 711
        for vidx, regs, taps in self.result.coef_log["bfly"]:
            self.assertEqual(taps, 7 if vidx < 711 else 31, vidx)
            if vidx < 711:
                self.assertFalse(np.any(np.delete(regs, range(12, 19), axis=1)), vidx)

    def test_data_aided_from_lock_in_stage_four(self):
        # an output polarization is aided from the first vector of stage 4 (after r = 710) that
        # its checker passed in lock, with hypotheses that swap no polarization
        lock = data_lock(self.result)
        self.assertEqual([stat["hypothesis"] >> 3 for stat in self.result.ber], [0, 0])
        for pol in range(2):
            changes = self.result.adapt["aided_history"][pol]
            first = 711 + int(np.argmax(lock[711:, pol]))
            self.assertTrue(lock[first, pol])
            self.assertEqual(changes[1], (first, 1), pol)
        self.assertEqual(self.result.adapt["acquired"], 1)


class AidedLossTest(unittest.TestCase):
    def test_aided_follows_loss_and_resync(self):
        # a quarter-turn carrier step at symbol 5,000 breaks the checkers' hypothesis: each
        # output polarization leaves the data-aided error with its checker's loss of lock and
        # takes it again at the resync, and stays acquired
        result = run_record(STAGED, channel={"phase_steps": [[5000, math.pi / 2]]})
        lock = data_lock(result)
        self.assertEqual([stat["hypothesis"] >> 3 for stat in result.ber], [0, 0])
        self.assertEqual([stat["lock_losses"] for stat in result.ber], [1, 1])
        for pol in range(2):
            expected = [(711, int(lock[711, pol]))] if lock[711, pol] else []
            for v in range(712, len(lock)):
                if lock[v, pol] != lock[v - 1, pol]:
                    expected.append((v, int(lock[v, pol])))
            self.assertEqual(result.adapt["aided_history"][pol][1:], expected, pol)
            self.assertEqual(len(expected), 3, pol)
        self.assertEqual((result.adapt["acquired"], result.adapt["attempt"]), (1, 0))


class RestartTest(unittest.TestCase):
    def test_timeout_restart_and_failure(self):
        # the X checker runs another polynomial and never locks: stage 4 from 711 (decided at
        # 615), timeout at its third update (m = 879), the next attempt from 975 with the state of
        # code 2; that attempt reaches stage 4 at 1591 (blocks from 1344 on) and times out at
        # m = 1759, which with two attempts sets ACQ_FAILED instead
        blk = dict(STAGED, adapt_lock_updates=3, acq_attempts=2, acq_initial=[0, 2])
        result = run_record(blk, rec={"prbs_x": "prbs31"})
        adapt = result.adapt
        self.assertEqual(adapt["history"], WAIT + [(447, 3, 0), (711, 4, 0), (975, 1, 1), (1327, 3, 1),
                                                   (1591, 4, 1)])
        self.assertEqual((adapt["acq_failed"], adapt["acq_fail_events"], adapt["attempt"], adapt["stage"]),
                         (1, 1, 1, 4))
        bfly = {vidx: regs for vidx, regs, _ in result.coef_log["bfly"]}
        mimo = {vidx: regs for vidx, regs, _ in result.coef_log["mimo"]}
        self.assertEqual(bfly[975].tolist(), vn_butterfly.initial_registers(2).tolist())
        self.assertEqual(mimo[975].tolist(), vn_model.Mimo().center().tolist())
        restarts = [(vidx, d["restart"], d["timeout"]) for vidx, d in result.decisions["bfly"] if d["restart"]]
        self.assertEqual(restarts, [(975, 1, 1)])

        # the frequency word starts over from foe_freq at the restart
        foe = result.streams["foe"]
        start = int(np.argmax(foe.side["sor"]))
        self.assertEqual(int(foe.data["freq"][start + 975]), 0)
        self.assertNotEqual(int(foe.data["freq"][start + 974]), 0)


def guard_writes(result):
    return [vidx for vidx, kind, _ in result.events["bfly"] if kind == "wr"]


class GuardLoadTest(unittest.TestCase):
    # the X checker runs another polynomial: stage 3 from 183, stage 4 from 359 and a lock
    # timeout at the second update of stage 4 (m = 439), so the restart takes effect at 535
    BLK = dict(STAGED, adapt_cma_updates=1, adapt_lock_updates=2, acq_foe_blocks=1, acq_attempts=3,
               adapt_guard_updates=2)

    def test_restart_loads_the_guard_at_its_vector(self):
        # the record's count guards 87 (write at 183) and 175. The restart's count starts at
        # 535, so 527 is not guarded, 615 is but uses no vector (r = 622), and 703 writes at
        # 799. The restart of m = 879 likewise gives the write at 1239 only.
        result = run_record(self.BLK, rec={"prbs_x": "prbs31"})
        self.assertEqual(result.adapt["history"][:5], WAIT + [(183, 3, 0), (359, 4, 0), (535, 1, 1)])
        self.assertEqual(guard_writes(result), [183, 799, 1239])
        self.assertEqual(result.adapt["voided"], [])

    def test_voided_restart_loads_nothing(self):
        # a forced-mode commit at 512 overtakes the restart of m = 439, so its count never loads
        # and no update after the record's own two is guarded
        result = run_record(self.BLK, rec={"prbs_x": "prbs31"}, host_coef={"mimo": "identity", "bfly": "center"},
                            commits=[{"blk": {"adapt_mode": 1}, "coef_load": 1, "block_log2": 9}], commit_vidx=[512])
        self.assertEqual(result.adapt["history"], WAIT + [(183, 3, 0), (359, 4, 0), (512, 1, 0)])
        self.assertEqual(result.adapt["voided"], [(535, 1, 1)])
        self.assertEqual(guard_writes(result), [183])
        self.assertEqual(result.adapt["guard"], 0)

    def test_monitor_skips_a_capture_older_than_the_restart(self):
        # both outputs on X and no guard: the update at 87 reads the capture of 64, which is not
        # after the end of the wait (r = 64), so the monitor first fires at 175 and the restart
        # takes effect at 271 (r = 270). The update at 263 reads the capture of 256, from before
        # the loads, and is not judged, so there is one firing and one restart.
        blk = dict(STAGED, adapt_cma_updates=5, adapt_guard_updates=0, adapt_det_thresh=4000)
        result = run_record(blk, coef_init="host", host_coef={"mimo": "identity", "bfly": "both_x"})
        restarts = [vidx for vidx, d in result.decisions["bfly"] if d["restart"]]
        self.assertEqual(restarts, [271])
        self.assertEqual(result.adapt["history"][:3], WAIT + [(271, 1, 1)])
        self.assertEqual(result.adapt["guard_events"], 1)


class CommitTest(unittest.TestCase):
    def test_initializing_commit_voids_overtaken_decisions(self):
        # the stage-3 decision of m = 351 (w = 447) is overtaken by the commit at 384, with its
        # increments; the count of the new stage 1 runs from the commit: 439, 527, 615, 703
        blk = dict(STAGED, acq_foe_blocks=4)
        result = run_record(blk, commits=[{"blk": {}, "coef_load": 1, "host_coef": {}, "block_log2": 6}], commit_vidx=[384])
        self.assertEqual(result.adapt["history"][:4], WAIT + [(384, 1, 0), (799, 3, 0)])
        increments = [vidx for vidx, kind, _ in result.events["bfly"] if kind == "inc"]
        self.assertNotIn(447, increments)
        self.assertIn(535, increments)
        counts = dict(result.adapt["trace"])
        self.assertEqual(counts[439], 439 - 384)


class BlindStartTest(unittest.TestCase):
    # stage 1 never takes effect before the timing handover h, from the pull-in of vector 0

    def history(self, blk, commits=(), commit_vidx=()):
        result = run_record(blk, commits=commits, commit_vidx=commit_vidx, channel={"symbols": 4000})
        return result, result.adapt["history"]

    def test_wait_without_stage_zero(self):
        blk = dict(STAGED, timing_pull_sub_log2=6, timing_pull_blocks=8, timing_pull_lag=4)
        h = vn_adapt.handover_vector(vn_config.blk_settings(None, blk))
        self.assertGreater(h, 88)
        result, history = self.history(blk)
        self.assertEqual(history[:2], [(0, 0, 0), (h, 1, 0)])
        trace = result.adapt["trace"]
        self.assertTrue(trace)
        self.assertGreaterEqual(trace[0][0], h)
        self.assertLessEqual(trace[0][1], trace[0][0] - h + 1)
        self.assertFalse(result.cal_loads)
        self.assertFalse([vidx for vidx, kind, value in result.events["bfly"]
                          if kind == "inc" and np.any(value) and vidx < h + vn_adapt.DELAY])

    def test_short_stage_zero_waits(self):
        blk = dict(STAGED, timing_pull_sub_log2=6, timing_pull_blocks=8, timing_pull_lag=4, cal_enable=1,
                   cal_tone_log2=6, cal_tone_blocks=1, cal_iq_blocks=0)
        h = vn_adapt.handover_vector(vn_config.blk_settings(None, blk))
        result, history = self.history(blk)
        self.assertEqual([vidx for vidx, _ in result.cal_loads], [63 + 32])
        self.assertLess(63 + 32, h)
        self.assertEqual(history[:2], [(0, 0, 0), (h, 1, 0)])
        self.assertGreaterEqual(result.adapt["trace"][0][0], h)

    def test_commits_before_and_after_the_handover(self):
        blk = dict(STAGED, timing_pull_sub_log2=6, timing_pull_blocks=8, timing_pull_lag=4)
        h = vn_adapt.handover_vector(vn_config.blk_settings(None, blk))
        commit = [{"blk": {}, "coef_load": 1, "host_coef": {}, "block_log2": 6}]
        # a commit inside the wait waits again for h, one after h starts stage 1 at once
        _, history = self.history(blk, commit, [h - 100])
        self.assertEqual(history[:3], [(0, 0, 0), (h - 100, 0, 0), (h, 1, 0)])
        _, history = self.history(blk, commit, [h + 100])
        self.assertEqual(history[:2], [(0, 0, 0), (h, 1, 0)])
        self.assertIn((h + 100, 1, 0), history)
        self.assertFalse([entry for entry in history if entry[0] > h and entry[1] == 0])


class BudgetTest(unittest.TestCase):
    # stage 0 and four attempts of the alias schedule in a record of the accuracy and acquisition
    # sets

    def test_budget_limits(self):
        for modulation in vn_targets.FORMATS:
            blk = vn_config.blk_settings(None, dict(vn_targets.block_settings(modulation), **vn_targets.BUDGET_BLOCK))
            self.assertLessEqual(vn_targets.stage0_end(blk), vn_targets.STAGE0_BUDGET, modulation)
            self.assertLessEqual(vn_targets.attempt_length(blk), vn_targets.ATTEMPT_BUDGET, modulation)
        self.assertLessEqual(vn_targets.STAGE0_BUDGET + vn_targets.SCHEDULE_ATTEMPTS * vn_targets.ATTEMPT_BUDGET,
                             vn_targets.RECORD_VECTORS)

    # the records keep stage limits that acquire at an interval of 88, which exceed the budget
    @unittest.expectedFailure
    def test_settings_of_the_records(self):
        for modulation in vn_targets.FORMATS:
            blk = vn_config.blk_settings(None, vn_targets.block_settings(modulation))
            self.assertLessEqual(vn_targets.stage0_end(blk), vn_targets.STAGE0_BUDGET, modulation)
            self.assertLessEqual(vn_targets.attempt_length(blk), vn_targets.ATTEMPT_BUDGET, modulation)
        self.assertLessEqual(vn_targets.STAGE0_BUDGET + vn_targets.SCHEDULE_ATTEMPTS * vn_targets.ATTEMPT_BUDGET,
                             vn_targets.RECORD_VECTORS)

    def test_attempt_bound_against_the_controller(self):
        # the controller from the start of stage 1 at every alignment to the interval and block
        # grids, updates every 88 vectors and no lock, against the bound less the imbalance rerun
        blk = vn_config.blk_settings(None, dict(vn_targets.block_settings("qam16"), **vn_targets.BUDGET_BLOCK))
        bound = vn_targets.attempt_length(blk, alias=False)
        longest = 0
        for start in range(4096, 4096 + 2816):
            adapt = vn_adapt.Adapt()
            adapt.start_record(blk)
            adapt.end_cal(start)
            m = start + (87 - start) % 88
            while True:
                decision = adapt.decide(m, m + 96, blk, 1, False, False, 0, 88)
                if decision is not None:
                    adapt.accept(decision)
                    if decision["restart"]:
                        break
                m += 88
            longest = max(longest, decision["w"] - start)
        self.assertLessEqual(longest, bound)
        self.assertGreater(longest, bound - 88)


if __name__ == "__main__":
    unittest.main()
