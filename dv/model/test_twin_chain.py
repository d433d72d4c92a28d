import os
import shutil
import tempfile
import unittest

import numpy as np

import vn_case
import vn_channel
import vn_config
import vn_foe
import vn_ingest
import vn_model
import vn_snr
import vn_twin
import vn_twin_acq
import vn_twin_chain
import vn_targets
import vn_vectors

CHANNEL = {"modulation": "qam16", "snr_db": 24, "symbols": 8000, "sps": 2.0, "prbs_x": "prbs23",
           "prbs_y": "prbs31", "pol_theta": 0.4, "pol_phi": 0.3, "dgd": 0.2, "seed": 5}
# CMA for the first 12 updates, then radius-directed from a commit, the frequency word open
BLOCK = {"phases": 32, "bps_window": 33, "adapt_mode": 1, "adapt_interval": 88, "adapt_guard_updates": 0,
         "adapt_mu_cma_shift": 3, "adapt_mu_rde_shift": 3, "adapt_mu_mimo_shift": 9, "foe_mode": 0}
RDE_COMMIT = 12 * 88


def record(channel, blk, commits=()):
    generated = vn_channel.generate(channel)
    data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], 8)
    rec = vn_config.rec_settings({"sps": channel["sps"], "modulation": channel["modulation"],
                                  "prbs_x": channel["prbs_x"], "prbs_y": channel["prbs_y"],
                                  "adc_bits": generated["adc_bits"], "pack": 8})
    sets = [vn_config.blk_settings(None, blk)]
    for _, change in commits:
        sets.append(vn_config.blk_settings(sets[-1], change))
    return (vn_model.Record(data, rec, 1, sets, [None] * len(sets), [vidx for vidx, _ in commits]),
            generated["sent"])


def reference_cma(x, data_vectors, blk, modulation):
    # butterfly CMA of the adaptation section with the first stage frozen at center taps, written
    # apart from the model: one slot per data vector, sums over K vectors, increments applied
    # D = 96 vectors after the interval end and kept only when the butterfly input reaches m + 98
    level = {"qam16": 916, "qam64": 447}[modulation]
    energy = {"qam16": 13.2, "qam64": 58.0}[modulation] * level**2
    X = 2 * (x[0] + 1j * x[1])
    Y = 2 * (x[2] + 1j * x[3])
    pad = np.zeros(vn_twin.BFLY_TAPS)
    X = np.concatenate([pad, X, pad])
    Y = np.concatenate([pad, Y, pad])
    taps = np.zeros((2, 2, vn_twin.BFLY_TAPS), dtype=complex)
    taps[0, 0, vn_twin.BFLY_CENTER] = 1.0
    taps[1, 1, vn_twin.BFLY_CENTER] = 1.0
    interval = max(blk["adapt_interval"], 88)
    lag = vn_twin.BFLY_TAPS + vn_twin.BFLY_CENTER - np.arange(vn_twin.BFLY_TAPS)
    sums = np.zeros_like(taps)
    pending = []
    for v in range(data_vectors):
        while pending and pending[0][0] <= v:
            taps += pending.pop(0)[1]
        n = 8 * v + 2 * (v % 4)
        wx, wy = X[n + lag], Y[n + lag]
        y = taps[:, 0] @ wx + taps[:, 1] @ wy
        e = y * (energy - np.abs(y) ** 2) / 2**23
        sums[:, 0] += e[:, None] * np.conj(wx)[None, :]
        sums[:, 1] += e[:, None] * np.conj(wy)[None, :]
        if (v + 1) % interval == 0:
            if v + 98 <= data_vectors + 9:
                pending.append((v + 96, sums / 2.0 ** (blk["adapt_mu_cma_shift"] + 30)))
            sums = np.zeros_like(taps)
    for _, increment in pending:
        taps += increment
    return taps


class TwinChainTest(unittest.TestCase):
    def test_alignment_finds_swap_delay_and_quarter_turn(self):
        rng = np.random.default_rng(4)
        sent = (2 * rng.integers(0, 4, (2, 6000)) - 3) + 1j * (2 * rng.integers(0, 4, (2, 6000)) - 3)
        received = np.stack([1j * np.roll(sent[1], 9), np.roll(sent[0], -5)])
        received += 0.1 * (rng.normal(size=received.shape) + 1j * rng.normal(size=received.shape))
        figures, alignment = vn_snr.output_snr(received, sent, 100, 5900)
        self.assertEqual([(q, delay) for _, q, delay in alignment], [(1, 9), (0, -5)])
        expected = 10 * np.log10(10 / 0.02)
        for value in figures:
            self.assertAlmostEqual(value, expected, delta=0.3)

    def test_open_loops_match_the_first_twin(self):
        # with both loops open the chain twin must reduce to the twin it extends
        rec, _ = record(dict(CHANNEL, symbols=3000), BLOCK)
        first = vn_twin.Twin().run(rec)
        chain = vn_twin_chain.ChainTwin().run(rec)
        self.assertLess(np.max(np.abs(first - chain)), 1e-6)

    def test_butterfly_cma_follows_the_adaptation_section(self):
        # the twin's butterfly registers after a CMA record against the reference above
        channel = {"modulation": "qam16", "snr_db": 30, "symbols": 3600, "sps": 2.0, "prbs_x": "prbs23",
                   "prbs_y": "prbs31", "pol_theta": 0.7, "pol_phi": 0.4, "pol_theta_out": 0.3, "seed": 3}
        blk = {"adapt_mode": 1, "adapt_interval": 88, "adapt_mu_cma_shift": 3, "adapt_mimo_frozen": 1,
               "adapt_guard_updates": 0, "phases": 32, "bps_window": 33}
        rec, _ = record(channel, blk)
        twin = vn_twin_chain.ChainTwin()
        twin.run(rec)
        samples, _ = vn_ingest.unpack(rec.data, int(rec.rec_cfg["pack"]), rec.rec_cfg["adc_bits"])
        x, outputs = vn_twin.resample(vn_twin.antialias(samples.astype(float), rec.rec_cfg["ratio"]),
                                      rec.rec_cfg["ratio"])
        self.assertEqual(outputs % 8, 0)
        expected = reference_cma(x, outputs // 8, rec.blk_sets[0], channel["modulation"])
        got = twin.bfly.reshape(2, 2, -1)
        self.assertGreater(np.max(np.abs(expected[:, :, 15] - [[1, 0], [0, 1]])), 0.05)
        self.assertLess(np.max(np.abs(got - expected)), 1e-7)

    def test_adaptation_follows_the_model(self):
        # a record that the bit-exact model acquires: the twin must end within 0.3 dB of it
        rec, sent = record(CHANNEL, BLOCK, [(RDE_COMMIT, {"adapt_mode": 2})])
        model = vn_twin.model_symbols(vn_model.Model().run(rec))
        twin = vn_twin_chain.ChainTwin().run(rec)
        start, stop = 6000, 8000 - vn_snr.SEARCH
        model_snr, _ = vn_snr.output_snr(model, sent, start, stop)
        twin_snr, _ = vn_snr.output_snr(twin, sent, start, stop)
        for value in model_snr:
            self.assertGreater(value, 12.0)
        for got, want in zip(model_snr, twin_snr):
            self.assertAlmostEqual(got, want, delta=0.3)

    def test_frequency_loop_in_steps_is_the_loop_in_one_pass(self):
        # the loop carried across growing prefixes must give what one pass over the whole output
        # gives, and the phase it reports must undo the derotation
        rng = np.random.default_rng(6)
        levels = 916 * ((2 * rng.integers(0, 4, (2, 800)) - 3) + 1j * (2 * rng.integers(0, 4, (2, 800)) - 3))
        sym = levels * np.exp(2j * np.pi * 0.01 * np.arange(800))[None, :]
        blk = vn_config.blk_settings(None, {"foe_mode": 2, "foe_block_log2": 4})
        whole = vn_twin.frequency_loop(sym, blk, 1)
        loop = vn_twin_chain.FrequencyLoop(blk, 1)
        for end in (100, 104, 400, 800):
            out, turn = loop.extend(sym[:, :end])
        self.assertLess(np.max(np.abs(out - whole)), 1e-6)
        self.assertLess(np.max(np.abs(out * np.exp(1j * turn)[None, :] - sym)), 1e-6)
        with self.assertRaises(ValueError):
            loop.extend(sym[:, :800] * 1j)

    def test_frequency_loop_follows_a_commit_as_the_model_does(self):
        # the coarse estimate of the twin against the bit-exact frequency unit in mode 2, with a
        # commit that reloads the start word and drops the results in flight
        rng = np.random.default_rng(8)
        count, commit = 240, 96
        parts = 2 * rng.integers(0, 4, (2, 2, 4 * count)) - 3
        levels = 916 * (parts[0] + 1j * parts[1])
        sym = np.round(levels * np.exp(2j * np.pi * 0.01 * np.arange(4 * count))[None, :])
        sets = [vn_config.blk_settings(None, {"foe_mode": 2, "foe_block_log2": 4}),
                vn_config.blk_settings(None, {"foe_mode": 2, "foe_block_log2": 4, "foe_freq": 1 << 25})]
        vin = vn_vectors.Vectors(count, sym=np.stack([sym.real, sym.imag], axis=-1).astype(np.int64)
                                 .reshape(2, count, 4, 2).transpose(1, 0, 2, 3))
        vin.side["sor"][0] = 1
        vin.side["nvalid"][:] = 8
        vin.side["commit"][commit] = 1
        ctx = {"blk_sets": sets, "rec_cfg": {"modulation": 1}}
        model = vn_foe.Foe().process(vin, ctx).data["freq"] / 2.0**32
        loop = vn_twin_chain.FrequencyLoop(sets[0], 1, sets, [commit])
        _, turn = loop.extend(sym)
        twin = (turn[1::4] - turn[0::4]) / (2 * np.pi)

        # the first block after the commit ends at vector commit + 15, and its result lands D_foe later
        reload = slice(commit, commit + 16 + vn_foe.DELAY - 1)
        self.assertTrue(np.all(model[reload] == 2.0**-7))
        self.assertLess(np.max(np.abs(twin[reload] - 2.0**-7)), 1e-9)
        self.assertLess(np.max(np.abs(model[commit - 20:commit] - 0.01)), 1e-4)
        self.assertLess(np.max(np.abs(model - twin)), 1e-4)
        self.assertLess(abs(twin[-1] - 0.01), 1e-4)

    def test_lock_point_is_the_start_of_the_last_locked_run(self):
        symbol = np.arange(6) * 4
        lock = np.array([[0, 0], [1, 1], [1, 0], [1, 1], [1, 1], [1, 1]], dtype=bool)
        self.assertEqual(vn_targets.first_lock({"symbol": symbol, "lock": lock}), 12)
        self.assertEqual(vn_targets.first_lock({"symbol": symbol, "lock": np.ones((6, 2), dtype=bool)}), 0)
        lock[-1, 1] = False
        self.assertIsNone(vn_targets.first_lock({"symbol": symbol, "lock": lock}))

    def test_accuracy_records_use_the_acquisition_settings(self):
        # the accuracy records run the block with the settings of the acquisition draws of their
        # format, which is also what the twin is given
        entries = vn_case.plan(vn_targets.accuracy_case())
        for entry, (modulation, _) in zip(entries, vn_targets.POINTS):
            expected = vn_config.blk_settings(None, vn_targets.block_settings(modulation))
            self.assertEqual(entry["channel"]["modulation"], modulation)
            self.assertEqual(entry["blk"], expected)
            self.assertTrue(vn_config.blk_valid(entry["blk"]))
            self.assertEqual(vn_targets.twin_settings(entry["blk"], modulation)["acq_taps"], expected["acq_bfly_taps"])

    def test_records_program_the_twin_stage0_and_blind_loop(self):
        # register fields mapped back give the twin's own defaults, to the registers' resolution
        for modulation in ("qam16", "qam64"):
            blk = vn_config.blk_settings(None, vn_targets.block_settings(modulation))
            settings = vn_targets.twin_settings(blk, modulation)
            self.assertEqual(blk["cal_enable"], 1)
            self.assertEqual(settings["cal"], 1)
            # the block loads the nearer candidate on the first attempt, and the records take six
            # imbalance blocks to fit the time budget of the acquisition controller
            self.assertEqual(settings["alias_zero"], 0)
            self.assertEqual(settings["cal_iq_blocks"], blk["cal_iq_blocks"])
            for name, resolution in (("cal_hold", 0), ("cal_block_log2", 0), ("cal_blocks", 0),
                                     ("cal_iq_log2", 0), ("cal_iq_shift", 0),
                                     ("cal_tone_min", 2**-13), ("alias_skew", 2**-9), ("alias_eye", 2e-3),
                                     ("blind_interval", 0), ("blind_delay", 0)):
                self.assertLessEqual(abs(settings[name] - vn_twin_acq.DEFAULTS[name]), resolution, (modulation, name))
        self.assertEqual(vn_targets.block_settings("qam16")["cal_alias_eye"], 1639)
        self.assertEqual(vn_targets.block_settings("qam64")["cal_alias_eye"], 390)

    def test_readout_decodes_the_stage0_and_loop_registers(self):
        # register words written from chosen values, decoded against the channel's settings
        entry = vn_case.plan(vn_targets.random_case(3))[0]
        channel = entry["channel"]
        true_skew, true_cross, true_gain = vn_twin_acq.vn_twin_cal.channel_inverse(channel)
        read = [-0.3125, 0.25]
        folder = tempfile.mkdtemp()
        try:
            with open(os.path.join(folder, "result_0_adapt.txt"), "w") as handle:
                handle.write("adapt_status 0x%08x\n" % (4 << 8 | 2 << 12))
                handle.write("adapt_measure %d\n" % (100 << 12 | 1600))
                # X a candidate loaded at its read, Y a candidate flipped, alias index 1
                handle.write("cal_status 0x%08x\n" % (1 | 1 << 3 | 1 << 4 | 1 << 6 | 1 << 8))
                handle.write("cal_skew 0x%08x\n" % ((int(read[0] * 2**16) & 0xFFFF) | int(read[1] * 2**16) << 16))
                handle.write("cal_x 0x%08x\n" % ((-2048 & 0xFFFF) | 18432 << 16))
                handle.write("cal_y 0x%08x\n" % (1024 | 16384 << 16))
            with open(os.path.join(folder, "result_0_loops.txt"), "w") as handle:
                word = int(round((channel["freq_offset"] + 1e-3) * 2**32)) & 0xFFFFFFFF
                handle.write("foe_est 0x%08x\n" % word)
            view = vn_targets.readout(folder, entry)
        finally:
            shutil.rmtree(folder)
        self.assertEqual(view["skew_read"], read)
        self.assertEqual(view["skew_loaded"], [-0.3125, -0.75])
        self.assertEqual((view["stage"], view["attempts"], view["alias"]), (4, 3, 1))
        self.assertEqual(view["cross"], [-0.125, 0.0625])
        self.assertEqual(view["gain"], [1.125, 1.0])
        self.assertAlmostEqual(view["cross_error"][0], -0.125 - true_cross[0])
        self.assertAlmostEqual(view["gain_error"][1], 1.0 / true_gain[1] - 1)
        self.assertAlmostEqual(view["read_error"][1], (0.25 - true_skew[1] + 0.5) % 1.0 - 0.5)
        self.assertAlmostEqual(view["freq_error"], 1e-3, places=8)
        self.assertEqual(channel["modulation"], "qam64")
        self.assertAlmostEqual(view["eye"], 100 * 2**15 / 1600 / 447**2)

    def test_acquisition_cases_repeat(self):
        self.assertEqual(vn_targets.random_case(17), vn_targets.random_case(17))
        self.assertNotEqual(vn_targets.random_case(17), vn_targets.random_case(18))


if __name__ == "__main__":
    unittest.main()
