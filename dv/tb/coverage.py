#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from a Verilator lcov file, against a target.

The run fails when the file is missing or has no RTL record, and when a figure is below the
target unless 'coverage' is listed in the known-failures file.
"""
import argparse
import collections
import pathlib
import sys


def read_exclusions(path):
    ranges = collections.defaultdict(list)
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 3)
        if len(fields) < 4:
            sys.exit(f"{path}:{number}: an exclusion needs a path, two line numbers and a reason")
        ranges[fields[0]].append((int(fields[1]), int(fields[2])))
    return ranges


def excluded(ranges, source, line):
    return any(first <= line <= last for first, last in ranges.get(source, ()))


def read_info(path, ranges):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    source = None
    for text in pathlib.Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            name = pathlib.Path(text[3:])
            parts = name.parts
            source = str(pathlib.Path(*parts[parts.index("rtl"):])) if "rtl" in parts else None
        elif source is None:
            continue
        elif text.startswith("DA:"):
            line, hits = (int(v) for v in text[3:].split(",")[:2])
            if not excluded(ranges, source, line):
                lines[source][line] = max(lines[source].get(line, 0), hits)
        elif text.startswith("BRDA:"):
            line, block, branch, hits = text[5:].split(",")
            if not excluded(ranges, source, int(line)):
                key = (int(line), block, branch)
                count = 0 if hits == "-" else int(hits)
                branches[source][key] = max(branches[source].get(key, 0), count)
    return lines, branches


def ratio(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    ranges = read_exclusions(args.exclude)
    lines, branches = read_info(args.info, ranges)
    if not lines:
        sys.exit("no RTL line in the coverage data")

    rows = []
    totals = [0, 0, 0, 0]
    for source in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for hits in lines[source].values() if hits)
        branch_hit = sum(1 for hits in branches[source].values() if hits)
        counts = (line_hit, len(lines[source]), branch_hit, len(branches[source]))
        totals = [a + b for a, b in zip(totals, counts)]
        rows.append(f"{source:44s} lines {ratio(*counts[:2]):6.1f}% of {counts[1]:5d}"
                    f"   branches {ratio(*counts[2:]):6.1f}% of {counts[3]:5d}")
    line_pct = ratio(totals[0], totals[1])
    branch_pct = ratio(totals[2], totals[3])
    rows.append(f"{'total':44s} lines {line_pct:6.1f}% of {totals[1]:5d}"
                f"   branches {branch_pct:6.1f}% of {totals[3]:5d}")
    pathlib.Path(args.report).write_text("\n".join(rows) + "\n")
    print("\n".join(rows))

    met = line_pct >= args.target and branch_pct >= args.target
    print(f"coverage target {args.target:.0f}%: lines {line_pct:.1f}%, branches {branch_pct:.1f}%,"
          f" {'met' if met else 'missed'}")
    if met:
        return 0
    known = pathlib.Path(args.known).read_text().split("\n")
    if any(entry.split(None, 1)[0] == "coverage" for entry in known if entry.strip()
           and not entry.startswith("#")):
        print("known failure: coverage")
        return 0
    return 1


if __name__ == "__main__":
    sys.exit(main())
