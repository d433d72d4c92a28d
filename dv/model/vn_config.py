import copy

import vn_const
import vn_prbs

# record-class settings, package field names, register reset values
REC_DEFAULTS = {
    "ratio": 0x1000_0000,
    "pack": 0,
    "adc_bits": 8,
    "deskew": [0, 0, 0, 0],
    "dc_enable": 0,
    "dc_freeze": 0,
    "dc_shift": 0,
    "dc_preset": [0, 0, 0, 0],
    "gain_enable": 0,
    "gain_per_trib": 0,
    "gain_freeze": 0,
    "gain_shift": 0,
    "gain_target": 0,
    "gain_preset": [0, 0, 0, 0],
    "modulation": 0,
    "prbs_x": 0,
    "prbs_y": 0,
}

# block-class settings, package field names, register reset values
BLK_DEFAULTS = {
    "timing_closed": 0,
    "timing_kp_shift": 0,
    "timing_ki_shift": 0,
    "timing_clamp": 0,
    "mimo_taps": 15,
    "bfly_taps": 31,
    "coef_load": 0,
    "foe_mode": 1,
    "foe_freq": 0,
    "foe_track_shift": 1,
    "foe_block_log2": 8,
    "foe_alias_margin": 42949673,
    "bps_phases": 2,
    "bps_window": 33,
    "adapt_mode": 0,
    "adapt_mu_cma_shift": 2,
    "adapt_mu_dd_shift": 7,
    "adapt_mu_mimo_shift": 2,
    "adapt_mu_rde_shift": 4,
    "adapt_interval": 1,
    "adapt_guard_updates": 60,
    "adapt_cma_updates": 160,
    "adapt_rde_updates": 0,
    "adapt_mimo_frozen": 0,
    "adapt_guard_rearm": 0,
    "adapt_det_thresh": 0,
    "adapt_lock_updates": 200,
    "acq_bfly_taps": 7,
    "acq_mimo_taps": 5,
    "acq_mimo_cross": 0,
    "adapt_mimo_dd_cross": 1,
    "acq_attempts": 5,
    "acq_measure_updates": 8,
    "acq_cma_thresh": 0,
    "acq_rde_thresh": 0,
    "acq_eye_thresh": 0,
    "acq_foe_blocks": 12,
    "adapt_mu_da_shift": 7,
    "adapt_mu_mimo_dd_shift": 7,
    "adapt_mu_cma_step1_shift": 3,
    "adapt_mu_cma_step2_shift": 4,
    "adapt_cma_step1_updates": 0,
    "adapt_cma_step2_updates": 0,
    "acq_initial": [0, 1, 2, 3, 4, 0, 1, 2],
    "timing_pull_sub_log2": 6,
    "timing_pull_lag": 4,
    "timing_pull_blocks": 12,
    "timing_smooth_shift": 6,
    "timing_diagonal": 0,
    "timing_pull_enable": 1,
    "timing_target": 32768,
    "timing_ramp_shift": 0,
    "timing_hold": 1,
    "cal_enable": 0,
    "cal_hold": 0,
    "cal_tone_log2": 10,
    "cal_tone_blocks": 2,
    "cal_iq_log2": 7,
    "cal_iq_blocks": 8,
    "cal_iq_shift": 1,
    "cal_tone_min": 8,
    "cal_alias_skew": 51,
    "cal_alias_eye": 1639,
    "acq_blind_interval": 0,
    "acq_blind_delay": 96,
    "stats_hist_run": 0,
    "stats_snap_arm": 0,
    "stats_snap_trig": 0,
}

BLIND_DELAY = 96
SHORT_DELAY = 32
SHORT_INTERVAL = 8

COEF_INIT = {"keep": 0, "center": 1, "host": 2}
PHASES = {8: 0, 16: 1, 32: 2, 64: 3}

# register map
BLOCK_LOG2 = 0x0000C
DESC_BASE = 0x00100
DESC_PUSH = 0x00120
REC_BASE = 0x00200
BLK_SHADOW = 0x00300
BLK2_SHADOW = 0x00700
MIMO_COEF = 0x01000
BFLY_COEF = 0x02000


def ratio_word(samples_per_symbol):
    return int(round(float(samples_per_symbol) / 2 * (1 << 28)))


def rec_settings(overrides=None):
    cfg = copy.deepcopy(REC_DEFAULTS)
    for key, value in (overrides or {}).items():
        if key == "sps":
            cfg["ratio"] = ratio_word(value)
        elif key == "modulation":
            cfg[key] = vn_const.MODULATIONS[vn_const.mod_name(value)] if isinstance(value, str) else int(value)
        elif key in ("prbs_x", "prbs_y"):
            cfg[key] = vn_prbs.POLY_CODES[vn_prbs.poly_name(value)]
        elif key == "pack":
            cfg[key] = {8: 0, 16: 1}.get(int(value), int(value))
        elif key in REC_DEFAULTS:
            cfg[key] = value
        else:
            raise KeyError(f"unknown record-class setting {key}")
    return cfg


def blk_settings(base=None, overrides=None):
    cfg = copy.deepcopy(base if base is not None else BLK_DEFAULTS)
    for key, value in (overrides or {}).items():
        if key == "phases":
            cfg["bps_phases"] = PHASES[int(value)]
        elif key in ("foe_freq", "foe_alias_margin"):
            cfg[key] = int(value) & 0xFFFFFFFF
        elif key == "acq_initial":
            codes = [int(code) for code in value]
            cfg[key] = (codes + cfg[key][len(codes):])[:8]
        elif key in BLK_DEFAULTS:
            cfg[key] = int(value)
        else:
            raise KeyError(f"unknown block-class setting {key}")
    return cfg


def rec_words(cfg):
    format_word = ((cfg["pack"] & 1) | ((cfg["adc_bits"] & 0xF) << 4)
                   | ((cfg["modulation"] & 3) << 8) | ((cfg["prbs_x"] & 3) << 12)
                   | ((cfg["prbs_y"] & 3) << 14))
    deskew = 0
    for k in range(4):
        deskew |= (int(cfg["deskew"][k]) & 0xFF) << (8 * k)
    dc_ctrl = (cfg["dc_enable"] & 1) | ((cfg["dc_freeze"] & 1) << 1) | ((cfg["dc_shift"] & 0xF) << 4)
    gain_ctrl = ((cfg["gain_enable"] & 1) | ((cfg["gain_per_trib"] & 1) << 1)
                 | ((cfg["gain_freeze"] & 1) << 2) | ((cfg["gain_shift"] & 0xF) << 4)
                 | ((cfg["gain_target"] & 0xFFFF) << 16))

    def pair(values, first):
        return (int(values[first]) & 0xFFFF) | ((int(values[first + 1]) & 0xFFFF) << 16)

    return [
        (0x00, cfg["ratio"] & 0xFFFFFFFF),
        (0x04, format_word),
        (0x08, deskew),
        (0x0C, dc_ctrl),
        (0x10, pair(cfg["dc_preset"], 0)),
        (0x14, pair(cfg["dc_preset"], 2)),
        (0x18, gain_ctrl),
        (0x1C, pair(cfg["gain_preset"], 0)),
        (0x20, pair(cfg["gain_preset"], 2)),
    ]


def blk_words(cfg):
    return [
        (0x00, (cfg["timing_closed"] & 1) | ((cfg["timing_kp_shift"] & 0x1F) << 8)
         | ((cfg["timing_ki_shift"] & 0x1F) << 16)),
        (0x04, cfg["timing_clamp"] & 0xFFFF),
        (0x08, (cfg["mimo_taps"] & 0xF) | ((cfg["bfly_taps"] & 0x1F) << 8)
         | ((cfg["coef_load"] & 1) << 16)),
        (0x0C, (cfg["foe_mode"] & 3) | ((cfg["foe_track_shift"] & 0x1F) << 8)
         | ((cfg["foe_block_log2"] & 0xF) << 16)),
        (0x10, cfg["foe_freq"] & 0xFFFFFFFF),
        (0x14, (cfg["bps_phases"] & 3) | ((cfg["bps_window"] & 0x7F) << 8)),
        (0x18, (cfg["adapt_mode"] & 7) | ((cfg["adapt_mimo_frozen"] & 1) << 4)
         | ((cfg["adapt_guard_rearm"] & 1) << 5) | ((cfg["adapt_interval"] & 0xFF) << 8)),
        (0x1C, (cfg["adapt_mu_cma_shift"] & 0x1F) | ((cfg["adapt_mu_dd_shift"] & 0x1F) << 8)
         | ((cfg["adapt_mu_mimo_shift"] & 0x1F) << 16) | ((cfg["adapt_mu_rde_shift"] & 0x1F) << 24)),
        (0x20, (cfg["adapt_guard_updates"] & 0xFFFF) | ((cfg["adapt_cma_updates"] & 0xFFFF) << 16)),
        (0x24, cfg["adapt_rde_updates"] & 0xFFFF),
        (0x28, (cfg["stats_hist_run"] & 1) | ((cfg["stats_snap_arm"] & 1) << 1)
         | ((cfg["stats_snap_trig"] & 3) << 4)),
        (0x2C, cfg["adapt_det_thresh"] & 0xFFFF),
        (0x30, (cfg["acq_bfly_taps"] & 0x1F) | ((cfg["acq_mimo_taps"] & 0xF) << 8)
         | ((cfg["acq_mimo_cross"] & 1) << 12) | ((cfg["adapt_mimo_dd_cross"] & 1) << 13)
         | ((cfg["acq_attempts"] & 0xF) << 16) | ((cfg["acq_measure_updates"] & 0xF) << 24)),
        (0x34, (cfg["acq_cma_thresh"] & 0xFFFF) | ((cfg["acq_rde_thresh"] & 0xFFFF) << 16)),
        (0x38, (cfg["acq_eye_thresh"] & 0xFFFF) | ((cfg["acq_foe_blocks"] & 0xFF) << 16)),
        (0x3C, (cfg["adapt_mu_da_shift"] & 0x1F) | ((cfg["adapt_mu_mimo_dd_shift"] & 0x1F) << 8)
         | ((cfg["adapt_mu_cma_step1_shift"] & 0x1F) << 16) | ((cfg["adapt_mu_cma_step2_shift"] & 0x1F) << 24)),
    ] + [(BLK2_SHADOW - BLK_SHADOW + offset, value) for offset, value in blk2_words(cfg)]


def blk2_words(cfg):
    initial = 0
    for attempt, code in enumerate(cfg["acq_initial"]):
        initial |= (int(code) & 7) << (3 * attempt)
    return [
        (0x00, (cfg["adapt_cma_step1_updates"] & 0xFFFF) | ((cfg["adapt_cma_step2_updates"] & 0xFFFF) << 16)),
        (0x04, initial),
        (0x08, cfg["foe_alias_margin"] & 0xFFFFFFFF),
        (0x0C, cfg["adapt_lock_updates"] & 0xFFFF),
        (0x10, (cfg["timing_pull_sub_log2"] & 0xF) | ((cfg["timing_pull_lag"] & 0xF) << 8)
         | ((cfg["timing_pull_blocks"] & 0xF) << 16) | ((cfg["timing_smooth_shift"] & 0xF) << 24)
         | ((cfg["timing_diagonal"] & 1) << 28) | ((cfg["timing_pull_enable"] & 1) << 29)),
        (0x14, (cfg["timing_target"] & 0xFFFF) | ((cfg["timing_ramp_shift"] & 0x1F) << 16)
         | ((cfg["timing_hold"] & 1) << 31)),
        (0x18, (cfg["cal_enable"] & 1) | ((cfg["cal_hold"] & 1) << 1)
         | ((cfg["cal_tone_log2"] & 0xF) << 4) | ((cfg["cal_tone_blocks"] & 0xF) << 8)
         | ((cfg["cal_iq_log2"] & 0xF) << 12) | ((cfg["cal_iq_blocks"] & 0xF) << 16)
         | ((cfg["cal_iq_shift"] & 7) << 20) | ((cfg["cal_tone_min"] & 0xFF) << 24)),
        (0x1C, (cfg["cal_alias_skew"] & 0xFF) | ((cfg["cal_alias_eye"] & 0xFFFF) << 16)),
        (0x20, (cfg["acq_blind_interval"] & 0xFF) | ((cfg["acq_blind_delay"] & 0xFF) << 8)),
    ]


def blind_interval_min(taps, delay=BLIND_DELAY):
    # K_min(N): the increments of every tap retire in 8 clocks, so the shortest interval does not
    # grow with the active tap count
    return BLIND_DELAY - 8 if delay == BLIND_DELAY else SHORT_INTERVAL


# COMMIT_STATUS cause bits
REJ_MIMO_TAPS = 1 << 10
REJ_BFLY_TAPS = 1 << 11
REJ_BPS_WINDOW = 1 << 12
REJ_ADAPT_MODE = 1 << 13
REJ_ADAPT_INTERVAL = 1 << 14
REJ_ACQ = 1 << 15
REJ_TIMING_PULL = 1 << 16


def odd_in(value, low, high):
    return value % 2 == 1 and low <= value <= high


def blind_valid(cfg):
    # the short loop has no MIMO gradient, so the MIMO filter must be frozen or held through it
    delay = cfg["acq_blind_delay"]
    interval = cfg["acq_blind_interval"]
    if delay not in (BLIND_DELAY, SHORT_DELAY):
        return False
    if interval != 0 and interval < blind_interval_min(cfg["acq_bfly_taps"], delay):
        return False
    return not (delay == SHORT_DELAY and cfg["adapt_mode"] == 4 and not cfg["adapt_mimo_frozen"]
                and not (cfg["cal_enable"] and cfg["cal_hold"]))


def commit_causes(cfg):
    # the causes that a commit of this block-class set reports, 0 when it is taken
    causes = 0
    if not odd_in(cfg["mimo_taps"], 1, 15):
        causes |= REJ_MIMO_TAPS
    if not odd_in(cfg["bfly_taps"], 3, 31):
        causes |= REJ_BFLY_TAPS
    if not odd_in(cfg["bps_window"], 9, 65):
        causes |= REJ_BPS_WINDOW
    if cfg["adapt_mode"] > 4:
        causes |= REJ_ADAPT_MODE
    if cfg["adapt_interval"] == 0 or not blind_valid(cfg):
        causes |= REJ_ADAPT_INTERVAL
    if (not odd_in(cfg["acq_bfly_taps"], 3, 31) or cfg["acq_mimo_taps"] % 2 == 0
            or not 1 <= cfg["acq_attempts"] <= 8 or cfg["acq_measure_updates"] == 0
            or not 6 <= cfg["cal_tone_log2"] <= 12 or cfg["cal_tone_blocks"] == 0
            or not 4 <= cfg["cal_iq_log2"] <= 10):
        causes |= REJ_ACQ
    if not 0 < cfg["timing_pull_lag"] < cfg["timing_pull_blocks"] <= 12:
        causes |= REJ_TIMING_PULL
    return causes


def blk_valid(cfg):
    return commit_causes(cfg) == 0


def rec_valid(cfg):
    deskew = [value - 256 if value >= 128 else value for value in (int(v) & 0xFF for v in cfg["deskew"])]
    return (0x0A00_0000 <= cfg["ratio"] <= 0x4000_0000 and 6 <= cfg["adc_bits"] <= 10
            and all(-64 <= value <= 64 for value in deskew) and cfg["modulation"] <= 2)


def coef_words(host):
    writes = []
    for f in range(16):
        for t in range(15):
            writes.append((MIMO_COEF + 4 * (16 * f + t), int(host["mimo"][f][t]) & 0xFFFF))
    for f in range(4):
        for t in range(31):
            re, im = host["bfly"][f][t]
            writes.append((BFLY_COEF + 4 * (32 * f + t), (int(re) & 0xFFFF) | ((int(im) & 0xFFFF) << 16)))
    return writes


def desc_words(src, length, dst_sym, dst_dec, coef_init, irq_on_done):
    return [
        (DESC_BASE + 0x00, src & 0xFFFFFFFF),
        (DESC_BASE + 0x04, (src >> 32) & 0xFF),
        (DESC_BASE + 0x08, length & 0xFFFFFFFF),
        (DESC_BASE + 0x0C, dst_sym & 0xFFFFFFFF),
        (DESC_BASE + 0x10, (dst_sym >> 32) & 0xFF),
        (DESC_BASE + 0x14, dst_dec & 0xFFFFFFFF),
        (DESC_BASE + 0x18, (dst_dec >> 32) & 0xFF),
        (DESC_BASE + 0x1C, (coef_init & 3) | ((irq_on_done & 1) << 4)),
    ]
