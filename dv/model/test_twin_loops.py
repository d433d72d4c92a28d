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


def twin_timing(record, true_ratio):
    cfg = record.rec_cfg
    filtered = vn_twin.front_end(record.data, cfg)
    trace = {}
    vn_twin_timing.timing_loop(filtered, cfg["ratio"], record.blk_sets[0], trace=trace)
    return trace["starts"] / true_ratio - 4 * np.arange(len(trace["starts"])), trace


def model_run(record, true_ratio):
    result = vn_model.Model().run(record)
    vec = result.streams["rs"]
    data = vec.side["flush"] == 0
    starts = (vec.start + np.concatenate([[0], np.cumsum(8 * vec.data["step"][data].astype(float))[:-1]])) / 2**28
    return result, vn_twin.model_symbols(result), starts / true_ratio - 4 * np.arange(len(starts))


class TimingGapTest(unittest.TestCase):
    def test_model_follows_the_held_twin(self):
        # qpsk at 14 dB and 100 ppm: the model's held timing follows the twin's held loop. With center
        # taps the held timing leaves the symbols half a symbol off, so no figure is compared.
        record, sent, true_ratio = record_of("qpsk", 14, {"ppm": 100}, TIMING)
        result, model, model_timing = model_run(record, true_ratio)
        twin_timing_now, trace = twin_timing(record, true_ratio)
        vectors = min(len(model_timing), len(twin_timing_now)) - 1
        spread = np.max(np.abs(model_timing[:vectors] - twin_timing_now[:vectors]))
        line = (f"timing at symbol 4096: model {model_timing[1024]:+.4f}, twin {twin_timing_now[1024]:+.4f} "
                f"symbol; at most {spread:.4f} apart over {vectors} vectors")
        print("\n" + line)
        self.assertIn("provisional", trace)
        self.assertAlmostEqual(model_timing[0], 0.5, delta=1e-3)
        self.assertLess(spread, 0.01, line)

    def test_window_of_twin_test(self):
        # output_snr leaves out skip symbols at both ends, so TwinTest measures symbols 4000 to 4191
        # only. Over the rest of the record the 16-QAM figures of both show the carrier lost.
        record, sent, true_ratio = record_of("qam16", 18, {"ppm": -100}, TIMING)
        figures = vn_twin.output_snr(dict(CHANNEL, modulation="qam16", snr_db=18, ppm=-100), blk=TIMING, skip=FIRST)
        _, model, model_timing = model_run(record, true_ratio)
        twin = vn_twin.Twin().run(record)
        twin_timing_now, _ = twin_timing(record, true_ratio)
        last = sent.shape[1]
        narrow = [window_snr(out, sent, FIRST, last - FIRST) for out in (model, twin)]
        wide = [window_snr(out, sent, FIRST, last - 64) for out in (model, twin)]

        # first block of 512 symbols below 10 dB, and the timing from the handover on
        lost = [next(first for first in range(0, last - 511, 512)
                     if np.min(window_snr(out, sent, first, first + 512)) < 10) for out in (model, twin)]
        handover = vn_resampler.PullIn(0, record.blk_sets[0]).handover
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
        # the walk (HOLD clear) to a target at the start phase, which the channel's half symbol of
        # delay makes the symbol instant, a walk that ends inside the record and the figures taken
        # after it: the loops cost the model less than the bound of TwinTest
        lines, costs = [], []
        for modulation, snr_db, ppm in (("qpsk", 14, 100), ("qam16", 18, -100)):
            blk = dict(TIMING, timing_target=32768, timing_ramp_shift=12, timing_hold=0)
            record, sent, true_ratio = record_of(modulation, snr_db, {"ppm": ppm}, blk, symbols=16384,
                                                 timing_offset=-0.5)
            _, model, _ = model_run(record, true_ratio)
            twin = vn_twin.Twin().run(record)
            stop = sent.shape[1] - 64
            figures = [window_snr(out, sent, 8000, stop) for out in (model, twin)]
            lines.append(f"{modulation} {snr_db} dB {ppm:+d} ppm, symbols 8000 to {stop}: model "
                         f"{figures[0][0]:.2f} / {figures[0][1]:.2f}, twin {figures[1][0]:.2f} / "
                         f"{figures[1][1]:.2f} dB")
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
