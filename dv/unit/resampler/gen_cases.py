#!/usr/bin/env python3
"""Write the resampler testbench cases, with expected vectors from the reference model."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import vn_channel  # noqa: E402
import vn_config  # noqa: E402
import vn_resampler  # noqa: E402

ONE = 1 << 28
GROUP_MAX = 16
SIDE_BITS = ("sor", "eor", "commit", "err", "flush", "leadin")
RS_SAMP_W = 13
TONE_W = 31
AAF_PEAK = 3457
PULL_FIELDS = ("timing_pull_sub_log2", "timing_pull_blocks", "timing_pull_lag", "timing_smooth_shift",
               "timing_diagonal", "timing_pull_enable", "timing_target", "timing_ramp_shift", "timing_hold")


def ratio_of(samples_per_symbol):
    return int(round(samples_per_symbol / 2 * ONE))


def make_samples(rng, count, amplitude):
    if amplitude == "full":
        return rng.integers(-2048, 2048, size=(4, count))
    if amplitude == "edge":
        return rng.choice([-2048, 2047], size=(4, count))
    if amplitude == "wide":
        return rng.integers(-AAF_PEAK, AAF_PEAK + 1, size=(4, count))
    if amplitude == "edge13":
        return rng.choice([-4096, 4095], size=(4, count))
    if amplitude in ("pairs", "pairs_aaf"):
        # pairs of one sign, which the kernel overshoots by up to a quarter between them
        high = 2047 if amplitude == "pairs" else AAF_PEAK
        pattern = np.array([high, high, -high - 1, -high - 1], dtype=np.int64)
        return np.stack([np.resize(np.roll(pattern, k), count) for k in range(4)])
    t = np.arange(count)
    tone = np.stack([np.cos(2 * np.pi * f * t + p) for f, p in
                     ((0.11, 0.0), (0.11, 1.3), (0.23, 0.4), (0.07, 2.0))])
    noise = rng.normal(0.0, 20.0, size=(4, count))
    return np.clip(np.round(amplitude * tone + noise), -2048, 2047).astype(np.int64)


def channel_samples(samples_per_symbol, ppm, symbols, modulation, seed, skew=None):
    # 8-bit ADC codes of a shaped dual-polarization signal, scaled to the 12-bit sample range
    channel = vn_channel.generate({"modulation": modulation, "pulse": "rc", "rolloff": 0.3,
                                   "symbols": symbols, "sps": samples_per_symbol, "ppm": ppm,
                                   "snr_db": 25, "adc_bits": 8, "seed": seed,
                                   "skew": skew or [0.0, 0.0, 0.0, 0.0]})
    return channel["codes"].T * 16


def make_groups(rng, count, gap_percent, full_groups, error):
    groups = []
    left = count
    while left > 0:
        size = GROUP_MAX if full_groups else int(rng.integers(0, GROUP_MAX + 1))
        size = min(size, left)
        gap = 0
        if gap_percent and rng.integers(0, 100) < gap_percent:
            gap = int(rng.integers(1, 8))
        groups.append((size, gap))
        left -= size
    if not groups or (error and rng.integers(0, 2)):
        groups.append((0, int(rng.integers(0, 4))))
    return groups


def write_case(out, rng, ratio, count, *, error=False, half=False, block_log2=0,
               commit_at=-1, gap_percent=0, full_groups=False, amplitude="full",
               abort=0, abort_at=0, samples=None, loop=None):
    if samples is None:
        samples = make_samples(rng, count, amplitude)
    count = samples.shape[1]
    groups = make_groups(rng, count, gap_percent, full_groups, error)
    loop = vn_config.blk_settings(None, loop or {})
    vec = vn_resampler.process(samples, ratio, input_error=error, blk_sets=[loop])
    total = len(vec)
    data = int(np.sum(vec.side["flush"] == 0))
    integ = int(vec.timing["integ"]) & 0xFFFF_FFFF
    rate = int(vec.timing["rate"]) & 0xFFFF_FFFF
    pull = " ".join(str(int(loop[name])) for name in PULL_FIELDS)
    out.write(f"R {ratio:08x} {count} {int(error)} {int(half)} {block_log2} {commit_at} "
              f"{data} {total} {vec.s_min} {len(groups)} {abort} {abort_at} "
              f"{loop['timing_closed']} {loop['timing_kp_shift']} {loop['timing_ki_shift']} "
              f"{loop['timing_clamp']} {integ:08x} {pull} {rate:08x}\n")
    for t in range(count):
        out.write("S " + " ".join(f"{int(v) & ((1 << RS_SAMP_W) - 1):04x}" for v in samples[:, t])
                  + "\n")
    for size, gap in groups:
        out.write(f"G {size} {gap}\n")
    samp = vec.data["samp"]
    retired = vec.data["retired"]
    step = vec.data["step"]
    tones = data_tones(samp[:data])
    for n in range(total):
        bits = 0
        for position, name in enumerate(SIDE_BITS):
            bits |= int(vec.side[name][n]) << position
        words = " ".join(f"{int(samp[n, k, s]) & ((1 << RS_SAMP_W) - 1):04x}"
                         for k in range(4) for s in range(8))
        out.write(f"V {bits:02x} {int(vec.side['nvalid'][n])} {int(retired[n])} "
                  f"{int(step[n]):08x} {words}\n")
        if n < data:
            parts = " ".join(f"{int(tones[n, part * 10 + e]) & ((1 << TONE_W) - 1):08x}"
                             for e in range(10) for part in range(2))
            out.write(f"T {parts}\n")
    return vec


def data_tones(samp):
    # tones of the data vectors, real part of each entry ahead of its imaginary part
    values = samp.transpose(1, 0, 2).reshape(4, -1)
    tones, _ = vn_resampler.tributary_tones(values, np.zeros((4, 3), dtype=np.int64))
    limit = 1 << (TONE_W - 1)
    if np.any(tones < -limit) or np.any(tones >= limit):
        raise SystemExit(f"tone outside {TONE_W} bits")
    return tones


def write_loop_case(out, rng, samples_per_symbol, ppm, symbols, clamp, *, modulation="qpsk",
                    seed=1, skew=None, pull=None, ki=16, **options):
    loop = {"timing_closed": 1, "timing_kp_shift": 10, "timing_ki_shift": ki,
            "timing_clamp": clamp, **(pull or {})}
    ratio = ratio_of(samples_per_symbol)
    samples = channel_samples(samples_per_symbol, ppm, symbols, modulation, seed, skew)
    vec = write_case(out, rng, ratio, samples.shape[1], samples=samples, loop=loop, **options)

    # the record must leave the loop tracking, or it tests little more than the open loop
    steps = vec.data["step"][vec.side["flush"] == 0]
    tracked = (np.mean(steps[-200:]) / vn_resampler.clamp_step(ratio) - 1) * 1e6
    if abs(tracked - ppm) > 0.5 * abs(ppm):
        raise SystemExit(f"loop record at {samples_per_symbol} samples per symbol and {ppm} ppm "
                         f"ends at {tracked:.1f} ppm")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=24, help="number of random records")
    parser.add_argument("out", type=pathlib.Path)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    with args.out.open("w") as out:
        # rates at both ends and in between, input at full rate
        write_case(out, rng, ratio_of(2.0), 2000, full_groups=True)
        write_case(out, rng, ratio_of(1.25), 1500, full_groups=True)
        write_case(out, rng, ratio_of(8.0), 3000, full_groups=True)
        write_case(out, rng, ratio_of(3.3), 1777, gap_percent=20, error=True)
        write_case(out, rng, ratio_of(4.0), 1600, full_groups=True)
        write_case(out, rng, ratio_of(4.0), 8000, full_groups=True)

        # nco wrap next to the limits, and clamped ratios
        write_case(out, rng, 0x0A00_0001, 2500, gap_percent=10)
        write_case(out, rng, 0x3FFF_FFFF, 2500, gap_percent=10)
        write_case(out, rng, 0x0800_0000, 300)
        write_case(out, rng, 0x5000_0000, 300)

        # 12-bit pairs past the 12-bit range, pairs at the filter's peak into the saturation,
        # inputs over the whole 13-bit range, and small signals
        for sps in (3.0, 2.6):
            vec = write_case(out, rng, ratio_of(sps), 900, amplitude="pairs", full_groups=True)
            if vec.data["samp"].min() >= -2048 or vec.data["samp"].max() <= 2047:
                raise SystemExit(f"12-bit pairs at {sps} samples per symbol stay within 12 bits")
            vec = write_case(out, rng, ratio_of(sps), 900, amplitude="pairs_aaf", gap_percent=10)
            if vec.data["samp"].min() != -4096 or vec.data["samp"].max() != 4095:
                raise SystemExit(f"pairs at {sps} samples per symbol miss the 13-bit saturation")
        write_case(out, rng, ratio_of(2.6), 900, amplitude="edge")
        write_case(out, rng, ratio_of(1.7), 900, amplitude="edge13")
        write_case(out, rng, ratio_of(4.4), 1300, amplitude="wide", gap_percent=20)
        write_case(out, rng, ratio_of(5.7), 900, amplitude=1500.0)

        # empty and short records, ends with and without error
        write_case(out, rng, ratio_of(2.0), 0, error=True)
        write_case(out, rng, ratio_of(8.0), 0)
        for count in (1, 2, 3, 7, 8, 9, 16, 17, 31, 32, 33):
            for sps in (1.25, 2.0, 8.0):
                write_case(out, rng, ratio_of(sps), count, error=bool(count % 2))

        # phase search at 64 phases, commit markers
        write_case(out, rng, ratio_of(2.0), 800, half=True, full_groups=True)
        write_case(out, rng, ratio_of(2.0), 800, block_log2=0, commit_at=40, full_groups=True)
        write_case(out, rng, ratio_of(2.0), 800, block_log2=3, commit_at=25, gap_percent=30)
        write_case(out, rng, ratio_of(6.0), 800, block_log2=5, commit_at=10, half=True)
        write_case(out, rng, ratio_of(2.0), 64, block_log2=4, commit_at=0)

        # clear and reset in mid traffic, then normal records
        write_case(out, rng, ratio_of(2.0), 1200, abort=1, abort_at=60, full_groups=True)
        write_case(out, rng, ratio_of(3.0), 500)
        write_case(out, rng, ratio_of(8.0), 1200, abort=2, abort_at=45, gap_percent=20)
        write_case(out, rng, ratio_of(1.5), 500)

        # random records
        for _ in range(args.random):
            ratio = int(rng.integers(0x0A00_0000, 0x4000_0001))
            count = int(rng.integers(0, 2500))
            write_case(out, rng, ratio, count,
                       error=bool(rng.integers(0, 4) == 0),
                       half=bool(rng.integers(0, 4) == 0),
                       block_log2=int(rng.integers(0, 6)),
                       commit_at=int(rng.integers(-1, 200)),
                       gap_percent=int(rng.choice([0, 10, 50])),
                       amplitude=("full", "edge", "wide", 300.0, 1800.0)[int(rng.integers(0, 5))])

        # timing loop closed against a sample-clock offset inside the tracking range of its
        # clamp (244 ppm at 2 samples per symbol, 148 ppm at 3.3 with the largest clamp)
        write_loop_case(out, rng, 2.0, 200, 7000, 65535, full_groups=True, seed=11)
        write_loop_case(out, rng, 2.0, -200, 7000, 65535, modulation="qam16", gap_percent=20,
                        seed=12)
        write_loop_case(out, rng, 2.0, 50, 7000, 16384, half=True, error=True, seed=13)
        write_loop_case(out, rng, 3.3, 100, 4900, 65535, full_groups=True, seed=14)
        write_loop_case(out, rng, 3.3, -100, 4900, 65535, gap_percent=10, seed=15)

        # pull-in settings other than the reset values, half a symbol of skew between XI and XQ,
        # and a pull-in that only tracks
        write_loop_case(out, rng, 2.0, 220, 7000, 65535, full_groups=True, seed=16, ki=18,
                        skew=[0.25, -0.25, 0.0, 0.0])
        write_loop_case(out, rng, 1.25, 350, 7000, 65535, full_groups=True, seed=17, ki=18,
                        pull={"timing_pull_sub_log2": 5, "timing_pull_blocks": 12, "timing_pull_lag": 5,
                              "timing_smooth_shift": 4, "timing_ramp_shift": 11, "timing_target": 0xC000,
                              "timing_hold": 0})
        write_loop_case(out, rng, 2.0, -150, 7000, 65535, gap_percent=10, seed=18, ki=18,
                        pull={"timing_diagonal": 1, "timing_pull_lag": 7, "timing_target": 0x1234,
                              "timing_hold": 0})

        # a walk that lands on its end, against the reference half a symbol in
        write_loop_case(out, rng, 2.0, 200, 7000, 65535, full_groups=True, seed=24,
                        pull={"timing_ramp_shift": 10, "timing_target": 0x3000, "timing_hold": 0})

        # records closed at vector 0 too short for a valid sample, a sub-block holding v_p, and
        # the provisional rate alone, with no sub-block pair after v_p
        for count in (0, 1, 2, 3):
            write_case(out, rng, ratio_of(2.0), count,
                       loop={"timing_closed": 1, "timing_clamp": 65535, "timing_hold": count % 2})
        write_loop_case(out, rng, 2.0, 180, 6000, 65535, full_groups=True, seed=22, ki=19,
                        pull={"timing_pull_sub_log2": 7, "timing_pull_blocks": 5, "timing_pull_lag": 1})
        write_loop_case(out, rng, 2.0, -190, 6000, 65535, gap_percent=10, seed=23, ki=19,
                        pull={"timing_pull_blocks": 8})
        write_loop_case(out, rng, 2.0, 100, 7000, 65535, full_groups=True, seed=19, ki=18,
                        pull={"timing_pull_enable": 0, "timing_pull_sub_log2": 3, "timing_pull_blocks": 2,
                              "timing_pull_lag": 1})
        write_loop_case(out, rng, 4.0, 100, 4000, 65535, full_groups=True, seed=20, ki=18)

        # the loop open, with the rate still formed from a record past the pull-in
        samples = channel_samples(2.0, 150, 4000, "qpsk", 21)
        write_case(out, rng, ratio_of(2.0), samples.shape[1], samples=samples, gap_percent=10)

if __name__ == "__main__":
    main()
