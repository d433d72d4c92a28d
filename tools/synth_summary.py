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
# FLOW-040 of a large design whose modules are built apart
BORDERS_UNKNOWN = "paths across borders of modules is not known"
WHOLE_SECTIONS = ("whole", "end")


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
    module_pattern = re.compile(r"^Module (\S+): period ([0-9.]+), of which the aim leaves ([0-9.]+) unused$")
    path_pattern = re.compile(r"^Path from (\S+) to (\S+): starts at .*, slack (-?[0-9.]+)$")
    module = None
    unused = None
    worst = None
    for line in lines:
        if line.startswith("Module "):
            match = module_pattern.match(line)
            if not match:
                raise ParseError(f"estimate: module line not understood: {line}")
            module = match.group(1)
            unused = float(match.group(3))
            continue
        match = path_pattern.match(line)
        if not match:
            continue
        if module is None:
            raise ParseError("estimate: path before any module")
        prefix = "" if module == top else f"{module}: "
        # A path is needed before the share of the period that synthesis aims to leave unused
        # (tools/synth.tcl), so that share is added back to give the slack at the clock.
        path = (float(match.group(3)) + unused, prefix + match.group(1), match.group(2))
        if worst is None or path[0] < worst[0]:
            worst = path
    if worst is None:
        raise ParseError("estimate: no path")
    return {"estimate_slack": worst[0], "estimate_start": worst[1], "estimate_end": worst[2]}


def read_whole(folder, top, log):
    """The netlist timed as a whole, across the borders of the modules built apart."""
    whole = folder / top / "whole.log"
    if not whole.is_file():
        raise ParseError(f"the synthesis note leaves paths across module borders unknown, and {whole} "
                         "is missing (timing as a whole failed or did not run)")
    if whole.stat().st_mtime < log.stat().st_mtime:
        raise ParseError(f"{whole} is older than {log.name}")
    text = whole.read_text(errors="replace")
    bad = sorted({code for code in BAD_CODES if f"[{code}]" in text})
    if bad:
        raise ParseError("constraints incomplete in the timing as a whole: " + ", ".join(bad))
    sections = {}
    current = None
    for line in text.splitlines():
        match = re.match(r"^== (\w+) (\S+)$", line)
        if match and match.group(2) == top:
            current = match.group(1)
            sections[current] = []
        elif current is not None and not re.match(r"^(Note|Warning|Info): \[", line):
            sections[current].append(line)
    if any(name not in sections for name in WHOLE_SECTIONS):
        raise ParseError(f"{whole.name}: no section whole")
    slack = [re.match(r"^worst slack (-?[0-9.]+)$", line) for line in sections["whole"]]
    slack = [match for match in slack if match]
    end = [re.match(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$", line) for line in sections["whole"]]
    end = [match for match in end if match]
    if len(slack) != 1 or not end:
        raise ParseError(f"{whole.name}: no worst slack and path")
    return {"whole_slack": float(slack[0].group(1)), "whole_start": end[0].group(3),
            "whole_end": end[0].group(1)}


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
    notes = [line for line in text.splitlines() if "[FLOW-040]" in line]
    if len(notes) != 1:
        raise ParseError(f"{len(notes)} notes FLOW-040, expected one")
    unit["whole"] = None
    if BORDERS_UNKNOWN in notes[0] or (folder / top / "whole.log").is_file():
        unit["whole"] = read_whole(folder, top, log)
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
    # The verdict goes by the layout estimate, and for a netlist timed as a whole by the lower
    # of that estimate and the whole. The netlist slack of synthesis is timed before any
    # buffering of high fan-out nets, so it is shown for reference only.
    header = (
        f"{'unit':<18} {'cells':>9} {'regs':>8} {'area um2':>11} "
        f"{'slack ps':>9} {'estim ps':>9} {'whole ps':>9} {'netlist ps':>10}  verdict  critical path"
    )
    rows.append(header)
    for top in args.tops:
        try:
            unit = read_unit(args.folder, top)
        except ParseError as error:
            failures.append(top)
            rows.append(f"{top:<18} FAILED: {error}")
            continue
        whole = unit["whole"]
        slack = unit["estimate_slack"]
        start, end = unit["estimate_start"], unit["estimate_end"]
        if whole is not None and whole["whole_slack"] < slack:
            slack = whole["whole_slack"]
            start, end = "whole: " + whole["whole_start"], whole["whole_end"]
        verdict = "met" if slack >= 0 else "MISS"
        if verdict == "MISS":
            misses.append(top)
        whole_text = f"{whole['whole_slack']:.1f}" if whole is not None else "-"
        rows.append(
            f"{top:<18} {unit['cells']:>9} {unit['registers']:>8} {unit['area']:>11.1f} "
            f"{slack:>9.1f} {unit['estimate_slack']:>9.1f} {whole_text:>9} {unit['slack']:>10.1f}  "
            f"{verdict:<7}  {start} -> {end}"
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
