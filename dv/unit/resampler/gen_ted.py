#!/usr/bin/env python3
"""Write the timing detector testbench cases, with tones, phases and rates from the reference model."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import vn_config  # noqa: E402
import vn_resampler  # noqa: E402

RS_SAMP_W = 13
TONE_W = 31
SAMP_HIGH = (1 << (RS_SAMP_W - 1)) - 1
SAMP_LOW = -(1 << (RS_SAMP_W - 1))
SYMBOLS_PER_VECTOR = 4
STEP = 0x2000_0000
CLAMP = 0x4000
PULL_FIELDS = ("timing_pull_sub_log2", "timing_pull_blocks", "timing_pull_lag", "timing_smooth_shift",
               "timing_diagonal", "timing_pull_enable", "timing_closed", "timing_hold", "timing_target",
               "timing_ramp_shift")


def pairs(count, shifts, flip=1):
    # full-scale pairs of one sign; tributaries one sample apart give cross tones at their bound
    pattern = np.array([SAMP_HIGH, SAMP_HIGH, SAMP_LOW, SAMP_LOW], dtype=np.int64)
    if flip < 0:
        pattern = -1 - pattern
    return np.stack([np.resize(np.roll(pattern, shift), count) for shift in shifts])


def drift(count, turns):
    # a band-edge tone on every tributary whose phase moves by the given turns over the record,
    # so the tone entries turn at a constant rate
    j = np.arange(count)
    phases = np.array([0.0, 0.3, 0.55, 0.8])[:, None]
    wave = np.cos(2 * np.pi * (j / 4 + turns * j / (2 * count) + phases))
    return np.round(3000 * wave).astype(np.int64)


def make_samples(rng, vectors, kind, turns):
    count = 8 * vectors
    if kind == "drift":
        return drift(count, turns)
    if kind == "random":
        return rng.integers(SAMP_LOW, SAMP_HIGH + 1, size=(4, count))
    if kind == "edge":
        return rng.choice([SAMP_LOW, SAMP_HIGH], size=(4, count))
    if kind == "pairs":
        return pairs(count, (0, 1, 0, 1))
    if kind == "pairs_flip":
        return pairs(count, (0, 3, 1, 2), flip=-1)
    raise ValueError(kind)


def write_record(out, rng, vectors, kind, *, turns=0.5, gap=0, flush=2, sub_log2=3, blocks=4,
                 lag=1, smooth=6, diagonal=0, enable=1, closed=1, hold=1, target=0x8000, ramp=0,
                 clamp=CLAMP, follow=0):
    samples = make_samples(rng, vectors, kind, turns)
    tones, _ = vn_resampler.tributary_tones(samples, np.zeros((4, 3), dtype=np.int64))
    limit = 1 << (TONE_W - 1)
    if np.any(tones < -limit) or np.any(tones >= limit):
        raise SystemExit(f"tone outside {TONE_W} bits")

    first = {"timing_pull_sub_log2": sub_log2, "timing_pull_blocks": blocks, "timing_pull_lag": lag,
             "timing_smooth_shift": smooth, "timing_diagonal": diagonal, "timing_pull_enable": enable,
             "timing_closed": closed, "timing_hold": hold, "timing_target": target,
             "timing_ramp_shift": ramp, "timing_clamp": clamp}
    loop = vn_resampler.PullIn(STEP, first)
    used = vectors - 1
    phases = loop.detect(0, tones[:used]) if used else np.zeros(0, dtype=np.int64)
    handover = loop.handover

    # target of every tracked vector, held or walked, and the steps that the wait withholds
    targets = np.zeros(vectors, dtype=np.int64)
    settings = dict(vn_config.BLK_DEFAULTS, **first)
    loop.withheld = loop.resumed = 0
    for n in range(used):
        goal = loop.goal
        if n >= handover + vn_resampler.HOLD and not loop.room and goal != loop.end:
            loop.withheld += 1
        loop.update(n, int(phases[n]), settings)
        if n > handover and loop.goal != goal and loop.withheld:
            loop.resumed += 1
        targets[n] = loop.goal >> 16

    # the detector gives the provisional correction before the loop filter's clamp
    correction = (-loop.provisional * STEP) >> 34
    pull = " ".join(str(int(first[name])) for name in PULL_FIELDS)
    out.write(f"R {vectors} {gap} {flush} {handover} {loop.provisional_start} {pull} "
              f"{int(loop.rate) & 0xFFFF_FFFF:08x} {correction & 0xFFFF_FFFF:08x} {follow}\n")
    for n in range(vectors):
        bits = int(n == 0) | (int(n == vectors - 1) << 1)
        words = " ".join(f"{int(v) & ((1 << RS_SAMP_W) - 1):04x}"
                         for v in samples[:, 8 * n:8 * n + 8].reshape(-1))
        parts = " ".join(f"{int(tones[n, part * 10 + e]) & ((1 << TONE_W) - 1):08x}"
                         for e in range(10) for part in range(2))
        phase = int(phases[n]) & 0xFFFF if n < used else 0
        out.write(f"V {bits} {words}\nT {parts} {phase:04x} {int(targets[n]) & 0xFFFF:04x}\n")
    return tones, loop


def turn_quadrants(loop):
    # quadrants of the quarter-wave table that the sub-blocks' turns to vector 0 reach
    return {index // 256 for _, index in loop.turn_indices()}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--follow", action="store_true",
                        help="only records that the next one follows while their passes run")
    parser.add_argument("out", type=pathlib.Path)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    if args.follow:
        # records that end soon after their pull-in, each followed at once by one with fewer
        # sub-blocks, which starts while the turn and reference passes of the one before still
        # run. Every end from 2 to 25 vectors past the pull-in is taken, so that the next
        # record's lag passes meet each pass of the sequence.
        with args.out.open("w") as out:
            for extra in range(2, 26):
                write_record(out, rng, 12 + extra, "random", sub_log2=0, blocks=12, lag=5,
                             smooth=3, follow=1)
                write_record(out, rng, 100, "drift", sub_log2=3, blocks=2, lag=1, smooth=4)
        return

    with args.out.open("w") as out:
        # tones over the whole 13-bit range, with gaps between vectors
        for kind in ("random", "edge", "pairs", "pairs_flip"):
            write_record(out, rng, 40, kind, gap=int(rng.integers(0, 3)))
        for vectors in (1, 2, 3):
            write_record(out, rng, vectors, "edge", gap=1)

        # cross tones at their bound of 16 * 8191**2, and a walk to the end of the record
        tones, loop = write_record(out, rng, 200, "pairs", sub_log2=2, blocks=3, lag=2, smooth=4,
                                   hold=0, target=0x9000, ramp=3)
        if int(np.max(np.abs(tones))) != 16 * (SAMP_HIGH - SAMP_LOW) ** 2:
            raise SystemExit("pairs record misses the tone bound")
        if loop.goal != loop.final:
            raise SystemExit("pairs record ends before the walk lands")

        # smoother and sub-block sums near their bound of 2**45 with the longest averages
        _, loop = write_record(out, rng, 24000, "pairs", sub_log2=12, blocks=4, lag=1, smooth=15)
        if int(np.max(np.abs(loop.smooth))) < 1 << 44:
            raise SystemExit("smoother stays below 2**44")
        _, loop = write_record(out, rng, 65700, "pairs_flip", sub_log2=15, blocks=2, lag=1,
                               smooth=15, diagonal=1)
        if int(np.max(np.abs(np.array(loop.sums)))) == 0:
            raise SystemExit("long pull-in formed no sub-block")

        # sub-blocks of 2**15 vectors with the tones turning, so that the second sub-block's
        # centre lies 2**16 times the rate after the first and the reference depends on it
        _, loop = write_record(out, rng, 65700, "drift", sub_log2=15, blocks=2, lag=1, smooth=6)
        if abs(loop.rate) < 1 << 12:
            raise SystemExit("turning record gives no rate")

        # The detector's phase does not follow the target here, so a walk lands only where the
        # tones drift towards its end. The drifts below carry the phase past the end.

        # the reset values, with a residual rate from the sub-blocks after v_p and a walk that
        # lands, then with the loop open at vector 0, where the lag sum covers the whole pull-in
        _, loop = write_record(out, rng, 900, "drift", turns=-0.3125, sub_log2=6, blocks=12, lag=4,
                               smooth=6, hold=0, target=0x2000, ramp=4)
        if loop.residual == 0 or loop.provisional == 0:
            raise SystemExit("reset-value record forms no residual rate")
        if loop.goal != loop.final:
            raise SystemExit("reset-value record ends before the walk lands")
        _, loop = write_record(out, rng, 900, "drift", turns=0.3125, sub_log2=6, blocks=12, lag=4,
                               smooth=6, closed=0, target=0x2000, ramp=4)
        if loop.rate == 0 or loop.provisional != 0 or loop.goal != loop.final:
            raise SystemExit("open reset-value record forms no rate or ends before the walk lands")

        # a held record without the pull-in whose handover finds the timing beyond three eighths
        # of a turn, so the target walks back to the limit. Its TARGET lies beyond the limits of
        # the walk's end, which must not reach a held record.
        _, loop = write_record(out, rng, 1400, "drift", turns=1.5, sub_log2=6, blocks=12, lag=4,
                               smooth=6, enable=0, target=0xFFFF, ramp=8)
        if abs(loop.end) != vn_resampler.HELD_LIMIT or loop.goal != loop.end:
            raise SystemExit("held record ends before the walk to the limit lands")

        # sampling clocks 120 to 200 ppm off, so that the tones turn by a fifth of a turn or more
        # over the pull-in and the sub-blocks are turned back from every quadrant of the table.
        # The phase runs away from three of the walks, which then wait.
        quadrants = set()
        for ppm, closed, hold, target in ((200, 1, 1, 0x0000), (-150, 1, 0, 0x7000),
                                          (120, 0, 1, 0x7000), (-200, 0, 0, 0x7000)):
            vectors = 1200
            _, loop = write_record(out, rng, vectors, "drift",
                                   turns=ppm * 1e-6 * SYMBOLS_PER_VECTOR * vectors,
                                   sub_log2=6, blocks=12, lag=4, smooth=6, closed=closed, hold=hold,
                                   target=target, ramp=6)
            if abs(loop.rate) * loop.pull < (1 << 32) // 5:
                raise SystemExit(f"record at {ppm} ppm turns too little")
            quadrants |= turn_quadrants(loop)
        if quadrants != {0, 1, 2, 3}:
            raise SystemExit(f"records off in ppm turn only from quadrants {sorted(quadrants)}")

        # with HOLD clear the walk ends a quarter of a turn inside either end of TARGET
        for target, closed in ((0x0000, 1), (0x3FFF, 1), (0x4000, 1), (0xC000, 1), (0xC001, 1),
                               (0xFFFF, 1), (0x0000, 0), (0xFFFF, 0)):
            kept = min(max(target, vn_resampler.TARGET_LOW), vn_resampler.TARGET_HIGH)
            end = (kept << 16) - (closed << 31)
            _, loop = write_record(out, rng, 400, "drift", turns=1.2 * end / (1 << 32), sub_log2=3,
                                   blocks=6, lag=2, smooth=4, closed=closed, hold=0, target=target,
                                   ramp=3)
            if loop.goal != loop.final or loop.final != end:
                raise SystemExit(f"walk to target {target:04x} does not land at {kept:04x}")

        # clocks 235 ppm off with the slowest walk towards either end, which the phase outruns
        # by an eighth of a turn, so the walk waits until the phase comes round again
        for ppm, target in ((-235, 0x0000), (235, 0xFFFF)):
            vectors = 1500
            _, loop = write_record(out, rng, vectors, "drift",
                                   turns=ppm * 1e-6 * SYMBOLS_PER_VECTOR * vectors, sub_log2=3,
                                   blocks=6, lag=2, smooth=4, hold=0, target=target, ramp=13,
                                   clamp=0xFFFF)
            if loop.withheld == 0 or loop.resumed == 0:
                raise SystemExit(f"walk at {ppm} ppm does not wait and go on")

        # sub-blocks of one vector, so the lag passes run on consecutive clocks
        write_record(out, rng, 120, "random", sub_log2=0, blocks=6, lag=1, smooth=3)
        write_record(out, rng, 120, "edge", sub_log2=0, blocks=12, lag=1, smooth=0)
        write_record(out, rng, 120, "random", sub_log2=0, blocks=6, lag=1, smooth=3, closed=0)

        # random records with the pull-in, the loop open or closed at vector 0 and the target
        # held or walked, every other one long enough to track
        for k in range(12):
            blocks = int(rng.integers(2, 13))
            sub_log2 = int(rng.integers(0, 4))
            pull = blocks << sub_log2
            vectors = int(rng.integers(10, pull + 200) if k % 2 else rng.integers(pull + 100, pull + 300))
            write_record(out, rng, vectors, ("random", "edge", "pairs")[int(rng.integers(0, 3))],
                         gap=int(rng.integers(0, 2)), sub_log2=sub_log2, blocks=blocks,
                         lag=int(rng.integers(1, blocks)), smooth=int(rng.integers(0, 16)),
                         diagonal=int(rng.integers(0, 2)), enable=int(rng.integers(0, 4) != 0),
                         closed=int(rng.integers(0, 4) != 0), hold=int(rng.integers(0, 2)),
                         target=int(rng.integers(0, 1 << 16)), ramp=int(rng.integers(0, 8)))


if __name__ == "__main__":
    main()
