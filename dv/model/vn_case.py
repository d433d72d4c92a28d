import argparse
import copy
import json
import os
import sys

import numpy as np

import vn_adapt
import vn_bps
import vn_cal
import vn_channel
import vn_config
import vn_const
import vn_fixed
import vn_model
import vn_pack
import vn_resampler

SRC_BASE = 0x01_0000_0000
SYM_BASE = 0x02_0000_0000
DEC_BASE = 0x03_0000_0000
REGION_STRIDE = 0x0100_0000
CASE_KEYS = {"channel", "rec", "blk", "coef_init", "host_coef", "commits", "repeat",
             "irq_on_done", "lag_samples", "expect_acq", "expect_cal",
             "expect_stage0", "expect_rs_headroom", "expect_schedule", "expect_bps"}


def merge(base, extra):
    out = copy.deepcopy(base)
    for key, value in (extra or {}).items():
        if isinstance(value, dict) and isinstance(out.get(key), dict):
            out[key] = merge(out[key], value)
        else:
            out[key] = copy.deepcopy(value)
    return out


def expand(case):
    records = []
    for entry in case["records"]:
        unknown = set(entry) - CASE_KEYS
        if unknown:
            raise KeyError(f"unknown record keys {sorted(unknown)}")
        merged = merge(case.get("defaults", {}), entry)
        for _ in range(int(merged.get("repeat", 1))):
            records.append(copy.deepcopy(merged))
    return records


def channel_settings(item, index, case_seed):
    channel = copy.deepcopy(item.get("channel", {}))
    channel.setdefault("seed", case_seed * 1000 + index)
    sps = float(channel.get("sps", vn_channel.DEFAULTS["sps"]))
    if "lag_samples" in item:
        # a tributary that lags by L samples is sampled L / sps symbols early
        channel["skew"] = [-float(lag) / sps for lag in item["lag_samples"]]
    return vn_channel.settings(channel)


def rec_settings(item, channel):
    derived = {
        "sps": channel["sps"],
        "modulation": channel["modulation"],
        "prbs_x": channel["prbs_x"],
        "prbs_y": channel["prbs_y"],
        "adc_bits": int(channel["adc_bits"]),
        "pack": int(channel["pack"]),
    }
    return vn_config.rec_settings(merge(derived, item.get("rec", {})))


def rrc_taps(rolloff, taps=31):
    t = (np.arange(taps) - taps // 2) / 2.0
    h = vn_channel.pulse(t, "rrc", rolloff)
    h = h / np.sum(h * h)
    return np.round(h * (1 << 14)).astype(np.int64)


def spread(amplitude, shape, seed):
    rng = np.random.default_rng(seed)
    return rng.integers(-amplitude, amplitude + 1, shape) if amplitude else np.zeros(shape, dtype=np.int64)


def host_coefficients(spec, channel):
    spec = spec or {}
    seed = int(spec.get("seed", 1))
    outer = int(spec.get("outer", 0))
    mimo = spec.get("mimo", "identity")
    if isinstance(mimo, str):
        base = np.zeros((16, 15), dtype=np.int64)
        if mimo == "identity":
            for trib in range(4):
                base[5 * trib, 7] = 1 << 14
        elif mimo != "zero":
            raise ValueError(f"unknown MIMO coefficients {mimo}")
        noise = spread(outer, (16, 15), seed)
        noise[base != 0] = 0
        mimo = base + noise
    mimo = np.asarray(mimo, dtype=np.int64).reshape(16, 15)
    bfly = spec.get("bfly", "center")
    if isinstance(bfly, str):
        taps = np.zeros(31, dtype=np.int64)
        if bfly == "center":
            taps[15] = 1 << 14
        elif bfly == "rrc":
            taps = rrc_taps(float(channel["rolloff"]))
        elif bfly == "both_x":
            taps[15] = 1 << 14
        else:
            raise ValueError(f"unknown butterfly coefficients {bfly}")
        taps = np.round(taps * float(spec.get("gain", 1.0))).astype(np.int64)
        base = np.zeros((4, 31, 2), dtype=np.int64)
        base[0, :, 0] = taps
        base[2 if bfly == "both_x" else 3, :, 0] = taps
        noise = spread(outer, (4, 31, 2), seed + 1)
        noise[:, 15, :] = 0
        bfly = base + noise
    bfly = np.asarray(bfly, dtype=np.int64).reshape(4, 31, 2)
    return {"mimo": mimo.tolist(), "bfly": bfly.tolist()}


def hex_words(writes):
    return [[f"0x{address:05X}", f"0x{value & 0xFFFFFFFF:08X}"] for address, value in writes]


def plan(case):
    # the windows keep their last write, and their reset value is not specified, so the first
    # load from windows that no entry has written yet writes them (all zero) beforehand
    seed = int(case.get("seed", 1))
    records = []
    window = {"mimo": [[0] * 15 for _ in range(16)], "bfly": [[[0, 0]] * 31 for _ in range(4)]}
    written = False
    for index, item in enumerate(expand(case)):
        channel = channel_settings(item, index, seed)
        rec_cfg = rec_settings(item, channel)
        if not vn_config.rec_valid(rec_cfg):
            raise ValueError(f"record {index}: a push with these record-class settings is rejected")
        blk = vn_config.blk_settings(None, item.get("blk", {}))
        blk["coef_load"] = 0
        if not vn_config.blk_valid(blk):
            raise ValueError(f"record {index}: block-class set out of range")
        coef_init = vn_config.COEF_INIT[item.get("coef_init", "center")]
        write_host = "host_coef" in item or (coef_init == 2 and not written)
        if "host_coef" in item:
            window = host_coefficients(item["host_coef"], channel)
        written = written or write_host
        start_window = window
        commits = []
        rejects = []
        for commit in item.get("commits", []):
            if commit.get("rejected"):
                # a commit out of range changes nothing, so the model never sees it
                base = commits[-1]["blk"] if commits else blk
                refused = vn_config.blk_settings(dict(base, coef_load=0), commit.get("blk", {}))
                causes = vn_config.commit_causes(refused)
                if not causes:
                    raise ValueError(f"record {index}: a commit marked rejected is in range")
                rejects.append({"blk": refused, "causes": causes, "after": len(commits)})
                continue
            pending = vn_config.blk_settings(blk, commit.get("blk", {}))
            pending["coef_load"] = int(bool(commit.get("coef_load", 0)))
            if not vn_config.blk_valid(pending):
                raise ValueError(f"record {index}: commit set out of range")
            commit_write = "host_coef" in commit or (pending["coef_load"] == 1 and not written)
            if commit_write:
                if coef_init == 2:
                    raise ValueError(f"record {index}: the windows are locked during a COEF_INIT 2 record")
                if "host_coef" in commit:
                    window = host_coefficients(commit["host_coef"], channel)
            written = written or commit_write
            commits.append({"blk": pending, "host_coef": window, "write_host": commit_write,
                            "block_log2": int(commit.get("block_log2", 6))})
        records.append({"index": index, "channel": channel, "rec_cfg": rec_cfg, "blk": blk,
                        "coef_init": coef_init, "host_coef": start_window, "write_host": write_host,
                        "commits": commits, "rejects": rejects, "irq_on_done": int(item.get("irq_on_done", 1)),
                        "expect_acq": item.get("expect_acq"), "expect_cal": item.get("expect_cal"),
                        "expect_stage0": item.get("expect_stage0"),
                        "expect_rs_headroom": item.get("expect_rs_headroom"),
                        "expect_schedule": item.get("expect_schedule"),
                        "expect_bps": item.get("expect_bps")})
    return records


def record_bytes(entry):
    channel = entry["channel"]
    generated = vn_channel.generate(channel)
    return vn_channel.pack_record(generated["codes"], generated["adc_bits"], int(channel["pack"])), generated


def setup_entry(entry, length, expected):
    index = entry["index"]
    src = SRC_BASE + index * REGION_STRIDE
    dst_sym = SYM_BASE + index * REGION_STRIDE
    dst_dec = DEC_BASE + index * REGION_STRIDE
    shadow = [(vn_config.REC_BASE + offset, value) for offset, value in vn_config.rec_words(entry["rec_cfg"])]
    shadow += [(vn_config.BLK_SHADOW + offset, value) for offset, value in vn_config.blk_words(entry["blk"])]
    if entry["write_host"]:
        shadow += vn_config.coef_words(entry["host_coef"])
    commits = []
    for commit in entry["commits"]:
        writes = [(vn_config.BLOCK_LOG2, commit["block_log2"])]
        writes += [(vn_config.BLK_SHADOW + offset, value) for offset, value in vn_config.blk_words(commit["blk"])]
        if commit["write_host"]:
            writes += vn_config.coef_words(commit["host_coef"])
        commits.append({"writes": hex_words(writes)})
    rejects = [{"writes": hex_words([(vn_config.BLK_SHADOW + offset, value)
                                     for offset, value in vn_config.blk_words(reject["blk"])]),
                "causes": reject["causes"], "after": reject["after"]} for reject in entry.get("rejects", [])]
    return {
        "index": index,
        "file": f"record_{index}.hex",
        "length": length,
        "beats": -(-length // 64),
        "src_addr": f"0x{src:010X}",
        "dst_sym_addr": f"0x{dst_sym:010X}",
        "dst_dec_addr": f"0x{dst_dec:010X}",
        "shadow_writes": hex_words(shadow),
        "desc_writes": hex_words(vn_config.desc_words(src, length, dst_sym, dst_dec,
                                                      entry["coef_init"], entry["irq_on_done"])),
        "commits": commits,
        "rejects": rejects,
        "expect": expected,
        "settings": {"rec_cfg": entry["rec_cfg"], "blk": entry["blk"], "coef_init": entry["coef_init"],
                     "channel": entry["channel"]},
    }


def setup_script(setup):
    lines = []
    for entry in setup["records"]:
        lines.append(f"record {entry['index']} {entry['file']} {entry['length']} {entry['src_addr']} "
                     f"{entry['dst_sym_addr']} {entry['dst_dec_addr']}")
        lines += [f"write {address} {value}" for address, value in entry["shadow_writes"]]
        lines.append("commit")
        lines += [f"write {address} {value}" for address, value in entry["desc_writes"]]
        lines.append(f"write 0x{vn_config.DESC_PUSH:05X} 0x00000001")
        for number in range(len(entry["commits"]) + 1):
            # rejected commits in the record, each after the accepted commits that precede it
            for reject in entry.get("rejects", []):
                if reject["after"] == number:
                    lines.append("wait_running")
                    lines += [f"write {address} {value}" for address, value in reject["writes"]]
                    lines.append(f"commit_reject 0x{reject['causes']:08X}")
            if number < len(entry["commits"]):
                lines.append("wait_running")
                lines += [f"write {address} {value}" for address, value in entry["commits"][number]["writes"]]
                lines.append("commit")
        lines.append("wait_done")
    return "\n".join(lines) + "\n"


def gen(case_path, out_dir, expect=True):
    with open(case_path) as handle:
        case = json.load(handle)
    os.makedirs(out_dir, exist_ok=True)
    entries = []
    for entry in plan(case):
        data, _ = record_bytes(entry)
        vn_channel.write_hex(os.path.join(out_dir, f"record_{entry['index']}.hex"), data)
        with open(os.path.join(out_dir, f"record_{entry['index']}.bin"), "wb") as handle:
            handle.write(data)
        expected = {}
        if expect and not entry["commits"]:
            result = replay_one(entry, data, [], False)
            expected = {"vectors": int(len(result.entries["sor"])), "symbols": result.symbols(),
                        "sym_bytes": 8 * result.symbols(), "dec_bytes": 2 * result.symbols()}
        entries.append(setup_entry(entry, len(data), expected))
    setup = {"case": os.path.splitext(os.path.basename(case_path))[0],
             "description": case.get("description", ""),
             "builds": case.get("builds", ["mem", "stream"]),
             "seed": int(case.get("seed", 1)),
             "records": entries}
    with open(os.path.join(out_dir, "setup.json"), "w") as handle:
        json.dump(setup, handle, indent=1)
    with open(os.path.join(out_dir, "setup.txt"), "w") as handle:
        handle.write(setup_script(setup))
    print(f"{setup['case']}: {len(entries)} records written to {out_dir}")
    return 0


def model_record(entry, data, commit_vidx, error):
    blk_sets = [entry["blk"]] + [commit["blk"] for commit in entry["commits"]]
    hosts = [entry["host_coef"]] + [commit["host_coef"] for commit in entry["commits"]]
    if len(commit_vidx) != len(entry["commits"]):
        raise ValueError(f"record {entry['index']}: {len(entry['commits'])} commits planned, "
                         f"{len(commit_vidx)} vector indices reported")
    return vn_model.Record(data, entry["rec_cfg"], entry["coef_init"], blk_sets, hosts, commit_vidx, error)


def replay_one(entry, data, commit_vidx, error):
    return vn_model.Model().run(model_record(entry, data, commit_vidx, error))


# simulation outputs

def read_status(path):
    status = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) < 2 or words[0].startswith("#"):
                continue
            status.setdefault(words[0], []).append(int(words[1], 0))
    return status


def read_region(path):
    values = []
    with open(path) as handle:
        for line in handle:
            text = "".join(line.split())
            for spot in range(0, len(text), 2):
                pair = text[spot:spot + 2].lower()
                values.append(-1 if pair == "xx" else int(pair, 16))
    return values


def read_beats(path):
    beats = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) != 4:
                continue
            last, user, keep, data = words
            raw = bytes.fromhex(data.rjust(128, "0"))[::-1]
            beats.append((raw, int(keep, 16), int(last, 16), int(user, 16)))
    return beats


class Report:
    def __init__(self, limit):
        self.count = 0
        self.limit = limit

    def mismatch(self, record, region, offset, expected, seen):
        self.count += 1
        if self.count <= self.limit:
            print(f"MISMATCH record {record} {region} offset {offset}: expected {expected} seen {seen}")

    def missing(self, path):
        self.count += 1
        print(f"MISSING {path}")


def compare_region(report, record, name, expected, seen):
    for offset, value in enumerate(expected):
        got = seen[offset] if offset < len(seen) else None
        if got != value:
            report.mismatch(record, name, offset, f"0x{value:02x}",
                            "none" if got is None else ("unwritten" if got < 0 else f"0x{got:02x}"))
    for offset in range(len(expected), len(seen)):
        if seen[offset] >= 0:
            report.mismatch(record, name, offset, "unwritten", f"0x{seen[offset]:02x}")


def compare_beats(report, record, expected, seen):
    if len(expected) != len(seen):
        report.mismatch(record, "stream", "beats", len(expected), len(seen))
    for number, (want, got) in enumerate(zip(expected, seen)):
        data, keep, last, user = want
        if keep != got[1]:
            report.mismatch(record, "stream", f"beat {number} tkeep", f"0x{keep:016x}", f"0x{got[1]:016x}")
        if last != got[2]:
            report.mismatch(record, "stream", f"beat {number} tlast", last, got[2])
        if user != got[3]:
            report.mismatch(record, "stream", f"beat {number} tuser", f"0x{user:02x}", f"0x{got[3]:02x}")
        for byte in range(64):
            if (keep >> byte) & 1 and data[byte] != got[0][byte]:
                report.mismatch(record, "stream", f"beat {number} byte {byte}",
                                f"0x{data[byte]:02x}", f"0x{got[0][byte]:02x}")


def check_expected_status(report, record, case, status):
    # a case can fix readouts of its own, independent of the model
    for label, wanted in case.get("expect_status", {}).items():
        seen = status.get(label, [None])[-1]
        if seen != wanted:
            report.mismatch(record, "status", label, wanted, "not read" if seen is None else seen)
    for label, least in case.get("expect_status_min", {}).items():
        seen = status.get(label, [None])[-1]
        if seen is None or seen < least:
            report.mismatch(record, "status", label, f"at least {least}", "not read" if seen is None else seen)


STATUS_FIELDS = [("lock", "lock"), ("hypothesis", "hypothesis"), ("bits", "bits"), ("errors", "errors"),
                 ("sync", "sync_attempts"), ("loss", "lock_losses"), ("slips", "slips")]


def compare_status(report, record, result, status):
    # the testbench reads the PRBS counters after every record but those it queued behind another
    required = bool(status.get("counters", [1])[-1])
    for pol, name in enumerate(("x", "y")):
        for key, field in STATUS_FIELDS:
            label = f"ber_{name}_{key}"
            expected = int(result.ber[pol][field])
            if label in status:
                if status[label][-1] != expected:
                    report.mismatch(record, "status", label, expected, status[label][-1])
            elif required:
                report.mismatch(record, "status", label, expected, "not read")
    words = {
        "dc_est0": result.ingest["dc_est"][0] | (result.ingest["dc_est"][1] << 16),
        "dc_est1": result.ingest["dc_est"][2] | (result.ingest["dc_est"][3] << 16),
        "gain_est0": result.ingest["gain_est"][0] | (result.ingest["gain_est"][1] << 16),
        "gain_est1": result.ingest["gain_est"][2] | (result.ingest["gain_est"][3] << 16),
    }
    for label, expected in words.items():
        if label in status and status[label][-1] != expected:
            report.mismatch(record, "status", label, f"0x{expected:08x}", f"0x{status[label][-1]:08x}")


ADAPT_FIELDS = ("adapt_status", "adapt_updates", "adapt_det", "int_guard")


def compare_adapt(report, record, result, status, required=False):
    # SNAP_VALID (ADAPT_STATUS bit 6) depends on when the host asked, so it is left out here
    state = result.adapt
    expected = {"adapt_status": state["mode"] | (state["guard"] << 4) | (state["singular"] << 5),
                "adapt_updates": state["updates"], "adapt_det": state["det"],
                "int_guard": int(state["guard_events"] > 0)}
    masks = {"adapt_status": 0x3F}
    if "stage" in state:
        expected["adapt_status"] |= acq_status(state)
        masks["adapt_status"] |= ACQ_STATUS_MASK
    for label in ADAPT_FIELDS:
        if label not in status:
            if required:
                report.mismatch(record, "status", label, expected[label], "absent")
            continue
        seen = status[label][-1] & masks.get(label, 0xFFFFFFFF)
        if seen != expected[label]:
            report.mismatch(record, "status", label, expected[label], seen)


# ADAPT_STATUS fields of the staged controller: STAGE, ATTEMPT, AIDED_X, AIDED_Y, ACQ_FAILED, ACQUIRED
ACQ_STATUS_MASK = 0x000F_7700


def acq_status(state):
    return (state["stage"] << 8 | state["attempt"] << 12 | state["aided"][0] << 16 | state["aided"][1] << 17
            | state["acq_failed"] << 18 | state["acquired"] << 19)


CAL_FIELDS = ("cal_status", "cal_skew", "cal_x", "cal_y")


def compare_cal(report, record, entry, result, status):
    # stage-0 readouts, which a record that enables stage 0 in any of its sets must report
    required = any(blk["cal_enable"] for blk in [entry["blk"]] + [commit["blk"] for commit in entry["commits"]])
    for label in CAL_FIELDS:
        expected = result.adapt[label]
        if label not in status:
            if required:
                report.mismatch(record, "status", label, f"0x{expected:08x}", "absent")
        elif status[label][-1] != expected:
            report.mismatch(record, "status", label, f"0x{expected:08x}", f"0x{status[label][-1]:08x}")


def signed16(value):
    return vn_fixed.wrap(value & 0xFFFF, 16)


def channel_iq_skew(entry):
    # delay of Q less delay of I in symbols; a tributary with a larger skew setting is sampled later
    skew = entry["channel"]["skew"]
    return [float(skew[2 * pol]) - float(skew[2 * pol + 1]) for pol in range(2)]


def turn_error(read, wanted):
    # difference modulo one symbol, in -0.5 to 0.5
    return (read - wanted + 0.5) % 1.0 - 0.5


def cal_readout(result, status):
    # CAL_* as the host read them, the model's where the testbench wrote none (compare_cal fails those)
    words = {label: status[label][-1] if label in status else result.adapt[label] for label in CAL_FIELDS}
    flags = words["cal_status"]
    return {"phi": [signed16(words["cal_skew"]), signed16(words["cal_skew"] >> 16)],
            "weak": [(flags >> 1) & 1, (flags >> 2) & 1], "candidate": [(flags >> 3) & 1, (flags >> 4) & 1],
            "flips": [pol for pol in range(2) if (flags >> (5 + pol)) & 1], "alias": (flags >> 8) & 3,
            "done": flags & 1, "cross": [signed16(words["cal_x"]), signed16(words["cal_y"])],
            "gain": [signed16(words["cal_x"] >> 16), signed16(words["cal_y"] >> 16)]}


def check_cal_points(report, record, entry, result, status, stored):
    # stage 0 against the channel: the read skew, the alias list and the loaded skew, with the
    # only bound that the specification states, its guaranteed range (a read within ALIAS_SKEW of
    # the channel's skew modulo one symbol, or a flip set that loads it)
    wanted = entry.get("expect_stage0")
    if not wanted:
        return
    blk = entry["blk"]
    bound = blk["cal_alias_skew"] / 256.0
    skew = channel_iq_skew(entry)
    seen = cal_readout(result, status)
    if not seen["done"]:
        report.mismatch(record, "expect_stage0", "CAL_STATUS.DONE", 1, 0)
        return
    for pol in range(2):
        read = seen["phi"][pol] / vn_cal.TURN
        error = turn_error(read, skew[pol])
        print(f"record {record} {'XY'[pol]}: channel skew {skew[pol]:+.4f}, read {read:+.4f}, "
              f"error {error:+.4f} symbol modulo one")
        if seen["weak"][pol] or abs(error) > CAL_READ_LIMIT:
            report.mismatch(record, "expect_stage0", f"read skew of {'XY'[pol]} modulo one symbol",
                            f"{skew[pol]:+.4f} within {CAL_READ_LIMIT}", "weak" if seen["weak"][pol] else f"{read:+.4f}")

    if "candidates" in wanted and seen["candidate"] != [int(flag) for flag in wanted["candidates"]]:
        report.mismatch(record, "expect_stage0", "alias candidates", wanted["candidates"], seen["candidate"])
    aliases = [sorted(flips) for flips in stored.aliases]
    if "aliases" in wanted and aliases != [sorted(flips) for flips in wanted["aliases"]]:
        report.mismatch(record, "expect_stage0", "alias list", wanted["aliases"], aliases)
    if "alias" in wanted and seen["alias"] != int(wanted["alias"]):
        report.mismatch(record, "expect_stage0", "alias index", wanted["alias"], seen["alias"])

    def loaded(flips):
        return [value / vn_cal.TURN for value in
                vn_cal.loaded_skew(seen["phi"], flips)]

    def fits(values):
        return all(abs(value - target) <= bound for value, target in zip(values, skew))

    options = [[round(float(value), 4) for value in loaded(flips)] for flips in stored.aliases]
    if not any(fits(values) for values in options):
        report.mismatch(record, "expect_stage0", "a flip set that loads the channel's skews",
                        f"{skew} within {bound:.4f}", options)
    if wanted.get("loaded"):
        values = loaded(seen["flips"])
        if not fits(values):
            report.mismatch(record, "expect_stage0", "loaded skew after the record", f"{skew} within {bound:.4f}",
                            [round(float(value), 4) for value in values])

    if wanted.get("restart_loads"):
        # every alias restart loads the first stage and reruns the imbalance blocks, one load each
        history = result.adapt["history"]
        loads = [vidx for vidx, _ in result.cal_loads]
        restarts = [(w, history[number + 1][0] if number + 1 < len(history) else None)
                    for number, (w, stage, attempt) in enumerate(history) if stage == 0 and attempt > 0]
        if not restarts:
            report.mismatch(record, "expect_stage0", "alias restarts", "at least one", 0)
        for w, end in restarts:
            count = len([vidx for vidx in loads if vidx > w and (end is None or vidx <= end)])
            if end is None or count != blk["cal_iq_blocks"]:
                report.mismatch(record, "expect_stage0", f"imbalance loads after the alias restart at {w}",
                                blk["cal_iq_blocks"], f"{count}, stage 0 {'unfinished' if end is None else 'ended'}")

    # the factors against the channel within the specification's accuracy, and their direction
    phase = entry["channel"]["iq_phase_deg"]
    gain_db = entry["channel"]["iq_gain_db"]
    for pol in range(2):
        cross = seen["cross"][pol] / vn_cal.UNIT
        gain = seen["gain"][pol] / vn_cal.UNIT
        angle = np.deg2rad(float(phase[pol]))
        ideal = 10 ** (float(gain_db[pol]) / 20) / np.cos(angle)
        print(f"record {record} {'XY'[pol]}: c {cross:+.4f} against tan {np.tan(angle):+.4f}, "
              f"g {gain:.4f} against {ideal:.4f}")
        if wanted.get("imbalance"):
            if phase[pol] and np.sign(cross) != np.sign(phase[pol]):
                report.mismatch(record, "expect_stage0", f"sign of CROSS of {'XY'[pol]}", np.sign(phase[pol]), cross)
            if gain_db[pol] and np.sign(gain - 1.0) != np.sign(gain_db[pol]):
                report.mismatch(record, "expect_stage0", f"GAIN of {'XY'[pol]} against 1.0", np.sign(gain_db[pol]),
                                gain)
            if abs(cross - np.tan(angle)) > CAL_CROSS_LIMIT:
                report.mismatch(record, "expect_stage0", f"CROSS of {'XY'[pol]}",
                                f"{np.tan(angle):+.4f} within {CAL_CROSS_LIMIT}", f"{cross:+.4f}")
            if abs(gain / ideal - 1.0) > CAL_GAIN_LIMIT:
                report.mismatch(record, "expect_stage0", f"GAIN of {'XY'[pol]}",
                                f"{ideal:.4f} within {CAL_GAIN_LIMIT:.0%}", f"{gain:.4f}")


def lock_vector(result):
    # first data vector from which both checkers stay locked to the record's end, or None
    out = result.streams["dec"]
    both = out.data["lock"][out.data_mask()].all(axis=1)
    if not len(both) or not both[-1]:
        return None
    return len(both) - int(np.argmin(both[::-1])) if not both.all() else 0


def check_schedule_points(report, record, entry, result, status, stored):
    # the attempt that locks follows from the channel's I-Q skews and the read: attempt j loads
    # flip set j of the alias list, so the one flip set that loads the channel's skews is the
    # attempt that must lock, and the host must read it with ACQUIRED after the record
    wanted = entry.get("expect_schedule")
    if not wanted:
        return
    bound = entry["blk"]["cal_alias_skew"] / 256.0
    skew = channel_iq_skew(entry)
    fitting = [j for j, flips in enumerate(stored.aliases)
               if all(abs(value / vn_cal.TURN - target) <= bound
                      for value, target in zip(vn_cal.loaded_skew(stored.phi, flips), skew))]
    if len(fitting) != 1:
        report.mismatch(record, "expect_schedule", "flip sets that load the channel's skews", 1, fitting)
        return
    target = fitting[0]
    if target + 1 != int(wanted["attempts"]):
        report.mismatch(record, "expect_schedule", "attempts the channel needs", wanted["attempts"], target + 1)
    if "adapt_status" not in status or "cal_status" not in status:
        report.mismatch(record, "expect_schedule", "ADAPT_STATUS and CAL_STATUS", "read", "absent")
        return
    word = status["adapt_status"][-1]
    seen = {"attempt": (word >> 12) & 7, "acquired": (word >> 19) & 1, "alias": (status["cal_status"][-1] >> 8) & 3}
    for label, value in (("attempt", target), ("acquired", 1), ("alias", target)):
        if seen[label] != value:
            report.mismatch(record, "expect_schedule", label, value, seen[label])

    # the lock of the model's output, which the decision region compares bit by bit, must come
    # in that attempt and within the record
    start = [w for w, stage, attempt in result.adapt["history"] if attempt == target]
    vector = lock_vector(result)
    symbols = int(entry["channel"]["symbols"])
    lock = None if vector is None else 4 * vector
    print(f"record {record}: attempt {target + 1} from vector {start[0] if start else None}, "
          f"both checkers locked from symbol {lock} of {symbols}")
    if not start or lock is None or lock < 4 * start[0] or lock >= symbols:
        report.mismatch(record, "expect_schedule", "lock symbol",
                        f"in attempt {target + 1} and below {symbols}", lock)


def follows(seen, allowed):
    # seen values, each change once, must appear in the order of the allowed sequence
    position = 0
    for value in seen:
        while position < len(allowed) and allowed[position] != value:
            position += 1
        if position == len(allowed):
            return False
    return True


def changes(values):
    out = []
    for value in values:
        if not out or out[-1] != value:
            out.append(value)
    return out


def compare_acq(report, record, result, status, before):
    # controller registers after the record, and the stage history sampled while it ran
    state = result.adapt
    if "stage" not in state:
        report.mismatch(record, "status", "staged controller", "a model of the controller", "none")
        return
    expected = {"adapt_stage_vidx": state["stage_vidx"], "adapt_measure": state["measure"],
                "foe_coarse": state["foe_coarse"] & 0xFFFFFFFF, "int_acq_fail": int(state["acq_fail_events"] > 0)}
    for label, value in expected.items():
        if label not in status:
            report.mismatch(record, "status", label, value, "absent")
        elif status[label][-1] != value:
            report.mismatch(record, "status", label, value, status[label][-1])

    # the first samples can still show the state left by the record before, or the reset state
    vidx = status.get("seen_vidx", [])
    words = [word & ACQ_STATUS_MASK for word in status.get("seen_status", [])]
    if len(vidx) != len(words) or not words:
        report.mismatch(record, "status", "sampled stages", "pairs of seen_vidx and seen_status", len(words))
        return
    history = [(int(w), int(stage) << 8 | int(attempt) << 12) for w, stage, attempt in state["history"]]
    stale = [(0, 0x100), before]
    while vidx and (vidx[0], words[0] & 0x7700) in stale:
        vidx, words = vidx[1:], words[1:]
    # STAGE, ATTEMPT and ADAPT_STAGE_VIDX change together, so every sampled pair is a change of the model
    pairs = changes([(w, word & 0x7700) for w, word in zip(vidx, words)])
    if not follows(pairs, history):
        report.mismatch(record, "status", "sampled ADAPT_STAGE_VIDX with STAGE and ATTEMPT",
                        [(w, hex(word)) for w, word in history], [(w, hex(word)) for w, word in pairs])
    for pol in range(2):
        flags = [0] + [int(flag) for _, flag in state["aided_history"][pol]]
        seen = changes([(word >> (16 + pol)) & 1 for word in words])
        if not follows(seen, changes(flags)):
            report.mismatch(record, "status", f"sampled AIDED_{'XY'[pol]}", changes(flags), seen)


def check_acq_points(report, record, entry, result, placed):
    # what a record must reach for its test to cover its point, held against the model
    wanted = entry.get("expect_acq")
    if not wanted:
        return
    state = result.adapt
    if "history" not in state:
        report.mismatch(record, "expect_acq", "history", "a model of the controller", "none")
        return
    if "stages" in wanted:
        reached = [[int(stage), int(attempt)] for _, stage, attempt in state["history"]]
        if reached != wanted["stages"]:
            report.mismatch(record, "expect_acq", "stages and attempts", wanted["stages"], reached)
    for label in ("acq_failed", "acquired"):
        if label in wanted and int(state[label]) != int(wanted[label]):
            report.mismatch(record, "expect_acq", label, wanted[label], int(state[label]))
    if "commit_stages" in wanted:
        # the stage in effect just before each commit vector, which must be one of those listed
        if len(placed) != len(wanted["commit_stages"]):
            report.mismatch(record, "expect_acq", "commits inside the record", len(wanted["commit_stages"]), len(placed))
        for number, (vidx, allowed) in enumerate(zip(placed, wanted["commit_stages"])):
            stage = [stage for w, stage, _ in state["history"] if w < vidx][-1]
            if stage not in allowed:
                report.mismatch(record, "expect_acq", f"stage at commit {number} (vector {vidx})", allowed, stage)
    if "voided" in wanted:
        # decisions that an initializing commit overtook, as w, stage and attempt
        dropped = [[int(value) for value in entry] for entry in state.get("voided", [])]
        if dropped != wanted["voided"]:
            report.mismatch(record, "expect_acq", "decisions voided by a commit", wanted["voided"], dropped)
    if "guard_writes" in wanted:
        writes = [int(vidx) for vidx, kind, _ in result.events["bfly"] if kind == "wr"]
        if writes != wanted["guard_writes"]:
            report.mismatch(record, "expect_acq", "vectors of the guard writes", wanted["guard_writes"], writes)
    if "commit_vidx" in wanted:
        if len(placed) != len(wanted["commit_vidx"]):
            report.mismatch(record, "expect_acq", "commits inside the record", len(wanted["commit_vidx"]), len(placed))
        for number, (vidx, (least, most)) in enumerate(zip(placed, wanted["commit_vidx"])):
            if not least <= vidx <= most:
                report.mismatch(record, "expect_acq", f"vector of commit {number}", f"{least} to {most}", vidx)
    loads = [int(vidx) for vidx, _ in getattr(result, "cal_loads", [])]
    if "cal_loads" in wanted and loads != wanted["cal_loads"]:
        report.mismatch(record, "expect_acq", "vectors of the first-stage loads of stage 0", wanted["cal_loads"], loads)
    if wanted.get("cal_at_commits"):
        # every commit enters stage 0 at its vector and runs the blocks of its settings from there
        history = [tuple(int(value) for value in item) for item in state["history"]]
        if not placed:
            report.mismatch(record, "expect_acq", "commits inside the record", "at least 1", 0)
        for number, vidx in enumerate(placed):
            if (vidx, 0, 0) not in history:
                report.mismatch(record, "expect_acq", f"stage 0 entered at commit {number}", (vidx, 0, 0), history)
            cut = placed[number + 1] if number + 1 < len(placed) else float("inf")
            points = cal_load_points(entry["commits"][number]["blk"], vidx)
            seen = [n for n in loads if vidx <= n < cut]
            if seen != points:
                report.mismatch(record, "expect_acq", f"first-stage loads after commit {number}", points, seen)
    if "mimo_increments" in wanted:
        # non-zero increments of the first stage, each with the stage in effect at its interval end
        allowed = wanted["mimo_increments"]
        taken = [(int(vidx), stage_at(state["history"], int(vidx) - vn_adapt.DELAY))
                 for vidx, kind, value in result.events["mimo"] if kind == "inc" and np.any(value)]
        wrong = [item for item in taken if item[1] not in allowed["stages"]]
        if wrong:
            report.mismatch(record, "expect_acq", "first-stage increments by stage", allowed["stages"], wrong[:4])
        if len(taken) < allowed.get("least", 0):
            report.mismatch(record, "expect_acq", "first-stage increments", f"at least {allowed['least']}", len(taken))
    if wanted.get("commit_increments"):
        # every initializing commit of the record lands on a vector that also takes non-zero
        # increments in both filters, which apply on top of the host load
        initializing = [vidx for vidx, commit in zip(placed, entry["commits"]) if commit["blk"]["coef_load"]]
        if not initializing:
            report.mismatch(record, "expect_acq", "initializing commits inside the record", "at least 1", 0)
        for vidx in initializing:
            for unit in ("mimo", "bfly"):
                if not any(int(v) == vidx and kind == "inc" and np.any(value) for v, kind, value in result.events[unit]):
                    report.mismatch(record, "expect_acq", f"{unit} increments on the initializing commit at vector {vidx}",
                                    "non-zero", "none")
    if "aided_changes_min" in wanted:
        counts = [len(changes([0] + [int(flag) for _, flag in state["aided_history"][pol]])) - 1 for pol in range(2)]
        if any(count < least for count, least in zip(counts, wanted["aided_changes_min"])):
            report.mismatch(record, "expect_acq", "data-aided entries and exits", f"at least {wanted['aided_changes_min']}",
                            counts)


BPS_SLIP_BLOCK = 32

# range of the resampler's input samples
SAMP_MIN = -2048
SAMP_MAX = 2047


def check_rs_headroom(report, record, entry, result):
    # resampler output samples beyond the range of the ingest samples, counted in the model's own
    # output, which a record must reach for its test to exercise the extra bit, and optionally the
    # same for the anti-alias filter output that enters the resampler
    wanted = entry.get("expect_rs_headroom")
    if not wanted:
        return
    rs = result.streams["rs"]
    counted = [("resampler output", "least", rs.data["samp"][rs.data_mask()])]
    if "grp_least" in wanted:
        counted.append(("resampler input", "grp_least", np.asarray(result.ingest["samples"])))
    for name, key, samples in counted:
        least = max(1, int(wanted[key]))
        beyond = int(np.sum((samples < SAMP_MIN) | (samples > SAMP_MAX)))
        print(f"record {record}: {beyond} {name} samples outside {SAMP_MIN} to {SAMP_MAX}, "
              f"from {int(samples.min())} to {int(samples.max())}")
        if beyond < least:
            report.mismatch(record, "expect_rs_headroom", f"{name} samples outside {SAMP_MIN} to {SAMP_MAX}",
                            f"at least {least}", beyond)


def check_bps_tracking(report, record, entry, result):
    # the model's own phase search against the channel's carrier, with the frequency word held,
    # and the symbols it leaves beyond the outer level by more than one level unit
    wanted = entry.get("expect_bps")
    if not wanted:
        return
    if entry["blk"]["foe_mode"] != 0 or entry["commits"]:
        report.mismatch(record, "expect_bps", "settings", "frequency word held, no commit", "other")
        return
    channel = entry["channel"]
    bps = result.streams["bps"]
    data = bps.data_mask()
    nvalid = bps.side["nvalid"][data]
    valid = np.arange(4)[None, :] < ((nvalid + 1) // 2)[:, None]
    t = np.arange(int(valid.sum()))
    word = vn_fixed.wrap(entry["blk"]["foe_freq"], 32)
    truth = 2 * np.pi * (float(channel["freq_offset"]) - word / 2.0**32) * t + float(channel["phase"])
    modulation = entry["rec_cfg"]["modulation"]
    unit = vn_const.LEVEL_UNIT[vn_const.mod_name(modulation)]
    levels = vn_bps.LEVELS[vn_bps.modulation_code(modulation)]
    slips = []
    beyond = 0
    for pol in range(2):
        removed = bps.data["phase"][data][:, pol, :][valid] * 2 * np.pi / 65536
        error = np.unwrap(removed) - truth
        blocks = len(error) // BPS_SLIP_BLOCK
        quarter = np.round(error[:blocks * BPS_SLIP_BLOCK].reshape(blocks, -1).mean(axis=1) / (np.pi / 2))
        slips.append(int(np.count_nonzero(np.diff(quarter))))
        parts = bps.data["sym"][data][:, pol][valid]
        beyond += int(np.count_nonzero(np.any(np.abs(parts) > levels * unit, axis=-1)))
    print(f"record {record}: phase search slips {slips[0]} / {slips[1]} (X / Y), {beyond} symbols "
          f"beyond the outer level by more than {unit}")
    if max(slips) > int(wanted.get("slips_most", 0)):
        report.mismatch(record, "expect_bps", "slips of the model's phase search",
                        f"at most {wanted.get('slips_most', 0)}", slips)
    if beyond < max(1, int(wanted["beyond_least"])):
        report.mismatch(record, "expect_bps", "symbols beyond the outer level", f"at least {wanted['beyond_least']}",
                        beyond)


def cal_load_points(settings, e):
    # the skew load and the imbalance loads of a stage-0 run entered at vector e
    first = e + (int(settings["cal_tone_blocks"]) << int(settings["cal_tone_log2"])) + 31
    step = (1 << int(settings["cal_iq_log2"])) + 31
    return [first + block * step for block in range(int(settings["cal_iq_blocks"]) + 1)]


def stage_at(history, v):
    found = history[0]
    for item in history:
        if item[0] > v:
            break
        found = item
    return int(found[1])


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


# the specification's accuracy of stage 0 (adaptation, First-stage calibration)
CAL_READ_LIMIT = 0.18
CAL_CROSS_LIMIT = 0.13
CAL_GAIN_LIMIT = 0.07


def check_cal_readout(report, record, entry, status):
    # the read I-Q skew against the channel's modulo one symbol, and for a polarization whose read
    # loads as it stands (neither weak nor a candidate) the cross and gain factors against the
    # channel's tangent of the phase error and gain ratio over its cosine
    wanted = entry.get("expect_cal")
    if not wanted:
        return
    labels = ("cal_status", "cal_skew", "cal_x", "cal_y")
    if any(label not in status for label in labels):
        report.mismatch(record, "expect_cal", "CAL_STATUS, CAL_SKEW, CAL_X and CAL_Y", "read after the record", "absent")
        return
    word = status["cal_status"][-1]
    if "done" in wanted and (word & 1) != int(wanted["done"]):
        report.mismatch(record, "expect_cal", "CAL_STATUS.DONE", wanted["done"], word & 1)
    if not wanted.get("skew_calibrated"):
        return
    alias_skew = int(entry["blk"]["cal_alias_skew"])
    channel = entry["channel"]
    skews = channel["skew"]
    for pol in range(2):
        name = "XY"[pol]
        phi = signed16(status["cal_skew"][-1] >> (16 * pol))
        weak = (word >> (1 + pol)) & 1
        candidate = (word >> (3 + pol)) & 1
        rule = int(not weak and abs(phi) > 256 * alias_skew)
        if candidate != rule:
            report.mismatch(record, "expect_cal", f"CAND_{name} for read skew {phi}", rule, candidate)
        channel_skew = float(skews[2 * pol]) - float(skews[2 * pol + 1])
        read = phi / 65536
        error = (read - channel_skew + 0.5) % 1.0 - 0.5
        print(f"record {record} {name}: read skew {read:+.4f} against {channel_skew:+.4f}, error {error:+.4f} symbol")
        if weak or abs(error) > CAL_READ_LIMIT:
            report.mismatch(record, "expect_cal", f"read I-Q skew of {name} in symbols, modulo one",
                            f"{channel_skew:.4f} within {CAL_READ_LIMIT}", f"{read:.4f}")
        if weak or candidate:
            continue
        factors = status[labels[2 + pol]][-1]
        cross = signed16(factors) / 2.0**14
        gain = signed16(factors >> 16) / 2.0**14
        phase = np.deg2rad(float(channel.get("iq_phase_deg", [0.0, 0.0])[pol]))
        ratio = 10 ** (float(channel.get("iq_gain_db", [0.0, 0.0])[pol]) / 20)
        print(f"record {record} {name}: cross {cross:+.4f} against {np.tan(phase):+.4f}, "
              f"gain {gain:.4f} against {ratio / np.cos(phase):.4f}")
        if abs(cross - np.tan(phase)) > CAL_CROSS_LIMIT:
            report.mismatch(record, "expect_cal", f"cross factor of {name}",
                            f"{np.tan(phase):.4f} within {CAL_CROSS_LIMIT}", f"{cross:.4f}")
        if abs(gain * np.cos(phase) / ratio - 1.0) > CAL_GAIN_LIMIT:
            report.mismatch(record, "expect_cal", f"gain factor of {name}",
                            f"{ratio / np.cos(phase):.4f} within {CAL_GAIN_LIMIT:.0%}", f"{gain:.4f}")


def compare_snapshot(report, record, result, status):
    # the readout copy that the host read after COEF_SNAP, at the vector index it reported
    if "adapt_snap_vidx" not in status:
        report.mismatch(record, "status", "adapt_snap_vidx", "a snapshot", "absent")
        return
    copy = vn_adapt.snapshot(result.coef_log, status["adapt_snap_vidx"][-1])
    for f in range(16):
        for t in range(15):
            label = f"mimo_rd_{f}_{t}"
            if label not in status:
                report.mismatch(record, "status", label, "a readout word", "absent")
            elif vn_fixed.wrap(status[label][-1], 32) != int(copy["mimo"][f, t]):
                report.mismatch(record, "status", label, int(copy["mimo"][f, t]), vn_fixed.wrap(status[label][-1], 32))
    for f in range(4):
        for t in range(31):
            label = f"bfly_rd_{f}_{t}"
            word = (int(copy["bfly"][f, t, 0]) & 0xFFFF) | ((int(copy["bfly"][f, t, 1]) & 0xFFFF) << 16)
            if label not in status:
                report.mismatch(record, "status", label, "a readout word", "absent")
            elif status[label][-1] != word:
                report.mismatch(record, "status", label, f"0x{word:08x}", f"0x{status[label][-1]:08x}")


def expected_fields(unit, result):
    if unit == "outq":
        return dict(result.entries)
    if unit == "grp":
        counts = result.ingest["counts"]
        samples = result.ingest["samples"]
        groups = len(counts)
        samp = np.zeros((groups, 4, 16), dtype=np.int64)
        starts = np.concatenate([[0], np.cumsum(counts)])
        for group in range(groups):
            samp[group, :, :counts[group]] = samples[:, starts[group]:starts[group + 1]]
        fields = {"valid": np.ones(groups, dtype=np.int64), "first": np.zeros(groups, dtype=np.int64),
                  "last": np.zeros(groups, dtype=np.int64), "err": np.zeros(groups, dtype=np.int64),
                  "count": np.asarray(counts, dtype=np.int64), "samp": samp}
        fields["first"][0] = 1
        fields["last"][-1] = 1
        fields["err"][-1] = int(result.ingest["error"])
        return fields
    vectors = result.streams[unit]
    fields = {"valid": np.ones(len(vectors), dtype=np.int64)}
    fields.update(vectors.side)
    for name, value in vectors.data.items():
        fields[name] = value
    return fields


def compare_entries(report, record, unit, layout, want, got, count):
    for name, _, _ in layout:
        bad = np.nonzero(np.any((got[name][:count] != want[name][:count]).reshape(count, -1), axis=1))[0]
        for vector in bad:
            report.mismatch(record, f"monitor {unit} {name}", f"entry {vector}",
                            np.asarray(want[name][vector]).tolist(), np.asarray(got[name][vector]).tolist())


def compare_monitor(report, unit, lines, results):
    layout = vn_pack.LAYOUTS[unit]
    seen = vn_pack.unpack_lines(lines, layout) if lines else {name: np.zeros(0) for name, _, _ in layout}
    wanted = [expected_fields(unit, result) for result in results]
    total = sum(len(want[layout[0][0]]) for want in wanted)
    if total != len(lines):
        report.mismatch("all", f"monitor {unit}", "entries", total, len(lines))

    # groups and queue entries are all data, compared one for one
    if unit in ("grp", "outq"):
        position = 0
        for record, want in enumerate(wanted):
            count = len(want[layout[0][0]])
            got = {name: value[position:position + count] for name, value in seen.items()}
            compare_entries(report, record, unit, layout, want, got, min(count, len(lines) - position))
            position += count
        return

    # lead-in and flush slots are skipped, because the specification leaves open what the phase
    # search emits for lead-in slots arriving ahead of a record
    data = np.nonzero((seen["leadin"] == 0) & (seen["flush"] == 0))[0]
    starts = [spot for spot, index in enumerate(data) if seen["sor"][index]]
    if len(starts) != len(wanted):
        report.mismatch("all", f"monitor {unit}", "records", len(wanted), len(starts))
    bounds = starts[:len(wanted)] + [len(data)]
    for record, want in enumerate(wanted[:len(starts)]):
        keep = (want["leadin"] == 0) & (want["flush"] == 0)
        want = {name: np.asarray(value)[keep] for name, value in want.items()}
        rows = data[bounds[record]:bounds[record + 1]]
        count = int(np.sum(keep))
        if len(rows) != count:
            report.mismatch(record, f"monitor {unit}", "data vectors", count, len(rows))
        got = {name: value[rows] for name, value in seen.items()}
        compare_entries(report, record, unit, layout, want, got, min(count, len(rows)))


def output_symbols(sim_dir, index, build):
    # symbol times the block wrote or sent for one record, None without an output file
    if build == "mem":
        path = os.path.join(sim_dir, f"result_{index}_sym.hex")
        if not os.path.exists(path):
            return None
        return sum(1 for value in read_region(path) if value >= 0) // 8
    path = os.path.join(sim_dir, f"result_{index}_stream.hex")
    if not os.path.exists(path):
        return None
    return sum(bin(keep & 0xFFFFFFFF).count("1") // 8 for _, keep, _, _ in read_beats(path))


def count_ratio(entry):
    # with the timing loop closed the count follows the channel's own sample clock
    sets = [entry["blk"]] + [commit["blk"] for commit in entry["commits"]]
    if any(blk["timing_closed"] for blk in sets):
        return float(entry["channel"]["sps"]) * (1.0 + float(entry["channel"]["ppm"]) * 1e-6)
    return 2.0 * entry["rec_cfg"]["ratio"] / (1 << 28)


def compare_loops(report, record, result, values):
    # loop registers read after the record: the step of its last data vector, the integrator of
    # its latest update, the pull-in rate and the frequency word of the last vector through the
    # frequency unit
    rs = result.streams["rs"]
    expected = {"timing_step": rs.timing["step"], "timing_integ": rs.timing["integ"] & 0xFFFFFFFF,
                "timing_rate": rs.timing["rate"] & 0xFFFFFFFF,
                "foe_est": int(result.streams["foe"].data["freq"][-1]) & 0xFFFFFFFF}
    for label, value in expected.items():
        if label in values and values[label][-1] != value:
            report.mismatch(record, "loops", label, f"0x{value:08x}", f"0x{values[label][-1]:08x}")


def check_pull(report, entry, values, tolerance):
    # the pull-in rate read after the record against the channel's own clock offset, in ppm
    if "timing_rate" not in values:
        report.mismatch(entry["index"], "loops", "timing_rate", "a readout", "absent")
        return
    nominal = 2.0 * vn_resampler.clamp_step(entry["rec_cfg"]["ratio"]) / (1 << 28)
    offset = float(entry["channel"]["sps"]) * (1.0 + float(entry["channel"]["ppm"]) * 1e-6) / nominal - 1.0
    wanted = offset / (1.0 + offset) * 1e6
    read = -vn_fixed.wrap(values["timing_rate"][-1], 32) / 2.0**34 * 1e6
    if abs(read - wanted) > tolerance:
        report.mismatch(entry["index"], "loops", "pull-in rate in ppm", f"{wanted:.1f} within {tolerance}",
                        f"{read:.1f}")


def check_count(report, entry, delivered, symbols):
    # symbols out equal samples in divided by the oversampling ratio, within one
    samples = delivered // (8 if entry["rec_cfg"]["pack"] else 4)
    ratio = count_ratio(entry)
    if abs(symbols - samples / ratio) > 1.0:
        report.mismatch(entry["index"], "status", "symbol count",
                        f"{samples / ratio:.2f} ({samples} samples at {ratio:.6f})", symbols)


# coefficient log of the bound update monitors

def log_payload(unit, kind, text):
    value = int(text, 16)
    if unit == "mimo":
        count, parts = 16 * 15, 1
    else:
        count = 4 * 31 if kind == "inc" or len(text) > 1000 else 2 * 31
        parts = 2
    words = np.array([(value >> (32 * i)) & 0xFFFFFFFF for i in range(count * parts)], dtype=np.int64)
    words = np.where(words >= 1 << 31, words - (1 << 32), words)
    if parts == 1:
        return words.reshape(16, 15)
    # a complex register packs the real part above the imaginary part
    pairs = words.reshape(count, 2)[:, ::-1]
    if count == 4 * 31 and kind == "wr":
        return pairs.reshape(4, 31, 2)[2:4]
    return pairs.reshape(-1, 31, 2)


def read_coef_log(path, unit):
    events = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) != 5:
                continue
            kind, record, vidx, _, text = words
            events.setdefault(int(record), []).append((int(vidx), kind, log_payload(unit, kind, text)))
    return events


def comparable(events, loads=()):
    # an increment of zero changes nothing, a guard write replaces the increments of filters 2
    # and 3 in its vector, and a restart load replaces every increment of its vector, so none of
    # them is held against the design.
    writes = {vidx for vidx, kind, _ in events if kind == "wr"}
    out = []
    for vidx, kind, value in events:
        value = np.asarray(value)
        if kind == "inc" and (not np.any(value) or vidx in loads):
            continue
        if kind == "inc" and vidx in writes:
            value = value.copy()
            value[2:4] = 0
        out.append((vidx, kind, value))
    return out


def restart_loads(result, unit):
    # vectors at which a restart loads the initial state of the next attempt, and for the MIMO the
    # first-stage loads of stage 0, which replace the increments of their vector as well
    loads = {vidx for vidx, value in getattr(result, "decisions", {}).get(unit, []) if value["restart"]}
    if unit == "mimo":
        loads |= {vidx for vidx, _ in getattr(result, "cal_loads", [])}
    return loads


class Replay:
    def __init__(self, streams):
        self.streams = streams


def check_coef_log(report, sim_dir, records, results, lines):
    # the logged updates must be the model's, and every filter output must be the convolution
    # with the coefficients that the logged updates give
    logs = {}
    for unit in ("mimo", "bfly"):
        path = os.path.join(sim_dir, f"mon_coef_{unit}.txt")
        if not os.path.exists(path):
            report.missing(path)
            return
        logs[unit] = read_coef_log(path, unit)
    for number, result in enumerate(results):
        for unit in ("mimo", "bfly"):
            loads = restart_loads(result, unit)
            want = comparable(result.events[unit], loads)
            got = comparable(logs[unit].get(number, []), loads)
            if len(want) != len(got):
                report.mismatch(number, f"coefficient log {unit}", "updates", len(want), len(got))
            for (w_vidx, w_kind, w_value), (g_vidx, g_kind, g_value) in zip(want, got):
                if (w_vidx, w_kind) != (g_vidx, g_kind) or not np.array_equal(w_value, g_value):
                    same = np.shape(w_value) == np.shape(g_value)
                    spot = np.argwhere(np.asarray(w_value) != np.asarray(g_value)) if same else []
                    detail = spot[0].tolist() if len(spot) else []
                    report.mismatch(number, f"coefficient log {unit}", f"{w_kind} at vector {w_vidx} {detail}",
                                    "model update", f"{g_kind} at vector {g_vidx}")
    mimo = vn_model.Mimo()
    bfly = vn_model.Butterfly()
    replays = []
    for number, (record, result) in enumerate(zip(records, results)):
        ctx = record.context()
        # the monitors log increments and writes only, so the controller's stage changes, restart
        # loads and stage-0 loads come from the model and go ahead of the logged events of their
        # vector
        decided = getattr(result, "decisions", {})
        events = {unit: [(vidx, "acq", value) for vidx, value in decided.get(unit, [])]
                  + [(max(vidx, 0), kind, value) for vidx, kind, value in logs[unit].get(number, [])
                     if not (kind == "inc" and vidx in restart_loads(result, unit))]
                  for unit in ("mimo", "bfly")}
        events["mimo"] += [(vidx, "cal", value) for vidx, value in getattr(result, "cal_loads", [])]
        mimo_out = mimo.process(result.streams["rs"], ctx, events["mimo"])
        bfly_out = bfly.process(mimo_out, ctx, events["bfly"])
        replays.append(Replay({"mimo": mimo_out, "bfly": bfly_out}))
    for unit in ("mimo", "bfly"):
        if unit in lines:
            print(f"coefficient log replay of {unit}")
            compare_monitor(report, unit, lines[unit], replays)


STATS_NAMES = ("count", "sig_pow", "err_pow")


def read_words(path):
    with open(path) as handle:
        return [int(line, 16) for line in handle if line.strip()]


def compare_stats(report, index, entry, result, values, sim_dir, totals):
    # accumulators, status, interrupt bits 16 to 22 and the windows as read after the record
    stats = result.stats
    events = stats["events"]
    expected = {"stats_snap_vidx": stats["snap_vidx"], "stats_status": stats["status"],
                "int_stats": (events["lock"][0] | events["lock"][1] << 1 | events["loss"][0] << 2
                              | events["loss"][1] << 3 | events["slip"][0] << 4
                              | events["slip"][1] << 5 | events["snap_done"] << 6)}
    for pol, tag in enumerate("xy"):
        for number, name in enumerate(STATS_NAMES):
            expected[f"stats_{tag}_{name}"] = stats["acc"][pol][number]
    for label, value in expected.items():
        if label not in values:
            report.mismatch(index, "stats", label, value, "absent")
        elif values[label][-1] != value:
            report.mismatch(index, "stats", label, value, values[label][-1])
    if values.get("hist_refused", [0])[-1] != stats["status"] & 1:
        report.mismatch(index, "stats", "HIST read refused while counting", stats["status"] & 1,
                        values.get("hist_refused", [0])[-1])

    if entry["blk"].get("stats_hist_run") and not entry["commits"]:
        totals["hist"] += result.symbols()
    path = os.path.join(sim_dir, f"result_{index}_hist.hex")
    if not os.path.exists(path):
        report.missing(path)
    else:
        seen = read_words(path)
        compare_region(report, index, "hist", list(stats["hist"]), seen)
        for pol in range(2):
            if sum(seen[4096 * pol:4096 * (pol + 1)]) != totals["hist"]:
                report.mismatch(index, "hist", f"total of polarization {pol}", totals["hist"],
                                sum(seen[4096 * pol:4096 * (pol + 1)]))

    capturing = bool(stats["status"] & 4)
    path = os.path.join(sim_dir, f"result_{index}_snap.hex")
    if values.get("snap_refused", [0])[-1] != int(capturing):
        report.mismatch(index, "stats", "SNAP read refused while capturing", int(capturing),
                        values.get("snap_refused", [0])[-1])
    elif not capturing:
        if not os.path.exists(path):
            report.missing(path)
        else:
            compare_region(report, index, "snap", list(stats["snap"]), read_words(path))


def check(case_path, sim_dir, build, limit, monitors):
    with open(case_path) as handle:
        case = json.load(handle)
    report = Report(limit)
    model = vn_model.Model()
    results = []
    records = []
    compared = 0
    stats_totals = {"hist": 0}
    before = (0, 0)
    for entry in plan(case):
        index = entry["index"]
        status_path = os.path.join(sim_dir, f"result_{index}_status.txt")
        if not os.path.exists(status_path):
            report.missing(status_path)
            break
        status = read_status(status_path)
        stored = os.path.join(sim_dir, f"record_{index}.bin")
        if os.path.exists(stored):
            with open(stored, "rb") as handle:
                data = handle.read()
        else:
            data, _ = record_bytes(entry)
        delivered = status.get("input_bytes", [len(data)])[-1]
        error = bool(status.get("input_error", [0])[-1])
        placed = []
        kept = []
        for number, value in enumerate(status.get("commit_vidx", [])):
            if value == 0xFFFFFFFF:
                print(f"NOTE record {index}: commit {number} was applied after the record")
                continue
            if number < len(entry["commits"]) and value % (1 << entry["commits"][number]["block_log2"]):
                report.mismatch(index, "status", f"commit_vidx {number}", "a block boundary", value)
            placed.append(value)
            kept.append(number)
        if len(status.get("commit_vidx", [])) == len(entry["commits"]):
            entry = dict(entry, commits=[entry["commits"][number] for number in kept])
        stats_path = os.path.join(sim_dir, f"result_{index}_stats.txt")
        stats_values = read_status(stats_path) if os.path.exists(stats_path) else None
        if stats_values and stats_values.get("snap_trigger_before", [0])[-1]:
            model.stats.host_trigger()
        try:
            record = model_record(entry, data[:delivered], placed, error)
            result = model.run(record)
        except ValueError as problem:
            report.mismatch(index, "status", "commit_vidx", "a valid commit vector", str(problem))
            break
        results.append(result)
        records.append(record)
        compare_status(report, index, result, status)
        check_expected_status(report, index, case, status)
        if stats_values is not None:
            compare_stats(report, index, entry, result, stats_values, sim_dir, stats_totals)
        adapt_path = os.path.join(sim_dir, f"result_{index}_adapt.txt")
        adapt = read_status(adapt_path) if os.path.exists(adapt_path) else {}
        compare_adapt(report, index, result, adapt, required=bool(case.get("adapt_status")))
        if "seen_status" in adapt or "adapt_stage_vidx" in adapt:
            compare_acq(report, index, result, adapt, before)
        compare_cal(report, index, entry, result, adapt)
        check_cal_points(report, index, entry, result, adapt, model.adapt.cal)
        check_acq_points(report, index, entry, result, placed)
        check_schedule_points(report, index, entry, result, adapt, model.adapt.cal)
        check_cal_readout(report, index, entry, adapt)
        check_rs_headroom(report, index, entry, result)
        check_bps_tracking(report, index, entry, result)
        if "stage" in result.adapt:
            before = (result.adapt["stage_vidx"], acq_status(result.adapt) & 0x7700)
        if "adapt_snap_vidx" in adapt or index in case.get("coef_readout", []):
            compare_snapshot(report, index, result, adapt)
        if build == "mem":
            for region, expected in (("sym", result.symbol_region()), ("dec", result.decision_region())):
                path = os.path.join(sim_dir, f"result_{index}_{region}.hex")
                if not os.path.exists(path):
                    report.missing(path)
                    continue
                compare_region(report, index, region, list(expected), read_region(path))
        else:
            path = os.path.join(sim_dir, f"result_{index}_stream.hex")
            if not os.path.exists(path):
                report.missing(path)
            else:
                compare_beats(report, index, result.stream_beats(), read_beats(path))
        loops_path = os.path.join(sim_dir, f"result_{index}_loops.txt")
        if os.path.exists(loops_path):
            compare_loops(report, index, result, read_status(loops_path))
        if "expect_pull_ppm" in case:
            if os.path.exists(loops_path):
                check_pull(report, entry, read_status(loops_path), float(case["expect_pull_ppm"]))
            else:
                report.missing(loops_path)
        symbols = output_symbols(sim_dir, index, build)
        if symbols is not None:
            check_count(report, entry, delivered, symbols)
        compared += 1
    traces = {}
    for unit in monitors:
        path = os.path.join(sim_dir, f"mon_{unit}.hex")
        if not os.path.exists(path):
            report.missing(path)
            continue
        with open(path) as handle:
            lines = [line for line in handle if line.strip()]
        traces[unit] = lines
        compare_monitor(report, unit, lines, results)
    if case.get("coef_log"):
        if "mimo" not in traces or "bfly" not in traces:
            report.missing("mon_mimo.hex and mon_bfly.hex for the coefficient log")
        check_coef_log(report, sim_dir, records, results, traces)
    print(f"{compared} records compared, {report.count} mismatches")
    return 1 if report.count or compared == 0 else 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="vn_case.py")
    sub = parser.add_subparsers(dest="command", required=True)
    gen_parser = sub.add_parser("gen", help="write the records and the setup of a case")
    gen_parser.add_argument("--case", required=True)
    gen_parser.add_argument("--out", required=True)
    gen_parser.add_argument("--no-expect", action="store_true", help="leave out the expected counts and the model run")
    check_parser = sub.add_parser("check", help="compare simulation outputs with the model")
    check_parser.add_argument("--case", required=True)
    check_parser.add_argument("--dir", required=True)
    check_parser.add_argument("--build", choices=("mem", "stream"), default="mem")
    check_parser.add_argument("--monitors", default="", help="comma-separated units whose traces must be present")
    check_parser.add_argument("--limit", type=int, default=50, help="mismatches printed")
    args = parser.parse_args(argv)
    if args.command == "gen":
        return gen(args.case, args.out, not args.no_expect)
    units = [unit for unit in args.monitors.split(",") if unit]
    for unit in units:
        if unit not in vn_pack.LAYOUTS:
            parser.error(f"no monitor {unit}")
    return check(args.case, args.dir, args.build, args.limit, units)


if __name__ == "__main__":
    sys.exit(main())
