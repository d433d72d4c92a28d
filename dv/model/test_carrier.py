import copy
import unittest

import numpy as np

import vn_config
import vn_model
from vn_bps import Bps
from vn_foe import Foe
from vn_vectors import Vectors

LEADIN = 14
RECORD = 700
FLUSH = 12


def butterfly_output(rng, modulation):
    # lead-in, a record with one commit and its flush vectors, and symbols near the grid of the
    # modulation with a slow phase drift
    count = LEADIN + RECORD + FLUSH
    vout = Vectors(count)
    vout.side["leadin"][:LEADIN] = 1
    vout.side["sor"][LEADIN] = 1
    vout.side["commit"][LEADIN + 400] = 1
    vout.side["flush"][LEADIN + RECORD:] = 1
    vout.side["eor"][LEADIN + RECORD - 1] = 1
    vout.side["nvalid"][LEADIN:] = 8
    vout.side["nvalid"][LEADIN + RECORD - 1] = 5
    levels = {0: 2, 1: 4, 2: 8}[modulation]
    unit = {0: 2048, 1: 916, 2: 447}[modulation]
    grid = unit * (2 * rng.integers(0, levels, (count, 2, 4, 2)) - levels + 1)
    turn = np.exp(1j * (0.3 + 0.002 * np.arange(4 * count))).reshape(count, 1, 4)
    points = (grid[..., 0] + 1j * grid[..., 1]) * turn
    noise = rng.normal(0.0, 0.05 * unit, (count, 2, 4, 2))
    sym = np.stack([points.real, points.imag], axis=-1) + noise
    vout.data["sym"] = np.clip(np.round(sym), -8192, 8191).astype(np.int64)
    vout.data["sym"][:LEADIN] = 0
    return vout


def prefix(vout, count):
    head = Vectors(0)
    head.side = {name: value[:count].copy() for name, value in vout.side.items()}
    head.data = {name: value[:count].copy() for name, value in vout.data.items()}
    return head


class CarrierTest(unittest.TestCase):
    # the carrier state extended step by step against the frequency unit and the phase search run
    # from the record start over every prefix
    def check(self, modulation, phases, window, seed):
        rng = np.random.default_rng(seed)
        vout = butterfly_output(rng, modulation)
        first = vn_config.blk_settings(overrides={"foe_mode": 2, "foe_block_log2": 4, "foe_freq": 0x00C00000,
                                                  "phases": phases[0], "bps_window": window[0]})
        second = vn_config.blk_settings(first, {"phases": phases[1], "bps_window": window[1]})
        ctx = {"rec_cfg": vn_config.rec_settings({"modulation": modulation}), "coef_init": 1,
               "blk_sets": [first, second], "host_coef": [None, None]}

        # a frequency unit with state from an earlier record
        foe = Foe()
        foe.process(butterfly_output(rng, modulation), ctx)
        before = copy.deepcopy(foe)
        carrier = vn_model.Carrier(foe, vout, ctx)

        count = 0
        steps = 0
        while count < len(vout):
            count = min(len(vout), count + int(rng.integers(1, 120)))
            carrier.extend(vout, count, ctx)
            head = prefix(vout, count)
            foe_out = copy.deepcopy(before).process(head, ctx)
            bps_out = Bps().process(foe_out, ctx)
            np.testing.assert_array_equal(carrier.foe_phase[:count], foe_out.data["phase"])
            start = int(np.argmax(bps_out.side["sor"]))
            self.assertEqual(carrier.start, start)
            leaving = len(bps_out) - start if start else 0
            np.testing.assert_array_equal(carrier.bps_sym[start:start + leaving],
                                          bps_out.data["sym"][start:start + leaving])
            np.testing.assert_array_equal(carrier.bps_phase[start:start + leaving],
                                          bps_out.data["phase"][start:start + leaving])
            steps += 1
        self.assertGreater(steps, 5)
        self.assertGreater(leaving, RECORD)

    def test_qpsk(self):
        self.check(0, (8, 32), (33, 17), 1)

    def test_16qam(self):
        self.check(1, (32, 64), (33, 65), 2)

    def test_64qam(self):
        self.check(2, (64, 16), (9, 41), 3)


if __name__ == "__main__":
    unittest.main()
