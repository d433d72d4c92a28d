import unittest

import numpy as np

import vn_channel
import vn_config
import vn_model
import vn_resampler
import vn_twin
import vn_twin_timing

# the records of test_loops.TwinTest
CHANNEL = {"pulse": "rc", "rolloff": 0.3, "symbols": 8192, "pack": 16, "adc_bits": 10, "seed": 7,
           "linewidth": 1e5 / 64e9}
TIMING = {"timing_closed": 1, "timing_kp_shift": 10, "timing_ki_shift": 18, "timing_clamp": 65535}
COARSE = {"foe_mode": 2, "foe_block_log2": 8, "foe_freq": 1 << 27}
FIRST = 4000


def weighed_alike(entries):
    # power-of-two scale that puts the widest part between 2**14 and 2**15, as norm16 does
    top = max(np.max(np.abs(entries.real)), np.max(np.abs(entries.imag)))
    return entries if top == 0 else entries * 2.0 ** (14 - np.floor(np.log2(top)))


class SpecifiedLoop(vn_twin_timing.Loop):
    # the twin's loop with the pull-in of the specification: sub-blocks weighed alike, handover at
    # P + 63 with the target held for 16 vectors, and each vector measured on the smoother before it.
    # A subclass can turn each of the three back to the twin's way.
    late = True
    previous = True
    alike = True

    def __init__(self, step, blk):
        super().__init__(step, blk)
        self.before = self.smooth
        self.handover = self.pull + vn_resampler.HANDOVER if self.late else self.pull - 1
        self.hold = vn_resampler.HOLD if self.late else 1

    def phase(self):
        smooth = self.before if self.previous else self.smooth
        return vn_twin_timing.turns(np.sum(self.weights * smooth * np.conj(self.reference)))

    def update(self, tone):
        n = self.vector
        self.vector += 1
        self.before = self.smooth
        self.smooth = self.smooth * (1 - 2.0 ** -self.cfg["timing_smooth_shift"]) + tone
        if n < self.pull:
            self.collect(n, tone)
        if n < self.handover:
            return 0.0
        if n == self.handover:
            now = self.phase()
            predicted = self.rate * (n + 1 - self.late - 2 ** self.cfg["timing_smooth_shift"])
            self.target = now + np.round(predicted - now)
            self.integ = self.limit(-self.rate * self.step / 4)
            return self.integ
        if n < self.handover + self.hold:
            return self.integ

        ramp = 2.0 ** -self.cfg["timing_ramp_shift"]
        self.target += min(max(self.cfg["timing_target"] - self.target, -ramp), ramp)
        error = (self.target - self.phase() + 0.5) % 1.0 - 0.5
        self.errors.append(error)
        self.integ = self.limit(self.integ + error * self.ki)
        return self.limit(error * self.kp + self.integ)

    def collect(self, n, tone):
        self.block += tone
        if (n + 1) % self.sub:
            return
        self.sums.append(weighed_alike(self.block) if self.alike else self.block)
        self.block = np.zeros(len(vn_twin_timing.PAIRS), dtype=complex)
        if n + 1 < self.pull:
            return

        lag = self.cfg["timing_pull_lag"]
        sums = np.array(self.sums)
        lagged = np.sum(self.weights[None, :] * sums[lag:] * np.conj(sums[:-lag]))
        self.rate = vn_twin_timing.turns(lagged) / (lag * self.sub)
        centers = np.arange(len(sums)) * self.sub + (self.sub - 1) / 2
        self.reference = np.sum(sums * np.exp(-2j * np.pi * self.rate * centers)[:, None], axis=0)


def only(**flags):
    # the twin's loop with one deviation of the specification
    twin_way = {"late": False, "previous": False, "alike": False}
    return type("OneDeviation", (SpecifiedLoop,), dict(twin_way, **flags))


def record_of(modulation, snr_db, impairment, blk, **channel):
    channel = vn_channel.settings(dict(CHANNEL, modulation=modulation, snr_db=snr_db, **impairment, **channel))
    generated = vn_channel.generate(channel)
    data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], int(channel["pack"]))
    rec = vn_config.rec_settings({"sps": channel["sps"], "modulation": modulation, "prbs_x": channel["prbs_x"],
                                  "prbs_y": channel["prbs_y"], "adc_bits": generated["adc_bits"],
                                  "pack": int(channel["pack"])})
    record = vn_model.Record(data, rec, vn_config.COEF_INIT["center"], [vn_config.blk_settings(None, blk)], [None])
    return record, generated["sent"], channel["sps"] * (1 + channel["ppm"] * 1e-6)


def window_snr(received, sent, first, last):
    # data-aided, one complex gain over symbols first to last - 1
    figures = []
    for pol in range(2):
        y = received[pol, first:last]
        s = sent[pol, first:last]
        gain = np.vdot(s, y) / np.vdot(s, s)
        figures.append(10 * np.log10(np.mean(np.abs(gain * s) ** 2) / np.mean(np.abs(y - gain * s) ** 2)))
    return np.array(figures)


def twin_with(record, loop=None, timing=None):
    # the twin with another timing loop class, or with the resampler output replaced
    saved = vn_twin_timing.Loop, vn_twin_timing.timing_loop
    if loop is not None:
        vn_twin_timing.Loop = loop
    if timing is not None:
        vn_twin_timing.timing_loop = lambda *args, **kwargs: timing
    try:
        return vn_twin.Twin().run(record)
    finally:
        vn_twin_timing.Loop, vn_twin_timing.timing_loop = saved


def twin_timing(record, true_ratio, loop):
    cfg = record.rec_cfg
    filtered = vn_twin.front_end(record.data, cfg)
    saved = vn_twin_timing.Loop
    vn_twin_timing.Loop = loop
    try:
        trace = {}
        vn_twin_timing.timing_loop(filtered, cfg["ratio"], record.blk_sets[0], trace=trace)
    finally:
        vn_twin_timing.Loop = saved
    return trace["starts"] / true_ratio - 4 * np.arange(len(trace["starts"]))


def model_run(record, true_ratio):
    result = vn_model.Model().run(record)
    vec = result.streams["rs"]
    data = vec.side["flush"] == 0
    starts = np.concatenate([[0], np.cumsum(8 * vec.data["step"][data].astype(float))[:-1]]) / 2**28
    return result, vn_twin.model_symbols(result), starts / true_ratio - 4 * np.arange(len(starts))


class TimingGapTest(unittest.TestCase):
    def test_handover_sets_the_sampling_phase(self):
        # qpsk at 14 dB and 100 ppm: with the pull-in of the specification the twin takes the
        # model's timing and output SNR, and the model's resampler output gives the model's figure
        # in the twin's chain
        record, sent, true_ratio = record_of("qpsk", 14, {"ppm": 100}, TIMING)
        result, model, model_timing = model_run(record, true_ratio)
        twin = vn_twin.Twin().run(record)
        specified = twin_with(record, loop=SpecifiedLoop)
        vec = result.streams["rs"]
        data = vec.side["flush"] == 0
        samples = vec.data["samp"][data].transpose(1, 0, 2).reshape(4, -1).astype(float)
        crossed = twin_with(record, timing=(samples, int(np.sum(vec.side["nvalid"][data]))))
        twin_timing_now = twin_timing(record, true_ratio, vn_twin_timing.Loop)
        specified_timing = twin_timing(record, true_ratio, SpecifiedLoop)

        last = sent.shape[1]
        lines = []
        for first, stop in ((FIRST, last - FIRST), (FIRST, last - 64)):
            figures = {name: window_snr(out, sent, first, stop)
                       for name, out in (("model", model), ("twin", twin), ("specified", specified),
                                         ("crossed", crossed))}
            lines.append(f"symbols {first} to {stop}: model {figures['model'][0]:.2f} / {figures['model'][1]:.2f}, "
                         f"twin {figures['twin'][0]:.2f} / {figures['twin'][1]:.2f}, twin with the specified "
                         f"pull-in {figures['specified'][0]:.2f} / {figures['specified'][1]:.2f}, model "
                         f"resampler in the twin {figures['crossed'][0]:.2f} / {figures['crossed'][1]:.2f} dB")
            self.assertTrue(np.all(np.abs(figures["specified"] - figures["model"]) < 0.1), lines[-1])
            self.assertTrue(np.all(np.abs(figures["crossed"] - figures["model"]) < 0.05), lines[-1])
        vectors = min(len(model_timing), len(specified_timing)) - 1
        spread = np.max(np.abs(model_timing[:vectors] - specified_timing[:vectors]))
        lines.append(f"timing at symbol 4096: model {model_timing[1024]:+.4f}, twin {twin_timing_now[1024]:+.4f}, "
                     f"specified {specified_timing[1024]:+.4f} symbol; model against specified at most {spread:.4f}")
        print("\n" + "\n".join(lines))
        self.assertLess(spread, 0.01, lines[-1])

    def test_each_deviation_alone(self):
        # of the three deviations only the late handover moves the twin by more than 0.1 dB
        record, sent, _ = record_of("qpsk", 14, {"ppm": 100}, TIMING)
        twin = window_snr(vn_twin.Twin().run(record), sent, FIRST, sent.shape[1] - 64)
        lines = [f"twin {twin[0]:.2f} / {twin[1]:.2f} dB"]
        for name in ("late", "previous", "alike"):
            out = twin_with(record, loop=only(**{name: True}))
            figures = window_snr(out, sent, FIRST, sent.shape[1] - 64)
            lines.append(f"{name}: {figures[0]:.2f} / {figures[1]:.2f} dB")
            moved = np.all(np.abs(figures - twin) > 0.1)
            self.assertEqual(moved, name == "late", lines[-1])
        print(f"\nsymbols {FIRST} to {sent.shape[1] - 64}, " + ", ".join(lines))

    def test_pull_in_result_loaded(self):
        # the twin's rate and reference loaded into the model at the end of the pull-in leave the
        # model's figure where it was
        record, sent, true_ratio = record_of("qpsk", 14, {"ppm": 100}, TIMING)
        _, model, _ = model_run(record, true_ratio)
        loops = []

        class Kept(vn_twin_timing.Loop):
            def __init__(self, step, blk):
                super().__init__(step, blk)
                loops.append(self)

        twin_with(record, loop=Kept)
        rate = int(round(loops[0].rate * 2**32))
        parts = np.concatenate([loops[0].reference.real, loops[0].reference.imag])
        reference = vn_resampler.norm16(np.round(weighed_alike(parts)).astype(np.int64))
        original = vn_resampler.PullIn.form_reference
        own = []

        def loaded(loop):
            original(loop)
            own.append(loop.rate)
            loop.rate = rate
            loop.reference = reference

        vn_resampler.PullIn.form_reference = loaded
        try:
            _, swapped, _ = model_run(record, true_ratio)
        finally:
            vn_resampler.PullIn.form_reference = original
        last = sent.shape[1] - 64
        before, after = window_snr(model, sent, FIRST, last), window_snr(swapped, sent, FIRST, last)
        line = (f"rate {own[0] / 2**32:.4e} against the twin's {loops[0].rate:.4e} turn per vector, symbols "
                f"{FIRST} to {last}: model {before[0]:.2f} / {before[1]:.2f}, with the twin's pull-in "
                f"{after[0]:.2f} / {after[1]:.2f} dB")
        print("\n" + line)
        self.assertTrue(np.all(np.abs(after - before) < 0.05), line)

    def test_window_of_twin_test(self):
        # output_snr leaves out skip symbols at both ends, so TwinTest measures symbols 4000 to 4191
        # only. Over the rest of the record the 16-QAM figures of both show the carrier lost.
        record, sent, true_ratio = record_of("qam16", 18, {"ppm": -100}, TIMING)
        figures = vn_twin.output_snr(dict(CHANNEL, modulation="qam16", snr_db=18, ppm=-100), blk=TIMING, skip=FIRST)
        _, model, model_timing = model_run(record, true_ratio)
        twin = vn_twin.Twin().run(record)
        twin_timing_now = twin_timing(record, true_ratio, vn_twin_timing.Loop)
        last = sent.shape[1]
        narrow = [window_snr(out, sent, FIRST, last - FIRST) for out in (model, twin)]
        wide = [window_snr(out, sent, FIRST, last - 64) for out in (model, twin)]

        # first block of 512 symbols below 10 dB, and the timing from the handover on
        lost = [next(first for first in range(0, last - 511, 512)
                     if np.min(window_snr(out, sent, first, first + 512)) < 10) for out in (model, twin)]
        handover = 8 * 64 + vn_resampler.HANDOVER
        quarter = [np.angle(np.vdot(sent[pol, FIRST:last - FIRST], twin[pol, FIRST:last - FIRST])) / (np.pi / 2)
                   for pol in range(2)]
        spans = [(np.min(timing[handover:-1]), np.max(timing[handover:-1]))
                 for timing in (model_timing, twin_timing_now)]
        line = (f"symbols {FIRST} to {last - FIRST}: model {narrow[0][0]:.2f} / {narrow[0][1]:.2f}, twin "
                f"{narrow[1][0]:.2f} / {narrow[1][1]:.2f} dB; symbols {FIRST} to {last - 64}: model "
                f"{wide[0][0]:.2f} / {wide[0][1]:.2f}, twin {wide[1][0]:.2f} / {wide[1][1]:.2f} dB; first "
                f"block of 512 below 10 dB from symbol {lost[0]} (model) and {lost[1]} (twin); timing from "
                f"vector {handover} on {spans[0][0]:+.3f} to {spans[0][1]:+.3f} (model) and {spans[1][0]:+.3f} "
                f"to {spans[1][1]:+.3f} symbol (twin); phase of the twin's gain over symbols {FIRST} to "
                f"{last - FIRST} " + " / ".join(f"{turn:+.2f}" for turn in quarter) + " quarter turn")
        print("\n" + line)
        self.assertTrue(np.allclose(figures["model"], narrow[0]) and np.allclose(figures["twin"], narrow[1]), line)

    def test_symbol_instant_target(self):
        # with the target at the start phase (the symbol instant here), a walk that ends inside the
        # record and the figures taken after it, the loops cost the model less than the bound of
        # TwinTest
        lines, costs = [], []
        for modulation, snr_db, ppm in (("qpsk", 14, 100), ("qam16", 18, -100)):
            blk = dict(TIMING, timing_target=0, timing_ramp_shift=12)
            record, sent, true_ratio = record_of(modulation, snr_db, {"ppm": ppm}, blk, symbols=16384)
            _, model, _ = model_run(record, true_ratio)
            twin = vn_twin.Twin().run(record)
            specified = twin_with(record, loop=SpecifiedLoop)
            stop = sent.shape[1] - 64
            figures = [window_snr(out, sent, 8000, stop) for out in (model, twin, specified)]
            lines.append(f"{modulation} {snr_db} dB {ppm:+d} ppm, symbols 8000 to {stop}: model "
                         f"{figures[0][0]:.2f} / {figures[0][1]:.2f}, twin {figures[1][0]:.2f} / "
                         f"{figures[1][1]:.2f}, twin with the specified pull-in {figures[2][0]:.2f} / "
                         f"{figures[2][1]:.2f} dB")
            costs += [(figures[1][pol] - figures[0][pol], lines[-1]) for pol in range(2)]
        print("\n" + "\n".join(lines))
        for cost, line in costs:
            self.assertLess(cost, 0.3, line)


class FrequencyGapTest(unittest.TestCase):
    def test_words_agree_and_the_exact_word_holds(self):
        # 64-QAM at 24 dB from a start at the offset: the model's word and the twin's agree at
        # every vector, and with the offset as a fixed word both hold the carrier
        record, sent, _ = record_of("qam64", 24, {"freq_offset": 0.03125}, COARSE)
        result = vn_model.Model().run(record)
        foe = result.streams["foe"]
        data = (foe.side["flush"] == 0) & (foe.side["leadin"] == 0)
        model_words = np.array([vn_twin.signed_turns(word) for word in foe.data["freq"][data]])

        seen = {}
        original = vn_twin.frequency_loop

        def spy(sym, blk, modulation):
            loop = vn_twin.FrequencyLoop(blk, modulation)
            out, turn = loop.extend(sym)
            seen["turn"] = turn
            return out

        vn_twin.frequency_loop = spy
        try:
            twin = vn_twin.Twin().run(record)
        finally:
            vn_twin.frequency_loop = original
        turn = seen["turn"].reshape(-1, 4)
        twin_words = ((turn[:, 1] - turn[:, 0]) / (2 * np.pi) + 0.5) % 1.0 - 0.5
        vectors = min(len(model_words), len(twin_words))
        difference = np.max(np.abs(model_words[:vectors] - twin_words[:vectors]))
        last = sent.shape[1]
        coarse = [window_snr(out, sent, FIRST, last - 64) for out in (vn_twin.model_symbols(result), twin)]

        exact, _, _ = record_of("qam64", 24, {"freq_offset": 0.03125}, dict(COARSE, foe_mode=0))
        held = [window_snr(vn_twin.model_symbols(vn_model.Model().run(exact)), sent, FIRST, last - 64),
                window_snr(vn_twin.Twin().run(exact), sent, FIRST, last - 64)]
        first = int(np.flatnonzero(np.diff(model_words[:vectors]))[0]) + 1
        line = (f"words: first estimate (vector {first}) {model_words[first]:.6f} against {twin_words[first]:.6f}, "
                f"last {model_words[vectors - 1]:.6f} against {twin_words[vectors - 1]:.6f}, at most "
                f"{difference:.1e} turn per symbol apart; symbols {FIRST} to {last - 64}: model "
                f"{coarse[0][0]:.2f} / {coarse[0][1]:.2f}, twin {coarse[1][0]:.2f} / {coarse[1][1]:.2f} dB; "
                f"with the exact word model {held[0][0]:.2f} / {held[0][1]:.2f}, twin {held[1][0]:.2f} / "
                f"{held[1][1]:.2f} dB")
        print("\n" + line)
        self.assertLess(difference, 1e-4, line)
        self.assertTrue(np.all(np.abs(held[0] - held[1]) < 0.1), line)


if __name__ == "__main__":
    unittest.main()
