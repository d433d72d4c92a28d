import argparse
import json
import sys
from unittest import mock

import numpy as np

import vn_aaf
import vn_adapt
import vn_butterfly
import vn_case
import vn_channel
import vn_config
import vn_const
import vn_decide
import vn_fixed
import vn_ingest
import vn_mimo
import vn_model
import vn_snr
import vn_targets
import vn_twin
import vn_twin_cal

FIT_SYMBOLS = 20_000
SETTLE = 2_048
TAIL = 128
BFLY_TAPS, BFLY_CENTER = vn_twin.BFLY_TAPS, vn_twin.BFLY_CENTER
MIMO_TAPS = vn_twin.MIMO_TAPS
LAGS = range(-6, 7)
CLOCK_PPM = -20.0
# the front-end run: 4 samples per symbol, whose ratio just below 2 selects anti-alias set 4, and
# both ingest loops on from zero DC and unit gain, with slow steps so that they hold the level
FRONT_SPS = 4.0
FRONT_LOOPS = {"dc_enable": 1, "dc_shift": 10, "gain_enable": 1, "gain_shift": 10, "gain_preset": [4096] * 4}
RUNS = ("accuracy", "front end")

# shares of the accuracy target in dB, interface specification, Fixed-point accuracy
SHARES = {
    "ingest DC and gain": 0.02,
    "anti-alias filter": 0.02,
    "resampler": 0.03,
    "MIMO filter": 0.02,
    "butterfly": 0.02,
    "frequency removal": 0.02,
    "phase search": 0.07,
    "adaptation arithmetic": 0.05,
}
# the chain stage that adds each unit
STAGE_UNITS = {
    "through ingest": "ingest DC and gain",
    "through the anti-alias filter": "anti-alias filter",
    "through the resampler": "resampler",
    "through the MIMO filter": "MIMO filter",
    "through the butterfly": "butterfly",
    "through frequency removal": "frequency removal",
    "every unit (the model)": "phase search",
}


def power_db(signal, noise):
    if noise == 0:
        return float("inf")
    return float(10 * np.log10(signal / noise))


def unit_snr(fixed, exact):
    # power of the unrounded output over the power of what the rounding changed
    fixed = np.asarray(fixed)
    exact = np.asarray(exact)
    return power_db(np.mean(np.abs(exact) ** 2), np.mean(np.abs(fixed - exact) ** 2))


def budget_channel(point, symbols, linewidth=True, run="accuracy"):
    # a channel of the accuracy records with the clock offset turned to -20 ppm, which the
    # resampler takes at its exact ratio with the timing loop open. A ratio word above one would
    # switch the anti-alias filter on, which the accuracy records leave off.
    case = vn_targets.accuracy_case()
    entry = vn_case.plan(case)[point]
    channel = dict(entry["channel"], symbols=symbols, ppm=CLOCK_PPM)
    if run == "front end":
        channel["sps"] = FRONT_SPS
    if not linewidth:
        channel["linewidth"] = 0.0
        channel["seed"] = int(channel["seed"]) + 500
    return channel, entry


def adc_input(channel):
    # the ADC input of the channel generator before rounding and clipping
    seen = {}
    clip = np.clip

    def spy(values, low, high, *args, **kwargs):
        if not seen and np.ndim(values) == 2 and np.shape(values)[0] == 4:
            seen["values"] = np.asarray(values, dtype=float).copy()
        return clip(values, low, high, *args, **kwargs)

    with mock.patch.object(vn_channel.np, "clip", spy):
        generated = vn_channel.generate(channel)
    return generated, seen["values"]


def record_of(entry, channel, generated, blk, host, run="accuracy"):
    data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], int(channel["pack"]))
    ratio = float(channel.get("sps", 2.0)) / 2 * (1 + channel["ppm"] * 1e-6)
    rec_cfg = dict(entry["rec_cfg"], ratio=int(round(ratio * vn_aaf.RATIO_ONE)))
    if run == "front end":
        # the gain target is the record's own mean magnitude, so the gain stays near one
        samples, _ = vn_ingest.unpack(data, int(rec_cfg["pack"]), rec_cfg["adc_bits"])
        rec_cfg.update(FRONT_LOOPS, gain_target=int(round(np.mean(np.abs(samples)))))
    blk_set = vn_config.blk_settings(None, blk)
    return vn_model.Record(data, rec_cfg, vn_config.COEF_INIT["host"], [blk_set], [host])


def steady_block(channel, modulation, adapt=False):
    blk = dict(vn_targets.block_settings(modulation))
    blk.update({"timing_closed": 0, "foe_mode": 0, "cal_enable": 0,
                "foe_freq": int(round(channel["freq_offset"] * 2**32)) & 0xFFFFFFFF,
                "adapt_mode": vn_adapt.DD if adapt else vn_adapt.FROZEN, "adapt_guard_updates": 0,
                "adapt_mu_mimo_shift": int(blk["adapt_mu_mimo_dd_shift"])})
    return blk


def record_samples(vectors, field="samp"):
    # data vectors of a record as (lanes, samples) or (polarizations, symbols)
    keep = vectors.data_mask()
    data = vectors.data[field][keep]
    if field == "samp":
        return data.transpose(1, 0, 2).reshape(data.shape[1], -1)
    return (data[..., 0] + 1j * data[..., 1]).transpose(1, 0, 2).reshape(2, -1)


# float stages on record arrays, the arithmetic of the twin

float_mimo = vn_twin.mimo_filter
float_bfly = vn_twin.butterfly


def float_derotate(sym, word):
    t = np.arange(sym.shape[1], dtype=np.int64)
    phase = ((t * int(word)) & 0xFFFFFFFF) / 2.0**32
    return sym * np.exp(-2j * np.pi * phase)[None, :]


def float_search(sym, mod, blk):
    return np.array([vn_twin.phase_search(sym[p], mod, blk) for p in range(2)])


def float_tail(blk, mod, taps, x=None, y=None, sym=None):
    # the units after a fixed-point prefix, on real numbers
    mimo_coef, bfly_coef = taps
    if sym is None:
        if y is None:
            y = float_mimo(x.astype(float), mimo_coef)
        sym = float_bfly(y.astype(float), bfly_coef)
    return float_search(float_derotate(sym.astype(complex), blk["foe_freq"]), mod, blk)


def host_taps(host):
    mimo = np.asarray(host["mimo"], dtype=float).reshape(16, MIMO_TAPS) / 2**14
    bfly = np.asarray(host["bfly"], dtype=float).reshape(4, BFLY_TAPS, 2) / 2**14
    return mimo, bfly[..., 0] + 1j * bfly[..., 1]


# converged taps

def fit_butterfly(u, sent, freq, unit):
    # least-squares butterfly for the first-stage output u (2 complex, 2 samples per symbol)
    # against the sent symbols turned by the frequency offset, at the best symbol lag
    count = min(u.shape[1] // 2, sent.shape[1]) - 2 * BFLY_TAPS
    n = np.arange(BFLY_TAPS, count)
    k = np.arange(BFLY_TAPS)
    spots = 2 * n[:, None] + BFLY_CENTER - k[None, :]
    regressor = np.concatenate([u[0][spots], u[1][spots]], axis=1)
    turn = np.exp(2j * np.pi * freq * n)
    best = None
    for lag in LAGS:
        coef = np.zeros((4, BFLY_TAPS), dtype=complex)
        residual = 0.0
        for p in range(2):
            target = unit * sent[p, n - lag] * turn
            solution, _, _, _ = np.linalg.lstsq(regressor, target, rcond=None)
            residual += float(np.mean(np.abs(regressor @ solution - target) ** 2))
            coef[2 * p] = solution[:BFLY_TAPS]
            coef[2 * p + 1] = solution[BFLY_TAPS:]
        if best is None or residual < best[0]:
            best = (residual, lag, coef)
    return best


def converged_taps(point, modulation, symbols, run="accuracy"):
    # first stage at the channel's exact inverse and the butterfly fitted on a record without
    # phase noise, both rounded to the host's 16 bits
    channel, entry = budget_channel(point, symbols, linewidth=False, run=run)
    generated = vn_channel.generate(channel)
    blk = steady_block(channel, modulation)
    mimo = vn_twin_cal.first_stage(*vn_twin_cal.channel_inverse(channel))
    host = {"mimo": np.round(mimo * 2**14).astype(int).tolist(),
            "bfly": [[[0, 0]] * BFLY_TAPS for _ in range(4)]}
    record = record_of(entry, channel, generated, blk, host, run)
    x, _ = front_float(record)
    u_real = float_mimo(x, host_taps(host)[0])
    u = np.array([u_real[0] + 1j * u_real[1], u_real[2] + 1j * u_real[3]])
    # the sent symbols have unit energy, the butterfly output is on a grid of odd level units
    unit = vn_adapt.LEVEL_UNIT[int(record.rec_cfg["modulation"])] * np.sqrt(vn_const.mean_energy(channel["modulation"]))
    residual, lag, coef = fit_butterfly(u, generated["sent"], channel["freq_offset"], unit)
    bfly = np.stack([coef.real, coef.imag], axis=-1)
    if np.max(np.abs(bfly)) * 2**14 >= 2**15 - 1:
        raise RuntimeError("fitted butterfly tap out of the host's range")
    host["bfly"] = np.round(bfly * 2**14).astype(int).tolist()
    return host, {"fit_lag": lag, "fit_error_db": power_db(unit**2, residual / 2)}


# front end

def front_fixed(record):
    cfg = record.rec_cfg
    samples, counts = vn_ingest.unpack(record.data, int(cfg["pack"]), cfg["adc_bits"])
    aligned = vn_ingest.deskew(samples, cfg["deskew"])
    loops, _ = vn_ingest.loops(aligned, counts, cfg)
    filtered = vn_aaf.filter_samples(loops, cfg["ratio"])
    return aligned, counts, loops, filtered


def front_float(record):
    cfg = record.rec_cfg
    filtered = vn_twin.front_end(record.data, cfg)
    return vn_twin.resample(filtered, cfg["ratio"])


def measured_snr(received, sent):
    stop = min(received.shape[1], sent.shape[1]) - TAIL
    figures, _ = vn_snr.output_snr(received, sent, SETTLE, stop)
    return figures


# adaptation engine without its rounding, the registers held as real numbers and the multipliers
# still rounded to 16 bits, so that the datapath stays that of the block

def float_multipliers(regs, taps, center, length):
    values = vn_fixed.sat(np.round(np.asarray(regs, dtype=float) / 2.0**16).astype(np.int64), 16)
    active = vn_mimo.active_taps(length, center, taps)
    return values * (active[None, :] if values.ndim == 2 else active[None, :, None])


class FloatTaps:
    # coefficient registers held as real numbers
    @staticmethod
    def add(regs, value):
        return np.asarray(regs, dtype=float) + value


class FloatMimo(FloatTaps, vn_mimo.Mimo):
    @staticmethod
    def multipliers(regs, taps):
        return float_multipliers(regs, taps, vn_mimo.CENTER, vn_mimo.TAPS)


class FloatButterfly(FloatTaps, vn_butterfly.Butterfly):
    @staticmethod
    def multipliers(regs, taps):
        return float_multipliers(regs, taps, vn_butterfly.CENTER, vn_butterfly.TAPS)


class ExactUpdates(vn_adapt.Adapt):
    # gradients and increments unrounded, the decision error still that of the block
    monitor = staticmethod(vn_twin.TwinAdapt.monitor)

    def start(self, ctx, mimo_run, bfly_run, carrier_prefix):
        self.guard_events = 0
        self.effect = [(0, 1, 0)]
        return vn_adapt.Engine(self, ctx, mimo_run, bfly_run, carrier_prefix, arith=vn_twin.Exact)


class ExactErrors(ExactUpdates):
    # the decision error turned back by the exact phase, without rounding
    @staticmethod
    def dd_error(engine, v, slot, pol, reference=None):
        carrier = engine.carrier
        z = [int(part) for part in carrier.bps_sym[carrier.start + v, pol, slot]]
        phase = (int(carrier.foe_phase[engine.bfly_run.front + v, slot]) / 2.0**32
                 + int(carrier.bps_phase[carrier.start + v, pol, slot]) / 2.0**16)
        d = vn_adapt.slicer(z, engine.modulation) if reference is None else reference
        e = complex(d[0] - z[0], d[1] - z[1]) * np.exp(2j * np.pi * phase)
        return (e.real, e.imag)


def adapted_snr(record, sent, variant):
    model = vn_model.Model()
    if variant != "block":
        model.mimo, model.bfly = FloatMimo(), FloatButterfly()
        model.adapt = ExactUpdates() if variant == "exact updates" else ExactErrors()
    result = model.run(record)
    out = record_samples(result.streams["bps"], "sym")
    half = out.shape[1] // 2
    stop = min(out.shape[1], sent.shape[1]) - TAIL
    return vn_snr.output_snr(out.astype(complex), sent, half, stop)[0]


def error_rows(streams, mod):
    # decision and constant-modulus errors of the block against the same errors unrounded, over
    # the symbols of the steady state
    bps = streams["bps"]
    keep = bps.data_mask()
    z = bps.data["sym"][keep]
    phase_b = bps.data["phase"][keep]
    foe = streams["foe"]
    phase_f = foe.data["phase"][foe.data_mask()][:len(z)]
    fixed, exact = [], []
    for v in range(SETTLE // 4, len(z) - TAIL // 4, 7):
        for pol in range(2):
            slot = v % 4
            zz = [int(part) for part in z[v, pol, slot]]
            phase16 = ((int(phase_f[v, slot]) >> 16) + int(phase_b[v, pol, slot])) & 0xFFFF
            fixed.append(complex(*vn_adapt.decision_error(zz, phase16, mod)))
            d = vn_adapt.slicer(zz, mod)
            turn = int(phase_f[v, slot]) / 2.0**32 + int(phase_b[v, pol, slot]) / 2.0**16
            exact.append(complex(d[0] - zz[0], d[1] - zz[1]) * np.exp(2j * np.pi * turn))
    bfly = record_samples(streams["bfly"], "sym")[:, SETTLE:-TAIL:7].reshape(-1)
    target = vn_adapt.CMA_R2[mod]
    cma_fixed = [complex(*vn_adapt.constant_modulus_error(vn_adapt.Fixed, (int(y.real), int(y.imag)), target))
                 for y in bfly]
    cma_exact = [complex(*vn_adapt.constant_modulus_error(vn_twin.Exact, (float(y.real), float(y.imag)), target))
                 for y in bfly]
    return [{"unit": "adaptation: decision error", "snr_db": unit_snr(fixed, exact)},
            {"unit": "adaptation: CMA error", "snr_db": unit_snr(cma_fixed, cma_exact)}]


def steady_state(point, modulation, symbols, host, run="accuracy"):
    channel, entry = budget_channel(point, symbols, run=run)
    generated, analog = adc_input(channel)
    blk = steady_block(channel, modulation)
    record = record_of(entry, channel, generated, blk, host, run)
    cfg = record.rec_cfg
    mod = int(cfg["modulation"])
    blk_set = record.blk_sets[0]
    sent = generated["sent"]
    rows = []

    # ADC of the channel
    top = 1 << (generated["adc_bits"] - 1)
    codes = generated["codes"].T
    clipped = np.mean((analog > top - 1) | (analog < -top))
    rows.append({"unit": "ADC of the channel (8 bits)", "snr_db": unit_snr(codes, analog),
                 "note": f"{100 * clipped:.1f}% of samples clipped"})

    # ingest and anti-alias filter
    aligned, counts, loops, filtered = front_fixed(record)
    loops_on = "on" if cfg["dc_enable"] or cfg["gain_enable"] else "off"
    rows.append({"unit": "ingest DC and gain", "snr_db": unit_snr(loops, vn_twin.loops(aligned, counts, cfg)),
                 "note": f"DC and gain loops {loops_on}"})
    rows.append({"unit": "anti-alias filter", "snr_db": unit_snr(filtered, vn_twin.antialias(loops, cfg["ratio"])),
                 "note": f"coefficient set {vn_aaf.coefficient_set(cfg['ratio'])}"})

    # the rest of the chain in the model, with the taps held
    result = vn_model.Model().run(record)
    streams = result.streams
    rs = record_samples(streams["rs"])
    exact_rs, outputs = vn_twin.resample(filtered.astype(float), cfg["ratio"])
    rows.append({"unit": "resampler (open loop)", "snr_db": unit_snr(rs[:, :outputs], exact_rs[:, :outputs])})

    mimo_coef, bfly_coef = host_taps(record.host_coef[0])
    mimo_fixed = record_samples(streams["mimo"])
    rows.append({"unit": "MIMO filter", "snr_db": unit_snr(mimo_fixed, float_mimo(rs.astype(float), mimo_coef))})
    bfly_fixed = record_samples(streams["bfly"], "sym")
    rows.append({"unit": "butterfly", "snr_db": unit_snr(bfly_fixed, float_bfly(mimo_fixed.astype(float), bfly_coef))})
    foe_fixed = record_samples(streams["foe"], "sym")
    rows.append({"unit": "frequency removal", "snr_db": unit_snr(foe_fixed, float_derotate(bfly_fixed, blk_set["foe_freq"]))})
    bps_fixed = record_samples(streams["bps"], "sym")
    bps_float = float_search(foe_fixed.astype(complex), mod, blk_set)
    rows.append({"unit": "phase search", "snr_db": unit_snr(bps_fixed, bps_float)})
    unit = vn_adapt.LEVEL_UNIT[mod]
    top_level = vn_adapt.LEVELS[mod] - 1
    fixed_levels = np.stack([vn_decide.level_index(bps_fixed.real, mod), vn_decide.level_index(bps_fixed.imag, mod)])
    exact_levels = np.stack([(np.clip(2 * np.floor(part / (2 * unit)) + 1, -top_level, top_level) + top_level) // 2
                             for part in (bps_fixed.real, bps_fixed.imag)])
    differing = int(np.sum(np.any(fixed_levels != exact_levels, axis=0)))
    rows.append({"unit": "decision", "snr_db": float("inf"),
                 "note": f"{differing} of {bps_fixed.size} decisions differ from the unrounded slicer"})
    rows += error_rows(streams, mod)

    # output SNR with the chain in fixed point up to a unit and unrounded after it
    data_symbols = (outputs + 1) // 2
    taps = (mimo_coef, bfly_coef)
    after_ingest, _ = vn_twin.resample(vn_twin.antialias(loops.astype(float), cfg["ratio"]), cfg["ratio"])
    stages = [
        ("none (the twin)", float_tail(blk_set, mod, taps, x=front_float(record)[0][:, :outputs])),
        ("through ingest", float_tail(blk_set, mod, taps, x=after_ingest[:, :outputs])),
        ("through the anti-alias filter", float_tail(blk_set, mod, taps, x=exact_rs[:, :outputs])),
        ("through the resampler", float_tail(blk_set, mod, taps, x=rs[:, :outputs])),
        ("through the MIMO filter", float_tail(blk_set, mod, taps, y=mimo_fixed)),
        ("through the butterfly", float_tail(blk_set, mod, taps, sym=bfly_fixed)),
        ("through frequency removal", bps_float),
        ("every unit (the model)", bps_fixed.astype(complex)),
    ]
    chain = []
    for name, out in stages:
        chain.append({"fixed": name, "snr_db": measured_snr(out[:, :data_symbols], sent)})

    # decision-directed adaptation from the same taps, output SNR over the second half
    adapting = record_of(entry, channel, generated, steady_block(channel, modulation, adapt=True), host, run)
    adapted = [{"engine": variant, "snr_db": adapted_snr(adapting, sent, variant)}
               for variant in ("block", "exact updates", "exact errors")]
    return rows, chain, adapted


def unit_losses(chain, adapted):
    # each unit's loss per polarization, the drop from the stage before it, and for the
    # adaptation the unrounded engine's SNR over the block's
    losses = {}
    for before, after in zip(chain, chain[1:]):
        losses[STAGE_UNITS[after["fixed"]]] = [b - a for b, a in zip(before["snr_db"], after["snr_db"])]
    engines = {row["engine"]: row["snr_db"] for row in adapted}
    losses["adaptation arithmetic"] = [e - b for e, b in zip(engines["exact errors"], engines["block"])]
    return losses


def verdicts(losses, shares=None, target=vn_targets.SNR_MARGIN):
    # a unit holds its share when neither polarization loses more, and the chain, the sum of the
    # units, holds the target. A unit without a finite figure fails.
    shares = SHARES if shares is None else shares
    rows = []
    for unit, share in shares.items():
        loss = [float(value) for value in losses[unit]]
        held = len(loss) == 2 and all(np.isfinite(loss)) and max(loss) <= share
        rows.append({"unit": unit, "share_db": share, "loss_db": loss, "held": held})
    chain = [sum(row["loss_db"][p] for row in rows) for p in range(2)]
    held = all(np.isfinite(chain)) and max(chain) <= target
    rows.append({"unit": "whole chain", "share_db": target, "loss_db": chain, "held": held})
    return rows


def budget_table(rows):
    lines = [f"  {'unit':<24} {'share':>8} {'loss X':>9} {'loss Y':>9}  verdict"]
    for row in rows:
        verdict = "within" if row["held"] else "BEYOND"
        lines.append(f"  {row['unit']:<24} {row['share_db']:6.3f} dB {row['loss_db'][0]:6.3f} dB "
                     f"{row['loss_db'][1]:6.3f} dB  {verdict}")
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(prog="noise_budget.py")
    parser.add_argument("--symbols", type=int, default=40_000)
    parser.add_argument("--points", default="0,1", help="accuracy records: 0 for 16-QAM, 1 for 64-QAM")
    parser.add_argument("--runs", default=",".join(RUNS), help="accuracy, front end or both")
    parser.add_argument("--json", help="file for the figures")
    args = parser.parse_args(argv)
    runs = [item.strip() for item in args.runs.split(",")]
    if not runs or any(run not in RUNS for run in runs):
        parser.error(f"runs must be taken from {', '.join(RUNS)}")
    report = {}
    failed = False
    for point in [int(item) for item in args.points.split(",")]:
        modulation, snr = vn_targets.POINTS[point]
        for run in runs:
            host, fit = converged_taps(point, modulation, FIT_SYMBOLS, run)
            rows, chain, adapted = steady_state(point, modulation, args.symbols, host, run)
            budget = verdicts(unit_losses(chain, adapted))
            print(f"{modulation} at {snr:g} dB, {run} run, {args.symbols} symbols, fit lag {fit['fit_lag']}, "
                  f"fit error {fit['fit_error_db']:.2f} dB")
            for row in rows:
                print(f"  {row['unit']:<32} {row['snr_db']:8.2f} dB  {row.get('note', '')}")
            for row in chain:
                print(f"  fixed point {row['fixed']:<34} X {row['snr_db'][0]:.3f} dB  Y {row['snr_db'][1]:.3f} dB")
            for row in adapted:
                print(f"  decision-directed adaptation, {row['engine']:<22} X {row['snr_db'][0]:.3f} dB  "
                      f"Y {row['snr_db'][1]:.3f} dB")
            for line in budget_table(budget):
                print(line)
            report[f"{modulation}, {run}"] = {"fit": fit, "units": rows, "chain": chain, "adapted": adapted,
                                              "budget": budget}
            failed = failed or not all(row["held"] for row in budget)
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(report, handle, indent=1)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
