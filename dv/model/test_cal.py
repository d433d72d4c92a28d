import functools
import pathlib
import re
import unittest

import numpy as np

import vn_adapt
import vn_cal
import vn_case
import vn_config
import vn_ingest
import vn_model
import vn_resampler
import vn_twin_cal

PACKAGE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "adapt" / "vn_adapt_cal_tab_pkg.sv"

# I-Q skew of X in symbols with its phase (degrees) and gain (dB) imbalance; Y stays the same in
# every record
RECORDS = [(0.0, 0.0, 0.0), (0.45, 0.0, 0.0), (-0.45, 0.0, 0.0), (0.55, 0.0, 0.0), (0.75, 0.0, 0.0),
           (0.8, 8.0, 1.0)]
Y_SKEW, Y_PHASE, Y_GAIN = 0.1, -4.0, -0.5

# the model against the twin on the same samples (read skew in symbols, factors in units of 1.0),
# and the read skew against the channel's, modulo one symbol
SKEW_TOLERANCE = 0.01
TRUE_SKEW_TOLERANCE = 0.03
FACTOR_TOLERANCE = 0.01
TRUE_FACTOR_TOLERANCE = 0.03


def channel(skew, phase, gain, modulation="qpsk", symbols=9000):
    return {"modulation": modulation, "symbols": symbols, "snr_db": 20, "adc_bits": 10, "pack": 16,
            "skew": [skew / 2, -skew / 2, Y_SKEW / 2, -Y_SKEW / 2], "iq_phase_deg": [phase, Y_PHASE],
            "iq_gain_db": [gain, Y_GAIN]}


@functools.lru_cache(maxsize=None)
def front(skew, phase, gain, modulation="qpsk", symbols=9000):
    # resampler output of the record's data vectors, tributaries as rows
    entry = vn_case.plan({"seed": 7, "records": [{"channel": channel(skew, phase, gain, modulation, symbols)}]})[0]
    data, _ = vn_case.record_bytes(entry)
    cfg = entry["rec_cfg"]
    samples = vn_ingest.process(data, cfg, False)["samples"]
    rs = vn_resampler.process(samples, cfg["ratio"], [], False, [entry["blk"]])
    count = int(np.sum(rs.side["flush"] == 0))
    return rs.data["samp"][:count].transpose(1, 0, 2).reshape(4, -1)


def twin_settings(blk):
    return dict(vn_twin_cal.DEFAULTS, cal_block_log2=blk["cal_tone_log2"], cal_blocks=blk["cal_tone_blocks"],
                cal_tone_min=blk["cal_tone_min"] / 4096, cal_iq_log2=blk["cal_iq_log2"],
                cal_iq_blocks=1, cal_iq_shift=blk["cal_iq_shift"], alias_skew=blk["cal_alias_skew"] / 256)


def twin_read(x, start, blk):
    x = x.astype(float)
    power = (x.reshape(4, -1, 8) ** 2).sum(axis=2).T
    return vn_twin_cal.read_skew(vn_twin_cal.vector_tones(x), power, start, twin_settings(blk))


def twin_balance(x, skew, starts, blk):
    # the twin's nudges over the same blocks as the model's, in double precision
    padded = np.pad(x.astype(float), ((0, 0), (8, 8)))
    cross, gain = [0.0, 0.0], [1.0, 1.0]
    for start in starts:
        cross, gain, _ = vn_twin_cal.balance(padded, skew, start, twin_settings(blk), cross, gain, origin=8)
    return cross, gain


def wrapped(value):
    return vn_twin_cal.wrapped(value)


def signed16(value):
    value &= 0xFFFF
    return value - (1 << 16) if value >= 1 << 15 else value


def halves(word):
    return [signed16(word), signed16(word >> 16)]


def factors(word):
    return signed16(word) / 2**14, (word >> 16) / 2**14


class TableTest(unittest.TestCase):
    def test_committed_table_is_the_model_table(self):
        text = PACKAGE.read_text()
        values = [int(sign + "1") * int(number) for sign, number in re.findall(r"(-?)16'sd(\d+)", text)]
        self.assertEqual(len(values), 129 * 15)
        self.assertTrue(np.array_equal(np.array(values).reshape(129, 15), vn_cal.table()))

    def test_negative_delays_mirror_positive_ones(self):
        table = vn_cal.table()
        for d in range(65):
            self.assertTrue(np.array_equal(table[64 - d], table[64 + d][::-1]))

    def test_row_of_the_specification(self):
        expected = [-7, 35, -105, 246, -502, 981, -2151, 15595, 3107, -1211, 593, -284, 119, -39, 8]
        self.assertEqual(list(vn_cal.delay_taps(11)), expected)

    def test_zero_delay_is_the_unit_tap(self):
        row = vn_cal.delay_taps(0)
        self.assertEqual(row[7], 1 << 14)
        self.assertEqual(int(np.sum(np.abs(row))), 1 << 14)

    def test_image_of_no_calibration_is_center_taps(self):
        self.assertTrue(np.array_equal(vn_cal.image([0, 0], [0, 0], [1 << 14, 1 << 14]),
                                       vn_model.Mimo.center()))

    def test_image_layout(self):
        regs = vn_cal.image([10, -3], [-2000, 500], [15000, 17000])
        fd = vn_cal.delay_taps
        self.assertTrue(np.array_equal(regs[0], fd(10) << 16))
        self.assertTrue(np.array_equal(regs[5], fd(-10) * 15000 * 4))
        self.assertTrue(np.array_equal(regs[4], fd(10) * 2000 * 4))
        self.assertTrue(np.array_equal(regs[10], fd(-3) << 16))
        self.assertTrue(np.array_equal(regs[15], fd(3) * 17000 * 4))
        self.assertTrue(np.array_equal(regs[14], -fd(-3) * 500 * 4))
        others = [f for f in range(16) if f not in (0, 4, 5, 10, 14, 15)]
        self.assertFalse(np.any(regs[others]))


class SkewReadTest(unittest.TestCase):
    def test_read_skew_against_the_twin(self):
        blk = vn_config.BLK_DEFAULTS
        for modulation in ("qpsk", "qam16"):
            for skew, phase, gain in RECORDS:
                x = front(skew, phase, gain, modulation)
                read = vn_cal.read_skew(*vn_cal.vector_tones(x), 0, blk)
                twin, end, weak, _ = twin_read(x, 0, blk)
                label = (modulation, skew, phase, gain)
                self.assertEqual(read["end"] + 1, end, label)
                self.assertEqual(read["weak"], weak, label)
                for pol, true in enumerate((skew, Y_SKEW)):
                    value = read["phi"][pol] / 2**16
                    self.assertLess(abs(wrapped(value - twin[pol])), SKEW_TOLERANCE, label + (pol,))
                    self.assertLess(abs(wrapped(value - true)), TRUE_SKEW_TOLERANCE, label + (pol,))
                    self.assertEqual(read["candidate"][pol], abs(value) > blk["cal_alias_skew"] / 256, label)

    def test_read_starts_at_the_entry(self):
        blk = vn_config.blk_settings(None, {"cal_tone_log2": 8, "cal_tone_blocks": 3})
        x = front(0.45, 0.0, 0.0)
        read = vn_cal.read_skew(*vn_cal.vector_tones(x), 1000, blk)
        self.assertEqual(read["end"], 1000 + 3 * 256 - 1)
        twin, _, _, _ = twin_read(x, 1000, blk)
        self.assertLess(abs(wrapped(read["phi"][0] / 2**16 - twin[0])), SKEW_TOLERANCE)

        # a record that ends inside the tone blocks reads nothing
        vectors = x.shape[1] // 8
        self.assertIsNone(vn_cal.read_skew(*vn_cal.vector_tones(x), vectors - 3 * 256 + 1, blk))

    def test_weak_tone_reads_zero(self):
        blk = vn_config.BLK_DEFAULTS
        x = front(0.45, 0.0, 0.0).copy()
        x[2:] = 0
        read = vn_cal.read_skew(*vn_cal.vector_tones(x), 0, blk)
        self.assertEqual(read["weak"], [False, True])
        self.assertEqual(read["phi"][1], 0)
        self.assertFalse(read["candidate"][1])

        # the threshold: strength mag / Q against TONE_MIN / 2**12
        s_re, s_im, q = read["sums"]
        magnitude = max(abs(s_re[0]), abs(s_im[0])) + min(abs(s_re[0]), abs(s_im[0])) // 2
        limit = magnitude * 4096 // q[0]
        for tone_min, weak in ((limit, False), (limit + 1, True)):
            settings = vn_config.blk_settings(None, {"cal_tone_min": tone_min})
            read = vn_cal.read_skew(*vn_cal.vector_tones(x), 0, settings)
            self.assertEqual(read["weak"][0], weak, tone_min)
            self.assertEqual(read["phi"][0] == 0, weak)


class AliasTest(unittest.TestCase):
    def test_list_order(self):
        # the polarization nearer half a symbol flips first, X on a tie, as the twin orders them
        for phi in ([20000, -30000], [-30000, 20000], [25000, -25000], [14000, 2000], [0, -16000], [100, -200]):
            candidate = [abs(value) > 256 * 51 for value in phi]
            got = [set(flips) for flips in vn_cal.alias_list(phi, candidate)]
            twin = vn_twin_cal.alias_schedule([value / 2**16 for value in phi], 51 / 256)
            if abs(phi[0]) == abs(phi[1]):
                twin = [(), (0,), (1,), (0, 1)]
            self.assertEqual(got, [set(flips) for flips in twin], phi)
        self.assertEqual(vn_cal.alias_list([20000, -30000], [True, True]), [(), (1,), (0,), (0, 1)])
        self.assertEqual(vn_cal.alias_list([20000, -300], [True, False]), [(), (0,)])
        self.assertEqual(vn_cal.alias_list([200, -300], [False, False]), [()])

    def test_loaded_skew(self):
        # an ambiguous read loads itself, the nearer candidate, until its polarization is flipped
        phi = [20000, -30000]
        self.assertEqual(vn_cal.loaded_skew(phi, ()), [20000, -30000])
        self.assertEqual(vn_cal.loaded_skew(phi, (1,)), [20000, 35536])
        self.assertEqual(vn_cal.loaded_skew(phi, (0,)), [-45536, -30000])
        self.assertEqual(vn_cal.loaded_skew(phi, (0, 1)), [-45536, 35536])
        self.assertEqual([vn_cal.rnd(value, 10) for value in (-45536, 35536, 512, -512, 65536)], [-44, 35, 1, -1, 64])


class ControllerTest(unittest.TestCase):
    # the controller alone with the alias list of a stage 0 that found two candidates

    def controller(self, **overrides):
        blk = vn_config.blk_settings(None, dict({"adapt_mode": 4, "cal_enable": 1, "adapt_cma_updates": 1,
                                                  "acq_foe_blocks": 1, "foe_block_log2": 6, "adapt_lock_updates": 2,
                                                  "acq_measure_updates": 1, "acq_attempts": 8,
                                                  "acq_initial": [0, 1, 2, 3, 4, 0, 1, 2]}, **overrides))
        adapt = vn_adapt.Adapt()
        adapt.start_record(blk)
        adapt.cal.aliases = vn_cal.alias_list([20000, -30000], [True, True])
        adapt.cal_ran = True
        adapt.stage = 1
        return adapt, blk

    def restarts(self, adapt, blk, measure, count=6):
        m, out = -1, []
        while len(out) < count:
            m += 88
            decision = adapt.decide(m, m + 96, blk, 0, False, False, measure, 4)
            if decision is not None:
                adapt.accept(decision)
                if decision["restart"]:
                    out.append((decision["alias"], decision["flips"], adapt.cal.flips(), decision["initial"]))
        return out

    def test_open_eye_advances_the_alias(self):
        adapt, blk = self.controller(cal_alias_eye=100)
        # measure below ALIAS_EYE: S < T * C * 2**9 with C = 4
        out = self.restarts(adapt, blk, 100 * 4 * 512 - 1)
        self.assertEqual([entry[2] for entry in out], [(1,), (0,), (0, 1), (), (1,), (0,)])
        self.assertTrue(all(entry[0] == 1 and entry[3] == 0 for entry in out))
        self.assertEqual(adapt.cal.state, 0)

    def test_closed_eye_advances_the_initial_state(self):
        adapt, blk = self.controller(cal_alias_eye=100)
        out = self.restarts(adapt, blk, 100 * 4 * 512)
        self.assertEqual([entry[3] for entry in out], [1, 2, 3, 4, 0, 1])
        self.assertTrue(all(entry[0] == 0 and entry[2] == () for entry in out))

    def test_closed_eye_after_an_alias_restart_advances_the_alias(self):
        # the pairing on trial is rejected by a closed eye too, up to the last of the four entries,
        # after which the initial state advances and the flag is gone
        adapt, blk = self.controller(cal_alias_eye=100)
        out = []
        m = -1
        for measure in [100 * 4 * 512 - 1] + [100 * 4 * 512] * 5:
            while True:
                m += 88
                decision = adapt.decide(m, m + 96, blk, 0, False, False, measure, 4)
                if decision is not None:
                    adapt.accept(decision)
                    if decision["restart"]:
                        break
            out.append((decision["alias"], adapt.cal.flips(), decision["initial"]))
        self.assertEqual(out, [(1, (1,), 0), (1, (0,), 0), (1, (0, 1), 0), (0, (0, 1), 1), (0, (0, 1), 2),
                               (0, (0, 1), 3)])

    def test_zero_threshold_never_advances_the_alias(self):
        adapt, blk = self.controller(cal_alias_eye=0)
        out = self.restarts(adapt, blk, 0, count=3)
        self.assertEqual([entry[0] for entry in out], [0, 0, 0])

    def test_without_stage_zero_the_list_has_one_entry(self):
        adapt, blk = self.controller(cal_alias_eye=100)
        adapt.cal_ran = False
        out = self.restarts(adapt, blk, 0, count=3)
        self.assertEqual([(entry[0], entry[3]) for entry in out], [(0, 1), (0, 2), (0, 3)])


class CommitRuleTest(unittest.TestCase):
    def test_minimum_blind_interval(self):
        # K_min(N) is D - 8 at the blind delay of 96, for every acquisition tap count
        for taps in range(3, 32, 2):
            self.assertEqual(vn_config.blind_interval_min(taps), 88)
            for interval, valid in ((0, True), (1, False), (87, False), (88, True), (255, True)):
                blk = vn_config.blk_settings(None, {"acq_bfly_taps": taps, "acq_blind_interval": interval})
                self.assertEqual(vn_config.blk_valid(blk), valid, (taps, interval))
        for delay in (0, 31, 65, 95, 97, 255):
            self.assertFalse(vn_config.blk_valid(vn_config.blk_settings(None, {"acq_blind_delay": delay})), delay)

    def test_calibration_limits(self):
        for name, bad, good in (("cal_tone_log2", (5, 13), (6, 12)), ("cal_tone_blocks", (0,), (1, 15)),
                                ("cal_iq_log2", (3, 11), (4, 10))):
            for value in bad:
                self.assertFalse(vn_config.blk_valid(vn_config.blk_settings(None, {name: value})), (name, value))
            for value in good:
                self.assertTrue(vn_config.blk_valid(vn_config.blk_settings(None, {name: value})), (name, value))

    def test_reset_words(self):
        words = dict(vn_config.blk_words(vn_config.BLK_DEFAULTS))
        second = vn_config.BLK2_SHADOW - vn_config.BLK_SHADOW
        self.assertEqual([words[second + offset] for offset in (0x18, 0x1C, 0x20)],
                         [0x081872A0, 0x06670033, 0x00006000])


# imbalance blocks of 256 vectors, which the twin needs to come within about 0.015 of the
# channel's factors
STAGE0 = {"adapt_mode": 4, "cal_enable": 1, "cal_hold": 1, "cal_tone_log2": 9,
          "cal_tone_blocks": 2, "cal_iq_log2": 8, "cal_iq_blocks": 6, "adapt_cma_updates": 4,
          "adapt_lock_updates": 3, "acq_foe_blocks": 2, "foe_block_log2": 6, "acq_attempts": 3,
          "acq_measure_updates": 2, "timing_pull_sub_log2": 0, "timing_pull_blocks": 2, "timing_pull_lag": 1}
STAGE0_SYMBOLS = 12000


def model_run(skew, phase, gain, blk, symbols=9000, rec=None, commits=()):
    item = {"channel": channel(skew, phase, gain, symbols=symbols), "blk": blk,
            "rec": rec or {"prbs_x": "prbs7", "prbs_y": "prbs7"}}
    if commits:
        item["commits"] = [{"blk": pending, "coef_load": 1, "host_coef": {}, "vidx": vidx, "block_log2": 6}
                           for vidx, pending in commits]
    entry = vn_case.plan({"seed": 7, "records": [item]})[0]
    data, _ = vn_case.record_bytes(entry)
    vidx = [vidx for vidx, _ in commits]
    return vn_model.Model().run(vn_case.model_record(entry, data, vidx, False))


class StageZeroModelTest(unittest.TestCase):
    # stage 0 in the whole model; the checkers run a polynomial that the channel does not send, so
    # attempts end by lock timeout

    @classmethod
    def setUpClass(cls):
        cls.blk = vn_config.blk_settings(None, STAGE0)
        cls.results = {key: model_run(*key, cls.blk, symbols=STAGE0_SYMBOLS)
                       for key in ((0.0, 8.0, 1.0), (0.45, 8.0, 1.0), (0.8, 8.0, 1.0))}

    def schedule(self, e=0):
        blk = self.blk
        w0 = e + blk["cal_tone_blocks"] * (1 << blk["cal_tone_log2"]) - 1 + 32
        step = (1 << blk["cal_iq_log2"]) + 31
        return [w0 + b * step for b in range(blk["cal_iq_blocks"] + 1)]

    def test_loads_and_stages(self):
        points = self.schedule()
        for key, result in self.results.items():
            self.assertEqual([n for n, _ in result.cal_loads], points, key)
            self.assertEqual(result.adapt["history"][:2], [(0, 0, 0), (points[-1], 1, 0)], key)

            # nothing adapts during stage 0, and the first stage is held in the blind stages
            for unit in ("mimo", "bfly"):
                first = [n for n, kind, value in result.events[unit] if np.any(value)]
                self.assertTrue(not first or first[0] >= points[-1] + 96, (key, unit))
            decided = [w for w, stage, _ in result.adapt["history"] if stage == 4]
            held = decided[0] if decided else 1 << 62
            self.assertFalse(any(np.any(value) for n, kind, value in result.events["mimo"] if n < held), key)

    def test_skew_load_and_readout(self):
        for key, result in self.results.items():
            x = front(*key, symbols=STAGE0_SYMBOLS)
            read = vn_cal.read_skew(*vn_cal.vector_tones(x), 0, self.blk)
            skew = result.adapt["cal_skew"]
            phi = halves(skew)
            self.assertEqual(phi, read["phi"], key)
            index = [vn_cal.rnd(value, 10) for value in phi]
            regs = result.cal_loads[0][1]
            self.assertTrue(np.array_equal(regs, vn_cal.image(index, [0, 0], [1 << 14, 1 << 14])), key)
            status = result.adapt["cal_status"]
            self.assertEqual(status & 1, 1)
            self.assertEqual([(status >> 3) & 1, (status >> 4) & 1], [int(flag) for flag in read["candidate"]], key)

    def test_imbalance_against_the_twin(self):
        # blocks of the model's schedule, the twin loading its own read skew
        points = self.schedule()
        for key, result in self.results.items():
            x = front(*key, symbols=STAGE0_SYMBOLS)
            twin, _, _, _ = twin_read(x, 0, self.blk)
            cross, gain = twin_balance(x, twin, points[:-1], self.blk)
            true = vn_twin_cal.channel_inverse({"skew": channel(*key)["skew"], "iq_phase_deg": [key[1], Y_PHASE],
                                                "iq_gain_db": [key[2], Y_GAIN]})
            for pol, word in enumerate((result.adapt["cal_x"], result.adapt["cal_y"])):
                c, g = factors(word)
                self.assertLess(abs(c - cross[pol]), FACTOR_TOLERANCE, (key, pol, c, cross[pol]))
                self.assertLess(abs(g - gain[pol]), FACTOR_TOLERANCE, (key, pol, g, gain[pol]))
                # a skew past 0.8 - 0.2 symbol reads inside the alias margin and pairs I with the Q
                # a symbol away, so its factors are not the channel's
                if abs(key[0]) < 0.6 or pol == 1:
                    self.assertLess(abs(c - true[1][pol]), TRUE_FACTOR_TOLERANCE, (key, pol, c, true[1][pol]))
                    self.assertLess(abs(g / true[2][pol] - 1), TRUE_FACTOR_TOLERANCE, (key, pol, g, true[2][pol]))

    def test_last_load_is_the_image_of_the_readout(self):
        for key, result in self.results.items():
            skew = result.adapt["cal_skew"]
            phi = halves(skew)
            cg = [factors(result.adapt[name]) for name in ("cal_x", "cal_y")]
            regs = vn_cal.image([vn_cal.rnd(value, 10) for value in phi],
                                [int(round(c * 2**14)) for c, _ in cg], [int(round(g * 2**14)) for _, g in cg])
            self.assertTrue(np.array_equal(result.cal_loads[-1][1], regs), key)


class AliasRestartModelTest(unittest.TestCase):
    # every lock timeout finds the eye open, so the attempts walk the alias list

    @classmethod
    def setUpClass(cls):
        cls.blk = vn_config.blk_settings(None, dict(STAGE0, cal_alias_eye=65535, acq_attempts=3,
                                                    cal_alias_skew=38, cal_iq_log2=6))
        cls.result = model_run(0.8, 8.0, 1.0, cls.blk, symbols=20000)

    def test_restart_reruns_the_imbalance_step(self):
        result = self.result
        history = result.adapt["history"]
        restarts = [(w, value) for w, value in result.decisions["mimo"] if value["restart"]]
        self.assertEqual(len(restarts), 2)
        step = (1 << self.blk["cal_iq_log2"]) + 31
        count = self.blk["cal_iq_blocks"]
        loads = [n for n, _ in result.cal_loads]
        for attempt, (w, decision) in enumerate(restarts, start=1):
            self.assertEqual(decision["alias"], 1)
            self.assertIn((w, 0, attempt), history)
            self.assertIn((w + count * step, 1, attempt), history)
            # the restart loads the image with the new flips and zero cross factor for the flipped
            # polarization, and the imbalance blocks load after it
            self.assertTrue(np.array_equal(result.coef_log["mimo"][[n for n, _, _ in result.coef_log["mimo"]].index(w)][1],
                                           decision["image"]))
            self.assertEqual([n for n in loads if w < n <= w + count * step], [w + b * step for b in range(1, count + 1)])
        # X is the only candidate, so the second alias restart returns to no flip
        self.assertEqual([decision["flips"] for _, decision in restarts], [(), (0,)])
        status = result.adapt["cal_status"]
        self.assertEqual((status >> 3) & 3, 1)
        self.assertEqual((status >> 8) & 3, 0)
        self.assertEqual((status >> 12) & 7, 0)


class CommitEntryTest(unittest.TestCase):
    # an initializing commit enters stage 0 from its own vector, inside the timing pull-in and
    # later in the record, and cuts short a stage 0 that is still running

    def run_commit(self, vidx, first):
        blk = vn_config.blk_settings(None, dict(STAGE0, cal_iq_log2=6))
        return blk, model_run(0.45, 8.0, 1.0, dict(STAGE0, cal_iq_log2=6, **first), symbols=12000,
                              commits=[(vidx, dict(STAGE0, cal_iq_log2=6, cal_tone_blocks=1))])

    def test_entry_at_the_commit(self):
        for vidx, first in ((256, {"cal_enable": 0}), (1280, {"cal_enable": 0}), (640, {})):
            blk, result = self.run_commit(vidx, first)
            tone = 1 << blk["cal_tone_log2"]
            step = (1 << blk["cal_iq_log2"]) + 31
            w0 = vidx + tone - 1 + 32
            points = [w0 + b * step for b in range(blk["cal_iq_blocks"] + 1)]
            self.assertEqual([n for n, _ in result.cal_loads if vidx <= n <= points[-1]], points, vidx)
            # the run of the record start ends at the commit with its loads before it
            self.assertTrue(all(n < vidx for n, _ in result.cal_loads if n < w0), vidx)
            history = result.adapt["history"]
            self.assertIn((vidx, 0, 0), history)
            self.assertIn((points[-1], 1, 0), history)
            self.assertFalse([entry for entry in history if vidx < entry[0] < points[-1]], vidx)

            x = front(0.45, 8.0, 1.0, symbols=12000)
            read = vn_cal.read_skew(*vn_cal.vector_tones(x), vidx, dict(blk, cal_tone_blocks=1))
            self.assertEqual(halves(result.adapt["cal_skew"]), read["phi"], vidx)


class ClearTest(unittest.TestCase):
    def test_record_start_clears_the_calibration(self):
        # the second record runs without stage 0, so its restarts load center taps
        blind = {"prbs_x": "prbs7", "prbs_y": "prbs7"}
        records = [{"channel": channel(0.45, 8.0, 1.0, symbols=8000), "blk": dict(STAGE0, cal_iq_log2=6), "rec": blind},
                   {"channel": channel(0.45, 8.0, 1.0, symbols=6000), "blk": dict(STAGE0, cal_enable=0), "rec": blind}]
        model = vn_model.Model()
        results = []
        for entry in vn_case.plan({"seed": 7, "records": records}):
            data, _ = vn_case.record_bytes(entry)
            results.append(model.run(vn_case.model_record(entry, data, [], False)))
        self.assertEqual(results[0].adapt["cal_status"] & 1, 1)
        state = results[1].adapt
        restarts = [value for _, value in results[1].decisions["mimo"] if value["restart"]]
        self.assertTrue(restarts)
        self.assertEqual((state["cal_status"], state["cal_skew"], state["cal_x"], state["cal_y"]),
                         (len(restarts) << 12, 0, 1 << 30, 1 << 30))
        for decision in restarts:
            self.assertTrue(np.array_equal(decision["image"], vn_model.Mimo.center()))
        self.assertFalse(results[1].cal_loads)


class StageZeroOffTest(unittest.TestCase):
    def test_readout_at_reset(self):
        adapt = vn_adapt.Adapt()
        status = adapt.status()
        self.assertEqual((status["cal_status"], status["cal_skew"], status["cal_x"], status["cal_y"]),
                         (0, 0, 1 << 30, 1 << 30))


class NearerCandidateTest(unittest.TestCase):
    # the accuracy point's 0.4 symbol of I-Q skew reads past the alias margin, and the first
    # attempt loads the read itself

    def test_first_load_takes_the_read(self):
        blk = vn_config.blk_settings(None, STAGE0)
        result = model_run(0.4, 8.0, 1.0, blk, symbols=6000)
        phi = halves(result.adapt["cal_skew"])
        status = result.adapt["cal_status"]
        self.assertEqual([(status >> 3) & 1, (status >> 4) & 1], [1, 0])
        self.assertEqual((status >> 8) & 3, 0)
        self.assertLess(abs(wrapped(phi[0] / vn_cal.TURN - 0.4)), 0.18)
        index = [vn_cal.rnd(value, 10) for value in phi]
        self.assertGreater(index[0], 12)
        self.assertTrue(np.array_equal(result.cal_loads[0][1], vn_cal.image(index, [0, 0], [1 << 14, 1 << 14])))


class ScheduleTest(unittest.TestCase):
    # I-Q skews of +0.62 and -0.58 symbol read as -0.38 and +0.42; the first attempt opens the eye
    # without a lock and the next two close it, so the fourth attempt loads the channel's pair

    def test_four_attempts(self):
        skew = [0.62, -0.58]
        phi = [int(round(wrapped(value) * vn_cal.TURN)) for value in skew]
        blk = vn_config.blk_settings(None, {"adapt_mode": 4, "cal_enable": 1, "adapt_cma_updates": 1,
                                            "acq_foe_blocks": 1, "foe_block_log2": 6, "adapt_lock_updates": 2,
                                            "acq_measure_updates": 1, "cal_alias_eye": 100})
        candidate = [abs(value) > 256 * blk["cal_alias_skew"] for value in phi]
        self.assertEqual(candidate, [True, True])
        adapt = vn_adapt.Adapt()
        adapt.start_record(blk)
        adapt.cal.phi, adapt.cal.candidate = phi, candidate
        adapt.cal.aliases = vn_cal.alias_list(phi, candidate)
        adapt.cal_ran = True
        adapt.stage = 1

        loaded = [vn_cal.loaded_skew(phi, adapt.cal.flips())]
        restarts = []
        m = -1
        for measure in (100 * 4 * 512 - 1, 100 * 4 * 512, 100 * 4 * 512):
            while True:
                m += 88
                decision = adapt.decide(m, m + 96, blk, 0, False, False, measure, 4)
                if decision is not None:
                    adapt.accept(decision)
                    if decision["restart"]:
                        break
            restarts.append((decision["attempt"], decision["alias"], decision["initial"]))
            loaded.append(vn_cal.loaded_skew(phi, adapt.cal.flips()))
        self.assertEqual(restarts, [(1, 1, 0), (2, 1, 0), (3, 1, 0)])
        self.assertEqual(adapt.cal.aliases, [(), (1,), (0,), (0, 1)])
        wanted = [[-0.38, 0.42], [-0.38, -0.58], [0.62, 0.42], [0.62, -0.58]]
        for attempt, (values, target) in enumerate(zip(loaded, wanted)):
            for value, expected in zip(values, target):
                self.assertLess(abs(value / vn_cal.TURN - expected), 1 / vn_cal.TURN, attempt)


if __name__ == "__main__":
    unittest.main()
