import contextlib
import io
import json
import os
import tempfile
import unittest

import vn_case
import vn_model
import vn_pack

CASE = {
    "description": "two short records, one with a commit",
    "seed": 3,
    "defaults": {"channel": {"modulation": "qpsk", "pulse": "rc", "rolloff": 0.3, "symbols": 700,
                             "snr_db": 25, "prbs_x": "prbs7", "prbs_y": "prbs15"},
                 "coef_init": "center"},
    "records": [
        {"blk": {"mimo_taps": 5}},
        {"channel": {"sps": 3.3, "pack": 16, "adc_bits": 10},
         "commits": [{"blk": {"bfly_taps": 9, "phases": 64}, "block_log2": 6}]},
    ],
}


def write_simulation(case, folder, build, commit_vidx):
    # the files the testbench writes, filled from the model to exercise the comparison
    model = vn_model.Model()
    monitors = {unit: [] for unit in vn_pack.LAYOUTS}
    for entry in vn_case.plan(case):
        index = entry["index"]
        with open(os.path.join(folder, f"record_{index}.bin"), "rb") as handle:
            data = handle.read()
        vidx = commit_vidx.get(index, [])
        result = model.run(vn_case.model_record(entry, data, vidx, False))
        with open(os.path.join(folder, f"result_{index}_status.txt"), "w") as handle:
            for value in vidx:
                handle.write(f"commit_vidx {value}\n")
            for pol, name in enumerate("xy"):
                for key, field in vn_case.STATUS_FIELDS:
                    handle.write(f"ber_{name}_{key} {int(result.ber[pol][field])}\n")
        if build == "mem":
            for region, content in (("sym", result.symbol_region()), ("dec", result.decision_region())):
                with open(os.path.join(folder, f"result_{index}_{region}.hex"), "w") as handle:
                    for start in range(0, len(content), 32):
                        handle.write(content[start:start + 32].hex() + "\n")
        else:
            with open(os.path.join(folder, f"result_{index}_stream.hex"), "w") as handle:
                for data_bytes, keep, last, user in result.stream_beats():
                    handle.write(f"{last:x} {user:02x} {keep:016x} {data_bytes[::-1].hex()}\n")
        for unit in monitors:
            monitors[unit] += vn_pack.pack_fields(vn_case.expected_fields(unit, result), vn_pack.LAYOUTS[unit])
    for unit, lines in monitors.items():
        with open(os.path.join(folder, f"mon_{unit}.hex"), "w") as handle:
            handle.write("\n".join(lines) + "\n")


class CaseFileTest(unittest.TestCase):
    def test_committed_cases_are_valid(self):
        folder = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
        names = sorted(name for name in os.listdir(folder) if name.endswith(".json"))
        self.assertTrue(names)
        for name in names:
            with open(os.path.join(folder, name)) as handle:
                case = json.load(handle)
            self.assertTrue(vn_case.plan(case), name)

    def test_rejected_push_is_refused(self):
        case = json.loads(json.dumps(CASE))
        case["records"][0]["rec"] = {"deskew": [100, 0, 0, 0]}
        with self.assertRaises(ValueError):
            vn_case.plan(case)


class CaseTest(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.folder = tempfile.TemporaryDirectory()
        cls.case_path = os.path.join(cls.folder.name, "two.json")
        with open(cls.case_path, "w") as handle:
            json.dump(CASE, handle)
        with contextlib.redirect_stdout(io.StringIO()):
            vn_case.gen(cls.case_path, cls.folder.name)

    @classmethod
    def tearDownClass(cls):
        cls.folder.cleanup()

    def run_check(self, folder, build="mem", monitors=()):
        output = io.StringIO()
        with contextlib.redirect_stdout(output):
            code = vn_case.check(self.case_path, folder, build, 20, list(monitors))
        return code, output.getvalue()

    def fresh(self, build):
        folder = tempfile.mkdtemp(dir=self.folder.name)
        for name in os.listdir(self.folder.name):
            if name.startswith("record_"):
                os.link(os.path.join(self.folder.name, name), os.path.join(folder, name))
        write_simulation(CASE, folder, build, {1: [128]})
        return folder

    def test_generated_files(self):
        with open(os.path.join(self.folder.name, "setup.json")) as handle:
            setup = json.load(handle)
        self.assertEqual(len(setup["records"]), 2)
        first = setup["records"][0]
        self.assertEqual(first["expect"]["symbols"], 700)
        self.assertEqual(first["length"], 700 * 2 * 4)
        with open(os.path.join(self.folder.name, "setup.txt")) as handle:
            script = handle.read().split("\n")
        self.assertEqual(script.count("wait_done"), 2)
        self.assertEqual(script.count("wait_running"), 1)

    def test_memory_build_passes_and_catches(self):
        folder = self.fresh("mem")
        code, text = self.run_check(folder, "mem", ["rs", "bfly", "bps", "dec", "outq", "grp"])
        self.assertEqual(code, 0, text)

        path = os.path.join(folder, "result_1_sym.hex")
        with open(path) as handle:
            lines = handle.readlines()
        lines[3] = ("00" if lines[3][:2] != "00" else "01") + lines[3][2:]
        with open(path, "w") as handle:
            handle.writelines(lines)
        code, text = self.run_check(folder)
        self.assertEqual(code, 1)
        self.assertIn("record 1 sym offset 96", text)

    def test_extra_bytes_and_missing_files(self):
        folder = self.fresh("mem")
        with open(os.path.join(folder, "result_0_dec.hex"), "a") as handle:
            handle.write("ab\n")
        code, text = self.run_check(folder)
        self.assertEqual(code, 1)
        self.assertIn("unwritten", text)
        os.remove(os.path.join(folder, "result_1_status.txt"))
        code, text = self.run_check(folder)
        self.assertEqual(code, 1)
        self.assertIn("MISSING", text)

    def test_stream_build_and_monitor(self):
        folder = self.fresh("stream")
        code, text = self.run_check(folder, "stream", ["mimo", "foe"])
        self.assertEqual(code, 0, text)

        path = os.path.join(folder, "mon_mimo.hex")
        with open(path) as handle:
            lines = handle.readlines()
        value = int(lines[40], 16) ^ (1 << 5)
        lines[40] = f"{value:0{len(lines[40].strip())}x}\n"
        with open(path, "w") as handle:
            handle.writelines(lines)
        code, text = self.run_check(folder, "stream", ["mimo"])
        self.assertEqual(code, 1)
        self.assertIn("monitor mimo samp", text)

    def test_wrong_commit_index_is_seen(self):
        for wrong in ("64", "192"):
            folder = self.fresh("mem")
            with open(os.path.join(folder, "result_1_status.txt")) as handle:
                text = handle.read().replace("commit_vidx 128", "commit_vidx " + wrong)
            with open(os.path.join(folder, "result_1_status.txt"), "w") as handle:
                handle.write(text)
            code, _ = self.run_check(folder, "mem", ["bfly"])
            self.assertEqual(code, 1, wrong)


if __name__ == "__main__":
    unittest.main()
