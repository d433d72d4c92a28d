#!/usr/bin/env python3
"""Write stimulus and expected output files for the phase search testbench.

Usage: gen_bps_tests.py OUTDIR
"""

import pathlib
import sys

import numpy as np

import bps_model as bm

PHASE_CODE = {8: 0, 16: 1, 32: 2, 64: 3}


def trailer(vectors, rng, modulation, setting):
    """Flush and upstream lead-in vectors that follow a record at the phase-search input."""
    zero_ish = bm.impaired(modulation, 11 * bm.SLOTS * bm.POLS, rng, 3.0, 0.0) // 16
    zero_ish = zero_ish.reshape(11, bm.POLS, bm.SLOTS, 2)
    for i in range(11):
        fields = {"flush": 1} if i < 9 else {"leadin": 1}
        if "leadin" in fields:
            fields["nvalid"] = 0
        vectors.append(bm.Vector(bm.side(**fields), zero_ish[i], modulation,
                                 *setting, pend=setting))


def record(vectors, rng, modulation, length, setting, commits=(), nvalid=8, snr=18.0,
           linewidth=1e-4, start_commit=None, err=0, offset=None, gain=1.0):
    """Append one record. commits maps a vector index to the new (phases, window)."""
    data = [bm.impaired(modulation, length * bm.SLOTS, rng, snr, linewidth,
                        rng.uniform(0, 6.3) if offset is None else offset, gain)
            for _ in range(bm.POLS)]
    commits = dict(commits)
    pend = start_commit if start_commit is not None else setting
    for n in range(length):
        fields = {}
        if n == 0:
            fields["sor"] = 1
            if start_commit is not None:
                fields["commit"] = 1
        if n in commits:
            fields["commit"] = 1
            pend = commits[n]
        if n == length - 1:
            fields["eor"] = 1
            fields["nvalid"] = nvalid
            fields["err"] = err
        sym = np.stack([d[n * bm.SLOTS:(n + 1) * bm.SLOTS] for d in data])
        vectors.append(bm.Vector(bm.side(**fields), sym, modulation, *setting, pend=pend))
    trailer(vectors, rng, modulation, pend)


def add_gaps(vectors, rng, busy):
    """Random bubbles, and a free clock after every vector taken with 64 phases."""
    current = (8, 9)
    previous_double = False
    for vec in vectors:
        if vec.side["commit"]:
            current = vec.pend
        elif vec.side["sor"]:
            current = vec.act
        gap = 0 if rng.random() < busy else int(rng.integers(1, 4))
        if previous_double:
            gap = max(gap, 1)
        vec.gap = gap
        previous_double = current[0] == 64


def reach(vectors):
    """Largest distance, largest window sum of 65 and largest record total of the data symbols."""
    starts = [k for k, vec in enumerate(vectors) if vec.side["sor"]] + [len(vectors)]
    largest = [0, 0, 0]
    for start, stop in zip(starts, starts[1:]):
        seg = [vec for vec in vectors[start:stop] if not vec.side["flush"] and not vec.side["leadin"]]
        for pol in range(bm.POLS):
            sym = np.concatenate([vec.sym[pol] for vec in seg])
            dist = bm.distances(sym, seg[0].modulation, [True] * len(seg))
            prefix = np.vstack([np.zeros((1, bm.PHASES), dtype=np.int64), np.cumsum(dist, axis=0)])
            window = prefix[65:] - prefix[:-65]
            largest = [max(largest[0], int(dist.max())), max(largest[1], int(window.max())),
                       max(largest[2], int(prefix[-1].max()))]
    return largest


def write(streams, outdir, name):
    """Each stream after the first is preceded by a clear (or a reset when the wait is
    negative), issued after the given number of clocks."""
    slips = 0
    with open(outdir / f"{name}.stim", "w") as stim, open(outdir / f"{name}.exp", "w") as exp:
        for index, (clear_wait, vectors) in enumerate(streams):
            if index > 0 and clear_wait < 0:
                stim.write(f"-2 {-clear_wait - 1}\n")
                exp.write("-1\n")
            elif index > 0:
                stim.write(f"-1 {clear_wait}\n")
                exp.write("-1\n")
            for vec in vectors:
                head = [vec.gap, vec.modulation, PHASE_CODE[vec.act[0]], vec.act[1],
                        PHASE_CODE[vec.pend[0]], vec.pend[1]]
                head += [vec.side[f] for f in bm.SIDE_FIELDS]
                body = [int(v) for v in vec.sym.reshape(-1)]
                stim.write(" ".join(str(v) for v in head + body) + "\n")
            for out in bm.run(vectors):
                row = [out["side"][f] for f in bm.SIDE_FIELDS]
                row += [int(v) for v in out["sym"].reshape(-1)]
                row += [int(v) for v in out["phase"].reshape(-1)]
                row += [int(v) for v in out["slip"].reshape(-1)]
                exp.write(" ".join(str(v) for v in row) + "\n")
                slips += int(out["slip"].sum())
    count = sum(len(vectors) for _, vectors in streams)
    print(f"{name}: {count} vectors in {len(streams)} streams, {slips} slip flags")


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)

    # qpsk and 16-qam, back to back, full rate with bubbles
    rng = np.random.default_rng(11)
    vectors = []
    record(vectors, rng, 0, 120, (32, 33), nvalid=5, snr=12.0)
    record(vectors, rng, 1, 90, (16, 9), commits={40: (32, 65)}, snr=20.0)
    record(vectors, rng, 0, 1, (8, 21), nvalid=3)
    add_gaps(vectors, rng, 0.7)

    # after a clear, small constant phases and a noisy 64-QAM record
    rng = np.random.default_rng(53)
    small = []
    record(small, rng, 0, 60, (64, 33), snr=60.0, linewidth=0.0, offset=0.0524)
    record(small, rng, 0, 60, (64, 65), snr=60.0, linewidth=0.0, offset=-0.0524)
    record(small, rng, 1, 60, (32, 9), snr=30.0, linewidth=0.0, offset=0.0175)
    record(small, rng, 2, 60, (64, 21), snr=8.0, linewidth=0.0)
    record(small, rng, 0, 40, (16, 65), snr=2.0, linewidth=0.0)
    add_gaps(small, rng, 0.9)
    write([(0, vectors), (0, small)], outdir, "formats")

    # switches into and out of 64 test phases at half rate
    rng = np.random.default_rng(23)
    vectors = []
    record(vectors, rng, 2, 100, (32, 65), commits={30: (64, 65), 60: (16, 11)}, snr=26.0)
    record(vectors, rng, 1, 60, (64, 9), start_commit=(64, 33), commits={32: (8, 65)},
           nvalid=2, snr=20.0)
    add_gaps(vectors, rng, 0.9)

    # after a clear, record starts with an odd half window
    rng = np.random.default_rng(77)
    odd = []
    record(odd, rng, 1, 40, (32, 11), snr=16.0)
    record(odd, rng, 2, 50, (64, 63), snr=22.0)
    record(odd, rng, 0, 30, (16, 15), snr=10.0)
    add_gaps(odd, rng, 0.8)
    write([(0, vectors), (0, odd)], outdir, "rates")

    # strong phase noise for unwrap and slips
    rng = np.random.default_rng(37)
    vectors = []
    record(vectors, rng, 1, 250, (64, 9), snr=14.0, linewidth=4e-3)
    record(vectors, rng, 2, 150, (32, 17), commits={64: (8, 9)}, snr=20.0, linewidth=2e-3,
           err=1, nvalid=7)
    add_gaps(vectors, rng, 1.0)
    write([(0, vectors)], outdir, "noise")

    # overshoot beyond the outer levels, error parts at their limit of 127, window sums beyond 17
    # bits and prefixes that wrap at 21 bits several times per record
    rng = np.random.default_rng(61)
    vectors = []
    record(vectors, rng, 2, 200, (64, 65), snr=16.0, linewidth=1e-4, gain=1.5)
    record(vectors, rng, 2, 120, (32, 65), commits={50: (64, 33)}, snr=24.0, linewidth=4e-4,
           gain=2.2)
    record(vectors, rng, 2, 60, (64, 65), snr=40.0, linewidth=0.0, gain=16.0)
    record(vectors, rng, 1, 100, (16, 65), snr=18.0, linewidth=2e-4, gain=1.8)
    record(vectors, rng, 0, 100, (64, 65), snr=20.0, linewidth=1e-4, gain=5.0)
    add_gaps(vectors, rng, 0.9)
    distance, window, total = reach(vectors)
    if distance < 2 * bm.ERROR_LIMIT**2 or window < 1 << 17 or total < 1 << bm.SUM_BITS:
        sys.exit(f"limit: largest distance {distance}, window sum {window} and record total {total} "
                 f"miss the limit, 17 bits or the wrap")
    write([(0, vectors)], outdir, "limit")

    # clears and resets in mid-record, mid-lookahead and right after a record start
    rng = np.random.default_rng(41)
    streams = []
    for clear_wait, length, setting in ((0, 40, (64, 33)), (3, 30, (16, 65)), (25, 12, (32, 9)),
                                        (-1, 35, (64, 65)), (-6, 20, (16, 9)),
                                        (0, 50, (8, 13))):
        vectors = []
        record(vectors, rng, int(rng.integers(0, 3)), length, setting, snr=16.0)
        vectors = vectors[:length - 5] if len(streams) < 5 else vectors
        add_gaps(vectors, rng, 0.8)
        streams.append((clear_wait, vectors))
    write(streams, outdir, "clear")


if __name__ == "__main__":
    main()
