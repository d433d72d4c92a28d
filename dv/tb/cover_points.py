#!/usr/bin/env python3
"""Cover points of the verification plan (doc/verification.rst, Cover points), merged over the
top-level tests from their Verilator coverage data and the testbench's cover.txt.
"""
import argparse
import collections
import pathlib
import re
import sys

NAME = re.compile(r"[a-z][a-z0-9_]*\.[a-z][a-z0-9_]*")
TESTBENCH_GROUPS = ("mem", "stream")
ROW = re.compile(r"\s*\* - ``([^`]+)``\s*$")


class DataError(Exception):
    pass


def read_plan(path):
    lines = pathlib.Path(path).read_text().splitlines()
    try:
        start = lines.index("Cover points")
    except ValueError:
        raise DataError(f"{path}: no section 'Cover points'")
    if not lines[start + 1].startswith("---"):
        raise DataError(f"{path}: 'Cover points' is not a section heading")
    end = len(lines)
    for number in range(start + 2, len(lines) - 1):
        if lines[number + 1].startswith("---") and lines[number].strip():
            end = number
            break

    points = []
    in_table = False
    for text in lines[start:end]:
        if text.startswith(".. list-table::"):
            in_table = True
            continue
        if not in_table:
            continue
        match = ROW.match(text)
        if match:
            points.append(match.group(1))
        elif text.lstrip().startswith("* -") and text.strip() != "* - Point":
            raise DataError(f"{path}: cover point row not read: {text.strip()}")
    if not points:
        raise DataError(f"{path}: no cover point in the section 'Cover points'")
    for name in points:
        if not NAME.fullmatch(name):
            raise DataError(f"{path}: cover point name not read: {name}")
    duplicates = [name for name, count in collections.Counter(points).items() if count > 1]
    if duplicates:
        raise DataError(f"{path}: cover point listed twice: {', '.join(duplicates)}")
    return points


def read_exclusions(path, points):
    reasons = {}
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            raise DataError(f"{path}:{number}: an exclusion needs a point and a reason")
        if fields[0] not in points:
            raise DataError(f"{path}:{number}: {fields[0]} is not a cover point of the plan")
        reasons[fields[0]] = fields[1]
    return reasons


def read_coverage(path):
    counts = collections.Counter()
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise DataError(f"{path}:{number}: line not read")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if fields.get("t") != "user":
                continue
            page = fields.get("page", "")
            if not page.startswith("v_user/") or "o" not in fields:
                raise DataError(f"{path}:{number}: cover property not read")
            # a parameter set of a module is named module__P<n>, and its counts join the module's
            module = page[len("v_user/"):].split("__", 1)[0]
            counts[module + "." + fields["o"]] += int(match.group(2))
    if not counts:
        raise DataError(f"{path}: no cover property in the data")
    return counts


def read_testbench(path):
    counts = collections.Counter()
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        fields = text.split()
        if (len(fields) != 2 or not NAME.fullmatch(fields[0]) or not fields[1].isdigit()
                or fields[0].split(".")[0] not in TESTBENCH_GROUPS):
            raise DataError(f"{path}:{number}: line not read")
        counts[fields[0]] += int(fields[1])
    if not counts:
        raise DataError(f"{path}: empty")
    return counts


def read_known(path):
    names = set()
    for text in pathlib.Path(path).read_text().splitlines():
        if text.strip() and not text.startswith("#"):
            names.add(text.split(None, 1)[0])
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--plan", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    problems = []
    notes = []
    points = read_plan(args.plan)
    reasons = read_exclusions(args.exclude, points)
    known = read_known(args.known)

    hits = collections.Counter()
    tests_hit = collections.defaultdict(list)
    present = set()
    counted = 0
    for test in args.tests:
        folder = pathlib.Path(args.runs) / test
        result_file = folder / "result"
        result = result_file.read_text().strip() if result_file.exists() else "MISSING"
        if result != "PASS":
            if test in known:
                notes.append(f"{test}: known failure, not counted")
            else:
                problems.append(f"{test}: result {result}")
            continue
        counts = collections.Counter()
        for name, reader in (("coverage.dat", read_coverage), ("cover.txt", read_testbench)):
            path = folder / name
            if not path.exists():
                problems.append(f"{test}: passed without {name}")
                continue
            try:
                counts.update(reader(path))
            except DataError as error:
                problems.append(str(error))
        counted += 1
        present.update(counts)
        for name, count in counts.items():
            hits[name] += count
            if count:
                tests_hit[name].append(test)

    rows = [f"cover points of the plan over {counted} passing tests", ""]
    rows.append(f"{'point':44s} {'hits':>12s}  tests")
    for name in points:
        if name not in present:
            state = "absent"
            problems.append(f"{name}: absent from the data of every test")
        elif hits[name] == 0 and name in reasons:
            state = f"excluded: {reasons[name]}"
        elif hits[name] == 0:
            state = "not hit"
            problems.append(f"{name}: not hit")
        else:
            state = " ".join(tests_hit[name])
            if name in reasons:
                notes.append(f"{name}: excluded but hit, so its exclusion can be removed")
        rows.append(f"{name:44s} {hits[name]:12d}  {state}")

    others = sorted(name for name in present if name not in points and name.split(".")[0]
                    not in TESTBENCH_GROUPS)
    if others:
        rows += ["", "other cover properties, not gated", ""]
        rows += [f"{name:44s} {hits[name]:12d}  {len(tests_hit[name])} tests" for name in others]
    unplanned = sorted(name for name in present if name not in points and name not in others)
    for name in unplanned:
        problems.append(f"{name}: written by the testbench but not a cover point of the plan")

    hit = sum(1 for name in points if hits[name])
    excluded = sum(1 for name in points if not hits[name] and name in reasons)
    rows += ["", f"plan points: {len(points)}, hit {hit}, excluded {excluded}"]
    rows += notes + [f"error: {problem}" for problem in problems]
    with open(args.report, "a") as report:
        report.write("\n" + "\n".join(rows) + "\n")
    print("\n".join(rows))
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except DataError as error:
        sys.exit(f"error: {error}")
