import unittest

import numpy as np

import vn_decide
import vn_prbs
import vn_resampler
import vn_targets
import vn_twin_acq
import vn_twin_timing

SETTINGS = {"cma_limit": 12, "rde_limit": 0, "foe_block_log2": 7, "foe_blocks": 4, "lock_limit": 40}
QUEUED = dict(SETTINGS, cma_limit=96, blind_interval=8, blind_delay=32, track_eye=1e-9)
NARROW = dict(SETTINGS, dd_narrow_updates=10)


def qpsk_case():
    case = vn_targets.random_case(4)
    channel = case["records"][0]["channel"]
    channel.update({"modulation": "qpsk", "snr_db": 14.0, "freq_offset": 0.01, "ppm": 0.0, "symbols": 16000})
    return case


class TwinAcquisitionTest(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.record = vn_twin_acq.front_of(qpsk_case())
        cls.case = vn_twin_acq.Case(cls.record, SETTINGS)
        cls.result = cls.case.run()
        cls.queued = vn_twin_acq.Case(cls.record, QUEUED)
        cls.queued_result = cls.queued.run()
        cls.narrow = vn_twin_acq.Case(cls.record, NARROW)
        cls.narrow_result = cls.narrow.run()

    def test_checker_matches_the_model_checker(self):
        rng = np.random.default_rng(5)
        bits = vn_prbs.prbs_bits("prbs23", 16 * 400)
        streams = np.array([bits if h == 6 else rng.integers(0, 2, bits.size) for h in range(16)], dtype=np.uint8)
        streams[6, 3000:3300] ^= 1
        reference = vn_decide.Checker().run(streams, np.full(400, 16), "prbs23")
        checker = vn_twin_acq.Checker("prbs23", 2, 400)
        for first in range(0, 400, 88):
            last = min(first + 88, 400)
            checker.feed(streams[:, 16 * first:16 * last])
        self.assertTrue(np.array_equal(checker.locked, reference.astype(bool)))
        self.assertTrue(reference.any() and not reference.all())
        self.assertTrue(np.all(checker.hypothesis[checker.locked] == 6))

    def test_inverse_hypothesis(self):
        for levels in (2, 4, 8):
            j = np.arange(levels)
            j_i, j_q = np.meshgrid(j, j)
            for h in range(8):
                a, b = vn_decide.hypothesis_levels(j_i, j_q, levels, h)
                back = vn_twin_acq.inverse_hypothesis(a, b, levels, h)
                self.assertTrue(np.array_equal(back[0], j_i) and np.array_equal(back[1], j_q), (levels, h))

    def test_short_qpsk_case_locks(self):
        lock = self.result["lock"]
        self.assertIsNotNone(lock)
        self.assertLess(lock, 12000)
        self.assertEqual(self.result["attempts"], 1)
        self.assertLess(abs(self.result["freq_error"]), 2e-4)

    def test_stage_sequence(self):
        stages = [stage for _, _, stage in self.result["history"]]
        self.assertEqual(stages, [vn_twin_acq.CMA, vn_twin_acq.FOE, vn_twin_acq.DD])
        changes = [vector for vector, _, _ in self.result["history"]]
        interval = vn_twin_acq.INTERVAL
        self.assertEqual(changes[1], SETTINGS["cma_limit"] * interval - 1 + vn_twin_acq.DELAY)
        for vector in changes[1:]:
            self.assertEqual((vector + 1 - vn_twin_acq.DELAY) % interval, 0)

    def test_first_update_after_a_change_is_empty(self):
        # the update at a change still applies the old stage, the next one has only old vectors
        index = self.case.coef_at.index(self.result["history"][1][0])
        values = [self.case.coef_values[index + k][1] for k in range(3)]
        self.assertTrue(np.array_equal(values[1], values[0]))
        self.assertFalse(np.array_equal(values[2], values[1]))

    def test_blind_mimo_mask(self):
        # cross-polarization filters and taps beyond the acquisition count hold while blind
        change = self.result["history"][1][0]
        initial = self.case.coef_values[0][0]
        outputs, inputs = np.divmod(np.arange(16), 4)
        cross = outputs // 2 != inputs // 2
        outer = np.abs(np.arange(vn_twin_acq.MIMO_TAPS) - vn_twin_acq.MIMO_CENTER) > 2
        blind = [mimo for at, (mimo, _) in zip(self.case.coef_at, self.case.coef_values) if at <= change]
        self.assertGreater(len(blind), 10)
        for mimo in blind:
            self.assertTrue(np.array_equal(mimo[cross], initial[cross]))
            self.assertTrue(np.array_equal(mimo[:, outer], initial[:, outer]))
        self.assertFalse(np.array_equal(blind[-1][~cross][:, ~outer], initial[~cross][:, ~outer]))
        final = self.case.coef_values[-1][0]
        self.assertFalse(np.array_equal(final[cross], initial[cross]))

    def test_mimo_masks(self):
        outputs, inputs = np.divmod(np.arange(16), 4)
        cross = outputs // 2 != inputs // 2
        case = vn_twin_acq.Case(self.record, {"mimo_acq_taps": 3, "mimo_dd_taps": 7, "mimo_dd_cross": 0})
        blind, tracking = case.mimo_mask(vn_twin_acq.CMA), case.mimo_mask(vn_twin_acq.DD)
        self.assertEqual(blind.sum(), 8 * 3)
        self.assertEqual(tracking.sum(), 8 * 7)
        self.assertFalse(blind[cross].any() or tracking[cross].any())
        self.assertTrue(np.all(blind[~cross][:, 6:9] == 1))
        self.assertTrue(np.all(self.case.mimo_mask(vn_twin_acq.DD) == 1))

    def test_eye_measure_tells_open_from_closed(self):
        # decision error power of a random phase against that of the locked stream
        stage = np.array([row[1] for row in self.case.trace])
        eye = np.array([row[4] for row in self.case.trace])
        self.assertIsNotNone(self.result["lock"])
        self.assertLess(np.mean(eye[-10:]), 0.25)
        self.assertGreater(np.mean(eye[stage == vn_twin_acq.CMA][:4]), 2 * np.mean(eye[-10:]))

    def test_blind_queue_timing(self):
        # blind updates every 8 vectors applied 32 later, their decisions and the decision-directed
        # updates 96 later
        history = self.queued_result["history"]
        self.assertEqual([stage for _, _, stage in history[:3]], [vn_twin_acq.CMA, vn_twin_acq.FOE, vn_twin_acq.DD])
        self.assertEqual(history[1][0], QUEUED["cma_limit"] * 8 - 1 + vn_twin_acq.DELAY)
        blind = [at for at in self.queued.coef_at if 0 < at <= history[2][0]]
        self.assertTrue(all((at - 31) % 8 == 0 for at in blind))
        dd = [at for at in self.queued.coef_at if at > history[2][0] + vn_twin_acq.DELAY]
        self.assertGreater(len(dd), 5)
        self.assertTrue(np.all(np.diff(dd) == vn_twin_acq.INTERVAL))

    def test_short_updates_while_a_decision_is_pending(self):
        # the updates between a decision and its vector w are passed over by the controller; those
        # that land before w still adapt, those that land at or after w use no vector
        for change in self.queued_result["history"][1:3]:
            w = change[0]
            decided = w - vn_twin_acq.DELAY
            traced = [row[0] for row in self.queued.trace if decided <= row[0] < w]
            self.assertEqual(traced, [decided])
            landed = [at for at in self.queued.coef_at if decided + 32 < at < w + 32]
            self.assertEqual(landed, list(range(decided + 40, w, 8)))

    def test_interval_follows_the_stage_in_effect(self):
        # blind intervals of 8 run up to the change to decision-directed, the next ends 88 vectors
        # after the last of them
        w = self.queued_result["history"][2][0]
        ends = [row[0] for row in self.queued.trace if row[0] >= w - vn_twin_acq.DELAY]
        last_blind = w - 8
        self.assertEqual(ends[1], last_blind + vn_twin_acq.INTERVAL)

    def test_restart_of_the_short_loop(self):
        # a monitor that fires at the first unguarded update restarts 96 vectors later, the
        # guard counter loads at that vector, and the old attempt keeps adapting until then
        guard = 20
        case = vn_twin_acq.Case(self.record, dict(QUEUED, det_threshold=5.0, guard_updates=guard, attempts=3))
        result = case.run()
        first = 7 + 8 * guard + vn_twin_acq.DELAY
        second = first + 8 * guard + vn_twin_acq.DELAY
        self.assertEqual([restart[0] for restart in result["restarts"]], [first, second])
        self.assertTrue(all(restart[1] == "singular" for restart in result["restarts"]))
        index = case.coef_at.index(first)
        self.assertTrue(np.array_equal(case.coef_values[index][1], case.initial_coefficients(1)[1]))
        decided = first - vn_twin_acq.DELAY
        landed = [at for at in case.coef_at if decided + 32 < at <= first]
        self.assertEqual(landed, list(range(decided + 40, first, 8)) + [first])

    def timeouts(self, settings, eyes):
        # lock timeouts of the decision-directed stage with the given smoothed eyes, on a case whose
        # read skews have two candidates each; returns the alias index and initial state after each
        case = vn_twin_acq.Case(self.record, dict(SETTINGS, attempts=10, cal_iq_log2=5, cal_iq_blocks=2, **settings))
        case.read_skew = [0.3, -0.45]
        case.aliases = vn_twin_acq.vn_twin_cal.alias_schedule(case.read_skew, case.s["alias_skew"])
        out = []
        for k, eye in enumerate(eyes):
            w = 500 * (k + 1)
            case.stage = vn_twin_acq.DD
            case.stage_updates = case.s["lock_limit"]
            case.eyes = [eye] * case.s["measure_updates"]
            case.control(w - vn_twin_acq.DELAY, w, case.coef_values[-1][1], False)
            out.append((case.alias_index, case.state))
        return out

    def test_alias_schedule_on_timeouts(self):
        # an open eye moves to the next alias, and so does a closed eye of an attempt that an alias
        # restart began while an entry is left; every other timeout moves the initial state
        closed, opened = 0.7, 0.3
        steps = self.timeouts({}, [closed, opened, closed, closed, closed, closed])
        self.assertEqual(steps, [(0, 1), (1, 1), (2, 1), (3, 1), (3, 2), (3, 3)])
        steps = self.timeouts({}, [opened, opened, closed, opened])
        self.assertEqual(steps, [(1, 0), (2, 0), (3, 0), (0, 0)])

        # with alias_eye at 0 every timeout tries the next alias
        steps = self.timeouts({"alias_eye": 0}, [closed] * 5)
        self.assertEqual(steps, [(1, 0), (2, 0), (3, 0), (0, 1), (1, 1)])

    def test_blind_stage_held_to_the_timing_walk(self):
        for record, settings in ((dict(self.record, walk_end=2000), dict(SETTINGS, blind_settle=500)),
                                 (self.record, dict(SETTINGS, blind_until=2500))):
            case = vn_twin_acq.Case(record, settings)
            while case.stage == vn_twin_acq.CMA and case.updates_total < 100:
                end = case.last_end + vn_twin_acq.INTERVAL
                case.advance(end)
                case.update(end)
            self.assertEqual(case.stage, vn_twin_acq.FOE)
            change = case.history[1][0]
            self.assertTrue(2500 <= change < 2500 + vn_twin_acq.INTERVAL, change)

    def test_tracking_waits_for_the_eye(self):
        # with a threshold no eye reaches, the word stays at the last coarse estimate
        start = self.queued_result["history"][2][0]
        words = [word for at, word in zip(self.queued.freq_at, self.queued.freq_values) if at >= start]
        self.assertEqual(words, [])
        tracked = [word for at, word in zip(self.case.freq_at, self.case.freq_values) if at > self.result["history"][2][0]]
        self.assertGreater(len(tracked), 3)

    def test_narrow_decision_directed(self):
        # the outer butterfly taps hold at zero for the first decision-directed updates
        start = self.narrow_result["history"][2][0]
        outer = np.abs(np.arange(vn_twin_acq.BFLY_TAPS) - vn_twin_acq.BFLY_CENTER) > 3
        after = [bfly for at, (_, bfly) in zip(self.narrow.coef_at, self.narrow.coef_values) if at > start]
        self.assertGreater(len(after), 14)
        for bfly in after[:10]:
            self.assertFalse(bfly[:, outer].any())
        self.assertTrue(after[10][:, outer].any())
        self.assertIsNotNone(self.narrow_result["lock"])

    def decision_errors(self, settings, points):
        # errors of one decision-directed update of a 16-QAM case whose phase-search output is set
        # by hand, with no checker locked and the carrier phase at zero
        record = dict(self.record, modulation=np.int64(1))
        case = vn_twin_acq.Case(record, settings)
        unit = case.unit
        vectors = np.arange(len(points))
        slots = vectors % 4
        case.z[0, 4 * vectors + slots] = np.array(points) * unit
        case.z[1, 4 * vectors + slots] = np.array(points) * unit
        e, _, _, _ = case.errors(vectors, slots, vn_twin_acq.DD)
        return e[0] / unit

    def test_decision_gate(self):
        points = [2.2 + 0.4j, 0.3 - 2.7j, -1.4 + 1.6j]
        plain = self.decision_errors({}, points)
        np.testing.assert_allclose(plain, [0.8 + 0.6j, 0.7 - 0.3j, 0.4 - 0.6j], atol=1e-12)
        gated = self.decision_errors({"dd_gate": 0.6}, points)
        np.testing.assert_allclose(gated, [0, 0.7 - 0.3j, 0.4 - 0.6j], atol=1e-12)

    def test_stop_and_go(self):
        # the Sato radius of 16-QAM is 2.5 level units per dimension
        points = [2.2 + 0.4j, 2.8 - 0.2j, -0.6 - 2.6j]
        errors = self.decision_errors({"stop_go": 1}, points)
        np.testing.assert_allclose(errors, [0.8 + 0.6j, -0.8j, -0.4], atol=1e-12)

    def test_step_schedule(self):
        steps = [[100, 3], [200, 4]]
        shifts = [vn_twin_acq.Case.stepped(2, steps, count) for count in (0, 99, 100, 199, 200, 5000)]
        self.assertEqual(shifts, [2, 2, 3, 3, 4, 4])

    def test_format_settings(self):
        case = vn_twin_acq.Case(self.record, {"cma_limit": 30, "qpsk": {"cma_limit": 7}, "qam64": {"cma_limit": 9}})
        self.assertEqual(case.s["cma_limit"], 7)
        case = vn_twin_acq.Case(self.record, {"cma_limit": 30, "qam64": {"cma_limit": 9}})
        self.assertEqual(case.s["cma_limit"], 30)



class TwinTimingHoldTest(unittest.TestCase):
    # draw 0 (16-QAM, +169 ppm) through the timing loop with the walk and with the target held,
    # the held loop with 8 and 12 pull-in sub-blocks
    @classmethod
    def setUpClass(cls):
        cls.runs = {}
        filtered = None
        cls.step = None
        for name, blk in (("walk", {}), ("held", {"timing_hold": 1, "timing_pull_blocks": 8}),
                          ("residual", {"timing_hold": 1, "timing_pull_blocks": 12})):
            entry = vn_twin_timing.planned(0, blk)
            if filtered is None:
                filtered, cfg = vn_twin_timing.front_end(entry)
                channel = entry["channel"]
                cls.ratio = float(channel["sps"]) * (1.0 + float(channel["ppm"]) * 1e-6)
                cls.true_rate = -4 * float(channel["ppm"]) * 1e-6 / (1.0 + float(channel["ppm"]) * 1e-6)
                cls.step = vn_resampler.clamp_step(cfg["ratio"]) / 2.0**28
            trace = {}
            vn_twin_timing.timing_loop(filtered, cfg["ratio"], entry["blk"], trace=trace)
            timing = trace["starts"] / cls.ratio - 4 * np.arange(len(trace["starts"]))
            cls.runs[name] = (trace, timing[:-1])

    def test_held_timing_stays_at_the_handover(self):
        # the held target keeps the sampling phase within 0.15 symbol of where the pull-in left
        # it, and the walk takes it from there to TARGET, half a symbol after input sample 0
        for name in ("held", "residual"):
            trace, timing = self.runs[name]
            handover = trace["handover"]
            self.assertEqual(handover, trace["pull"] + 63)
            self.assertEqual(trace["walk_end"], handover)
            self.assertLess(np.max(np.abs(timing[handover:] - timing[handover])), 0.15, name)
        trace, timing = self.runs["walk"]
        handover = trace["handover"]
        tail = timing[3 * len(timing) // 4:]
        label = f"timing {timing[handover]:.3f} at the handover, {np.mean(tail):.3f} at the end"
        self.assertGreater(abs(timing[handover] - vn_twin_timing.TARGET), 0.1, label)
        self.assertGreater(trace["walk_end"], handover + 16, label)
        self.assertLess(trace["walk_end"], 3 * len(timing) // 4, label)
        self.assertLess(abs(np.mean(tail) - vn_twin_timing.TARGET), 0.05, label)

    def test_record_starts_half_a_symbol_in(self):
        # the loop is closed from vector 0, so every record starts on the step, held or not
        for name, (trace, _) in self.runs.items():
            self.assertEqual(trace["starts"][0], self.step, name)

    def test_provisional_rate_from_v_p_to_the_handover(self):
        # the step takes the provisional rate from v_p on and the full rate 32 vectors after the
        # handover, both against the clock offset
        for name in ("walk", "held", "residual"):
            trace = self.runs[name][0]
            steps = trace["steps"]
            nominal = steps[0]
            v_p, handover = trace["v_p"], trace["handover"]
            self.assertEqual(v_p, 3 * 64 + 64)
            self.assertTrue(np.all(steps[:v_p] == nominal))
            self.assertTrue(np.all(steps[v_p:handover + vn_twin_timing.DELAY] == steps[v_p]))
            self.assertAlmostEqual(steps[v_p] - nominal, -trace["provisional"] * nominal / 4)
            self.assertAlmostEqual(steps[handover + vn_twin_timing.DELAY] - nominal, -trace["rate"] * nominal / 4)
            self.assertEqual(np.sign(trace["provisional"]), np.sign(self.true_rate))

    def test_residual_rate_needs_the_later_sub_blocks(self):
        # with 8 sub-blocks and a lag of 4 no pair lies wholly after v_p, with 12 the residual
        # brings the rate within the pull-in's 81 ppm
        self.assertEqual(self.runs["held"][0]["residual"], 0.0)
        trace = self.runs["residual"][0]
        self.assertNotEqual(trace["residual"], 0.0)
        self.assertAlmostEqual(trace["rate"], trace["provisional"] + trace["residual"])
        self.assertLess(abs(trace["rate"] - self.true_rate) / 4, 81e-6)


class TwinPhaseLimitTest(unittest.TestCase):
    def test_limit_changes_only_distances_beyond_it(self):
        rng = np.random.default_rng(9)
        v = rng.uniform(-12, 12, 20000) + 1j * rng.uniform(-12, 12, 20000)
        free = vn_twin_acq.phase_distances(v, 8)
        for limit in (31, 127):
            clipped = vn_twin_acq.phase_distances(v, 8, limit)
            top = 7
            part_re = np.abs(v.real - np.clip(2 * np.floor(v.real / 2) + 1, -top, top))
            part_im = np.abs(v.imag - np.clip(2 * np.floor(v.imag / 2) + 1, -top, top))
            beyond = (part_re > limit / 32) | (part_im > limit / 32)
            self.assertTrue(beyond.any() and (~beyond).any())
            self.assertTrue(np.array_equal(clipped[~beyond], free[~beyond]), limit)
            self.assertTrue(np.all(clipped[beyond] < free[beyond]), limit)
            self.assertLessEqual(np.max(clipped), 2 * (limit / 32) ** 2 + 1e-12)

    def test_limit_reaches_the_phase_search(self):
        # a limit of 0 makes every test phase alike, so the search stays at its first phase,
        # where the draw without a limit moves
        record = vn_twin_acq.front_of(qpsk_case())
        settings = dict(SETTINGS, cma_limit=4, foe_blocks=1)
        free = vn_twin_acq.Case(record, settings)
        clipped = vn_twin_acq.Case(record, dict(settings, bps_limit=0))
        for case in (free, clipped):
            case.advance(1500)
        self.assertTrue(np.all(clipped.bps[:, :4 * 1500] == 0))
        self.assertTrue(np.any(free.bps[:, :4 * 1500] != 0))


class TwinStagedShortLoopTest(unittest.TestCase):
    # short QPSK record with a short stage 0, the short blind loop and the first stage adapting
    @classmethod
    def setUpClass(cls):
        case = vn_targets.random_case(4)
        channel = case["records"][0]["channel"]
        channel.update({"modulation": "qpsk", "snr_db": 14.0, "freq_offset": 0.01, "ppm": 0.0, "symbols": 24000})
        cls.record = dict(vn_twin_acq.front_of(case), channel=channel)
        cls.settings = {"cal": 1, "cal_block_log2": 9, "cal_blocks": 3, "cal_iq_log2": 6, "cal_iq_blocks": 4,
                        "blind_interval": 8, "blind_delay": 32, "cma_limit": 96, "foe_block_log2": 7,
                        "foe_blocks": 4, "lock_limit": 40}
        cls.adapting = vn_twin_acq.Case(cls.record, cls.settings)
        cls.adapting_result = cls.adapting.run()
        cls.held = vn_twin_acq.Case(cls.record, dict(cls.settings, cal_hold=1))
        cls.held_result = cls.held.run()

    @staticmethod
    def blind_changes(case):
        # vectors of the blind stage at which the first stage changes, with the change
        start, stop = case.cal_end, case.history[2][0]
        out = []
        for k in range(1, len(case.coef_at)):
            if start < case.coef_at[k] <= stop:
                change = case.coef_values[k][0] - case.coef_values[k - 1][0]
                if np.any(change):
                    out.append((case.coef_at[k], change))
        return out

    def test_first_stage_adapts_in_the_short_loop(self):
        changes = self.blind_changes(self.adapting)
        self.assertGreater(len(changes), 40)
        mask = self.adapting.mimo_mask(vn_twin_acq.CMA)
        for at, change in changes:
            self.assertEqual((at - 32) % 8, 7, at)
            self.assertFalse(np.any(change[mask == 0]))
        self.assertEqual(self.blind_changes(self.held), [])

    def test_adapting_first_stage_locks(self):
        self.assertIsNotNone(self.adapting_result["lock"])

    def test_nearer_candidate_first(self):
        # ambiguous reads are loaded as read with alias_zero at 0 and as zero at 1
        for zero in (0, 1):
            case = vn_twin_acq.Case(self.record, dict(self.settings, alias_zero=zero))
            case.read_skew = [0.35, -0.28]
            case.aliases = vn_twin_acq.vn_twin_cal.alias_schedule(case.read_skew, case.s["alias_skew"])
            self.assertEqual(case.skews(), [0.0, 0.0] if zero else [0.35, -0.28])
            case.alias_index = 1
            self.assertAlmostEqual(case.skews()[0], 0.35 - 1.0)
            self.assertEqual(case.skews()[1], 0.0 if zero else -0.28)

    def test_stage_ends(self):
        # an alias restart at every timeout: stage 0, then attempts whose stage ends follow the
        # history and whose lengths run from one restart to the next
        settings = dict(self.settings, cal_hold=1, cma_limit=48, foe_blocks=2, lock_limit=4, attempts=3,
                        alias_eye=0)
        case = vn_twin_acq.Case(dict(self.record, prbs=np.array([0, 1])), settings)
        case.aliases = [(), (0,), (1,), (0, 1)]
        result = case.run()
        stages = result["stages"]
        self.assertEqual(stages["stage0"], 3 * 512 + 4 * 64)
        attempts = stages["attempts"]
        self.assertEqual(len(attempts), 3)
        starts = [stages["stage0"]] + [restart[0] for restart in result["restarts"]]
        self.assertEqual([item["start"] for item in attempts], starts)
        for k, item in enumerate(attempts[:-1]):
            self.assertEqual(item["length"], starts[k + 1] - starts[k])
            names = [name for name, _, _ in item["stages"]]
            self.assertEqual(names, (["cal"] if k else []) + ["blind", "frequency", "dd"])
            ends = [end for _, _, end in item["stages"]]
            self.assertEqual(ends[-1], starts[k + 1])
            self.assertTrue(all(np.diff([item["start"]] + ends) > 0))
        self.assertEqual(attempts[1]["stages"][0][2], starts[1] + 4 * 64)
        last = attempts[-1]
        self.assertFalse(last["ended"])
        dd = last["stages"][-1][1]
        self.assertEqual(last["length"], dd + 4 * vn_twin_acq.INTERVAL + vn_twin_acq.DELAY - last["start"])

if __name__ == "__main__":
    unittest.main()
