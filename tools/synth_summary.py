#!/usr/bin/env python3
"""Synthesis results of tools/synth.tcl, one line a unit."""

import argparse
import pathlib
import re
import sys

SECTIONS = ("results", "paths", "estimate", "cells", "end")
RESULT_FIELDS = {
    "cells": r"^cells (\d+)$",
    "registers": r"^registers (\d+)$",
    "area": r"^area ([0-9.]+)$",
    "slack": r"^worst slack (-?[0-9.]+)$",
}
# an SDC line that did not run, or flops that no clock reaches, leave the timing incomplete
BAD_CODES = ("SDC-002", "SDC-003")


class ParseError(Exception):
    pass


def split_sections(text, top):
    sections = {}
    current = None
    for line in text.splitlines():
        # progress notes of other threads can land inside a report
        if re.match(r"^(Note|Warning|Info): \[", line):
            continue
        match = re.match(r"^== (\w+) (\S+)$", line)
        if match:
            if match.group(2) != top:
                raise ParseError(f"report of {match.group(2)} in the log of {top}")
            current = match.group(1)
            sections[current] = []
        elif current is not None:
            sections[current].append(line)
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        raise ParseError("no section " + ", ".join(missing))
    return sections


def parse_results(lines):
    values = {}
    for name, pattern in RESULT_FIELDS.items():
        found = [re.match(pattern, line) for line in lines]
        found = [match for match in found if match]
        if len(found) != 1:
            raise ParseError(f"results: no single line for {name}")
        values[name] = found[0].group(1)
    return {
        "cells": int(values["cells"]),
        "registers": int(values["registers"]),
        "area": float(values["area"]),
        "slack": float(values["slack"]),
    }


def parse_paths(lines):
    end = re.match(r"^Endpoint (\S+), slack (-?[0-9.]+)$", lines[0] if lines else "")
    start = re.match(r"^Startpoint (\S+),", lines[1] if len(lines) > 1 else "")
    if not end or not start:
        raise ParseError("paths: no startpoint and endpoint at the top")
    return {"start": start.group(1), "end": end.group(1), "path_slack": float(end.group(2))}


def parse_estimate(lines, top):
    """Worst path over all modules; a module that is built once for several instances is
    timed at its own borders, so its paths carry its name."""
    module_pattern = re.compile(r"^Module (\S+): period")
    path_pattern = re.compile(r"^Path from (\S+) to (\S+): starts at .*, slack (-?[0-9.]+)$")
    module = None
    worst = None
    for line in lines:
        match = module_pattern.match(line)
        if match:
            module = match.group(1)
            continue
        match = path_pattern.match(line)
        if not match:
            continue
        if module is None:
            raise ParseError("estimate: path before any module")
        prefix = "" if module == top else f"{module}: "
        path = (float(match.group(3)), prefix + match.group(1), match.group(2))
        if worst is None or path[0] < worst[0]:
            worst = path
    if worst is None:
        raise ParseError("estimate: no path")
    return {"estimate_slack": worst[0], "estimate_start": worst[1], "estimate_end": worst[2]}


def read_unit(folder, top):
    log = folder / top / "synth.log"
    if not log.is_file():
        raise ParseError(f"no log {log} (synthesis failed or did not run)")
    file_list = folder / top / "files.f"
    if file_list.is_file() and file_list.stat().st_mtime > log.stat().st_mtime:
        raise ParseError(f"{log} is older than its file list (run skipped or failed)")
    text = log.read_text(errors="replace")
    bad = sorted({code for code in BAD_CODES if f"[{code}]" in text})
    if bad:
        raise ParseError("constraints incomplete: " + ", ".join(bad))
    sections = split_sections(text, top)
    unit = {"top": top}
    unit.update(parse_results(sections["results"]))
    unit.update(parse_paths(sections["paths"]))
    unit.update(parse_estimate(sections["estimate"], top))
    if abs(unit["path_slack"] - unit["slack"]) > 0.01:
        raise ParseError("paths: worst path disagrees with the results")
    return unit


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("tops", nargs="+")
    parser.add_argument("--out", type=pathlib.Path)
    args = parser.parse_args()

    rows = []
    failures = []
    misses = []
    # The verdict goes by the layout estimate. The netlist slack is timed before any
    # buffering of high fan-out nets, so it is shown for reference only.
    header = (
        f"{'unit':<18} {'cells':>9} {'regs':>8} {'area um2':>11} "
        f"{'slack ps':>9} {'netlist ps':>10}  verdict  critical path"
    )
    rows.append(header)
    for top in args.tops:
        try:
            unit = read_unit(args.folder, top)
        except ParseError as error:
            failures.append(top)
            rows.append(f"{top:<18} FAILED: {error}")
            continue
        verdict = "met" if unit["estimate_slack"] >= 0 else "MISS"
        if verdict == "MISS":
            misses.append(top)
        rows.append(
            f"{top:<18} {unit['cells']:>9} {unit['registers']:>8} {unit['area']:>11.1f} "
            f"{unit['estimate_slack']:>9.1f} {unit['slack']:>10.1f}  {verdict:<7}  "
            f"{unit['estimate_start']} -> {unit['estimate_end']}"
        )
    if failures:
        rows.append("no result: " + " ".join(failures))
    if misses:
        rows.append("clock missed: " + " ".join(misses))
    text = "\n".join(rows) + "\n"
    sys.stdout.write(text)
    if args.out:
        args.out.write_text(text)
    return 1 if failures or misses else 0


if __name__ == "__main__":
    sys.exit(main())
