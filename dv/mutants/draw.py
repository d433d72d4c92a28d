#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Lines are drawn with shuf from the candidate lines of each unit. Half of the
draw comes from control files, half from datapath files. Rows already in the
table are kept, so a later draw only adds rows.
"""
import argparse
import csv
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("table.tsv")
FIELDS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]

CONTROL_DIRS = ["rtl/ctrl", "rtl/bus", "rtl/common"]
DATAPATH_DIRS = ["rtl/ingest", "rtl/resampler", "rtl/eq", "rtl/carrier", "rtl/decide"]

# fixed operator list, tried in this order from a per-line start position
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<=[\w\)\]] )\+(?= [\w\(])", "-"),
    ("minus-to-plus", r"(?<=[\w\)\]] )-(?= [\w\(])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w\(])", ""),
    ("drop-invert", r"~(?=[\w\(])", ""),
]

# declarations, checks, loop headers and reset tests carry no fault worth drawing
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|assert|assume|cover|for\s*\()|VN_ASSERT|VN_COVER|VN_ASSUME|\$error|\$display|\$fatal|!rst_ni")


def candidates(dirs):
    rows = []
    for folder in dirs:
        for path in sorted((ROOT / folder).glob("*.sv")):
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if SKIP.search(text):
                    continue
                if any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                    rows.append(f"{path.relative_to(ROOT)}:{number}")
    return rows


def shuf(lines, count, seed_file):
    data = "\n".join(lines) + "\n"
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={seed_file}"],
        input=data, capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text, start):
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed-file", default=str(pathlib.Path(__file__).with_name("seed.bin")))
    parser.add_argument("--tests", default=str(pathlib.Path(__file__).with_name("unit_tests.tsv")))
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in existing}

    unit_tests = {}
    with open(args.tests) as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if row and not row[0].startswith("#"):
                unit_tests[row[0]] = row[1]

    half = args.count // 2
    picks = []
    for klass, dirs, count in (("control", CONTROL_DIRS, half), ("datapath", DATAPATH_DIRS, args.count - half)):
        pool = [c for c in candidates(dirs) if tuple(c.split(":")) not in taken]
        picks += [(klass, p) for p in shuf(pool, count, args.seed_file)]

    rows = list(existing)
    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
    for klass, pick in picks:
        file_name, line = pick.split(":")
        text = (ROOT / file_name).read_text().splitlines()[int(line) - 1]
        name, new = mutate(text, next_id % len(OPERATORS))
        unit = pathlib.Path(file_name).stem
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "class": klass, "file": file_name,
            "line": line, "operator": name, "old": text.strip(), "new": new.strip(),
            "test": unit_tests.get(unit, ""),
        })
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows) - len(existing)} rows added to {TABLE.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
