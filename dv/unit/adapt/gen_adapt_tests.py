#!/usr/bin/env python3
"""Write stimulus and expected files for the adaptation engine testbench.

Usage: gen_adapt_tests.py OUTDIR
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import vn_adapt  # noqa: E402
import vn_case  # noqa: E402
import vn_model  # noqa: E402

SETTINGS = ("mimo_taps", "bfly_taps", "coef_load", "foe_freq", "bps_phases", "bps_window", "adapt_mode",
            "adapt_mu_cma_shift", "adapt_mu_dd_shift", "adapt_mu_mimo_shift", "adapt_mu_rde_shift",
            "adapt_interval", "adapt_guard_updates", "adapt_cma_updates", "adapt_rde_updates",
            "adapt_mimo_frozen", "adapt_guard_rearm", "adapt_det_thresh", "foe_mode", "foe_track_shift",
            "foe_block_log2", "foe_alias_margin", "adapt_lock_updates", "acq_bfly_taps", "acq_mimo_taps",
            "acq_mimo_cross", "adapt_mimo_dd_cross", "acq_attempts", "acq_measure_updates", "acq_cma_thresh",
            "acq_rde_thresh", "acq_eye_thresh", "acq_foe_blocks", "adapt_mu_da_shift", "adapt_mu_mimo_dd_shift",
            "adapt_mu_cma_step1_shift", "adapt_mu_cma_step2_shift", "adapt_cma_step1_updates",
            "adapt_cma_step2_updates", "acq_initial", "timing_pull_sub_log2", "timing_pull_lag",
            "timing_pull_blocks")
# stage-0 settings, which follow the record-class values on a settings line
CAL_SETTINGS = ("cal_enable", "cal_hold", "cal_tone_log2", "cal_tone_blocks", "cal_iq_log2",
                "cal_iq_blocks", "cal_iq_shift", "cal_tone_min", "cal_alias_skew", "cal_alias_eye",
                "acq_blind_interval", "acq_blind_delay")
IDLE_BETWEEN = 120
SNAP_SETTLE = 12


def pack(values, width):
    # element 0 in the least significant bits, as in a packed array
    total = 0
    for index, value in enumerate(np.asarray(values).reshape(-1)):
        total |= (int(value) & ((1 << width) - 1)) << (width * index)
    return total


def complex_words(values):
    # a complex register packs the real part above the imaginary part
    values = np.asarray(values).reshape(-1, 2)
    return np.stack([values[:, 1], values[:, 0]], axis=1)


def hex_of(value, bits):
    return f"{value:0{bits // 4}x}"


def mimo_hex(values):
    return hex_of(pack(values, 32), 16 * 15 * 32)


def bfly_hex(values):
    full = np.zeros((4, 31, 2), dtype=np.int64)
    values = np.asarray(values)
    full[4 - values.shape[0]:] = values.reshape(-1, 31, 2)
    return hex_of(pack(complex_words(full), 32), 4 * 31 * 64)


def host_line(host):
    mimo = hex_of(pack(host["mimo"], 16), 16 * 15 * 16)
    bfly = hex_of(pack(complex_words(host["bfly"]), 16), 4 * 31 * 32)
    return f"h {mimo} {bfly}"


def setting_value(blk, name):
    # the eight initial-state codes travel as one packed word
    if name == "acq_initial":
        return pack(blk[name], 3)
    return int(blk[name])


def settings_line(act, pend, rec_cfg, coef_init):
    words = [str(setting_value(act, name)) for name in SETTINGS] + [str(setting_value(pend, name)) for name in SETTINGS]
    cal = [str(int(act[name])) for name in CAL_SETTINGS] + [str(int(pend[name])) for name in CAL_SETTINGS]
    return (f"s {' '.join(words)} {rec_cfg['modulation']} {coef_init} {rec_cfg['prbs_x']} {rec_cfg['prbs_y']} "
            + " ".join(cal))


class Writer:
    def __init__(self, rng):
        self.stim = []
        self.exp = []
        self.rng = rng
        self.model = vn_model.Model()
        self.record = 0

    def vector_line(self, rs, position, gap):
        side = rs.side
        fields = [int(side[name][position]) for name in ("sor", "eor", "commit", "err", "flush", "leadin", "nvalid")]
        samples = rs.data["samp"][position].reshape(-1)
        return f"v {gap} {' '.join(map(str, fields))} {' '.join(map(str, samples.tolist()))}"

    def events(self, result, mimo_last=None, bfly_last=None):
        # first-stage loads of stage 0, each with MIMO input vector vidx + 1
        for vidx, value in result.cal_loads:
            if mimo_last is None or vidx + 1 <= mimo_last:
                self.exp.append(f"cal {self.record} {vidx} {mimo_hex(value)}")
        # all-zero increments are left out, as the testbench ignores them
        for vidx, kind, value in result.events["mimo"]:
            if not np.any(value):
                continue
            if mimo_last is None or vidx + 1 <= mimo_last:
                self.exp.append(f"mimo {self.record} {vidx} {mimo_hex(value)}")
        # decisions that reach each filter, with MIMO input vector w + 1 and butterfly input vector w + 2
        for unit, lead, last in (("mimo", 1, mimo_last), ("bfly", 2, bfly_last)):
            for vidx, decision in result.decisions[unit]:
                if last is None or vidx + lead <= last:
                    self.exp.append(f"{unit}_acq {self.record} {vidx} {decision['stage']} {decision['attempt']} "
                                    f"{decision['restart']} {decision['initial']}")
        writes = {vidx for vidx, kind, _ in result.events["bfly"] if kind == "wr"}
        for vidx, kind, value in result.events["bfly"]:
            if (bfly_last is not None and vidx + 2 > bfly_last) or (kind == "inc" and not np.any(value)):
                continue
            if kind == "inc":
                self.exp.append(f"bfly {self.record} {vidx} {int(vidx in writes)} {bfly_hex(value)}")
            else:
                self.exp.append(f"wr {self.record} {vidx} {bfly_hex(value)}")

    def stat(self, status=None, pulses=0, fail_pulses=0):
        status = dict(status or self.model.adapt.status())
        status["snap_valid"] = self.model.adapt.snap_valid
        status["snap_vidx"] = self.model.adapt.snap_vidx
        status["aided_x"], status["aided_y"] = status["aided"]
        self.stim.append("stat")
        self.exp.append("stat {mode} {guard} {singular} {snap_valid} {updates} {det} {snap_vidx} ".format(**status)
                        + f"{pulses} "
                        + "{stage} {attempt} {aided_x} {aided_y} {acq_failed} {acquired} {stage_vidx} {measure} ".format(**status)
                        + f"{fail_pulses} "
                        + "{cal_status} {cal_skew} {cal_x} {cal_y}".format(**status))

    def run(self, case, snap_at=None, reads=(), stop=None, busy=0.7):
        # every record of the case in order. In the last record a snapshot can be requested before
        # data vector snap_at, window reads placed after given vectors, and the feed stopped after
        # vector stop. A read right after the request finds it pending, and the copy is complete
        # SNAP_SETTLE vectors later.
        entries = vn_case.plan(case)
        result = None
        for number, entry in enumerate(entries):
            data, _ = vn_case.record_bytes(entry)
            commits = entry["commits"]
            commit_vidx = [int(commit.get("vidx", 0)) for commit in case["records"][number].get("commits", [])]
            result = self.model.run(vn_case.model_record(entry, data, commit_vidx, False))
            rs = result.streams["rs"]
            pend = commits[0]["blk"] if commits else entry["blk"]
            self.stim.append(host_line(commits[0]["host_coef"] if commits else entry["host_coef"]))
            self.stim.append(settings_line(entry["blk"], pend, entry["rec_cfg"], entry["coef_init"]))
            final = number == len(entries) - 1
            last = stop if final and stop is not None else len(rs) - 1
            for position in range(last + 1):
                if final and position == snap_at:
                    self.stim.append("snap")
                    self.model.adapt.snap_valid = 0
                    self.reads([(0, 16 + 3)])
                if final and snap_at is not None and position == snap_at + SNAP_SETTLE:
                    self.model.adapt.snap_valid = 1
                    self.model.adapt.snap_vidx = snap_at - 1
                    self.copy = vn_adapt.snapshot(result.coef_log, snap_at - 1)
                gap = 0 if self.rng.random() < busy else int(self.rng.integers(1, 4))
                self.stim.append(self.vector_line(rs, position, gap))
                for after, words in reads:
                    if final and position == after:
                        self.reads(words)
            if final and stop is not None:
                self.events(result, mimo_last=last, bfly_last=last - 1)
                return result
            self.events(result)
            self.stim.append(f"idle {IDLE_BETWEEN}")
            self.stat(None, result.adapt["guard_events"], result.adapt["acq_fail_events"])
            self.record += 1
        return result

    def reads(self, words):
        for window, index in words:
            self.stim.append(f"read {window} {index}")
            if not self.model.adapt.snap_valid:
                self.exp.append("rsp 1 00000000")
                continue
            if window == 0:
                f, t = divmod(index, 16)
                if t == 15:
                    self.exp.append("rsp 1 00000000")
                else:
                    self.exp.append(f"rsp 0 {int(self.copy['mimo'][f, t]) & 0xFFFFFFFF:08x}")
            else:
                f, t = divmod(index, 32)
                if t == 31:
                    self.exp.append("rsp 1 00000000")
                else:
                    re, im = (int(v) & 0xFFFF for v in self.copy["bfly"][f, t])
                    self.exp.append(f"rsp 0 {re | (im << 16):08x}")

    def reset(self, kind, wait=12):
        self.stim.append(f"{kind} {wait}")
        if kind == "reset":
            self.model = vn_model.Model()
        else:
            self.model.clear()
        self.record += 1

    def write(self, outdir, name):
        (outdir / f"{name}.stim").write_text("\n".join(self.stim) + "\n")
        (outdir / f"{name}.exp").write_text("\n".join(self.exp) + "\n")
        print(f"{name}: {sum(1 for line in self.stim if line.startswith('v '))} vectors, "
              f"{sum(1 for line in self.exp if line.split()[0] in ('mimo', 'bfly'))} increments, "
              f"{sum(1 for line in self.exp if line.startswith('wr'))} writes, "
              f"{sum(1 for line in self.exp if line.split()[0].endswith('_acq'))} decisions")


QPSK = {"modulation": "qpsk", "symbols": 3000, "snr_db": 20, "pol_theta": 0.6, "pol_phi": 0.9, "dgd": 0.3,
        "iq_gain_db": [0.8, 0.3], "iq_phase_deg": [6, -4], "skew": [0, 0.1, 0, -0.05]}
# the shortest pull-in, so that the blind stage of the automatic mode starts within the first
# interval of these short records
CMA = {"adapt_mode": 1, "adapt_mu_cma_shift": 3, "adapt_mu_mimo_shift": 8, "adapt_interval": 88,
       "timing_pull_sub_log2": 0, "timing_pull_blocks": 2, "timing_pull_lag": 1}

# staged acquisition with stage 0 whose lock timeouts make alias restarts
STAGE0 = dict(CMA, adapt_mode=4, adapt_cma_updates=2, foe_mode=1, foe_block_log2=6, acq_foe_blocks=1,
              adapt_lock_updates=2, acq_measure_updates=1, acq_attempts=3, acq_initial=[0, 1, 2],
              adapt_guard_updates=2, cal_enable=1, cal_tone_log2=6, cal_tone_blocks=2,
              cal_iq_log2=4, cal_iq_blocks=3, cal_alias_skew=38, cal_alias_eye=65535)
SKEWED = dict(QPSK, skew=[0.4, -0.4, 0.05, -0.05], iq_phase_deg=[8, -4], iq_gain_db=[1, -0.5])


def modes(outdir):
    w = Writer(np.random.default_rng(1))
    case = {"seed": 41, "records": [
        {"channel": QPSK, "blk": CMA},
        {"channel": dict(QPSK, symbols=2400), "coef_init": "keep",
         "blk": dict(CMA, adapt_mode=3, adapt_mu_dd_shift=4, adapt_interval=100, mimo_taps=9, bfly_taps=21)},
        {"channel": dict(QPSK, modulation="qam16", symbols=3200, snr_db=26),
         "blk": dict(CMA, adapt_mode=4, adapt_cma_updates=3, adapt_rde_updates=2, adapt_mu_rde_shift=4,
                     adapt_mu_dd_shift=4, adapt_interval=95, adapt_mimo_frozen=1)},
        {"channel": dict(QPSK, modulation="qam64", symbols=2800, snr_db=30, freq_offset=0.0004),
         "blk": dict(CMA, adapt_mode=2, adapt_mu_rde_shift=4, adapt_interval=255, bfly_taps=15, mimo_taps=5,
                     foe_freq=int(0.0004 * 2**32))},
    ]}
    w.run(case)
    w.write(outdir, "modes")


def commit(outdir):
    w = Writer(np.random.default_rng(2))
    case = {"seed": 42, "records": [
        {"channel": dict(QPSK, symbols=3600), "blk": dict(CMA, bfly_taps=31, mimo_taps=15),
         "commits": [{"blk": dict(CMA, adapt_mode=3, adapt_mu_dd_shift=4, bfly_taps=11, mimo_taps=7,
                                  adapt_interval=120), "vidx": 448, "block_log2": 6}]},
        {"channel": dict(QPSK, symbols=2400), "coef_init": "keep", "blk": dict(CMA, adapt_mode=0),
         "commits": [{"blk": dict(CMA, adapt_mode=1, adapt_interval=90), "vidx": 192, "block_log2": 6}]},
    ]}
    w.run(case)
    w.write(outdir, "commit")


def guard(outdir):
    w = Writer(np.random.default_rng(3))
    bfly = [[[0, 0]] * 31 for _ in range(4)]
    bfly[0][15] = [16384, 0]
    bfly[2][15] = [16384, 0]
    host = {"mimo": "identity", "bfly": bfly}
    base = dict(CMA, adapt_det_thresh=4000, adapt_mimo_frozen=1)
    case = {"seed": 43, "defaults": {"channel": dict(QPSK, symbols=3000), "coef_init": "host", "host_coef": host},
            "records": [{"blk": base},
                        {"blk": dict(base, adapt_guard_rearm=1, adapt_guard_updates=2, adapt_det_thresh=14500)},
                        {"blk": dict(base, adapt_guard_updates=5)}]}
    w.run(case)
    w.write(outdir, "guard")


def snapshot(outdir):
    w = Writer(np.random.default_rng(4))
    w.reads([(0, 0), (1, 31), (0, 7 * 16 + 3)])
    case = {"seed": 44, "records": [{"channel": dict(QPSK, symbols=3000), "blk": CMA}]}
    snap_at = 333
    reads = [(snap_at + 20, [(0, 5 * 16 + 7)]),
             (snap_at + 40, [(0, index) for index in range(256)] + [(1, index) for index in range(128)])]
    w.run(case, snap_at=snap_at, reads=reads)
    w.write(outdir, "snapshot")


def resets(outdir):
    # the second interval ends at vector 175: the clear after vector 187 finds its sums in flight,
    # and the reset after vector 235 finds its increments waiting for vector 272
    w = Writer(np.random.default_rng(5))
    case = {"seed": 45, "records": [{"channel": dict(QPSK, symbols=3000), "blk": CMA}]}
    w.run(case, snap_at=100, stop=187)
    w.reset("clear")
    w.reads([(1, 15)])
    w.stim.append("idle 4")
    w.stat()
    w.run(case, stop=235)
    w.reset("reset")
    w.reads([(0, 7)])
    w.stim.append("idle 4")
    w.stat()
    w.run({"seed": 46, "records": [{"channel": dict(QPSK, symbols=2000), "blk": CMA}]})
    w.write(outdir, "resets")


def stages(outdir):
    # the staged controller without a decision unit: the checkers run a polynomial that the
    # channel does not send, so they never lock and every attempt ends by timeout or monitor
    w = Writer(np.random.default_rng(6))
    blind = {"prbs_x": "prbs7", "prbs_y": "prbs7"}
    staged = dict(CMA, adapt_mode=4, adapt_cma_updates=3, foe_mode=1, foe_block_log2=6, acq_foe_blocks=2,
                  adapt_lock_updates=3, acq_attempts=3, acq_initial=[0, 1, 2], adapt_guard_updates=2)
    case = {"seed": 47, "records": [
        {"channel": dict(QPSK, symbols=6400, freq_offset=0.003), "rec": blind, "blk": staged},
        {"channel": dict(QPSK, modulation="qam16", symbols=6000, snr_db=26), "rec": blind,
         "blk": dict(staged, adapt_rde_updates=2, acq_measure_updates=1, acq_cma_thresh=65535,
                     acq_eye_thresh=65535, adapt_det_thresh=30000, adapt_guard_updates=4,
                     adapt_cma_step1_updates=1, adapt_mu_cma_step1_shift=4, acq_mimo_cross=1)},
        {"channel": dict(QPSK, symbols=2400), "coef_init": "keep", "rec": blind,
         "blk": dict(CMA, adapt_mode=3, adapt_mu_dd_shift=5, foe_mode=3, foe_block_log2=5)},
        {"channel": dict(QPSK, symbols=4000), "rec": blind, "blk": dict(staged, acq_foe_blocks=4),
         "commits": [{"blk": dict(staged, acq_foe_blocks=4, acq_bfly_taps=9), "coef_load": 1, "host_coef": {},
                      "vidx": 320, "block_log2": 6}]},
    ]}
    w.run(case)
    w.write(outdir, "stages")


def calibration(outdir):
    # stage 0 at a record start with alias restarts (every lock timeout finds the eye open, as the
    # checkers never lock), then at an initializing commit in mid-record, then held through the
    # blind stages with the skew read past the alias margin loaded as zero
    w = Writer(np.random.default_rng(7))
    blind = {"prbs_x": "prbs7", "prbs_y": "prbs7"}
    staged = dict(STAGE0)
    skewed = dict(SKEWED)
    case = {"seed": 48, "records": [
        {"channel": dict(skewed, symbols=6000), "rec": blind, "blk": staged},
        {"channel": dict(skewed, symbols=4000, skew=[0.2, -0.25, 0, 0]), "rec": blind, "blk": dict(staged, cal_enable=0),
         "commits": [{"blk": dict(staged, cal_iq_shift=2), "coef_load": 1, "host_coef": {}, "vidx": 320,
                      "block_log2": 6}]},
        {"channel": dict(skewed, symbols=3200), "rec": blind,
         "blk": dict(staged, cal_hold=1, cal_iq_blocks=2, acq_attempts=2)},
    ]}
    w.run(case)
    w.write(outdir, "calibration")


def blind_short(outdir):
    # the short blind loop at interval 8, delay 32 and 31 acquisition taps: the first stage frozen
    # up to a lock in stage 4, stage 0 held on 16-QAM through a lock timeout back into the blind
    # stages, and monitor restarts of short updates around an initializing commit at 448
    w = Writer(np.random.default_rng(8))
    blind = {"prbs_x": "prbs7", "prbs_y": "prbs7"}
    clean = dict(QPSK, skew=[0, 0, 0, 0], iq_gain_db=[0, 0], iq_phase_deg=[0, 0])
    short = dict(CMA, adapt_mode=4, acq_bfly_taps=31, acq_blind_interval=8, acq_blind_delay=32, adapt_mimo_frozen=1,
                 adapt_mu_cma_shift=2, adapt_cma_updates=40, foe_mode=1, foe_block_log2=6, acq_foe_blocks=2,
                 adapt_lock_updates=8, acq_attempts=2, acq_initial=[0, 2], phases=32, bps_window=33)
    held = dict(short, adapt_mimo_frozen=0, cal_enable=1, cal_hold=1, cal_tone_log2=6, cal_tone_blocks=2,
                cal_iq_log2=4, cal_iq_blocks=3, adapt_mu_cma_shift=4, adapt_cma_updates=24,
                adapt_rde_updates=20, adapt_mu_rde_shift=5, adapt_cma_step1_updates=10, adapt_mu_cma_step1_shift=5,
                adapt_lock_updates=4)
    restarting = dict(short, adapt_mu_cma_shift=4, adapt_det_thresh=30000, acq_attempts=3, adapt_guard_updates=4)
    case = {"seed": 49, "records": [
        {"channel": dict(clean, symbols=7000), "blk": short},
        {"channel": dict(QPSK, modulation="qam16", symbols=6000, snr_db=26), "rec": blind, "blk": held},
        {"channel": dict(QPSK, symbols=3600), "blk": restarting,
         "commits": [{"blk": restarting, "coef_load": 1, "host_coef": {}, "vidx": 448, "block_log2": 6}]},
    ]}
    w.run(case)
    w.write(outdir, "blind_short")


def first_commit(outdir):
    # an initializing commit of the automatic mode on the record's first data vector, which sets
    # the restart point to 0: the first interval leaves vector 0 out and the monitor judges no
    # update of capture block 0
    w = Writer(np.random.default_rng(9))
    short = dict(CMA, adapt_mode=4, acq_bfly_taps=31, acq_blind_interval=8, acq_blind_delay=32, adapt_mimo_frozen=1,
                 adapt_mu_cma_shift=4, adapt_cma_updates=40, foe_mode=1, foe_block_log2=6, acq_foe_blocks=2,
                 adapt_lock_updates=8, acq_attempts=3, acq_initial=[0, 2, 1], adapt_det_thresh=30000,
                 adapt_guard_updates=4, phases=32, bps_window=33)
    case = {"seed": 50, "records": [
        {"channel": dict(QPSK, symbols=2400), "blk": dict(CMA, adapt_mu_cma_shift=5),
         "commits": [{"blk": short, "coef_load": 1, "host_coef": {}, "vidx": 0, "block_log2": 6}]},
        {"channel": dict(QPSK, symbols=2400), "blk": dict(CMA, adapt_mode=4, adapt_cma_updates=3),
         "commits": [{"blk": dict(CMA, adapt_mode=4, adapt_cma_updates=3, adapt_interval=90), "coef_load": 1,
                      "host_coef": {}, "vidx": 0, "block_log2": 6}]},
    ]}
    w.run(case)
    w.write(outdir, "first_commit")


def clear_entry(outdir):
    # a soft reset while the start vector of a record that enters stage 0 is between the MIMO input
    # and the phase-search output, then a record whose lock timeouts make alias restarts, which
    # only run when the stage-0 unit and the sequencer count the same generation after the reset
    w = Writer(np.random.default_rng(10))
    blind = {"prbs_x": "prbs7", "prbs_y": "prbs7"}
    staged = dict(STAGE0)
    skewed = dict(SKEWED)
    case = {"seed": 48, "records": [{"channel": dict(skewed, symbols=6000), "rec": blind, "blk": staged}]}
    entry = vn_case.plan(case)[0]
    data, _ = vn_case.record_bytes(entry)
    rs = vn_model.Model().run(vn_case.model_record(entry, data, [], False)).streams["rs"]
    start = int(np.flatnonzero(rs.side["sor"])[0])
    w.run(case, stop=start + 4)
    w.reset("clear", wait=4)
    w.stim.append("idle 4")
    w.stat()
    w.run(case)
    w.write(outdir, "clear_entry")


def forced_commit(outdir):
    # stage 0 ends at vector 300 and an initializing commit of forced CMA follows at 320 in the same
    # interval, which keeps the end of stage 0 as the restart point, so the update at 351 leaves
    # out the stage-0 vectors
    w = Writer(np.random.default_rng(11))
    blind = {"prbs_x": "prbs7", "prbs_y": "prbs7"}
    staged = dict(CMA, adapt_mode=4, adapt_cma_updates=4, foe_mode=1, foe_block_log2=6, acq_foe_blocks=1,
                  adapt_lock_updates=4, acq_measure_updates=1, acq_attempts=2, acq_initial=[0, 1],
                  cal_enable=1, cal_tone_log2=6, cal_tone_blocks=2, cal_iq_log2=4,
                  cal_iq_blocks=3, cal_alias_skew=38)
    skewed = dict(QPSK, skew=[0.2, -0.2, 0.05, -0.05], iq_phase_deg=[8, -4], iq_gain_db=[1, -0.5])
    case = {"seed": 51, "records": [
        {"channel": dict(skewed, symbols=2400), "rec": blind, "blk": staged,
         "commits": [{"blk": dict(CMA, adapt_mu_cma_shift=4), "coef_load": 1, "host_coef": {}, "vidx": 320,
                      "block_log2": 6}]},
    ]}
    w.run(case)
    w.write(outdir, "forced_commit")


def commit_points(outdir):
    # initializing commits of the automatic mode at 320 and 321, then at 320 and 322: the update at
    # 351 sums only the vectors after the later commit. The third record enters stage 0 with its
    # shortest run at the record start and at both commits, the first entry cut short by the
    # second. Vectors come back to back, where the end of a stage-0 run follows its entry closest.
    # The last two records commit a forced mode on the vector where stage 0 would end (95) and
    # where a stage change would take effect (195). The sums restart after the vector before the
    # commit, and the monitor does not judge the update at 99 or 199 in the same capture block, so
    # the first firing and the guard writes it rearms come one update later.
    w = Writer(np.random.default_rng(12))
    blind = {"prbs_x": "prbs7", "prbs_y": "prbs7"}
    staged = dict(CMA, adapt_mode=4, adapt_cma_updates=3, foe_mode=1, foe_block_log2=6, acq_foe_blocks=2,
                  adapt_lock_updates=3, acq_attempts=3, acq_initial=[0, 1, 2], adapt_guard_updates=2,
                  adapt_det_thresh=14500)
    shortest = dict(staged, cal_enable=1, cal_tone_log2=6, cal_tone_blocks=1, cal_iq_blocks=0)
    judging = dict(adapt_interval=100, adapt_guard_updates=0, adapt_det_thresh=65535)
    forced = dict(CMA, adapt_mu_cma_shift=4, **dict(judging, adapt_guard_updates=2, adapt_guard_rearm=1))
    skewed = dict(QPSK, skew=[0.2, -0.2, 0.05, -0.05], iq_phase_deg=[8, -4], iq_gain_db=[1, -0.5])

    def commits(blk, *vectors):
        return [{"blk": blk, "coef_load": 1, "host_coef": {}, "vidx": vidx, "block_log2": 6} for vidx in vectors]

    case = {"seed": 52, "records": [
        {"channel": dict(QPSK, symbols=2400), "rec": blind, "blk": staged, "commits": commits(staged, 320, 321)},
        {"channel": dict(QPSK, symbols=2400), "rec": blind, "blk": staged, "commits": commits(staged, 320, 322)},
        {"channel": dict(skewed, symbols=2400), "rec": blind, "blk": shortest,
         "commits": commits(shortest, 320, 321)},
        {"channel": dict(skewed, symbols=2400), "rec": blind, "blk": dict(shortest, **judging),
         "commits": commits(forced, 95)},
        {"channel": dict(QPSK, symbols=2400), "rec": blind,
         "blk": dict(staged, adapt_cma_updates=1, acq_attempts=1, **judging), "commits": commits(forced, 195)},
    ]}
    w.run(case, busy=1.0)
    w.write(outdir, "commit_points")


def short_after_long(outdir):
    # a commit that moves stage 1 from the delay of 96 to the short loop one vector after an update
    # with the delay of 96, vectors back to back: the first short update still lands 32 vectors
    # after its interval
    w = Writer(np.random.default_rng(13))
    blind = {"prbs_x": "prbs7", "prbs_y": "prbs7"}
    long_blind = dict(CMA, adapt_mode=4, acq_bfly_taps=31, acq_blind_interval=0, acq_blind_delay=96,
                      adapt_mimo_frozen=1, adapt_mu_cma_shift=4, adapt_cma_updates=40, foe_mode=1,
                      foe_block_log2=6, acq_foe_blocks=2, adapt_lock_updates=8, acq_attempts=2, acq_initial=[0, 2])
    short = dict(long_blind, acq_blind_interval=8, acq_blind_delay=32)
    case = {"seed": 53, "records": [
        {"channel": dict(QPSK, symbols=2000), "rec": blind, "blk": long_blind,
         "commits": [{"blk": short, "vidx": 176, "block_log2": 4}]},
    ]}
    w.run(case, busy=1.0)
    w.write(outdir, "short_after_long")


def guard_commit(outdir):
    # a forced initializing commit at 128 with host coefficients, after the butterfly has passed
    # it and before the guarded update of 87 is formed: the guard write at 183 still mirrors the X
    # filters of vector 175
    w = Writer(np.random.default_rng(14))
    guarded = dict(CMA, adapt_guard_updates=1, adapt_guard_rearm=1)
    case = {"seed": 54, "records": [
        {"channel": dict(QPSK, symbols=1200), "blk": guarded,
         "commits": [{"blk": guarded, "coef_load": 1, "host_coef": {"outer": 3000, "seed": 9}, "vidx": 128,
                      "block_log2": 6}]},
    ]}
    w.run(case, busy=1.0)
    w.write(outdir, "guard_commit")


def commit_strobe(outdir):
    # Automatic initializing commits that reach a filter input in the clock of an update's strobe,
    # vectors back to back. The strobe of the update at 87 comes with MIMO input vector 153 and
    # butterfly input vector 144, and a short update's slot opens with butterfly input vector
    # m + 20 (111 and 131). In the last record the commit at 170 passes both filters and the short
    # loop after the update at 135 and before its restart decision.
    w = Writer(np.random.default_rng(15))
    blind = {"prbs_x": "prbs7", "prbs_y": "prbs7"}
    long_auto = dict(CMA, adapt_mode=4, adapt_cma_updates=1, foe_mode=1, foe_block_log2=6, acq_foe_blocks=2,
                     adapt_lock_updates=3, acq_attempts=8, acq_initial=[0, 1, 2, 3, 4, 5, 6, 7],
                     adapt_det_thresh=65535)
    short = dict(CMA, adapt_mode=4, acq_bfly_taps=31, acq_blind_interval=8, acq_blind_delay=32, adapt_mimo_frozen=1,
                 adapt_mu_cma_shift=4, adapt_cma_updates=40, foe_mode=1, foe_block_log2=6, acq_foe_blocks=2,
                 adapt_lock_updates=8, acq_attempts=3, acq_initial=[0, 2, 1], phases=32, bps_window=33,
                 adapt_det_thresh=30000, adapt_guard_updates=4)

    def commit(blk, vidx):
        return [{"blk": blk, "coef_load": 1, "host_coef": {"outer": 2000, "seed": 7}, "vidx": vidx, "block_log2": 6}]

    case = {"seed": 55, "records": [
        {"channel": dict(QPSK, symbols=1600), "rec": blind, "blk": long_auto, "commits": commit(long_auto, 153)},
        {"channel": dict(QPSK, symbols=1600), "rec": blind, "blk": long_auto, "commits": commit(long_auto, 144)},
        {"channel": dict(QPSK, symbols=1600), "blk": short, "commits": commit(short, 131)},
        {"channel": dict(QPSK, symbols=1600), "blk": short, "commits": commit(short, 170)},
    ]}
    w.run(case, busy=1.0)
    w.write(outdir, "commit_strobe")


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    for make in (modes, commit, guard, snapshot, resets, stages, calibration, blind_short, first_commit,
                 clear_entry, forced_commit, commit_points, short_after_long, guard_commit, commit_strobe):
        make(outdir)


if __name__ == "__main__":
    main()
