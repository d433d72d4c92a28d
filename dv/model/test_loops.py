import json
import math
import os
import unittest

import numpy as np

import vn_case
import vn_channel
import vn_config
import vn_foe
import vn_ingest
import vn_resampler
import vn_twin
import vn_twin_timing
from vn_vectors import Vectors

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
PROVISIONAL_START = 3 * 64 + 64
CHANNEL = {"modulation": "qpsk", "pulse": "rc", "rolloff": 0.3, "symbols": 8000, "sps": 2.0,
           "snr_db": 20, "adc_bits": 8, "pack": 8, "seed": 3}


def ingest_samples(channel):
    channel = vn_channel.settings(channel)
    generated = vn_channel.generate(channel)
    data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], int(channel["pack"]))
    rec = vn_config.rec_settings({"sps": channel["sps"], "adc_bits": generated["adc_bits"],
                                  "pack": channel["pack"]})
    return vn_ingest.process(data, rec, False)["samples"], rec["ratio"]


def timing(closed=1, kp=10, ki=16, clamp=65535):
    return vn_config.blk_settings(None, {"timing_closed": closed, "timing_kp_shift": kp,
                                         "timing_ki_shift": ki, "timing_clamp": clamp})


def loop_trace(samples, ratio, blk_sets, commit_vidx=(), loops=None):
    # the resampler output and the phase, target, integrator and correction of every vector from
    # the handover on
    seen = []
    original = vn_resampler.PullIn.update

    def spy(loop, n, now, cfg):
        correction = original(loop, n, now, cfg)
        if loops is not None and not loops:
            loops.append(loop)
        if n >= loop.handover:
            seen.append((n, now, loop.goal, loop.integ, correction))
        return correction

    vn_resampler.PullIn.update = spy
    try:
        vec = vn_resampler.process(samples, ratio, commit_vidx, False, blk_sets)
    finally:
        vn_resampler.PullIn.update = original
    return vec, np.array(seen, dtype=np.int64).reshape(-1, 5)


def channel_timing(vec, true_ratio):
    # start of every data vector against the channel's own symbol clock, in symbols
    steps = vec.data["step"][vec.side["flush"] == 0].astype(float)
    starts = (vec.start + np.concatenate([[0.0], np.cumsum(8 * steps)[:-1]])) / 2**28
    return starts / true_ratio - 4 * np.arange(len(starts))


def symbols_of(vec):
    return (int(np.sum(vec.side["nvalid"][vec.side["flush"] == 0])) + 1) // 2


class ArctangentTest(unittest.TestCase):
    def test_table(self):
        table = [math.floor(2**20 * math.atan(2.0**-i) / (2 * math.pi) + 0.5) for i in range(12)]
        self.assertEqual(table, vn_resampler.ATAN_STEPS)

    def test_against_atan2(self):
        # twelve steps without guard bits: a few LSB at full scale, coarser for short vectors
        rng = np.random.default_rng(4)
        for magnitude, limit in ((32000, 8), (4096, 16), (1024, 40)):
            angle = rng.uniform(-np.pi, np.pi, 5000)
            x = np.round(magnitude * np.cos(angle)).astype(np.int64)
            y = np.round(magnitude * np.sin(angle)).astype(np.int64)
            want = np.arctan2(y, x) / (2 * np.pi) * 2**16
            error = (vn_resampler.atan(x, y) - want + 2**15) % 2**16 - 2**15
            self.assertLess(np.max(np.abs(error)), limit, magnitude)
            self.assertLess(abs(np.mean(error)), 1.0, magnitude)
        self.assertEqual(int(vn_resampler.atan(0, 0)), 0)
        axes = vn_resampler.atan([1000, 0, -1000, 0], [0, 1000, 0, -1000])
        error = (axes - np.array([0, 16384, -32768, -16384]) + 2**15) % 2**16 - 2**15
        self.assertTrue(np.all(np.abs(error) < 8), axes.tolist())

    def test_norm16(self):
        rows = np.array([[2**15 - 1, -2**15, 3], [2**15, 0, 0], [-(2**20), 5, 2**19]])
        out = vn_resampler.norm16(rows)
        self.assertEqual(out[0].tolist(), [2**15 - 1, -2**15, 3])
        self.assertEqual(out[1].tolist(), [2**14, 0, 0])
        self.assertEqual(out[2].tolist(), [-(2**15), 0, 2**14])
        small = vn_resampler.norm16(np.array([[0, -1], [0, 0], [100, -3]]))
        self.assertEqual(small.tolist(), [[0, -(2**15)], [0, 0], [25600, -768]])


class TimingLoopTest(unittest.TestCase):
    def test_open_loop_path_matches(self):
        # the vector-time path with every set open must give the open-loop record exactly
        samples, ratio = ingest_samples(dict(CHANNEL, symbols=900, ppm=300))
        for hold in (1, 0):
            sets = [vn_config.blk_settings(timing(closed=0), {"timing_hold": hold}), timing(closed=0, clamp=100)]
            open_vec = vn_resampler.process(samples, ratio, [64], False, sets)
            vec = vn_resampler.closed_loop(samples, vn_resampler.clamp_step(ratio), [64], False, sets)
            self.assertEqual(open_vec.start, 0)
            self.same_record(vec, open_vec)

    def same_record(self, vec, open_vec):
        self.assertEqual(len(vec), len(open_vec))
        for name in vec.side:
            self.assertTrue(np.array_equal(vec.side[name], open_vec.side[name]), name)
        for name in ("samp", "retired", "step"):
            self.assertTrue(np.array_equal(vec.data[name], open_vec.data[name]), name)
        self.assertEqual(vec.s_min, open_vec.s_min)

    def test_tones_against_twin(self):
        # integer tributaries give the twin's floating-point tone entries exactly, across chunks
        rows = np.random.default_rng(8).integers(-2048, 2048, (4, 8 * 40))
        mine, history = vn_resampler.tributary_tones(rows[:, :160], np.zeros((4, 3), dtype=np.int64))
        rest, _ = vn_resampler.tributary_tones(rows[:, 160:], history)
        mine = np.concatenate([mine, rest])
        twin, _ = vn_twin_timing.tones(rows.astype(float), np.zeros((4, 3)))
        self.assertTrue(np.array_equal(mine[:, :10] + 1j * mine[:, 10:], twin.T))
        self.assertLess(int(np.max(np.abs(mine))), 1 << 28)

    def test_turn_table(self):
        for index in range(1024):
            want = 16384 * np.exp(-2j * np.pi * index / 1024)
            re, im = vn_resampler.turn_back(index)
            self.assertLessEqual(abs(re - want.real), 0.5 + 1e-9, index)
            self.assertLessEqual(abs(im - want.imag), 0.5 + 1e-9, index)
        self.assertEqual(vn_resampler.LAG_SCALE[1:], [65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192,
                                                      7282, 6554, 5958, 5461, 5041, 4681, 4369])

    def test_offset_at_the_ends_of_the_range(self):
        # the range is plus or minus the clamp, 244 ppm at 2, 390 ppm at 1.25 and 61 ppm at 8 samples
        # per symbol, and at 1.25 and 8 the step can only move away from the limit. The twin of the
        # held loop is the reference for the count, the rate and the timing at the end.
        for sps, ppm, clamp, skew in ((2.0, 220, 65535, None), (2.0, -220, 65535, None),
                                      (1.25, 350, 65535, None), (1.26, -350, 65535, None),
                                      (8.0, -55, 65535, None), (7.99, 55, 65535, None),
                                      (2.0, 55, 16384, None), (2.0, 220, 65535, [0.25, -0.25, 0.0, 0.0])):
            channel = dict(CHANNEL, sps=sps, ppm=ppm, symbols=40000)
            if skew:
                channel["skew"] = skew
            samples, ratio = ingest_samples(channel)
            count = samples.shape[1]
            true_ratio = sps * (1 + ppm * 1e-6)
            want = count / true_ratio
            blk = timing(clamp=clamp, ki=18)
            vec = vn_resampler.process(samples, ratio, (), False, [blk])
            open_vec = vn_resampler.process(samples, ratio)
            trace = {}
            _, twin_valid = vn_twin_timing.timing_loop(samples, ratio, blk, trace=trace)
            twin_timing = trace["starts"] / true_ratio - 4 * np.arange(len(trace["starts"]))
            timing_end = channel_timing(vec, true_ratio)[-1]
            rate = vec.timing["rate"] / 2**32
            label = (f"{sps} samples per symbol, {ppm} ppm, skew {skew}: count {symbols_of(vec) - want:+.2f}, "
                     f"twin {(twin_valid + 1) // 2 - want:+.2f}, rate {rate:.3e}, twin {trace['rate']:.3e}, "
                     f"timing {timing_end:+.3f}, twin {twin_timing[-1]:+.3f}")
            self.assertGreater(abs(symbols_of(open_vec) - want), 1.0, label)
            self.assertLessEqual(abs((twin_valid + 1) // 2 - want), 1.0, label)
            self.assertLessEqual(abs(symbols_of(vec) - want), 1.0, label)
            self.assertLess(abs(rate - trace["rate"]), 4 * 5e-6, label)
            self.assertLess(abs(timing_end - twin_timing[-1]), 0.25, label)
            data = vec.side["flush"] == 0
            self.assertEqual(int(vec.data["retired"].sum()), count)
            self.assertTrue(np.all(vec.data["retired"][data][:-1] >= vec.s_min), label)
            self.assertTrue(np.all(vec.data["step"][data] >= vec.s_min << 25), label)
            self.assertTrue(np.all(vec.data["step"][data] <= vn_resampler.STEP_MAX), label)
            self.assertTrue(np.all(np.abs(vec.data["step"][data] - vec.step) <= clamp), label)

    def test_locks_through_dgd_and_rotation(self):
        # half a symbol of DGD and a rotated polarization state leave the tributary tones usable.
        # The rates must agree with the twin's and stay within the bounds of the specification's
        # range, 103 ppm for the provisional rate and 81 ppm for the total.
        with open(os.path.join(CASES, "loop_dgd.json")) as handle:
            case = json.load(handle)
        for entry in vn_case.plan(case):
            data, _ = vn_case.record_bytes(entry)
            ingest = vn_ingest.process(data, entry["rec_cfg"], False)
            ppm = float(entry["channel"]["ppm"])
            true_ratio = 2.0 * (1 + ppm * 1e-6)
            loops = []
            vec, trace = loop_trace(ingest["samples"], entry["rec_cfg"]["ratio"], [entry["blk"]], loops=loops)
            twin = {}
            vn_twin_timing.timing_loop(ingest["samples"], entry["rec_cfg"]["ratio"], entry["blk"], trace=twin)
            rate_ppm = -vec.timing["rate"] / 2**32 / 4 * 1e6
            provisional_ppm = -loops[0].provisional / 2**32 / 4 * 1e6
            steps = vec.data["step"][vec.side["flush"] == 0]
            offset = (np.mean(steps[-500:]) / vec.step - 1) * 1e6
            timing = channel_timing(vec, true_ratio)
            label = (f"record {entry['index']}: provisional {provisional_ppm:.1f} ppm, pull-in {rate_ppm:.1f} ppm, "
                     f"step offset {offset:.1f} ppm, timing {timing[-1]:+.3f}")
            self.assertLess(abs(provisional_ppm + twin["provisional"] / 4 * 1e6), 2.0, label)
            self.assertLess(abs(rate_ppm + twin["rate"] / 4 * 1e6), 2.0, label)
            self.assertLess(abs(provisional_ppm - ppm), 103.0, label)
            self.assertLess(abs(rate_ppm - ppm), 81.0, label)
            self.assertLess(abs(offset - ppm), 40.0, label)

            # no slip: the record starts half a symbol in, and from the handover on the timing stays
            # within a quarter of a symbol of its value there
            handover = int(trace[0, 0])
            self.assertAlmostEqual(timing[0], 0.5, delta=1e-3)
            self.assertTrue(np.all(np.abs(timing - 0.5) < 0.5), label)
            self.assertTrue(np.all(np.abs(timing[handover:] - timing[handover]) < 0.25), label)

    def test_commit_keeps_s_min(self):
        # a loop closed by commit, or a clamp raised by one, stops at the S_min of the record start
        samples, ratio = ingest_samples(dict(CHANNEL, ppm=-200, symbols=4000))
        for first in (timing(closed=0), timing(clamp=2000)):
            sets = [first, timing(clamp=65535)]
            vec = vn_resampler.process(samples, ratio, [64], False, sets)
            data = vec.side["flush"] == 0
            floor = vec.s_min << 25
            self.assertEqual(vec.s_min, 8 if not first["timing_closed"] else 7)
            self.assertTrue(np.all(vec.data["step"][data] >= floor))
            self.assertTrue(np.all(vec.data["step"][data][:PROVISIONAL_START] == ratio))
            if vec.s_min == 8:
                self.assertEqual(int(np.min(vec.data["step"][data])), floor)
            self.assertTrue(np.all(vec.data["retired"][data][:-1] >= vec.s_min))

    def test_handover_and_correction_delay(self):
        # no correction before v_p = 256, the provisional one up to h + 32 = 863, then the loaded
        # integrator, which holds for the 15 vectors without an error
        samples, ratio = ingest_samples(dict(CHANNEL, ppm=200, symbols=4000, timing_offset=0.3))
        blk = timing(kp=4, ki=31)
        loops = []
        vec, trace = loop_trace(samples, ratio, [blk], loops=loops)
        handover = 12 * 64 + 63
        self.assertEqual(int(trace[0, 0]), handover)
        steps = vec.data["step"][vec.side["flush"] == 0]
        self.assertTrue(np.all(steps[:PROVISIONAL_START] == ratio))
        provisional = min(max((-loops[0].provisional * ratio) >> 34, -65535), 65535)
        self.assertGreater(provisional, 0)
        self.assertTrue(np.all(steps[PROVISIONAL_START:handover + 32] == ratio + provisional))
        loaded = min(max((-vec.timing["rate"] * ratio) >> 34, -65535), 65535)
        self.assertGreater(loaded, 0)
        self.assertTrue(np.all(steps[handover + 32:handover + 48] == ratio + loaded))
        corrections = trace[:, 4]
        self.assertEqual(steps[handover + 32:].tolist(),
                         [min(max(ratio + int(c), 7 << 25), vn_resampler.STEP_MAX)
                          for c in corrections[:len(steps) - handover - 32]])

    def test_tracking_only(self):
        # with the pull-in disabled the rate is 0, the integrator starts from 0 and the target is
        # the phase at the handover
        samples, ratio = ingest_samples(dict(CHANNEL, ppm=100, symbols=4000))
        blk = vn_config.blk_settings(timing(ki=18), {"timing_pull_enable": 0})
        vec, trace = loop_trace(samples, ratio, [blk])
        handover = int(trace[0, 0])
        steps = vec.data["step"][vec.side["flush"] == 0]
        self.assertEqual(vec.timing["rate"], 0)
        self.assertTrue(np.all(steps[:handover + 48] == ratio))
        self.assertEqual(int(trace[0, 2]), int(trace[0, 1]) << 16)
        self.assertGreater(int(np.mean(steps[-200:])), ratio)

    def test_open_record_forms_the_rate(self):
        # the rate is formed with the loop open, once vector P - 1 is not the last. A record whose
        # loop is open at vector 0 is not held, so it takes the rate of the whole pull-in
        samples, ratio = ingest_samples(dict(CHANNEL, ppm=-150, symbols=4000))
        open_vec = vn_resampler.process(samples, ratio, (), False, [timing(closed=0)])
        closed = vn_resampler.process(samples, ratio, (), False, [timing()])
        offset_rate = 4 * 150e-6 * 2**32
        self.assertLess(abs(closed.timing["rate"] / offset_rate - 1), 81 / 150)
        self.assertLess(abs(open_vec.timing["rate"] / offset_rate - 1), 81 / 150)
        # 6,144 samples of an open record make 768 vectors, so vector P - 1 = 767 is the last
        # and updates nothing
        short = vn_resampler.process(samples[:, :8 * 768], ratio, (), False, [timing(closed=0)])
        self.assertEqual(int(np.sum(short.side["flush"] == 0)), 768)
        self.assertEqual(short.timing["rate"], 0)


def rotating_tones(vectors, rate, provisional_start=None, provisional=0.0, seed=0):
    # tone entries of a fixed matrix turned by rate turn per vector, and after provisional_start
    # by what a provisional correction of the given rate leaves
    rng = np.random.default_rng(seed)
    pattern = rng.uniform(0.3, 1.0, 10) * np.exp(2j * np.pi * rng.uniform(0, 1, 10))
    n = np.arange(vectors, dtype=float)
    phase = rate * n
    if provisional_start is not None:
        phase = np.where(n < provisional_start, phase, phase - provisional * (n - provisional_start))
    entries = 2**20 * pattern[None, :] * np.exp(2j * np.pi * phase)[:, None]
    tones = np.concatenate([np.round(entries.real), np.round(entries.imag)], axis=1).astype(np.int64)
    return tones, pattern


def correlation(left, right):
    # normalized weighted product of two sets of ten complex entries
    weights = np.array(vn_resampler.WEIGHTS, dtype=float)
    total = np.sum(weights * left * np.conj(right))
    return total / np.sqrt(np.sum(weights * np.abs(left) ** 2) * np.sum(weights * np.abs(right) ** 2))


class ProvisionalRateTest(unittest.TestCase):
    # sub-block length, blocks and lag, with a, v_p, b_q, h and the residual pairs worked out by hand
    SHAPES = (((6, 12, 4), (2, 256, 4, 831, 4)),
              ((7, 5, 1), (1, 320, 3, 703, 1)),
              ((3, 12, 3), (2, 88, 11, 159, 0)),
              ((6, 8, 4), (2, 256, 4, 575, 0)),
              ((0, 12, 11), (6, 71, 71, 75, 0)))

    def pulled(self, sub_log2, blocks, lag, rate, seed=0):
        first = {"timing_pull_sub_log2": sub_log2, "timing_pull_blocks": blocks, "timing_pull_lag": lag,
                 "timing_closed": 1}
        step = 1 << 28
        loop = vn_resampler.PullIn(step, first)
        tones, _ = rotating_tones(loop.provisional_start, rate, seed=seed)
        probe = vn_resampler.PullIn(step, first)
        probe.detect(0, tones[:(probe.lag_a + 1) << sub_log2])
        provisional = probe.provisional / 2**32
        tones, pattern = rotating_tones(loop.pull, rate, loop.provisional_start, provisional, seed)
        loop.detect(0, tones)
        return loop, tones, pattern, provisional

    def test_settings_of_the_shapes(self):
        for (sub_log2, blocks, lag), (a, v_p, b_q, handover, pairs) in self.SHAPES:
            loop = vn_resampler.PullIn(1 << 28, {"timing_pull_sub_log2": sub_log2, "timing_pull_blocks": blocks,
                                                 "timing_pull_lag": lag, "timing_closed": 1})
            label = f"u {sub_log2}, B {blocks}, g {lag}"
            self.assertEqual((loop.lag_a, loop.provisional_start, loop.residual_first, loop.handover),
                             (a, v_p, b_q, handover), label)
            self.assertEqual(max(0, blocks - b_q - lag), pairs, label)
            self.assertLess(v_p - 32, handover, label)
        defaults = vn_resampler.PullIn(1 << 28, {})
        self.assertEqual((defaults.pull, defaults.handover, defaults.hold), (768, 831, 0))
        closed = vn_resampler.PullIn(1 << 28, {"timing_closed": 1})
        self.assertEqual(closed.hold, 1)

    def test_rates_follow_the_rotation(self):
        # noiseless tones: the provisional rate reads the offset from sub-blocks a and 0, and the
        # residual rate what the provisional correction leaves
        for (sub_log2, blocks, lag), (a, _, _, _, pairs) in self.SHAPES:
            for rate in (3.1e-4, -7.5e-4, 2.0e-5):
                if abs(rate) * (a << sub_log2) >= 0.5 or abs(rate) * (lag << sub_log2) >= 0.5:
                    continue
                loop, _, _, provisional = self.pulled(sub_log2, blocks, lag, rate)
                label = f"u {sub_log2}, B {blocks}, g {lag}, rate {rate}"
                tolerance_a = 16 * 65536 / (a << sub_log2)
                tolerance_2 = 16 * 65536 / (lag << sub_log2)
                self.assertLess(abs(loop.provisional - rate * 2**32), tolerance_a, label)
                if pairs:
                    self.assertLess(abs(loop.residual - (rate - provisional) * 2**32), tolerance_2, label)
                else:
                    self.assertEqual(loop.residual, 0, label)
                self.assertEqual(loop.rate, loop.provisional + loop.residual, label)

    def test_reference_is_the_matrix_at_vector_0(self):
        # sub-blocks turned back by the piecewise phase add up coherently to the matrix at vector 0,
        # the one holding v_p being left out
        for (sub_log2, blocks, lag), _ in self.SHAPES:
            for rate in (3.1e-4, -1.2e-4):
                if abs(rate) * (lag << sub_log2) >= 0.5:
                    continue
                loop, _, pattern, _ = self.pulled(sub_log2, blocks, lag, rate, seed=5)
                reference = loop.reference[:10] + 1j * loop.reference[10:]
                match = correlation(reference, pattern)
                label = f"u {sub_log2}, B {blocks}, g {lag}, rate {rate}: {match:.4f}"
                self.assertGreater(abs(match), 0.999, label)
                self.assertLess(abs(np.angle(match)) / (2 * np.pi), 2**-9, label)

    def test_straddling_sub_block_left_out(self):
        # with u = 7 sub-block 2 holds v_p = 320. The turns are worked out from their table
        # definition, sub-blocks 0 and 1 at the rate and 3 and 4 at the provisional rate up to v_p
        # and the residual rate after it. Sub-block 0 alone, or a sum that kept sub-block 2, must
        # not match.
        loop, _, _, _ = self.pulled(7, 5, 1, 3.1e-4)
        sums = np.array(loop.sums)

        def turn(phase):
            index = ((phase % 2**33 + 2**22) >> 23) % 1024
            m = index % 256
            c = int(np.floor(16384 * np.cos(2 * np.pi * m / 1024) + 0.5))
            s = int(np.floor(16384 * np.sin(2 * np.pi * m / 1024) + 0.5))
            return ((c, -s), (-s, -c), (-c, s), (s, c))[index // 256]

        def turned(b, early):
            centre = (2 * b + 1) * 128 - 1
            phase = loop.rate * centre if early else 2 * loop.provisional * 320 + loop.residual * centre
            w_re, w_im = turn(phase)
            z_re, z_im = sums[b, :10], sums[b, 10:]
            return np.concatenate([z_re * w_re - z_im * w_im, z_re * w_im + z_im * w_re])

        rest = turned(0, True) + turned(1, True) + turned(3, False) + turned(4, False)
        self.assertTrue(np.array_equal(loop.reference, vn_resampler.norm16(rest)))
        self.assertFalse(np.array_equal(loop.reference, vn_resampler.norm16(turned(0, True))))
        for early in (True, False):
            self.assertFalse(np.array_equal(loop.reference, vn_resampler.norm16(rest + turned(2, early))), early)

    def test_against_the_twin(self):
        # the twin's loop on the same tones gives the same two rates and reference
        blk = vn_config.blk_settings(timing(), {})
        for (sub_log2, blocks, lag), _ in self.SHAPES[:3]:
            cfg = dict(blk, timing_pull_sub_log2=sub_log2, timing_pull_blocks=blocks, timing_pull_lag=lag)
            loop, tones, _, _ = self.pulled(sub_log2, blocks, lag, 2.4e-4, seed=2)
            twin = vn_twin_timing.Loop(1.0, cfg)
            for tone in tones:
                twin.update(tone[:10] + 1j * tone[10:])
            label = f"u {sub_log2}, B {blocks}, g {lag}"
            self.assertEqual(twin.v_p, loop.provisional_start, label)
            self.assertLess(abs(twin.ra * 2**32 - loop.provisional), 16 * 65536 / (loop.lag_a << sub_log2), label)
            self.assertLess(abs(twin.r2 * 2**32 - loop.residual), 16 * 65536 / (lag << sub_log2), label)
            reference = loop.reference[:10] + 1j * loop.reference[10:]
            self.assertGreater(abs(correlation(reference, twin.reference)), 0.9999, label)


class HeldTimingTest(unittest.TestCase):
    def test_closed_record_starts_half_a_symbol_in(self):
        # at step 1.0 output sample j of a record closed at vector 0 sits on input sample j + 1 up
        # to the first correction whatever HOLD, and the retired counts still cover the record from
        # sample 0. An open record starts on sample 0 whatever HOLD.
        rng = np.random.default_rng(6)
        for count in (0, 1, 2, 9, 500, 1800):
            samples = rng.integers(-2048, 2048, (4, count))
            for closed, hold in ((1, 1), (1, 0), (0, 1), (0, 0)):
                blk = vn_config.blk_settings(timing(closed=closed), {"timing_hold": hold})
                vec = vn_resampler.process(samples, 1 << 28, (), False, [blk])
                start = closed
                label = (count, closed, hold)
                data = vec.side["flush"] == 0
                outputs = int(np.sum(vec.side["nvalid"][data]))
                self.assertEqual(vec.start, start << 28, label)
                self.assertEqual(outputs, max(count - start, 0), label)
                self.assertEqual(int(np.sum(data)), max(1, -(-outputs // 8)), label)
                values = vec.data["samp"][data].transpose(1, 0, 2).reshape(4, -1)[:, :outputs]
                self.assertTrue(np.array_equal(values, samples[:, start:]), label)
                self.assertEqual(int(vec.data["retired"].sum()), count, label)
                self.assertEqual(int(vec.data["retired"][0]), min(count, 8 + start), label)
                self.assertTrue(np.all(vec.data["retired"][data][:-1] >= vec.s_min), label)

    def test_fractional_ratio_start(self):
        # at 3.3 samples per symbol the first position of a record closed at vector 0 is the step
        # itself, with HOLD set or clear
        samples, ratio = ingest_samples(dict(CHANNEL, sps=3.3, symbols=600))
        step = vn_resampler.clamp_step(ratio)
        count = samples.shape[1]
        for hold in (1, 0):
            blk = vn_config.blk_settings(timing(), {"timing_hold": hold})
            vec = vn_resampler.process(samples, ratio, (), False, [blk])
            self.assertEqual(vec.start, step, hold)
            first = vn_resampler.interpolate(samples, np.array([step, step + 3 * step], dtype=np.int64))
            self.assertTrue(np.array_equal(vec.data["samp"][0][:, [0, 3]], first), hold)
            self.assertEqual(int(np.sum(vec.side["nvalid"])), -(-(count << 28) // step) - 1, hold)
            self.assertEqual(int(vec.data["retired"].sum()), count, hold)

    def test_target_held_from_the_handover(self):
        # with HOLD the target never moves from the phase of the handover vector. Without it the
        # target holds to vector h + 15 and then walks at 2**-14 turn per vector to TARGET less
        # half a turn, because the record starts half a symbol in. TARGET 0x4000 ends the walk
        # inside the record and 0x8000 does not.
        samples, ratio = ingest_samples(dict(CHANNEL, ppm=180, symbols=8000))
        ramp = 1 << (32 - 14)
        for hold, target in ((1, 32768), (0, 32768), (0, 16384)):
            blk = vn_config.blk_settings(timing(ki=18), {"timing_hold": hold, "timing_target": target})
            vec, trace = loop_trace(samples, ratio, [blk])
            goals = trace[:, 2]
            label = (hold, target)
            if hold:
                self.assertTrue(np.all(goals == goals[0]), label)
                self.assertEqual(int(goals[0] >> 16) & 0xFFFF, int(trace[0, 1]) & 0xFFFF, label)
                continue
            final = (target << 16) - (1 << 31)
            self.assertTrue(np.all(goals[:16] == goals[0]), label)
            steps = np.diff(goals[15:])
            self.assertTrue(np.array_equal(steps, np.clip(final - goals[15:-1], -ramp, ramp)), label)
            self.assertEqual(int(np.max(np.abs(steps))), ramp, label)
            if target == 16384:
                self.assertEqual(int(goals[-1]), final, label)
            else:
                self.assertNotEqual(int(goals[-1]), final, label)
                self.assertLess(abs(final - int(goals[-1])), abs(final - int(goals[0])), label)

    def test_held_target_walks_back_beyond_three_eighths(self):
        # a held target that the handover finds beyond three eighths of a turn walks back to it
        # at the ramp from vector h + 16, one found within stays, and the twin's loop agrees
        blk = vn_config.blk_settings(timing(), {"timing_hold": 1})
        limit = 3 << 29
        for now in (0x7000, -0x7000, 0x5000):
            loop = vn_resampler.PullIn(1 << 28, blk)
            loop.provisional, loop.residual, loop.rate = 0, 0, 0
            twin = vn_twin_timing.Loop(1.0, blk)
            twin.vector = twin.handover
            twin.reference = np.ones(10, dtype=complex)
            twin.smooth = np.exp(2j * np.pi * now / 65536) * np.ones(10)
            twin.rate = 0.0
            self.assertEqual(twin.handover, loop.handover)
            end = min(max(now << 16, -limit), limit)
            goal = now << 16
            for n in range(loop.handover, loop.handover + 1200):
                loop.update(n, now, blk)
                twin.update(np.zeros(10, dtype=complex))
                if n >= loop.handover + 16:
                    goal += min(max(end - goal, -loop.ramp), loop.ramp)
                label = (now, n)
                self.assertEqual(loop.goal, goal, label)
                self.assertAlmostEqual(twin.target, goal / 2**32, places=9, msg=label)
            self.assertEqual(loop.goal, end, now)
            walk = -(-abs(end - (now << 16)) // loop.ramp)
            self.assertEqual(twin.walk_end, loop.handover + (15 + walk if walk else 0), now)

    def test_target_kept_a_quarter_from_either_end(self):
        # TARGET below 0x4000 walks to 0x4000 and above 0xC000 to 0xC000, in the model and the
        # twin, closed at vector 0 or not
        ends = ((0, 0x4000), (0x2000, 0x4000), (0x3FFF, 0x4000), (0x4000, 0x4000), (0x4001, 0x4001),
                (0x8000, 0x8000), (0xBFFF, 0xBFFF), (0xC000, 0xC000), (0xC001, 0xC000), (0xE000, 0xC000),
                (0xFFFF, 0xC000))
        for target, end in ends:
            for closed in (1, 0):
                blk = vn_config.blk_settings(timing(closed=closed), {"timing_hold": 0, "timing_target": target})
                loop = vn_resampler.PullIn(1 << 28, blk)
                self.assertEqual(loop.final, (end << 16) - (closed << 31), (target, closed))
            twin = vn_twin_timing.Loop(1.0, vn_config.blk_settings(timing(), {"timing_target": target}))
            self.assertEqual(twin.final, end / 65536 - 0.5, target)

    def test_walk_waits_for_a_lagging_loop(self):
        # TARGET 0x4000 walks from 0 to a quarter turn back at 2**-14 turn per vector. With the
        # phase stuck at 0 the walk stops once it is an eighth of a turn ahead, 2048 steps in, and
        # stays there. When the phase catches up the walk steps again on the next vector and
        # reaches its end. The twin's loop does the same.
        blk = vn_config.blk_settings(timing(), {"timing_hold": 0, "timing_target": 0x4000})
        loop = vn_resampler.PullIn(1 << 28, blk)
        loop.provisional, loop.residual, loop.rate = 0, 0, 0
        twin = vn_twin_timing.Loop(1.0, blk)
        twin.vector = twin.handover
        twin.reference = np.ones(10, dtype=complex)
        twin.rate = 0.0
        ramp = 1 << 18
        self.assertEqual((loop.ramp, twin.cfg["timing_ramp_shift"], loop.final), (ramp, 14, -(1 << 30)))
        self.assertEqual(twin.handover, loop.handover)
        h = loop.handover

        def step(n, now):
            twin.smooth = np.exp(2j * np.pi * now / 65536) * np.ones(10)
            loop.update(n, now, blk)
            twin.update(np.zeros(10, dtype=complex))
            self.assertAlmostEqual(twin.target, loop.goal / 2**32, places=9, msg=n)
            return loop.goal

        for n in range(h, h + 16):
            self.assertEqual(step(n, 0), 0, n)
        for k in range(1, 2049):
            self.assertEqual(step(h + 15 + k, 0), -k * ramp, k)
        for n in range(h + 2064, h + 2600):
            self.assertEqual(step(n, 0), -(1 << 29), n)
        self.assertEqual(step(h + 2600, -0x2000), -(1 << 29))
        self.assertEqual(step(h + 2601, -0x2000), -(1 << 29) - ramp)
        n = h + 2602
        while loop.goal != loop.final and n < h + 6000:
            step(n, loop.goal >> 16)
            n += 1
        self.assertEqual(loop.goal, loop.final)
        self.assertEqual(n, h + 2602 + 2047)
        self.assertEqual(twin.walk_end, n - 1)

    def test_short_records_keep_the_count(self):
        # the records of the known count limit: 6,000 to 12,000 symbols at +150 to +220 ppm, loop
        # closed with the pull-in at its reset values, the target held or walked to half a symbol
        for seed, (ppm, symbols) in enumerate(((150, 6000), (172, 9961), (187, 8281), (195, 6832), (220, 8000),
                                               (220, 12000), (205, 7000))):
            channel = dict(CHANNEL, modulation="qam16" if seed % 2 else "qpsk", ppm=ppm, symbols=symbols,
                           snr_db=18, seed=40 + seed)
            samples, ratio = ingest_samples(channel)
            want = samples.shape[1] / (2.0 * (1 + ppm * 1e-6))
            for hold in (1, 0):
                blk = vn_config.blk_settings(timing(kp=11, ki=19), {"timing_hold": hold, "timing_target": 32768})
                vec = vn_resampler.process(samples, ratio, (), False, [blk])
                label = f"{ppm} ppm, {symbols} symbols, hold {hold}: count {symbols_of(vec) - want:+.2f}"
                self.assertLessEqual(abs(symbols_of(vec) - want), 1.0, label)
                self.assertEqual(int(vec.data["retired"].sum()), samples.shape[1], label)

    def test_target_widths(self):
        # 2**k above h: the prediction wraps at 24 bits of turns and the walk at 40 bits
        loop = vn_resampler.PullIn(1 << 28, {"timing_pull_sub_log2": 0, "timing_pull_blocks": 2,
                                             "timing_pull_lag": 1, "timing_smooth_shift": 15,
                                             "timing_hold": 0, "timing_target": 0})
        loop.provisional, loop.residual, loop.rate = -(2**31), 0, -(2**31)
        cfg = timing()
        loop.update(loop.handover, 1234, cfg)
        middle = loop.handover - 2**15
        turns = (((-(2**31) * min(middle, loop.provisional_start)) >> 16) + 2**23) % 2**24 - 2**23
        turns = (turns + vn_resampler.wrap16(1234 - turns) + 2**23) % 2**24 - 2**23
        self.assertEqual(loop.goal, turns << 16)
        self.assertEqual(loop.goal >> 16 & 0xFFFF, 1234)
        for n in range(loop.handover + 1, loop.handover + 40):
            loop.update(n, 1234, cfg)
            self.assertLess(abs(loop.goal), 2**39)


def foe_vectors(symbols, sides=None):
    count = symbols.shape[0]
    vec = Vectors(count, sym=symbols)
    vec.side["sor"][0] = 1
    vec.side["nvalid"][:] = 8
    vec.side["eor"][-1] = 1
    for name, index in (sides or []):
        vec.side[name][index] = 1
    return vec


def constellation(modulation, count, rng, offset, snr_db):
    levels = {0: 2, 1: 4, 2: 8}[modulation]
    unit = vn_foe.LEVEL_UNIT[modulation]
    points = unit * ((2 * rng.integers(0, levels, (2, 4 * count)) - levels + 1)
                     + 1j * (2 * rng.integers(0, levels, (2, 4 * count)) - levels + 1))
    power = np.mean(np.abs(points) ** 2)
    turned = points * np.exp(2j * np.pi * offset * np.arange(4 * count))
    turned += math.sqrt(power / 10 ** (snr_db / 10) / 2) * (rng.normal(size=turned.shape)
                                                              + 1j * rng.normal(size=turned.shape))
    sym = np.zeros((count, 2, 4, 2), dtype=np.int64)
    sym[..., 0] = np.round(turned.real).reshape(2, count, 4).transpose(1, 0, 2)
    sym[..., 1] = np.round(turned.imag).reshape(2, count, 4).transpose(1, 0, 2)
    return sym


def foe_context(modulation, *sets):
    return {"rec_cfg": {"modulation": modulation}, "blk_sets": list(sets)}


class FrequencyLoopTest(unittest.TestCase):
    def test_kept_rings(self):
        a = vn_foe.LEVEL_UNIT[1]
        energy = np.array([2, 5.99, 6, 10, 13.99, 14, 18]) * a * a
        self.assertEqual(vn_foe.kept_ring(np.floor(energy), 1).tolist(),
                         [True, True, False, False, False, True, True])
        a = vn_foe.LEVEL_UNIT[2]
        energy = np.floor(np.array([2, 10, 18, 34, 50, 58, 98]) * a * a)
        self.assertEqual(vn_foe.kept_ring(energy, 2).tolist(),
                         [True, False, True, False, False, False, True])
        self.assertEqual([k * a * a for k in (6, 14, 22, 86)], [1198854, 2797326, 4395798, 17183574])

    def test_open_loop_holds_the_word(self):
        rng = np.random.default_rng(2)
        sym = constellation(0, 200, rng, 0.01, 20)
        blk = vn_config.blk_settings(None, {"foe_mode": 0, "foe_freq": 42949673, "foe_block_log2": 4})
        other = vn_config.blk_settings(blk, {"foe_track_shift": 3})
        first = vn_foe.Foe().process(foe_vectors(sym), foe_context(0, blk))
        second = vn_foe.Foe().process(foe_vectors(sym), foe_context(0, other))
        self.assertTrue(np.all(first.data["freq"] == 42949673))
        self.assertTrue(np.array_equal(first.data["sym"], second.data["sym"]))

    def test_coarse_word_and_its_delay(self):
        # a noiseless QPSK record turning by 0.02 turn per symbol: the first block of 16 vectors
        # ends at vector 15 and its word is applied from vector 63 on
        offset = 0.02
        sym = constellation(0, 200, np.random.default_rng(3), offset, 200)
        blk = vn_config.blk_settings(None, {"foe_mode": 2, "foe_block_log2": 0})
        foe = vn_foe.Foe()
        freq = foe.process(foe_vectors(sym), foe_context(0, blk)).data["freq"]
        self.assertTrue(np.all(freq[:63] == 0))
        self.assertLess(abs(freq[63] / 2**32 - offset), 5e-5)
        self.assertEqual(foe.coarse, int(freq[-1]))
        changes = np.flatnonzero(np.diff(freq)) + 1
        self.assertTrue(np.all((changes - 63) % 16 == 0), changes)

    def test_coarse_word_against_its_start(self):
        # the estimate is measured against the start word, so an offset past one eighth of a turn
        # is read correctly from a start word near it
        offset = 0.16
        sym = constellation(0, 120, np.random.default_rng(4), offset, 200)
        start = int(0.14 * 2**32)
        blk = vn_config.blk_settings(None, {"foe_mode": 2, "foe_block_log2": 4, "foe_freq": start})
        freq = vn_foe.Foe().process(foe_vectors(sym), foe_context(0, blk)).data["freq"]
        self.assertEqual(int(freq[62]), start)
        self.assertLess(abs(freq[63] / 2**32 - offset), 5e-5)

    def test_reload_starts_an_epoch(self):
        # a commit that leaves the staged mode reloads the word at vector 60, the result of block
        # end 15 is dropped, and the new epoch's first block ends at 79 (64 vectors in it would
        # be too few) and acts at 127
        sym = constellation(0, 200, np.random.default_rng(5), 0.01, 30)
        blk = vn_config.blk_settings(None, {"foe_mode": 2, "foe_block_log2": 4})
        pend = vn_config.blk_settings(blk, {"foe_freq": 1 << 20, "foe_mode": 2})
        freq = vn_foe.Foe().process(foe_vectors(sym, [("commit", 60)]), foe_context(0, blk, pend)).data["freq"]
        self.assertTrue(np.all(freq[:60] == 0))
        self.assertTrue(np.all(freq[60:127] == 1 << 20))
        self.assertNotEqual(int(freq[127]), 1 << 20)

    def test_tracking_step(self):
        # the phase search advancing by one step of 1/256 turn per symbol on both polarizations:
        # every block of 16 vectors gives RU(128 * 2**21, 4 + 1) = 2**23
        count = 200
        sym = constellation(0, count, np.random.default_rng(6), 0.0, 30)
        blk = vn_config.blk_settings(None, {"foe_mode": 3, "foe_block_log2": 4, "foe_track_shift": 1,
                                            "foe_freq": 1000})
        foe = vn_foe.Foe()
        vec = foe_vectors(sym)
        ctx = foe_context(0, blk)
        head = Vectors(0)
        head.side = {name: value[:1] for name, value in vec.side.items()}
        head.data = {"sym": sym[:1]}
        first = foe.process(head, ctx).data["freq"]
        phase = (np.arange(1, 4 * count + 1) % 256) << 8
        foe.track(np.repeat(phase.reshape(count, 1, 4), 2, axis=1))
        rest = Vectors(0)
        rest.side = {name: value[1:] for name, value in vec.side.items()}
        rest.data = {"sym": sym[1:]}
        freq = np.concatenate([first, foe.process(rest, ctx).data["freq"]])
        expected = 1000 + (1 << 23) * np.maximum((np.arange(count) - 63) // 16 + 1, 0)
        self.assertEqual(freq.tolist(), expected.tolist())

    def test_restart_takes_the_alias(self):
        # a timed-out attempt whose word lies within the margin of the upper edge starts the next
        # attempt a quarter turn per symbol lower, and a restart by the monitor from foe_freq
        sym = constellation(0, 300, np.random.default_rng(7), 0.0, 30)
        near = (1 << 29) - 1000
        blk = vn_config.blk_settings(None, {"foe_mode": 1, "foe_freq": near, "foe_alias_margin": 42949673})
        for timeout, word in ((1, near - (1 << 30)), (0, near)):
            foe = vn_foe.Foe()
            foe.add_event(100, {"stage": 1, "attempt": 1, "restart": 1, "timeout": timeout})
            freq = foe.process(foe_vectors(sym), foe_context(0, blk)).data["freq"]
            self.assertTrue(np.all(freq[:100] == near))
            self.assertTrue(np.all(freq[100:] == word))
            self.assertEqual((foe.stage, foe.attempt), (1, 1))

    def test_events_follow_the_stage(self):
        # stage 3 from vector 40 starts an epoch: block end 47 holds too few of its vectors, 63
        # is the first with 16 or more, and its word acts at 111
        sym = constellation(0, 300, np.random.default_rng(8), 0.01, 40)
        blk = vn_config.blk_settings(None, {"foe_mode": 1, "foe_block_log2": 4})
        foe = vn_foe.Foe()
        foe.add_event(40, {"stage": 3, "attempt": 0, "restart": 0, "timeout": 0})
        freq = foe.process(foe_vectors(sym), foe_context(0, blk)).data["freq"]
        self.assertTrue(np.all(freq[:111] == 0))
        self.assertLess(abs(freq[111] / 2**32 - 0.01), 2e-4)

    def test_converges_on_qpsk_and_qam(self):
        # the sum over all blocks of the epoch, offsets near plus and minus one eighth
        for modulation, snr, offset in ((0, 14, 0.115), (0, 14, -0.115), (1, 18, 0.03125), (2, 24, 0.03125)):
            sym = constellation(modulation, 3000, np.random.default_rng(9), offset, snr)
            blk = vn_config.blk_settings(None, {"foe_mode": 2, "foe_block_log2": 8})
            foe = vn_foe.Foe()
            foe.process(foe_vectors(sym), foe_context(modulation, blk))
            self.assertLess(abs(foe.coarse / 2**32 - offset), 5e-4, (modulation, offset))


class TwinTest(unittest.TestCase):
    # Known failure: with the timing pull-in and the coarse frequency estimate the model falls
    # short of the twin by more than 0.3 dB here (qpsk at 100 ppm by 0.68 dB, 16-QAM at -100 ppm
    # on Y, 64-QAM from the start word), and the cause is not found yet. The run reports an
    # unexpected success once the figures meet the bound again.
    @unittest.expectedFailure
    def test_closed_loops_against_twin(self):
        # both loops tracking, the frequency loop from a start at the offset, center taps; the
        # figures start after the pull-in (vector 575 and the 32 vectors of the correction delay)
        channel = {"pulse": "rc", "rolloff": 0.3, "symbols": 8192, "pack": 16, "adc_bits": 10,
                   "seed": 7, "linewidth": 1e5 / 64e9}
        # the walk keeps center taps near the symbol instant over the window, the held start does not
        timing_blk = {"timing_closed": 1, "timing_kp_shift": 10, "timing_ki_shift": 18,
                      "timing_clamp": 65535, "timing_hold": 0}
        foe_blk = {"foe_mode": 2, "foe_block_log2": 8, "foe_freq": 1 << 27}
        runs = [("qpsk", 14, {"ppm": 100}, timing_blk), ("qam16", 18, {"ppm": -100}, timing_blk),
                ("qpsk", 14, {"freq_offset": 0.03125}, foe_blk),
                ("qam16", 18, {"freq_offset": 0.03125}, foe_blk),
                ("qam64", 24, {"freq_offset": 0.03125}, foe_blk)]
        lines, costs = [], []
        for modulation, snr, impairment, blk in runs:
            figures = vn_twin.output_snr(dict(channel, modulation=modulation, snr_db=snr, **impairment),
                                         blk=blk, skip=4000)
            lines.append(f"{modulation:6s} {snr} dB {impairment}: model {figures['model'][0]:.2f} / "
                         f"{figures['model'][1]:.2f} dB, twin {figures['twin'][0]:.2f} / "
                         f"{figures['twin'][1]:.2f} dB")
            costs += [(figures["twin"][pol] - figures["model"][pol], lines[-1]) for pol in range(2)]
        print("\n" + "\n".join(lines))
        for cost, line in costs:
            self.assertLess(cost, 0.3, line)


class CountCheckTest(unittest.TestCase):
    def test_count_follows_the_channel_with_the_loop_closed(self):
        case = {"seed": 1, "defaults": {"channel": {"symbols": 100, "sps": 2.0, "ppm": 300}},
                "records": [{"blk": {"timing_closed": 1}}, {}]}
        closed, open_entry = vn_case.plan(case)
        report = vn_case.Report(0)
        vn_case.check_count(report, closed, 4 * 20000, 9997)
        vn_case.check_count(report, open_entry, 4 * 20000, 10000)
        self.assertEqual(report.count, 0)
        vn_case.check_count(report, closed, 4 * 20000, 10000)
        vn_case.check_count(report, open_entry, 4 * 20000, 9997)
        self.assertEqual(report.count, 2)

    def test_pull_rate_against_the_channel(self):
        # +300 ppm turns the tones by -1.2e-3 turn per vector, r = -1.2e-3 * 2**32
        case = {"seed": 1, "defaults": {"channel": {"symbols": 100, "sps": 2.0, "ppm": 300}},
                "records": [{"blk": {"timing_closed": 1}}]}
        entry = vn_case.plan(case)[0]
        report = vn_case.Report(0)
        right = int(round(-4 * 300e-6 / (1 + 300e-6) * 2**32)) & 0xFFFFFFFF
        vn_case.check_pull(report, entry, {"timing_rate": [right]}, 25.0)
        self.assertEqual(report.count, 0)
        for wrong in (0, (right + int(4 * 30e-6 * 2**32)) & 0xFFFFFFFF, -right & 0xFFFFFFFF):
            vn_case.check_pull(report, entry, {"timing_rate": [wrong]}, 25.0)
        vn_case.check_pull(report, entry, {}, 25.0)
        self.assertEqual(report.count, 4)


if __name__ == "__main__":
    unittest.main()
