#!/usr/bin/env python3
"""Write stimulus and expected files for the anti-alias filter testbench.

Usage: gen_aaf_tests.py OUTDIR [SEED]

Every line of NAME.stim drives one clock:
  clear load ratio valid first last err count, then the 64 samples (tributary 0 lanes 0 to 15 first)
Every line of NAME.exp is one output group:
  clock first last err count, then the 64 samples
All numbers are hexadecimal, samples as 13-bit two's complement.
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import vn_aaf  # noqa: E402

NUM_TRIB = 4
GRP_SAMPLES = 16
LATENCY = 4
SAMP_MIN = -2048
SAMP_MAX = 2047
OUT_MASK = (1 << 13) - 1
RATIO_ONE = vn_aaf.RATIO_ONE

# a ratio inside the range of every coefficient set, and set 0 from below unity
SET_RATIOS = [RATIO_ONE, RATIO_ONE // 2] + [RATIO_ONE + s * (1 << 26) - 12345 for s in range(1, 13)] + [
    0xFFFF_FFFF, 5 * RATIO_ONE]


def worst_case(taps, sign):
    # full-scale samples by the sign of each tap, so one output reaches sum |h|
    pattern = np.where(taps[::-1] >= 0, SAMP_MAX, SAMP_MIN) if sign > 0 else np.where(
        taps[::-1] >= 0, SAMP_MIN, SAMP_MAX)
    return pattern.astype(np.int64)


def record_samples(rng, kind, length, ratio):
    taps = vn_aaf.TAPS[vn_aaf.coefficient_set(ratio)]
    x = np.zeros((NUM_TRIB, length), dtype=np.int64)
    for k in range(NUM_TRIB):
        if kind == "random":
            x[k] = rng.integers(SAMP_MIN, SAMP_MAX + 1, length)
        elif kind == "clipped":
            # clipped tones overshoot between the clipped samples
            period = rng.uniform(2.2, 12.0)
            tone = 3000 * np.sin(2 * np.pi * np.arange(length) / period + rng.uniform(0, 2 * np.pi))
            x[k] = np.clip(np.round(tone), SAMP_MIN, SAMP_MAX)
        elif kind == "peaks":
            spot = 0
            while spot + 15 <= length:
                x[k, spot:spot + 15] = worst_case(taps, 1 if (spot // 15 + k) % 2 == 0 else -1)
                spot += 15 + int(rng.integers(0, 4))
        elif kind == "edges":
            x[k] = rng.choice([SAMP_MIN, SAMP_MAX, 0, -1, 1], length)
    return x


def split_counts(rng, length, pack16):
    top = GRP_SAMPLES // 2 if pack16 else GRP_SAMPLES
    counts = []
    left = length
    while left > 0:
        count = min(left, top if rng.random() < 0.6 else int(rng.integers(0, top + 1)))
        counts.append(count)
        left -= count
    if not counts or rng.random() < 0.2:
        counts.append(0)
    return counts


class Stream:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.expected = []
        self.clock = 0
        self.ratio = 0

    def samples_word(self, lanes):
        return " ".join(f"{int(v) & OUT_MASK:x}" for v in lanes.reshape(-1))

    def drive(self, clear=0, load=0, valid=0, first=0, last=0, err=0, count=None, lanes=None):
        if lanes is None:
            # the filter must ignore everything but valid in an idle clock
            lanes = self.rng.integers(-4096, 4096, (NUM_TRIB, GRP_SAMPLES))
            first, last, err = (int(v) for v in self.rng.integers(0, 2, 3))
            count = int(self.rng.integers(0, GRP_SAMPLES + 1))
        self.lines.append(f"{clear:x} {load:x} {self.ratio:x} {valid:x} {first:x} {last:x} {err:x} {count:x} "
                          + self.samples_word(lanes))
        self.clock += 1

    def idle(self, clocks):
        for _ in range(clocks):
            self.drive()

    def clear(self):
        self.drive(clear=1)
        self.ratio = 0

    def load(self, ratio):
        self.ratio = ratio
        self.drive(load=1)

    def record(self, x, counts, err=False, cut=None, with_group=False):
        # cut: a clear this many clocks after the first group drops the rest, and with_group puts
        # the clear in the same clock as a group
        out = vn_aaf.filter_samples(x, self.ratio)
        if vn_aaf.coefficient_set(self.ratio) == 0 and not np.array_equal(out, x):
            sys.exit("set 0 of the model does not pass its input")
        out_counts = vn_aaf.group_counts(counts)
        first_clock = self.clock
        clocks = []
        start = 0
        for g, count in enumerate(counts):
            last = int(g == len(counts) - 1)
            gap = 0 if last else int(self.rng.choice([0, 0, 0, 1, 2]))
            clocks.append((start, count, last, gap))
            start += count
        if cut == "last":
            cut = sum(1 + gap for _, _, _, gap in clocks[:-1])
        end = None if cut is None else first_clock + cut

        outputs = []
        cleared = False
        for start, count, last, gap in clocks:
            if end is not None and self.clock >= end and not with_group:
                break
            lanes = self.rng.integers(-4096, 4096, (NUM_TRIB, GRP_SAMPLES))
            lanes[:, :count] = x[:, start:start + count]
            cleared = end is not None and self.clock >= end
            self.drive(clear=int(cleared), valid=1, first=int(not outputs), last=last, err=int(last and err),
                       count=count, lanes=lanes)
            if cleared:
                self.ratio = 0
                break
            outputs.append((self.clock - 1 + LATENCY, int(not outputs), 0, 0))
            if last:
                outputs.append((self.clock + LATENCY, 0, 1, int(err)))
            for _ in range(gap + last):
                if end is not None and self.clock >= end:
                    break
                self.idle(1)
        if end is not None and not cleared:
            while self.clock < end:
                self.idle(1)
            self.clear()

        taken = 0
        for (clock, first, last, flag), count in zip(outputs, out_counts):
            lanes = np.zeros((NUM_TRIB, GRP_SAMPLES), dtype=np.int64)
            lanes[:, :count] = out[:, taken:taken + count]
            taken += int(count)
            if end is None or clock <= end:
                self.expected.append(f"{clock:x} {first:x} {last:x} {flag:x} {int(count):x} "
                                     + self.samples_word(lanes))

    def settle(self):
        self.idle(LATENCY + 2)


def write(outdir, name, stream):
    (outdir / f"{name}.stim").write_text("\n".join(stream.lines) + "\n")
    (outdir / f"{name}.exp").write_text("\n".join(stream.expected) + "\n")


def sets_test(rng):
    # every coefficient set with every kind of record, 16-sample and 8-sample groups
    stream = Stream(rng)
    stream.idle(3)
    for ratio in SET_RATIOS:
        for kind in ("random", "clipped", "peaks", "edges"):
            stream.load(ratio)
            stream.idle(int(rng.integers(0, 3)))
            length = int(rng.integers(40, 200))
            stream.record(record_samples(rng, kind, length, ratio), split_counts(rng, length, rng.random() < 0.3),
                          err=rng.random() < 0.2)
            stream.settle()
    return stream


def short_test(rng):
    # records shorter than the group delay, empty records and error ends
    stream = Stream(rng)
    stream.idle(3)
    for length in list(range(0, 17)) + [20, 23]:
        ratio = SET_RATIOS[int(rng.integers(0, len(SET_RATIOS)))]
        stream.load(ratio)
        x = record_samples(rng, "peaks" if length >= 15 else "edges", length, ratio)
        stream.record(x, split_counts(rng, length, False), err=length % 3 == 0)
        stream.settle()
    return stream


def clear_test(rng):
    # a clear cuts a record and loads set 0, and the next record starts clean
    stream = Stream(rng)
    stream.idle(3)
    for trial in range(16):
        ratio = SET_RATIOS[2 + trial % 13]
        stream.load(ratio)
        length = int(rng.integers(30, 90))
        counts = split_counts(rng, length, False)
        stream.record(record_samples(rng, "clipped", length, ratio), counts, err=trial % 4 == 1,
                      cut=int(rng.integers(0, len(counts) + 8)), with_group=trial % 2 == 1)
        stream.settle()
        stream.load(ratio)
        counts = split_counts(rng, 40, False)
        stream.record(record_samples(rng, "peaks", 40, ratio), counts, err=True, cut="last",
                      with_group=True)
        stream.settle()
        if trial % 3 == 0:
            # set 0 after a clear, without a load
            length = int(rng.integers(20, 60))
            stream.record(record_samples(rng, "random", length, 0), split_counts(rng, length, False))
            stream.settle()
    return stream


def main():
    outdir = pathlib.Path(sys.argv[1])
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    peak = 0
    for name, build in (("sets", sets_test), ("short", short_test), ("clear", clear_test)):
        stream = build(rng)
        write(outdir, name, stream)
        for line in stream.expected:
            values = [int(v, 16) for v in line.split()[5:]]
            peak = max(peak, max(abs(v - (1 << 13) if v >> 12 else v) for v in values))
    # the test must reach beyond the old 12-bit output range
    if peak <= SAMP_MAX + 1:
        sys.exit(f"expected outputs peak at {peak}, within 12 bits")
    print(f"aaf vectors written, expected peak {peak}")


if __name__ == "__main__":
    main()
