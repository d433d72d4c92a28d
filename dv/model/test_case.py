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

    def test_rejected_commit_in_the_record(self):
        # the refused commit is left out of the model's sets and placed between the accepted ones
        case = {"seed": 2, "defaults": {"channel": {"symbols": 64}},
                "records": [{"commits": [{"blk": {"acq_blind_delay": 95}, "rejected": True},
                                         {"blk": {"bfly_taps": 9}},
                                         {"blk": {"mimo_taps": 4}, "rejected": True}]}]}
        entry = vn_case.plan(case)[0]
        self.assertEqual(len(entry["commits"]), 1)
        self.assertEqual([(reject["causes"], reject["after"]) for reject in entry["rejects"]],
                         [(1 << 14, 0), (1 << 10, 1)])
        self.assertEqual(entry["rejects"][1]["blk"]["bfly_taps"], 9)
        lines = vn_case.setup_script({"records": [vn_case.setup_entry(entry, 512, {})]}).splitlines()
        marks = [line for line in lines if line.split()[0] in ("commit", "commit_reject", "wait_running")]
        self.assertEqual(marks, ["commit", "wait_running", "commit_reject 0x00004000", "wait_running", "commit",
                                 "wait_running", "commit_reject 0x00000400"])

        case["records"][0]["commits"][0]["blk"] = {"acq_blind_delay": 96}
        with self.assertRaises(ValueError):
            vn_case.plan(case)

    def test_windows_written_before_first_load(self):
        case = {"seed": 2, "defaults": {"channel": {"symbols": 64}},
                "records": [{"coef_init": "keep"},
                            {"coef_init": "center", "commits": [{"coef_load": 1}]},
                            {"coef_init": "host"},
                            {"coef_init": "host", "host_coef": {"mimo": "zero"}}]}
        records = vn_case.plan(case)
        self.assertEqual([entry["write_host"] for entry in records], [False, False, False, True])
        self.assertTrue(records[1]["commits"][0]["write_host"])
        self.assertEqual(records[1]["commits"][0]["host_coef"]["mimo"][0][7], 0)

        case["records"] = case["records"][2:]
        records = vn_case.plan(case)
        self.assertEqual([entry["write_host"] for entry in records], [True, True])
        setup = vn_case.setup_entry(records[0], 512, {})
        written = {int(address, 16) for address, _ in setup["shadow_writes"]}
        self.assertEqual(len(written & {0x01000 + 4 * word for word in range(256)}), 240)
        self.assertEqual(len(written & {0x02000 + 4 * word for word in range(128)}), 124)


class ExpectedStatusTest(unittest.TestCase):
    def count(self, status):
        case = {"expect_status": {"ber_x_lock": 0, "ber_x_bits": 0}, "expect_status_min": {"ber_x_sync": 1}}
        report = vn_case.Report(0)
        vn_case.check_expected_status(report, 0, case, status)
        return report.count

    def test_fixed_readouts(self):
        self.assertEqual(self.count({"ber_x_lock": [0], "ber_x_bits": [0], "ber_x_sync": [3]}), 0)
        self.assertEqual(self.count({"ber_x_lock": [1], "ber_x_bits": [0], "ber_x_sync": [3]}), 1)
        self.assertEqual(self.count({"ber_x_lock": [0], "ber_x_bits": [9], "ber_x_sync": [0]}), 2)
        self.assertEqual(self.count({"ber_x_lock": [0]}), 2)


class HeadroomTest(unittest.TestCase):
    def test_clipped_record_passes_and_unclipped_fails(self):
        # a least of 0 still asks for one sample beyond the input range
        case = {"seed": 5, "defaults": {"channel": {"symbols": 300, "sps": 1.6, "pack": 16, "adc_bits": 10,
                                                    "pulse": "rc", "rolloff": 0.2, "snr_db": 30}},
                "records": [{"channel": {"adc_rms": 0.8}, "expect_rs_headroom": {"least": 50}},
                            {"channel": {"adc_rms": 0.3}, "expect_rs_headroom": {"least": 0}},
                            {"channel": {"adc_rms": 0.8}, "expect_rs_headroom": {"least": 100000}},
                            {"channel": {"adc_rms": 0.9, "sps": 3.3}, "expect_rs_headroom": {"least": 1, "grp_least": 1}},
                            {"channel": {"adc_rms": 0.8}, "expect_rs_headroom": {"least": 1, "grp_least": 1}}]}
        counts = []
        for entry in vn_case.plan(case):
            data, _ = vn_case.record_bytes(entry)
            result = vn_case.replay_one(entry, data, [], False)
            report = vn_case.Report(0)
            with contextlib.redirect_stdout(io.StringIO()):
                vn_case.check_rs_headroom(report, entry["index"], entry, result)
            counts.append(report.count)
        self.assertEqual(counts, [0, 1, 1, 0, 1])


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

    def edit_monitor(self, folder, unit, change):
        path = os.path.join(folder, f"mon_{unit}.hex")
        with open(path) as handle:
            lines = [line for line in handle if line.strip()]
        fields = vn_pack.unpack_lines(lines, vn_pack.LAYOUTS[unit])
        change(fields)
        with open(path, "w") as handle:
            handle.write("\n".join(vn_pack.pack_fields(fields, vn_pack.LAYOUTS[unit])) + "\n")

    def test_monitor_compares_data_vectors_only(self):
        folder = self.fresh("mem")
        # record 0 has 175 data vectors and 11 further slots
        first = 175 + 11

        def outside(fields):
            # the slots ahead of record 1 turned into flush slots with other contents
            for entry in (first, first + 1, first + 2):
                fields["leadin"][entry] = 0
                fields["flush"][entry] = 1
                fields["sym"][entry] = 1000
                fields["phase"][entry] = 77
        self.edit_monitor(folder, "bps", outside)
        code, text = self.run_check(folder, "mem", ["bps"])
        self.assertEqual(code, 0, text)

        def data_value(fields):
            fields["phase"][first + 20, 1, 2] ^= 256
        self.edit_monitor(folder, "bps", data_value)
        code, text = self.run_check(folder, "mem", ["bps"])
        self.assertEqual(code, 1)
        self.assertIn("record 1 monitor bps phase", text)

        folder = self.fresh("mem")

        def data_as_leadin(fields):
            fields["leadin"][first + 30] = 1
        self.edit_monitor(folder, "dec", data_as_leadin)
        code, text = self.run_check(folder, "mem", ["dec"])
        self.assertEqual(code, 1)
        self.assertIn("record 1 monitor dec offset data vectors: expected 176 seen 175", text)

        folder = self.fresh("mem")
        path = os.path.join(folder, "mon_foe.hex")
        with open(path) as handle:
            lines = handle.readlines()
        with open(path, "w") as handle:
            handle.writelines(lines[:-1])
        code, text = self.run_check(folder, "mem", ["foe"])
        self.assertEqual(code, 1)
        self.assertIn("monitor foe offset entries: expected 373 seen 372", text)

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
