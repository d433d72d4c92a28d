import argparse
import concurrent.futures
import json
import os
import subprocess
import sys
import time

import numpy as np

import vn_adapt
import vn_cal
import vn_case
import vn_const
import vn_ingest
import vn_pack
import vn_snr
import vn_twin_acq
import vn_twin_cal

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
CASES = os.path.join(ROOT, "dv", "tests", "cases")

SYMBOL_RATE = 64e9
ACQ_SYMBOLS = 100_000
ACQ_LIMIT = 100_000
SNR_MARGIN = 0.3
SETTLE = 1024
TAIL = 64
MEASURED = 16384

# equalizer and loop settings of every accuracy and acquisition record: the staged acquisition
# with the settings of the twin's study, those of 64-QAM in FORMATS
BLOCK = {
    "timing_closed": 1, "timing_kp_shift": 10, "timing_ki_shift": 18, "timing_clamp": 65535,
    "foe_mode": 1, "foe_block_log2": 8, "foe_track_shift": 1, "acq_foe_blocks": 12,
    "phases": 32, "bps_window": 33, "mimo_taps": 15, "bfly_taps": 31,
    "adapt_mode": 4, "adapt_interval": 88, "adapt_guard_updates": 60, "adapt_lock_updates": 200,
    "adapt_cma_updates": 160, "adapt_rde_updates": 0, "acq_attempts": 5,
    "acq_bfly_taps": 7, "acq_mimo_taps": 5, "acq_mimo_cross": 0, "adapt_mimo_dd_cross": 1,
    "adapt_mu_cma_shift": 2, "adapt_mu_rde_shift": 4, "adapt_mu_dd_shift": 7, "adapt_mu_mimo_shift": 2,
    "adapt_mu_da_shift": 7, "adapt_mu_mimo_dd_shift": 7,
}


def level_unit(modulation):
    return vn_adapt.LEVEL_UNIT[vn_const.MODULATIONS[modulation]]


def stage0_block(settings, modulation):
    # the twin's stage 0 and blind-loop settings in register units, with stage 0 enabled in every
    # record whatever its reset value
    return {
        "cal_enable": 1, "cal_hold": int(settings["cal_hold"]),
        "cal_tone_log2": int(settings["cal_block_log2"]), "cal_tone_blocks": int(settings["cal_blocks"]),
        "cal_iq_log2": int(settings["cal_iq_log2"]), "cal_iq_blocks": int(settings["cal_iq_blocks"]),
        "cal_iq_shift": int(settings["cal_iq_shift"]),
        "cal_tone_min": int(round(settings["cal_tone_min"] * 2**12)),
        "cal_alias_skew": int(round(settings["alias_skew"] * 2**8)),
        "cal_alias_eye": int(round(settings["alias_eye"] * level_unit(modulation)**2 / 2**8)),
        "acq_blind_interval": int(vn_adapt.MIN_INTERVAL), "acq_blind_delay": int(vn_adapt.DELAY),
    }


BLOCK.update(stage0_block(vn_twin_cal.DEFAULTS, "qam16"))

# the longest stage limits within the time budget of the acquisition controller at an interval
# of 88; the model does not acquire the accuracy records with them, so the records keep theirs
BUDGET_BLOCK = {"cal_iq_blocks": 6, "adapt_cma_updates": 14, "acq_foe_blocks": 4, "adapt_lock_updates": 18}
FORMATS = {
    "qam16": {},
    "qam64": {"acq_bfly_taps": 11, "acq_mimo_taps": 7, "adapt_cma_updates": 200, "acq_foe_blocks": 8,
              "adapt_cma_step1_updates": 100, "adapt_mu_cma_step1_shift": 3,
              "adapt_cma_step2_updates": 150, "adapt_mu_cma_step2_shift": 4,
              "adapt_mu_dd_shift": 8, "adapt_mu_mimo_dd_shift": 8,
              "cal_alias_eye": stage0_block(vn_twin_cal.DEFAULTS, "qam64")["cal_alias_eye"]},
}

RECORD_VECTORS = ACQ_SYMBOLS * 2 // 8
STAGE0_BUDGET = 3072
ATTEMPT_BUDGET = 5400
SCHEDULE_ATTEMPTS = 4


def stage0_end(blk):
    # blind start of the record start's entry: the stage-0 run or the timing handover, the later
    return max(vn_adapt.Engine.run_end(0, blk, True), vn_adapt.handover_vector(blk))


def attempt_length(blk, alias=True):
    # longest attempt from its restart vector to the next restart's, with the interval of every
    # stage K, no measure threshold and no radius-directed stage
    if int(blk["adapt_rde_updates"]) or any(int(blk[name]) for name in
                                            ("acq_cma_thresh", "acq_eye_thresh", "adapt_det_thresh")):
        raise ValueError("the budget assumes no radius-directed stage and no threshold")
    interval = max(int(blk["adapt_interval"]), vn_adapt.MIN_INTERVAL)
    if int(blk["acq_blind_interval"]) not in (0, interval) or int(blk["acq_blind_delay"]) != vn_adapt.DELAY:
        raise ValueError("the budget assumes one interval and the delay of 96 in every stage")
    block = 1 << max(int(blk["foe_block_log2"]), 4)
    rerun = vn_cal.run_end(0, blk) if alias else 0
    updates = int(blk["adapt_cma_updates"]) + int(blk["adapt_lock_updates"]) + 1
    return rerun + updates * interval + block * (int(blk["acq_foe_blocks"]) + 1) + 2 * vn_adapt.DELAY - 4


def block_settings(modulation):
    return dict(BLOCK, **FORMATS[modulation])


# modulation and channel SNR of the two accuracy points
POINTS = (("qam16", 18.0), ("qam64", 24.0))


def random_case(seed):
    # one acquisition record: a random polarization state and impairment set at one of the two
    # accuracy points, from center taps with both loops closed
    rng = np.random.default_rng([0x5641, seed])
    modulation, snr_db = POINTS[seed % 2]
    channel = {
        "modulation": modulation,
        "snr_db": snr_db,
        "symbols": ACQ_SYMBOLS,
        "sps": 2.0,
        "prbs_x": "prbs23",
        "prbs_y": "prbs31",
        "pol_theta": float(0.5 * np.arccos(rng.uniform(-1.0, 1.0))),
        "pol_phi": float(rng.uniform(-np.pi, np.pi)),
        "pol_theta_out": float(0.5 * np.arccos(rng.uniform(-1.0, 1.0))),
        "pol_phi_out": float(rng.uniform(-np.pi, np.pi)),
        "dgd": float(rng.uniform(0.0, 0.5)),
        "skew": [float(value) for value in rng.uniform(-0.4, 0.4, 4)],
        "iq_gain_db": [float(value) for value in rng.uniform(-1.0, 1.0, 2)],
        "iq_phase_deg": [float(value) for value in rng.uniform(-8.0, 8.0, 2)],
        "freq_offset": float(rng.uniform(-0.125, 0.125)),
        "linewidth": 100e3 / SYMBOL_RATE,
        "phase": float(rng.uniform(-np.pi, np.pi)),
        "timing_offset": float(rng.uniform(-0.5, 0.5)),
        "ppm": float(rng.uniform(-200.0, 200.0)),
        "adc_bits": 8,
        "pack": 8,
    }
    return {
        "description": f"Acquisition case {seed}",
        "seed": 7000 + seed,
        "defaults": {"coef_init": "center", "blk": block_settings(modulation)},
        "records": [{"channel": channel}],
    }


INITIAL_NAMES = ("identity", "rotation", "circular", "rotation_minus", "circular_minus")


def twin_settings(blk, modulation="qam16"):
    # the twin's settings for a record's block-class set, for the settings the twin has
    for name in ("acq_cma_thresh", "acq_rde_thresh", "acq_eye_thresh", "adapt_det_thresh"):
        if int(blk[name]):
            raise ValueError(f"the twin has no threshold in the units of {name}")
    steps = [[int(blk[f"adapt_cma_step{k}_updates"]), int(blk[f"adapt_mu_cma_step{k}_shift"])]
             for k in (1, 2) if int(blk[f"adapt_cma_step{k}_updates"])]
    attempts = int(blk["acq_attempts"])
    settings = {
        "acq_taps": int(blk["acq_bfly_taps"]), "bfly_taps": int(blk["bfly_taps"]),
        "interval": max(int(blk["adapt_interval"]), 88),
        "cma_shift": int(blk["adapt_mu_cma_shift"]), "rde_shift": int(blk["adapt_mu_rde_shift"]),
        "dd_shift": int(blk["adapt_mu_dd_shift"]), "da_shift": int(blk["adapt_mu_da_shift"]),
        "mimo_shift": int(blk["adapt_mu_mimo_shift"]), "mimo_dd_shift": int(blk["adapt_mu_mimo_dd_shift"]),
        "cma_steps": steps, "mimo_steps": [], "dd_steps": [],
        "mimo_acq_taps": int(blk["acq_mimo_taps"]), "mimo_acq_cross": int(blk["acq_mimo_cross"]),
        "mimo_dd_taps": int(blk["mimo_taps"]), "mimo_dd_cross": int(blk["adapt_mimo_dd_cross"]),
        "cma_limit": int(blk["adapt_cma_updates"]), "rde_limit": int(blk["adapt_rde_updates"]),
        "measure_updates": int(blk["acq_measure_updates"]), "foe_block_log2": int(blk["foe_block_log2"]),
        "foe_blocks": int(blk["acq_foe_blocks"]), "track_shift": int(blk["foe_track_shift"]),
        "lock_limit": int(blk["adapt_lock_updates"]), "guard_updates": int(blk["adapt_guard_updates"]),
        "initial": [INITIAL_NAMES[int(code)] for code in blk["acq_initial"][:attempts]],
        "attempts": attempts, "alias_margin": int(blk["foe_alias_margin"]) / 2.0**32,
        "start_word": int(vn_ingest.signed(int(blk["foe_freq"]), 32)) / 2.0**32,
        "qpsk": {}, "qam16": {}, "qam64": {},
        "cal": int(blk["cal_enable"]), "cal_hold": int(blk["cal_hold"]), "alias_zero": 0,
        "cal_block_log2": int(blk["cal_tone_log2"]), "cal_blocks": int(blk["cal_tone_blocks"]),
        "cal_iq_log2": int(blk["cal_iq_log2"]), "cal_iq_blocks": int(blk["cal_iq_blocks"]),
        "cal_iq_shift": int(blk["cal_iq_shift"]), "cal_tone_min": int(blk["cal_tone_min"]) / 2**12,
        "alias_skew": int(blk["cal_alias_skew"]) / 2**8,
        "alias_eye": int(blk["cal_alias_eye"]) * 2**8 / level_unit(modulation)**2,
        "blind_interval": int(blk["acq_blind_interval"]) or max(int(blk["adapt_interval"]), 88),
        "blind_delay": int(blk["acq_blind_delay"]),
    }
    return settings


def twin_symbols(entry):
    # phase-search output of the staged acquisition in the twin, for one planned record
    record = vn_twin_acq.front_of_entry(entry)
    modulation = vn_twin_acq.FORMATS[int(entry["rec_cfg"]["modulation"])]
    case = vn_twin_acq.Case(dict(record, channel=entry["channel"]), twin_settings(entry["blk"], modulation))
    case.run()
    return case.z


def simulate(case_path, out_dir, simulator, test, seed):
    # the steps of the top-level test script for a case file anywhere: generate, simulate, compare
    # the case leaves out the expected counts, which nothing here reads, so the model runs once
    os.makedirs(out_dir, exist_ok=True)
    model = [sys.executable, os.path.join(HERE, "vn_case.py")]
    reasons = []
    with open(os.path.join(out_dir, "gen.log"), "w") as log:
        if subprocess.call(model + ["gen", "--case", case_path, "--out", out_dir, "--no-expect"], stdout=log,
                           stderr=subprocess.STDOUT, cwd=ROOT):
            return ["case generation failed"]
    args = [f"+TEST={test}", f"+SEED={seed}", f"+OUT_DIR={out_dir}", f"+CASE_DIR={out_dir}",
            f"+MON_DIR={out_dir}"]
    sim_log = os.path.join(out_dir, "sim.log")
    with open(sim_log, "w") as log:
        status = subprocess.call(simulator + args, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT)
    with open(sim_log) as log:
        text = log.read()
    if status:
        reasons.append(f"simulation exit {status}")
    if not any(line.startswith(f"PASS {test}") for line in text.splitlines()):
        reasons.append("no PASS line")
    lowered = text.lower()
    if "%error" in lowered or "error:" in lowered or "assertion failed" in lowered or "\nFAIL" in text:
        reasons.append("error in the simulation log")
    if reasons:
        return reasons
    monitors = "grp,rs,mimo,bfly,foe,bps,dec,outq"
    with open(os.path.join(out_dir, "check.log"), "w") as log:
        if subprocess.call(model + ["check", "--case", case_path, "--dir", out_dir, "--build", "mem",
                                    "--monitors", monitors], stdout=log, stderr=subprocess.STDOUT, cwd=ROOT):
            reasons.append("model comparison failed")
    return reasons


def rtl_symbols(out_dir, index):
    # symbol region of a record as complex symbols per polarization
    values = vn_case.read_region(os.path.join(out_dir, f"result_{index}_sym.hex"))
    raw = np.array([value for value in values if value >= 0], dtype=np.uint8)
    words = raw[:len(raw) // 8 * 8].view("<i2").astype(float).reshape(-1, 2, 2)
    return (words[..., 0] + 1j * words[..., 1]).T


def rtl_lock(out_dir):
    # per record, the symbol index of every output vector and its two lock flags, from the
    # output queue trace
    with open(os.path.join(out_dir, "mon_outq.hex")) as handle:
        lines = [line for line in handle if line.strip()]
    fields = vn_pack.unpack_lines(lines, vn_pack.LAYOUTS["outq"])
    records = []
    for k in range(len(lines)):
        if fields["sor"][k] or not records:
            records.append({"symbol": [], "lock": [], "done": 0})
        item = records[-1]
        item["symbol"].append(item["done"])
        item["lock"].append(fields["lock"][k].astype(bool))
        item["done"] += (int(fields["nvalid"][k]) + 1) // 2
    return [{"symbol": np.array(item["symbol"]), "lock": np.array(item["lock"]).reshape(-1, 2)}
            for item in records]


def first_lock(lock):
    # first symbol from which both polarizations stay locked to the record's end, or None
    both = lock["lock"].all(axis=1)
    if not len(both) or not both[-1]:
        return None
    start = len(both) - int(np.argmin(both[::-1])) if not both.all() else 0
    return int(lock["symbol"][start])


def record_entry(case_path, index):
    with open(case_path) as handle:
        case = json.load(handle)
    return vn_case.plan(case)[index]


def accuracy_case(settings=None):
    # the channels of the accuracy case file, with the block-class sets of the acquisition draws
    # and any fields of settings in place of theirs
    with open(os.path.join(CASES, "accuracy.json")) as handle:
        case = json.load(handle)
    case["defaults"]["blk"] = dict(BLOCK)
    for record, (modulation, _) in zip(case["records"], POINTS):
        record["blk"] = dict(FORMATS[modulation], **(settings or {}))
    return case


def accuracy(args):
    simulator = args.simulator.split()
    settings = json.loads(args.settings)
    unknown = sorted(set(settings) - set(BLOCK))
    if unknown:
        raise SystemExit(f"not a block setting of the accuracy records: {', '.join(unknown)}")
    out_dir = os.path.join(args.out, "accuracy" if not settings else "accuracy-settings")
    os.makedirs(out_dir, exist_ok=True)
    case_path = os.path.join(out_dir, "case.json")
    with open(case_path, "w") as handle:
        json.dump(accuracy_case(settings), handle, indent=1)
    if settings:
        print(f"block settings replaced in both records: {json.dumps(settings, sort_keys=True)}")
    started = time.time()
    reasons = simulate(case_path, out_dir, simulator, args.test, args.seed)
    print(f"simulation and model comparison: {'; '.join(reasons) or 'bit-exact'} "
          f"({time.time() - started:.0f} s)")
    if reasons:
        return 1
    locks = rtl_lock(out_dir)
    failed = 0
    for index, (modulation, snr_db) in enumerate(POINTS):
        entry = record_entry(case_path, index)
        data, generated = vn_case.record_bytes(entry)
        twin = twin_symbols(entry)
        rtl = rtl_symbols(out_dir, index)
        sent = generated["sent"]
        lock = first_lock(locks[index])
        name = f"{modulation} at {snr_db:g} dB"
        if lock is None:
            # not a result, only to show how far both got
            half = min(rtl.shape[1], twin.shape[1]) // 2
            rtl_snr, _ = vn_snr.output_snr(rtl, sent, half, 2 * half - TAIL)
            twin_snr, _ = vn_snr.output_snr(twin, sent, half, 2 * half - TAIL)
            print(f"FAIL {name}: no PRBS lock held to the record's end. Second half without lock: "
                  f"RTL {rtl_snr[0]:.2f} / {rtl_snr[1]:.2f} dB, twin {twin_snr[0]:.2f} / {twin_snr[1]:.2f} dB")
            failed += 1
            continue
        start = lock + SETTLE
        stop = min(rtl.shape[1], twin.shape[1], sent.shape[1]) - TAIL
        if stop - start < MEASURED:
            print(f"{name}: locked at symbol {lock}, too few symbols left to measure")
            failed += 1
            continue
        rtl_snr, _ = vn_snr.output_snr(rtl, sent, start, stop)
        twin_snr, _ = vn_snr.output_snr(twin, sent, start, stop)
        worst = max(t - r for r, t in zip(rtl_snr, twin_snr))
        verdict = "PASS" if worst <= SNR_MARGIN else "FAIL"
        failed += verdict == "FAIL"
        print(f"{verdict} {name}: lock at symbol {lock}, symbols {start} to {stop}, "
              f"RTL {rtl_snr[0]:.2f} / {rtl_snr[1]:.2f} dB, twin {twin_snr[0]:.2f} / {twin_snr[1]:.2f} dB "
              f"(X / Y), RTL below twin by at most {worst:.2f} dB")
    return 1 if failed else 0


def signed(value, bits):
    return int(vn_ingest.signed(int(value) & ((1 << bits) - 1), bits))


def wrapped(value):
    return (value + 0.5) % 1.0 - 0.5


def readout(out_dir, entry):
    # the host's view of a record after it, with the stage-0 results against the channel's I-Q
    # skew and imbalance, the frequency word against its offset and the last smoothed measure
    adapt = vn_case.read_status(os.path.join(out_dir, "result_0_adapt.txt"))
    loops = vn_case.read_status(os.path.join(out_dir, "result_0_loops.txt"))
    needed = ("adapt_status", "adapt_measure", "cal_status", "cal_skew", "cal_x", "cal_y")
    missing = [name for name in needed if name not in adapt] + [name for name in ("foe_est",) if name not in loops]
    if missing:
        raise ValueError("registers not read back: " + ", ".join(missing))
    channel, blk = entry["channel"], entry["blk"]
    modulation = channel["modulation"]
    status, cal = adapt["adapt_status"][-1], adapt["cal_status"][-1]
    read = [signed(adapt["cal_skew"][-1] >> 16 * pol, 16) / 2**16 for pol in range(2)]
    words = (adapt["cal_x"][-1], adapt["cal_y"][-1])
    cross = [signed(word, 16) / 2**14 for word in words]
    gain = [(word >> 16 & 0xFFFF) / 2**14 for word in words]
    weak = [bool(cal >> 1 + pol & 1) for pol in range(2)]
    candidate = [bool(cal >> 3 + pol & 1) for pol in range(2)]
    flip = [bool(cal >> 5 + pol & 1) for pol in range(2)]
    loaded = []
    for pol in range(2):
        if flip[pol]:
            loaded.append(read[pol] - np.sign(read[pol]))
        else:
            loaded.append(read[pol])
    true_skew, true_cross, true_gain = vn_twin_cal.channel_inverse(channel)
    measure = adapt["adapt_measure"][-1]
    count, total = measure & 0xFFF, measure >> 12
    stage = status >> 8 & 7
    eye = total * 2**15 / count / level_unit(modulation)**2 if count else None
    return {
        "modulation": vn_const.MODULATIONS[modulation], "cal_done": bool(cal & 1), "weak": weak,
        "candidate": candidate, "flip": flip, "alias": cal >> 8 & 3, "state": cal >> 12 & 7,
        "skew_true": true_skew, "skew_read": read, "skew_loaded": loaded,
        "read_error": [wrapped(r - s) for r, s in zip(read, true_skew)],
        "cross": cross, "cross_error": [c - s for c, s in zip(cross, true_cross)],
        "gain": gain, "gain_error": [g / s - 1 for g, s in zip(gain, true_gain)],
        "freq_error": wrapped(signed(loops["foe_est"][-1], 32) / 2**32 - float(channel["freq_offset"])),
        "stage": stage, "attempts": (status >> 12 & 7) + 1, "acquired": bool(status >> 19 & 1),
        "failed": bool(status >> 18 & 1),
        # the measure is the dispersion in the blind stages and the decision error from stage 3 on
        "eye": eye if stage >= 3 else None, "dispersion": eye if stage < 3 else None,
        "diverged": False, "constant": False,
    }


def describe(seed, lock, view):
    if lock is not None and lock < ACQ_LIMIT:
        text = f"case {seed}: locked at symbol {lock}"
    else:
        text = (f"case {seed}: no lock within {ACQ_LIMIT} symbols, "
                f"{vn_twin_acq.STAGE_NAMES[view['stage']]} in attempt {view['attempts']}")
    text += ", frequency error {:+.2e}, I-Q skew X {:+.3f} Y {:+.3f} read {:+.3f} {:+.3f} loaded {:+.3f} {:+.3f}".format(
        view["freq_error"], *view["skew_true"], *view["skew_read"], *view["skew_loaded"])
    text += ", cross {:+.3f} {:+.3f} gain {:.3f} {:.3f} against {:+.3f} {:+.3f} and {:.3f} {:.3f}".format(
        *view["cross"], *view["gain"], *[c - e for c, e in zip(view["cross"], view["cross_error"])],
        *[g / (1 + e) for g, e in zip(view["gain"], view["gain_error"])])
    if view["eye"] is not None:
        text += f", eye {view['eye']:.2f}"
    elif view["dispersion"] is not None:
        text += f", dispersion {view['dispersion']:.2f}"
    return text


def acquisition_case(seed, args):
    out_dir = os.path.join(args.out, "acquisition", f"case_{seed}")
    os.makedirs(out_dir, exist_ok=True)
    case_path = os.path.join(out_dir, "case.json")
    case = random_case(seed)
    with open(case_path, "w") as handle:
        json.dump(case, handle, indent=1)
    started = time.time()
    reasons = simulate(case_path, out_dir, args.simulator.split(), args.test, args.seed)
    lock = view = None
    if not reasons:
        lock = first_lock(rtl_lock(out_dir)[0])
        try:
            view = readout(out_dir, vn_case.plan(case)[0])
        except (OSError, ValueError) as problem:
            reasons.append(str(problem))
        else:
            with open(os.path.join(out_dir, "readout.json"), "w") as handle:
                json.dump(dict(view, seed=seed, lock=lock), handle, indent=1)
    return reasons, lock, view, time.time() - started


def spread(values):
    values = np.abs(np.asarray(values, dtype=float))
    return f"largest {values.max():.4f}, rms {np.sqrt(np.mean(values ** 2)):.4f}"


def acquisition(args):
    misses = []
    failures = []
    views = []
    causes = {}
    passes = 0
    seeds = range(args.first, args.first + args.cases)
    names = {0: "QPSK", 1: "16-QAM", 2: "64-QAM"}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = pool.map(lambda seed: acquisition_case(seed, args), seeds)
        for seed, (reasons, lock, view, seconds) in zip(seeds, outcomes):
            if reasons:
                failures.append((seed, "; ".join(reasons)))
                print(f"case {seed}: FAIL ({'; '.join(reasons)}, {seconds:.0f} s)", flush=True)
                continue
            views.append(view)
            line = describe(seed, lock, view)
            print(f"{line} ({seconds:.0f} s)", flush=True)
            if lock is not None and lock < ACQ_LIMIT:
                passes += 1
            else:
                misses.append(line)
                key = (vn_twin_acq.cause(view), view["modulation"])
                causes[key] = causes.get(key, 0) + 1
    print(f"{passes} of {args.cases} cases locked within {ACQ_LIMIT} symbols")
    if views:
        # no accuracy is specified for these, so they are figures and not a verdict
        print(f"stage-0 readout over {2 * len(views)} polarizations against the channel:")
        print("  read skew error, symbol (mod 1): " + spread([e for v in views for e in v["read_error"]]))
        print("  cross factor error: " + spread([e for v in views for e in v["cross_error"]]))
        print("  gain factor error, relative: " + spread([e for v in views for e in v["gain_error"]]))
        print("  weak tones {}, stage 0 not done in {} records".format(
            sum(sum(v["weak"]) for v in views), sum(not v["cal_done"] for v in views)))
    if failures:
        print("failed runs:")
        for seed, reason in failures:
            print(f"  case {seed}: {reason}")
    if misses:
        print("misses:")
        for line in misses:
            print("  " + line)
        print("misses by cause: " + ", ".join(
            f"{what} {names[m]} {count}" for (what, m), count in sorted(causes.items())))
    required = args.cases - args.cases * 4 // 200
    return 0 if passes >= required and not failures else 1


def main(argv=None):
    parser = argparse.ArgumentParser(prog="vn_targets.py")
    parser.add_argument("target", choices=("accuracy", "acquisition"))
    parser.add_argument("--simulator", required=True, help="command line of the memory build's simulation")
    parser.add_argument("--test", required=True, help="top-level test that runs the records")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=4)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=1, help="acquisition cases run at once")
    parser.add_argument("--settings", default="{}", help="accuracy: block settings in place of the defaults, a JSON object")
    args = parser.parse_args(argv)
    return accuracy(args) if args.target == "accuracy" else acquisition(args)


if __name__ == "__main__":
    sys.exit(main())
