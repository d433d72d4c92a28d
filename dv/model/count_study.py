import argparse
import concurrent.futures
import importlib.util
import json
import os
import subprocess
import sys
import tempfile

import numpy as np

import vn_channel
import vn_config
import vn_ingest
import vn_resampler

KINDS = ("clean", "noisy", "impaired")
LOOP = {"timing_closed": 1, "timing_kp_shift": 11, "timing_ki_shift": 19, "timing_clamp": 65535,
        "timing_target": 32768, "timing_ramp_shift": 0}


def draw(seed, low_ppm, high_ppm, low_symbols, high_symbols):
    # one record at 2 samples per symbol, its class taken in turn from the seed
    rng = np.random.default_rng(seed)
    kind = KINDS[seed % len(KINDS)]
    channel = {
        "modulation": ("qpsk", "qam16", "qam64")[int(rng.integers(0, 3))],
        "symbols": int(rng.integers(low_symbols, high_symbols + 1)),
        "ppm": float(rng.uniform(low_ppm, high_ppm)),
        "pulse": ("rc", "rrc")[int(rng.integers(0, 2))],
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
    return kind, channel


def count_error(resampler, samples, ratio, true_ratio, hold):
    blk = vn_config.blk_settings(None, dict(LOOP, timing_hold=hold))
    vec = resampler.process(samples, ratio, (), False, [blk])
    outputs = int(np.sum(vec.side["nvalid"][vec.side["flush"] == 0]))
    return (outputs + 1) // 2 - samples.shape[1] / true_ratio


def run(job):
    seed, limits, before = job
    kind, channel = draw(seed, *limits)
    generated = vn_channel.generate(channel)
    data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], 8)
    rec = vn_config.rec_settings({"sps": 2.0, "modulation": channel["modulation"],
                                  "adc_bits": generated["adc_bits"], "pack": 8})
    samples = vn_ingest.process(data, rec, False)["samples"]
    true_ratio = 2.0 * (1.0 + channel["ppm"] * 1e-6)
    models = {"present": vn_resampler}
    if before:
        if before not in LOADED:
            LOADED[before] = load_module(before)
        models["before"] = LOADED[before]
    errors = {f"{name}, hold {hold}": count_error(module, samples, rec["ratio"], true_ratio, hold)
              for name, module in models.items() for hold in (0, 1)}
    return {"seed": seed, "kind": kind, "ppm": channel["ppm"], "symbols": channel["symbols"], "errors": errors}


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


def main(argv=None):
    parser = argparse.ArgumentParser(prog="count_study.py")
    parser.add_argument("--records", type=int, default=600)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--ppm", default="-230,230", help="lowest and highest clock offset")
    parser.add_argument("--symbols", default="100,40000", help="fewest and most symbols")
    parser.add_argument("--before", help="revision whose resampler model runs beside the present one")
    parser.add_argument("--json", help="file for the count error of every record")
    args = parser.parse_args(argv)
    low_ppm, high_ppm = (float(value) for value in args.ppm.split(","))
    low_symbols, high_symbols = (int(value) for value in args.symbols.split(","))
    limits = (low_ppm, high_ppm, low_symbols, high_symbols)
    with tempfile.TemporaryDirectory() as folder:
        before = before_model(args.before, folder) if args.before else None
        jobs = [(seed, limits, before) for seed in range(args.first, args.first + args.records)]
        with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            results = list(pool.map(run, jobs, chunksize=4))

    misses = 0
    for label in results[0]["errors"]:
        errors = np.array([item["errors"][label] for item in results])
        kept = np.abs(errors) <= 1.0
        parts = ", ".join(f"{kind} {int(np.sum(kept[[item['kind'] == kind for item in results]]))} of "
                          f"{sum(item['kind'] == kind for item in results)}" for kind in KINDS)
        print(f"{label}: {int(np.sum(kept))} of {len(results)} within one ({parts}), count error "
              f"{np.min(errors):+.2f} to {np.max(errors):+.2f}")
        for item, ok in zip(results, kept):
            if not ok:
                print(f"  record {item['seed']} ({item['kind']}, {item['ppm']:+.1f} ppm, {item['symbols']} symbols): "
                      f"{item['errors'][label]:+.2f}")
        if label.startswith("present"):
            misses += int(np.sum(~kept))
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(results, handle, indent=1)
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
