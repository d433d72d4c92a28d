#!/usr/bin/env python3
"""Run mutants from the drawn table and the reported one, each on a copy of the tree.

A mutant is killed when its test fails on a check (assertion, mismatch or the
testbench's cycle watchdog). A copy that does not build is reported as such,
and a wall-clock time-out counts as a survivor, never as a kill. A row whose
test is equiv-MODE is decided by an equivalence proof of its unit against the
unchanged tree, and a row whose test is waived is listed with the reason given
in waivers.tsv.
"""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("table.tsv")
REPORTED = pathlib.Path(__file__).with_name("reported.tsv")
WAIVERS = pathlib.Path(__file__).with_name("waivers.tsv")


def run_command(command, timeout):
    """Run a command in a session of its own, so a time-out ends the simulator below make too."""
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ""
    return process.returncode, output


def timed(command, timeout, log):
    started = time.monotonic()
    status, output = run_command(command, timeout)
    ending = "timed out" if status is None else f"exit {status}"
    log.write_text(output + f"\n{ending} after {time.monotonic() - started:.0f} s\n")
    return status


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(ROOT, dest, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))


def apply(dest, row):
    path = dest / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved since the draw: take the copy of its text nearest to where
        # it was, within a few lines, or else the only copy in the file
        everywhere = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        matches = [i for i in everywhere if abs(i - index) <= 20]
        if not matches and len(everywhere) == 1:
            matches = everywhere
        if not matches:
            return False
        index = min(matches, key=lambda i: abs(i - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def prove(row, dest, work, timeout):
    """Equivalence of the row's unit in the mutated copy with the unchanged tree."""
    out = work / f"{row['id']}-equiv"
    command = ["make", "-C", str(ROOT), "-f", "tools/equiv.mk", "equiv",
               f"EQUIV_UNIT={row['unit']}", f"EQUIV_MUTANT={dest}",
               f"EQUIV_MODE={row['test'][len('equiv-'):]}", f"EQUIV_OUT={out}"]
    status = timed(command, timeout, work / f"{row['id']}.log")
    if status is None:
        return "undecided"
    verdict = out / "verdict"
    if status == 0 and verdict.exists() and verdict.read_text().strip() == "equivalent":
        return "equivalent"
    if verdict.exists() and verdict.read_text().strip() == "different":
        return "not equivalent"
    return "undecided"


def run_baseline(base, work, test, timeout):
    status = timed(["make", "-C", str(base), test], timeout, work / f"baseline-{test}.log")
    if status is None:
        return "times out on the unchanged tree"
    return "fails on the unchanged tree" if status else None


def run_row(row, waivers, work, timeout):
    outcome = score_row(row, waivers, work, timeout)
    # the copy's build folder holds a full simulator build; the verdict and the log are kept
    shutil.rmtree(work / row["id"] / "build", ignore_errors=True)
    return outcome


def score_row(row, waivers, work, timeout):
    if row["test"] == "waived":
        return "waived" if row["id"] in waivers else "waived without a reason"
    dest = work / row["id"]
    copy_tree(dest)
    if not apply(dest, row):
        return "line-gone"

    # a copy that elaborates without errors (warnings allowed) counts as built; an
    # elaboration-time $error is a build failure, not a kill
    built = all(
        subprocess.run(
            ["slang", "--top", f"vn_eq_{build}_top", "-f", f"rtl/vn_eq_{build}.f"],
            cwd=dest, capture_output=True).returncode == 0
        for build in ("mem", "stream"))
    if not built:
        return "no-build"

    if row["test"].startswith("equiv-"):
        return prove(row, dest, work, timeout)

    status = timed(["make", "-C", str(dest), row["test"]], timeout, work / f"{row['id']}.log")
    if status is None:
        return "timeout"
    return "killed" if status else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", help="file listing the units whose mutants run")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--ids", help="comma-separated row ids to run")
    parser.add_argument("--jobs", type=int, default=1,
                        help="rows, and tests of the unchanged tree, run at once")
    parser.add_argument("--verilator", action="store_true",
                        help="run top-level tests under Verilator instead of the simulator")
    args = parser.parse_args()

    rows = []
    for table in (TABLE, REPORTED):
        with table.open() as handle:
            rows += list(csv.DictReader(handle, delimiter="\t"))
    with WAIVERS.open() as handle:
        waivers = {row["id"]: row["reason"] for row in csv.DictReader(handle, delimiter="\t")}
    if not args.verilator:
        # a top-level test target ends in its build; the simulator runs it as test-sim-NAME-BUILD,
        # which takes seconds where a Verilator build of each copy takes minutes
        for row in rows:
            if row["test"].endswith(("-mem", "-stream")):
                row["test"] = "test-sim-" + row["test"][len("test-"):]
    if args.units:
        units = {u.strip() for u in open(args.units) if u.strip() and not u.startswith("#")}
        rows = [r for r in rows if r["unit"] in units]
    if args.ids:
        ids = {i.strip() for i in args.ids.split(",")}
        rows = [r for r in rows if r["id"] in ids]
    if not rows:
        print("no mutants selected")
        return 1

    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)

    # every test must pass on the unchanged tree, or a kill would mean nothing
    base = work / "baseline"
    copy_tree(base)
    tests = sorted({row["test"] for row in rows if row["test"].startswith("test-")})
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        faults = list(pool.map(lambda test: run_baseline(base, work, test, args.timeout), tests))
    for test, fault in zip(tests, faults):
        if fault:
            print(f"baseline\t{test} {fault}")
    if any(faults):
        return 1

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_row(row, waivers, work, args.timeout), rows))
    results = [(row["id"], outcome) for row, outcome in zip(rows, outcomes)]

    failed = 0
    for mutant, outcome in results:
        print(f"{mutant}\t{outcome}")
        failed += outcome not in ("killed", "equivalent", "waived")
    counts = {word: sum(outcome == word for _, outcome in results)
              for word in ("killed", "equivalent", "waived")}
    print(f"{counts['killed']} killed, {counts['equivalent']} proved equivalent, "
          f"{counts['waived']} waived, {failed} open, of {len(results)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
