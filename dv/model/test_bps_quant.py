import unittest

import numpy as np

import vn_config
import vn_model
import vn_channel
import vn_twin

# 100 kHz linewidth at 64 GBd and a small constant phase, nothing that needs adaptation
CHANNEL = {"pulse": "rc", "rolloff": 0.3, "symbols": 8192, "pack": 16, "adc_bits": 10, "seed": 7,
           "phase": np.deg2rad(3.0), "linewidth": 1e5 / 64e9}
POINTS = (("qpsk", 24.0), ("qam16", 18.0), ("qam64", 24.0))
SETTINGS = ({"phases": 32, "bps_window": 33}, {"phases": 64, "bps_window": 33})
COST_LIMIT_DB = 0.1


def phase_estimates(channel, blk):
    # unwrapped phase of every data symbol in degrees, X then Y
    channel = vn_channel.settings(channel)
    generated = vn_channel.generate(channel)
    data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], int(channel["pack"]))
    rec = vn_config.rec_settings({"modulation": channel["modulation"], "pack": channel["pack"],
                                  "adc_bits": generated["adc_bits"]})
    record = vn_model.Record(data, rec, 1, [vn_config.blk_settings(None, blk)], [None])
    out = vn_model.Model().run(record).streams["bps"]
    phase = out.data["phase"][out.data_mask()].astype(float) * 360 / 65536
    return (phase + 180) % 360 - 180


class QuantizerTest(unittest.TestCase):
    def test_output_snr_against_twin(self):
        # the distance quantizer may cost at most a small part of the 0.3 dB accuracy budget
        lines = []
        costs = []
        for modulation, snr in POINTS:
            for blk in SETTINGS:
                figures = vn_twin.output_snr(dict(CHANNEL, modulation=modulation, snr_db=snr), blk=blk)
                lines.append(f"{modulation:6s} {snr:4.1f} dB  B {blk['phases']:2d}  model "
                             f"{figures['model'][0]:6.2f} / {figures['model'][1]:6.2f} dB, twin "
                             f"{figures['twin'][0]:6.2f} / {figures['twin'][1]:6.2f} dB (X / Y)")
                costs += [(figures["twin"][pol] - figures["model"][pol], lines[-1]) for pol in range(2)]
        print("\n" + "\n".join(lines))
        for cost, line in costs:
            self.assertLess(cost, COST_LIMIT_DB, msg=line)

    def test_small_constant_phase(self):
        # without noise the estimate must lie within one test phase of the carrier phase; r is an
        # integer at 32 per level unit, about 1.3 degrees at the QPSK radius, so the nearest test
        # phase does not always win
        step = 360 / 256
        for modulation in ("qpsk", "qam16"):
            for degrees in (-5.0, -3.0, -2.0, -1.0, 1.0, 2.0, 3.0, 5.0):
                channel = dict(CHANNEL, modulation=modulation, symbols=1024, linewidth=0.0,
                               phase=np.deg2rad(degrees))
                estimate = phase_estimates(channel, {"phases": 64, "bps_window": 33})
                self.assertTrue(np.all(np.abs(estimate - degrees) <= step),
                                f"{modulation} at {degrees} degrees: estimates "
                                f"{np.unique(np.round(estimate, 3))}")

if __name__ == "__main__":
    unittest.main()
