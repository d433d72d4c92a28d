import argparse
import concurrent.futures
import importlib.util
import json
import math
import os
import subprocess
import sys
import tempfile

import numpy as np

import vn_channel
import vn_config
import vn_fixed
import vn_ingest
import vn_resampler

CLASSES = ("line", "clean", "noisy", "impaired")
LOOP = {"timing_closed": 1, "timing_kp_shift": 11, "timing_ki_shift": 19, "timing_clamp": 65535,
        "timing_target": 32768, "timing_ramp_shift": 0}
BANDS = ((0.0, 60.0), (60.0, 140.0), (140.0, 240.0))
# vectors after the walk's end before a record counts as settled, about one period of the loop's
# ringing with the study's gains
SETTLE = 2048
# vectors at either end of the tracking over which the detector is averaged
SPAN = 256


def parse_list(text, kind=float):
    return [kind(value, 0) if kind is int else kind(value) for value in text.split(",") if value]


def line_length(rng, side, low_ppm, high_ppm, low_symbols, high_symbols, window):
    # samples whose count over the true ratio lies within the window of a whole number, just
    # under it for a target near 0 and just over it for one near a whole symbol. Offsets of a few
    # ppm have no such length in the range and are drawn again.
    for _ in range(1000):
        ppm = float(rng.uniform(low_ppm, high_ppm))
        ratio = 2.0 * (1.0 + ppm * 1e-6)
        counts = np.arange(math.ceil(low_symbols * ratio), math.floor(high_symbols * ratio) + 1)
        fraction = counts / ratio - np.floor(counts / ratio)
        if side == "under":
            fits = counts[fraction >= 1.0 - window]
        else:
            fits = counts[(fraction > 0.0) & (fraction <= window)]
        if len(fits):
            return ppm, int(fits[int(rng.integers(0, len(fits)))])
    raise RuntimeError("no record length fits the window")


def draw(seed, classes, limits):
    # one record at 2 samples per symbol, its class taken in turn from the seed
    rng = np.random.default_rng(seed)
    kind = classes[seed % len(classes)]
    if kind == "line":
        side = ("under", "over")[(seed // len(classes)) % 2]
        ppm, samples = line_length(rng, side, -limits["line_ppm"], limits["line_ppm"], *limits["line_symbols"],
                                   limits["window"])
        channel = {
            "modulation": ("qpsk", "qam16")[int(rng.integers(0, 2))],
            "symbols": int(math.ceil(samples / (2.0 * (1.0 + ppm * 1e-6)))) + 2,
            "ppm": ppm, "pulse": "line", "rolloff": 0.0, "samples": samples,
            "timing_offset": float(rng.uniform(-0.5, 0.5)),
            "sps": 2.0, "adc_bits": 8, "pack": 8, "seed": seed,
        }
        return kind, side, samples, channel
    pulses = limits["pulses"]
    channel = {
        "modulation": ("qpsk", "qam16", "qam64")[int(rng.integers(0, 3))],
        "symbols": int(rng.integers(*limits["symbols"], endpoint=True)),
        "ppm": float(rng.uniform(*limits["ppm"])),
        "pulse": pulses[int(rng.integers(0, len(pulses)))],
        "rolloff": float(rng.uniform(0.1, 0.5)),
        "timing_offset": float(rng.uniform(-0.5, 0.5)),
        "sps": 2.0, "adc_bits": 8, "pack": 8, "seed": seed,
    }
    if kind != "clean":
        channel["snr_db"] = float(rng.uniform(10.0, 24.0))
    if kind == "impaired":
        channel.update({"pol_theta": float(rng.uniform(0, np.pi)), "pol_phi": float(rng.uniform(-np.pi, np.pi)),
                        "pol_theta_out": float(rng.uniform(0, np.pi)),
                        "pol_phi_out": float(rng.uniform(-np.pi, np.pi)),
                        "skew": [float(value) for value in rng.uniform(-0.3, 0.3, 4)],
                        "dgd": float(rng.uniform(0.0, 0.3))})
    return kind, None, None, channel


def probe(module):
    # the model's own loop, with the phase, target and rates of every vector kept for the study
    if getattr(module.PullIn, "probed", False):
        return

    class Probe(module.PullIn):
        probed = True
        last = None

        def __init__(self, step, first):
            super().__init__(step, first)
            self.trace = []
            self.handover_goal = None
            Probe.last = self

        def update(self, n, now, cfg):
            correction = super().update(n, now, cfg)
            if n == self.handover:
                self.handover_goal = self.goal
            elif n >= self.handover + module.HOLD:
                self.trace.append((n, now, self.goal))
            return correction

    module.PullIn = Probe


def wrap_turn(value):
    return (np.asarray(value) + 0.5) % 1.0 - 0.5


def measure(module, samples, ratio, true_ratio, hold, target):
    blk = vn_config.blk_settings(None, dict(LOOP, timing_hold=hold, timing_target=target))
    vec = module.process(samples, ratio, (), False, [blk])
    loop = module.PullIn.last
    count = samples.shape[1]
    data = vec.side["flush"] == 0
    outputs = int(np.sum(vec.side["nvalid"][data]))
    symbols = (outputs + 1) // 2

    # positions of every output, 2**28 per input sample
    steps = vec.data["step"][data].astype(np.int64)
    starts = vec.start + 8 * np.concatenate([[0], np.cumsum(steps[:-1])])
    positions = starts[:, None] + np.arange(8)[None, :] * steps[:, None]
    valid = positions < (count << vn_resampler.RATIO_FRAC)
    last = int(np.flatnonzero(valid.reshape(-1))[-1]) if valid.any() else 0
    phi = float(positions.reshape(-1)[last]) / 2.0**28 / true_ratio - last / 2.0
    phis = starts / 2.0**28 / true_ratio - 4.0 * np.arange(len(starts))

    low = getattr(module, "TARGET_LOW", 0)
    high = getattr(module, "TARGET_HIGH", 0xFFFF)
    effective = min(max(target, low), high) if not hold else None
    result = {
        "model": None, "hold": hold, "target": target, "effective": effective,
        "symbols_out": symbols, "error": symbols - count / true_ratio,
        "error_from_phi": math.ceil(count / true_ratio - phi) - count / true_ratio,
        "positions_agree": bool(np.array_equal(valid.sum(axis=1), vec.side["nvalid"][data])),
        "phi": phi, "miss": None if hold else phi - effective / 65536.0,
        "rate": int(vn_fixed.wrap(loop.rate, 32)), "provisional": int(loop.provisional),
        "pulled": loop.reference is not None, "tracked": len(loop.trace),
    }
    if loop.handover_goal is not None:
        result["handover_phi"] = loop.handover_goal / 2.0**32 + 0.5
    if not loop.trace:
        return result

    # the walk, the lock and the detector's zero against the true sampling point
    trace = np.array(loop.trace, dtype=np.int64)
    vectors, now, goal = trace[:, 0], trace[:, 1], trace[:, 2]
    ended = np.flatnonzero(goal != loop.end)
    walk_end = int(vectors[ended[-1]]) + 1 if len(ended) else int(vectors[0])
    lock = vn_resampler.wrap16((goal >> 16) - now) / 65536.0
    offset = wrap_turn(phis[vectors] - 0.5 - now / 65536.0)
    result.update({
        "goal_phi": goal[-1] / 2.0**32 + 0.5, "walk_left": float(vn_resampler.wrap(loop.end - goal[-1], 40)) / 2.0**32,
        "walk_end": walk_end, "vectors": int(vectors[-1]) + 1,
        "settled": bool(len(ended) == 0 or int(vectors[-1]) - walk_end >= SETTLE),
        "lock_mean": float(np.mean(lock[-SPAN:])), "lock_rms": float(np.sqrt(np.mean(lock[-SPAN:] ** 2))),
        "detector_first": float(np.mean(offset[:SPAN])), "phi_first": float(np.mean(phis[vectors[:SPAN]])),
        "detector_last": float(np.mean(offset[-SPAN:])), "phi_last": float(np.mean(phis[vectors[-SPAN:]])),
        "phi_spread": float(np.std(phis[vectors[-SPAN:]])),
    })
    return result


def run(job):
    seed, classes, limits, targets, holds, before = job
    kind, side, length, channel = draw(seed, classes, limits)
    generated = vn_channel.generate(channel)
    data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], 8)
    rec = vn_config.rec_settings({"sps": 2.0, "modulation": channel["modulation"],
                                  "adc_bits": generated["adc_bits"], "pack": 8})
    samples = vn_ingest.process(data, rec, False)["samples"]
    if length is not None and samples.shape[1] != length:
        raise RuntimeError(f"record {seed}: {samples.shape[1]} samples where {length} were cut")
    true_ratio = 2.0 * (1.0 + channel["ppm"] * 1e-6)
    models = {"present": vn_resampler}
    if before:
        if before not in LOADED:
            LOADED[before] = load_module(before)
        models["before"] = LOADED[before]

    # a record cut for one side runs at the targets on that side alone, and a held record
    # ignores TARGET
    if side == "under":
        targets = [target for target in targets if target < 0x8000]
    elif side == "over":
        targets = [target for target in targets if target >= 0x8000]
    runs = []
    for name, module in models.items():
        probe(module)
        for hold in holds:
            for target in (targets if not hold else [LOOP["timing_target"]]):
                result = measure(module, samples, rec["ratio"], true_ratio, hold, target)
                result["model"] = name
                runs.append(result)
    return {"seed": seed, "kind": kind, "side": side, "ppm": channel["ppm"], "samples": int(samples.shape[1]),
            "symbols": channel["symbols"], "start": channel["timing_offset"], "modulation": channel["modulation"],
            "pulse": channel["pulse"], "snr_db": channel.get("snr_db"), "dgd": channel.get("dgd", 0.0),
            "true_ratio": true_ratio, "runs": runs}


def curve_channels(symbols):
    # records at 0 ppm for the detector's S-curve: the pulses of the study, and impaired draws
    base = {"modulation": "qpsk", "symbols": symbols, "sps": 2.0, "adc_bits": 8, "pack": 8, "seed": 7}
    channels = [("line", dict(base, pulse="line", rolloff=0.0))]
    for shape in ("rc", "rrc"):
        for rolloff in (0.1, 0.5):
            channels.append((f"{shape} {rolloff}", dict(base, pulse=shape, rolloff=rolloff)))
    for seed in range(4):
        rng = np.random.default_rng(1000 + seed)
        channels.append((f"impaired {seed}", dict(
            base, pulse="rrc", rolloff=0.1, pol_theta=float(rng.uniform(0, np.pi)),
            pol_phi=float(rng.uniform(-np.pi, np.pi)), pol_theta_out=float(rng.uniform(0, np.pi)),
            pol_phi_out=float(rng.uniform(-np.pi, np.pi)), skew=[float(value) for value in rng.uniform(-0.3, 0.3, 4)],
            dgd=float(rng.uniform(0.0, 0.3)))))
    return channels


def curve(job):
    # phase read against the true delay over one symbol, the delay set once in the channel with
    # the outputs on the input samples, and once in the interpolator
    name, channel, points = job

    def samples_of(offset):
        generated = vn_channel.generate(dict(channel, timing_offset=offset))
        data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], 8)
        rec = vn_config.rec_settings({"sps": 2.0, "modulation": channel["modulation"],
                                      "adc_bits": generated["adc_bits"], "pack": 8})
        return vn_ingest.process(data, rec, False)["samples"]

    def tone(samples, delay):
        vectors = (samples.shape[1] - 4) // 8
        positions = (np.arange(8 * vectors, dtype=np.int64) << vn_resampler.RATIO_FRAC) + delay
        values = vn_resampler.interpolate(samples, positions)
        tones, _ = vn_resampler.tributary_tones(values, np.zeros((4, 3), dtype=np.int64))
        return vn_resampler.norm16(tones[16:-16].sum(axis=0))

    def read(entries, reference):
        re, im = vn_resampler.weighted_product(entries[None, :], reference, vn_resampler.WEIGHTS)
        return int(vn_resampler.angle(re, im)[0]) / 65536.0

    delays = np.arange(points) / points
    start = samples_of(0.0)
    reference = tone(start, 0)
    sampled = [read(tone(samples_of(float(delay)), 0), reference) - delay for delay in delays]
    interpolated = [read(tone(start, int(round(2.0 * delay * 2**28))), reference) - delay for delay in delays]
    return {"name": name, "delays": delays.tolist(), "sampled": wrap_turn(sampled).tolist(),
            "interpolated": wrap_turn(interpolated).tolist()}


def curve_summary(curves):
    print("detector S-curve at 0 ppm without noise: phase read less the true delay over one symbol (symbols), "
          "the delay in the channel with every output on an input sample, and in the interpolator")
    print(f"{'record':12} {'channel: largest, peak to peak':>32} {'interpolator: largest, peak to peak':>38}")
    for item in curves:
        parts = []
        for key in ("sampled", "interpolated"):
            values = np.array(item[key])
            worst = values[np.argmax(np.abs(values))]
            parts.append(f"{worst:+.3f} {np.ptp(values):.3f}")
        print(f"{item['name']:12} {parts[0]:>32} {parts[1]:>38}")


LOADED = {}


def load_module(path):
    spec = importlib.util.spec_from_file_location("vn_resampler_before", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def before_model(revision, folder):
    # the resampler of an earlier revision, as a file of its own for the worker processes
    text = subprocess.run(["git", "show", f"{revision}:dv/model/vn_resampler.py"], check=True,
                          capture_output=True, text=True).stdout
    path = os.path.join(folder, "vn_resampler_before.py")
    with open(path, "w") as handle:
        handle.write(text)
    return path


def band_of(ppm):
    size = abs(ppm)
    return next(index for index, (low, high) in enumerate(BANDS) if size < high or index == len(BANDS) - 1)


def band_name(index):
    low, high = BANDS[index]
    return f"{low:.0f}-{high:.0f}"


def stats(values):
    values = np.asarray(values, dtype=float)
    if not len(values):
        return "-"
    worst = values[np.argmax(np.abs(values))]
    return f"{np.mean(values):+.3f} {np.sqrt(np.mean(values ** 2)):.3f} {worst:+.3f}"


def rows(results, model, hold):
    for item in results:
        for result in item["runs"]:
            if result["model"] == model and result["hold"] == hold:
                yield item, result


def target_name(target):
    return "-" if target is None else f"0x{target:04X}"


def summary(results, classes, targets, models, holds, largest):
    print("symbol count within one, and the final sampling point phi less the effective target t/2**16 "
          "(mean, rms, largest) on settled records")
    print(f"{'model':8} {'HOLD':4} {'class':9} {'TARGET':6} {'t':6} {'within one':>13} {'count error':>14} "
          f"{'phi out':>7} {'settled':>9} {'phi - t':>20}")
    misses = 0
    for model in models:
        for hold in holds:
            for kind in classes:
                for target in (targets if not hold else [None]):
                    picked = [(item, result) for item, result in rows(results, model, hold)
                              if item["kind"] == kind and (hold or result["target"] == target)]
                    if not picked:
                        continue
                    errors = np.array([result["error"] for _, result in picked])
                    kept = np.abs(errors) <= 1.0
                    outside = sum(not 0.0 <= result["phi"] <= 1.0 for _, result in picked)
                    settled = [result for _, result in picked if result.get("settled")]
                    effective = picked[0][1]["effective"]
                    spread = stats([result["miss"] for result in settled]) if not hold else \
                        stats([result["phi"] - 0.5 for result in settled])
                    print(f"{model:8} {hold:4} {kind:9} {target_name(target):6} {target_name(effective):6} "
                          f"{int(np.sum(kept)):6} of {len(picked):4} {np.min(errors):+6.2f} to {np.max(errors):+5.2f} "
                          f"{outside:7} {len(settled):4} of {len(picked):4} {spread:>20}")
                    if model == "present":
                        misses += int(np.sum(~kept))
    print("(with HOLD set the last column is phi less half a symbol)")

    print()
    print("phi less the effective target t/2**16 by offset band, HOLD clear, every target: on settled records, and "
          "phi less the walked target on every record that reached tracking (mean, rms, largest)")
    print(f"{'model':8} {'class':9} {'band ppm':9} {'settled':>7} {'phi - t':>22} {'tracked':>7} {'phi - walk':>22}")
    for model in models:
        if 0 not in holds:
            break
        for kind in classes:
            for band in range(len(BANDS)):
                picked = [result for item, result in rows(results, model, 0)
                          if item["kind"] == kind and band_of(item["ppm"]) == band and result["tracked"]]
                settled = [result["miss"] for result in picked if result["settled"]]
                walked = [result["phi"] - result["goal_phi"] for result in picked]
                print(f"{model:8} {kind:9} {band_name(band):9} {len(settled):7} {stats(settled):>22} "
                      f"{len(walked):7} {stats(walked):>22}")

    print()
    print("mean of phi less the effective target by band, HOLD clear, settled records (runs, mean)")
    for model in models:
        if 0 not in holds:
            break
        effective = sorted({result["effective"] for _, result in rows(results, model, 0)})
        print(f"{model:8} {'class':9} {'band ppm':9} " + " ".join(f"{target_name(target):>13}" for target in effective))
        for kind in classes:
            for band in range(len(BANDS)):
                cells = []
                for target in effective:
                    values = [result["miss"] for item, result in rows(results, model, 0)
                              if item["kind"] == kind and band_of(item["ppm"]) == band and result["effective"] == target
                              and result.get("settled")]
                    cells.append(f"{len(values):4} {np.mean(values):+.3f}" if values else "-")
                print(f"{'':8} {kind:9} {band_name(band):9} " + " ".join(f"{cell:>13}" for cell in cells))

    print()
    print("pull-in rate less the true offset in ppm (mean, rms, largest), total r and provisional r_a, and r "
          "against the offset in percent at 20 ppm and more, on records that finish the pull-in")
    print(f"{'class':9} {'band ppm':13} {'records':>7} {'r - offset':>22} {'r_a - offset':>22} {'(r - offset) / offset %':>26}")
    for kind in classes:
        for band, sign in [(band, -1) for band in reversed(range(len(BANDS)))] + [(band, 1) for band in range(len(BANDS))]:
            picked = [item for item in results if item["kind"] == kind and band_of(item["ppm"]) == band
                      and np.sign(item["ppm"]) == sign and item["runs"][0]["pulled"]]
            if not picked:
                continue
            rate, provisional, relative = [], [], []
            for item in picked:
                first = item["runs"][0]
                wanted = (item["true_ratio"] / 2.0 - 1.0) / (item["true_ratio"] / 2.0) * 1e6
                read = -first["rate"] / 2.0**34 * 1e6
                rate.append(read - wanted)
                provisional.append(-first["provisional"] / 2.0**34 * 1e6 - wanted)
                if abs(wanted) >= 20.0:
                    relative.append(100.0 * (read - wanted) / wanted)
            name = band_name(band) if sign > 0 else "-" + band_name(band).replace("-", " to -")
            print(f"{kind:9} {name:13} {len(picked):7} {stats(rate):>22} {stats(provisional):>22} "
                  f"{stats(relative):>26}")

    checks = [result for item in results for result in item["runs"]]
    agree = sum(result["positions_agree"] for result in checks)
    from_phi = sum(abs(result["error_from_phi"] - result["error"]) < 1e-9 for result in checks)
    # the last output's phi gives the count unless N / ratio - phi falls within the last spacing's
    # excess over half a symbol of a whole number
    slivers = sum(abs(result["error_from_phi"] - result["error"]) >= 1e-9 and abs(result["error_from_phi"] - result["error"]
                  - 1.0) < 1e-9 and abs(item["true_ratio"] - 2.0) * 0.5 >= (item["samples"] / item["true_ratio"]
                  - result["phi"]) % 1.0 for item in results for result in item["runs"])
    print()
    print(f"positions from vec.start and the steps give every vector's valid count in {agree} of {len(checks)} runs, "
          f"and ceil(N / ratio - phi) gives the count in {from_phi} of {len(checks)}, of the others {slivers} with "
          f"N / ratio - phi within |ratio - 2| / 2 over a whole number")

    if 0 in holds:
        print()
        detector(results, classes, models)
        for model in models:
            for kinds in (classes, ["impaired"]):
                if not set(kinds) & set(classes):
                    continue
                print()
                print(f"largest |phi - t| of the model {model} with HOLD clear, class {', '.join(kinds)}, "
                      f"records that reached tracking")
                ranked = sorted(((item, result) for item, result in rows(results, model, 0)
                                 if item["kind"] in kinds and result["tracked"]),
                                key=lambda pair: -abs(pair[1]["miss"]))
                shown = set()
                for item, result in ranked:
                    if item["seed"] in shown:
                        continue
                    shown.add(item["seed"])
                    print(describe(item, result))
                    if len(shown) >= largest:
                        break
    return misses


def describe(item, result):
    noise = f"{item['snr_db']:.1f} dB" if item["snr_db"] is not None else "no noise"
    state = "settled" if result["settled"] else f"walk left {result['walk_left']:+.3f}"
    return (f"  record {item['seed']} ({item['kind']}, {item['pulse']}, {item['modulation']}, {item['ppm']:+.1f} ppm, "
            f"{noise}, DGD {item['dgd']:.2f}, start {item['start']:+.2f}, {item['samples']} samples) "
            f"TARGET {target_name(result['target'])}: phi {result['phi']:.3f}, phi - t {result['miss']:+.3f}, "
            f"{state}, phi - walk {result['phi'] - result['goal_phi']:+.3f}, lock error {result['lock_mean']:+.3f} "
            f"rms {result['lock_rms']:.3f}, detector zero {result['detector_first']:+.3f} at phi "
            f"{result['phi_first']:.2f} and {result['detector_last']:+.3f} at phi {result['phi_last']:.2f}")


def detector(results, classes, models):
    # the detector's zero is the true sampling point less the phase it reads, both against the
    # start. A zero that moves with phi within one record points at the detector, one that stays
    # put at the reference.
    print("detector zero (true phi less the phase read, symbols) with HOLD clear on settled records: mean and rms "
          "over records of its value at the end, its move between the first and last 256 tracked vectors, and "
          "its spread over the targets of one record")
    print(f"{'model':8} {'class':9} {'runs':>5} {'zero at end':>16} {'move':>16} {'over targets':>16} "
          f"{'lock rms':>9} {'phi out':>7}")
    for model in models:
        for kind in classes:
            picked = [(item, result) for item, result in rows(results, model, 0)
                      if item["kind"] == kind and result.get("settled")]
            if not picked:
                continue
            zero = np.array([result["detector_last"] for _, result in picked])
            move = np.array([result["detector_last"] - result["detector_first"] for _, result in picked])
            lock = np.array([result["lock_rms"] for _, result in picked])
            by_record = {}
            for item, result in picked:
                by_record.setdefault(item["seed"], []).append(result["detector_last"])
            spread = np.array([max(values) - min(values) for values in by_record.values() if len(values) > 1])
            outside = sum(not 0.0 <= result["phi"] <= 1.0 for _, result in picked)

            def pair(values):
                return f"{np.mean(values):+.3f} {np.sqrt(np.mean(values ** 2)):.3f}" if len(values) else "-"

            print(f"{model:8} {kind:9} {len(picked):5} {pair(zero):>16} {pair(move):>16} {pair(spread):>16} "
                  f"{np.sqrt(np.mean(lock ** 2)):9.3f} {outside:7}")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="count_study.py")
    parser.add_argument("--records", type=int, default=600)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--classes", default=",".join(CLASSES), help="record classes, taken in turn")
    parser.add_argument("--targets", default="0x0000,0x1000,0x8000,0xF000,0xFFFF", help="TARGET values")
    parser.add_argument("--hold", default="0,1", help="HOLD values")
    parser.add_argument("--pulses", default="rc,rrc", help="pulses of the random classes")
    parser.add_argument("--ppm", default="-230,230", help="lowest and highest clock offset of the random classes")
    parser.add_argument("--symbols", default="100,40000", help="fewest and most symbols of the random classes")
    parser.add_argument("--line-ppm", type=float, default=220.0, help="largest clock offset of the line class")
    parser.add_argument("--line-symbols", default="20000,40000", help="fewest and most symbols of the line class")
    parser.add_argument("--window", type=float, default=0.003,
                        help="distance of samples over the true ratio from a whole number in the line class")
    parser.add_argument("--largest", type=int, default=12, help="records listed with the largest phi - t")
    parser.add_argument("--before", help="revision whose resampler model runs beside the present one")
    parser.add_argument("--curve-points", type=int, default=32, help="delays of the S-curve over one symbol, 0 for none")
    parser.add_argument("--curve-symbols", type=int, default=8192, help="symbols of each S-curve record")
    parser.add_argument("--json", help="file for the results of every record")
    args = parser.parse_args(argv)
    classes = [kind for kind in args.classes.split(",") if kind]
    for kind in classes:
        if kind not in CLASSES:
            parser.error(f"no class {kind}")
    targets = parse_list(args.targets, int)
    for target in targets:
        if not 0 <= target <= 0xFFFF:
            parser.error(f"TARGET {target:#x} outside 16 bits")
    holds = parse_list(args.hold, int)
    limits = {"ppm": parse_list(args.ppm), "symbols": parse_list(args.symbols, int),
              "line_ppm": args.line_ppm, "line_symbols": parse_list(args.line_symbols, int),
              "window": args.window, "pulses": [pulse for pulse in args.pulses.split(",") if pulse]}

    with tempfile.TemporaryDirectory() as folder:
        before = before_model(args.before, folder) if args.before else None
        jobs = [(seed, classes, limits, targets, holds, before)
                for seed in range(args.first, args.first + args.records)]
        with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            results = list(pool.map(run, jobs, chunksize=2))
            curves = []
            if args.curve_points:
                curve_jobs = [(name, channel, args.curve_points) for name, channel in curve_channels(args.curve_symbols)]
                curves = list(pool.map(curve, curve_jobs))

    models = ["present"] + (["before"] if args.before else [])
    misses = summary(results, classes, targets, models, holds, args.largest)
    if curves:
        print()
        curve_summary(curves)
    if args.json:
        with open(args.json, "w") as handle:
            json.dump({"settings": vars(args), "records": results, "curves": curves}, handle, indent=1)
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
