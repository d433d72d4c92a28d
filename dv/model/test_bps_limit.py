import unittest

import numpy as np

import vn_bps
import vn_channel
import vn_config
import vn_model
import vn_twin

LEVEL_UNIT = 447
CHANNEL = {"modulation": "qam64", "pulse": "rc", "rolloff": 0.3, "symbols": 8192, "sps": 2.0,
           "adc_bits": 10, "pack": 16, "phase": 0.3}
SLIP_BLOCK = 32


def search_input(channel):
    # frequency unit output of the data symbols per polarization, with the word held at 0 so the
    # whole offset reaches the phase search
    channel = vn_channel.settings(channel)
    generated = vn_channel.generate(channel)
    data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], int(channel["pack"]))
    rec = vn_config.rec_settings({"modulation": channel["modulation"], "pack": channel["pack"],
                                  "adc_bits": generated["adc_bits"], "sps": channel["sps"]})
    blk = vn_config.blk_settings(None, {"foe_mode": 0})
    result = vn_model.Model().run(vn_model.Record(data, rec, 1, [blk], [None]))
    foe = result.streams["foe"]
    sym = foe.data["sym"][foe.data_mask()]
    sym = sym.transpose(1, 0, 2, 3).reshape(2, -1, 2)
    return sym, generated["sent"][:, :sym.shape[1]]


def carrier(channel, count):
    return 2 * np.pi * float(channel["freq_offset"]) * np.arange(count) + float(channel["phase"])


def block_search(sym, phases, window):
    count = len(sym)
    estimate = vn_bps.estimates(sym[:, 0], sym[:, 1], 2, np.full(count, phases),
                                np.full(count, vn_bps.half_window(window)), 0, count)
    return estimate, vn_bps.unwrap(estimate, 0, 0)[1]


def exact_search(z, phases, window):
    blk = {"bps_phases": vn_config.PHASES[phases], "bps_window": window}
    removed = vn_twin.phase_search(z, 2, blk, with_phase=True)[1]
    unwrapped = np.round(removed * 256 / (2 * np.pi)).astype(np.int64) & 255
    return unwrapped & 63, unwrapped


def slips(unwrapped, truth):
    # changes of the quarter turn nearest to the tracking error, averaged per block of symbols
    error = np.unwrap(unwrapped * 2 * np.pi / 256) - truth
    blocks = len(error) // SLIP_BLOCK
    quarter = np.round(error[:blocks * SLIP_BLOCK].reshape(blocks, -1).mean(axis=1) / (np.pi / 2))
    return int(np.count_nonzero(np.diff(quarter)))


def apart(first, second):
    # estimates more than one test index apart, modulo a quarter turn
    return np.abs(((first - second + 32) & 63) - 32) > 1


def symbol_snr(z, sent, truth):
    y = z * np.exp(-1j * truth)
    gain = np.vdot(sent, y) / np.vdot(sent, sent)
    return 10 * np.log10(np.mean(np.abs(gain * sent) ** 2) / np.mean(np.abs(y - gain * sent) ** 2))


class MarginalEyeTest(unittest.TestCase):
    # 64-QAM at 17 dB over the band at 2 samples per symbol, 14 dB at the symbol, with 2e-3 turn
    # per symbol left for the phase search, 64 test phases and a window of 33

    def test_distances_against_unquantized(self):
        # the block rounds v and r to 1/32 of the level unit, so the same search on real numbers,
        # fed with the input plus two uniform errors of that size per part, shows how often such
        # roundings move a decision on this eye; the block may move up to half as many again
        rng = np.random.default_rng(5)
        moved = block_apart = count = 0
        model_slips = twin_slips = 0
        lines = []
        for seed in (1, 2, 3):
            channel = dict(CHANNEL, seed=seed, snr_db=17.0, freq_offset=2e-3)
            sym, sent = search_input(channel)
            truth = carrier(channel, sym.shape[1])
            for pol in range(2):
                z = sym[pol, :, 0] + 1j * sym[pol, :, 1]
                self.assertAlmostEqual(symbol_snr(z[64:-64], sent[pol, 64:-64], truth[64:-64]), 14.0, delta=0.5)
                shape = (4, len(z))
                rounding = LEVEL_UNIT / 32 * rng.uniform(-0.5, 0.5, shape)
                nudged = z + rounding[0] + rounding[1] + 1j * (rounding[2] + rounding[3])
                exact, exact_unwrapped = exact_search(z, 64, 33)
                reference = exact_search(nudged, 64, 33)[0]
                estimate, unwrapped = block_search(sym[pol], 64, 33)
                moved += int(np.count_nonzero(apart(reference, exact)))
                block_apart += int(np.count_nonzero(apart(estimate, exact)))
                count += len(z)
                model_slips += slips(unwrapped, truth)
                twin_slips += slips(exact_unwrapped, truth)
                lines.append(f"seed {seed} pol {pol}: apart {np.mean(apart(estimate, exact)):.4f}, "
                             f"rounded input {np.mean(apart(reference, exact)):.4f}, slips "
                             f"{slips(unwrapped, truth)} against {slips(exact_unwrapped, truth)}")
        print("\n" + "\n".join(lines))
        self.assertGreater(moved, 0)
        self.assertLessEqual(block_apart, 1.5 * moved,
                             f"{block_apart / count:.4f} of the decisions apart, {moved / count:.4f} "
                             f"with rounded input")
        self.assertLessEqual(model_slips, 1.25 * twin_slips + 2)


class DriftTest(unittest.TestCase):
    # 64-QAM at 25 dB over the band, 22 dB at the symbol, with a residual frequency of 1.5e-3 and
    # 2e-3 turn per symbol and the default search of 32 test phases and a window of 33

    def test_no_slip_where_unquantized_holds(self):
        held = 0
        lines = []
        for offset in (1.5e-3, 2e-3):
            for seed in (3, 5, 7, 9):
                channel = dict(CHANNEL, seed=seed, snr_db=25.0, freq_offset=offset)
                sym, _ = search_input(channel)
                truth = carrier(channel, sym.shape[1])
                for pol in range(2):
                    z = sym[pol, :, 0] + 1j * sym[pol, :, 1]
                    twin = slips(exact_search(z, 32, 33)[1], truth)
                    model = slips(block_search(sym[pol], 32, 33)[1], truth)
                    lines.append(f"offset {offset} seed {seed} pol {pol}: slips {model}, unquantized {twin}")
                    if twin == 0:
                        held += 1
                        self.assertEqual(model, 0, lines[-1])
        print("\n" + "\n".join(lines))
        self.assertGreaterEqual(held, 12)


if __name__ == "__main__":
    unittest.main()
