#!/usr/bin/env python3
"""Layout results of each unit, one table row a unit."""

import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
SLACKS = [f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")]
COUNTS = ("cells", "macros", "hold_buffers", "nets", "unrouted")
AREAS = ("area", "die_area")
DRC_METRIC = "detailedroute__route__drc_errors"
COLUMNS = (
    ("unit", 19), ("cells", 7), ("macros", 6), ("hold_bufs", 9), ("area_um2", 9), ("die_um2", 9),
    ("setup_WC", 9), ("hold_WC", 8), ("setup_BC", 9), ("hold_BC", 8),
    ("nets", 7), ("unrouted", 8), ("drc", 5), ("result", 6),
)


INSTANCE = re.compile(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", re.MULTILINE)


class ReportError(Exception):
    pass


def read_unit_list(path):
    """Each unit with the submodules that its layout takes as black boxes."""
    units = {}
    for line in path.read_text().splitlines():
        words = line.split("#")[0].split()
        if words:
            units[words[0]] = set(words[1:])
    return units


def read_build(path, top):
    """Modules of a build, each with the modules that its own source instantiates. The
    instances are read from the text, so their closure from the top must give exactly the
    modules that the build elaborates."""
    sources = {pathlib.Path(name).stem: pathlib.Path(name) for name in path.read_text().split()}
    if top not in sources:
        raise ReportError(f"{path.name}: no source of {top}")
    children = {}
    for module, source in sources.items():
        text = re.sub(r"//.*", "", source.read_text())
        children[module] = {name for name in INSTANCE.findall(text) if name in sources and name != module}
    reached = set()
    stack = [top]
    while stack:
        module = stack.pop()
        if module not in reached:
            reached.add(module)
            stack.extend(children[module])
    if reached != set(sources):
        raise ReportError(f"{path.name}: instances read from the sources do not give the modules of "
                          f"{top} ({' '.join(sorted(reached ^ set(sources)))})")
    return children


def unlaid_modules(children, units):
    """Modules that no unit of the list lays out, either as the unit or inside it."""
    laid = set()
    for unit, boxes in units.items():
        if unit not in children:
            continue
        stack = [unit]
        while stack:
            module = stack.pop()
            if module in laid and module != unit:
                continue
            laid.add(module)
            stack.extend(child for child in children[module] if child not in boxes)
    return sorted(set(children) - laid)


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"no report {path}")
    values = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line)
        if not match:
            raise ReportError(f"{path.name}: unparsed line '{line}'")
        name, value = match.groups()
        if name in values:
            raise ReportError(f"{path.name}: {name} given twice")
        values[name] = value
    missing = [name for name in SLACKS + list(COUNTS) + list(AREAS) if name not in values]
    if missing:
        raise ReportError(f"{path.name}: no line for " + ", ".join(missing))
    result = {name: int(values[name]) for name in COUNTS}
    result.update({name: float(values[name]) for name in SLACKS + list(AREAS)})
    return result


def read_drc(log_dir, report_dir):
    metrics = log_dir / "5_2_route.json"
    if not metrics.is_file():
        raise ReportError(f"no report {metrics}")
    data = json.loads(metrics.read_text())
    if DRC_METRIC not in data:
        raise ReportError(f"{metrics.name}: no {DRC_METRIC}")
    count = data[DRC_METRIC]
    if not isinstance(count, int):
        raise ReportError(f"{metrics.name}: {DRC_METRIC} is {count!r}")
    uncounted = data.get(DRC_METRIC + "_not_counted")
    if not isinstance(uncounted, int):
        raise ReportError(f"{metrics.name}: no {DRC_METRIC}_not_counted")
    if uncounted:
        raise ReportError(f"{metrics.name}: {uncounted} violations left out of the router's count")

    # the router's own list of what is left must agree with its count
    listing = report_dir / "5_route_drc.rpt"
    if not listing.is_file():
        raise ReportError(f"no report {listing}")
    listed = len(re.findall(r"^\s*violation type:", listing.read_text(), re.MULTILINE))
    if listed != count:
        raise ReportError(f"{listing.name} lists {listed} violations, the router counted {count}")
    return count


def unit_row(root, unit):
    base = pathlib.Path("asap7") / unit / "base"
    report_dir = root / unit / "reports" / base
    row = read_summary(report_dir / "6_layout_summary.rpt")
    row["drc"] = read_drc(root / unit / "logs" / base, report_dir)
    netlist = root / unit / "results" / base / "6_final.v"
    if not netlist.is_file():
        raise ReportError(f"no routed netlist {netlist}")
    passed = (row["unrouted"] == 0 and row["drc"] == 0
              and all(row[name] >= 0 for name in SLACKS))
    row["result"] = "pass" if passed else "FAIL"
    return row


def format_row(values):
    return " ".join(str(value).rjust(width) for value, (_, width) in zip(values, COLUMNS))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("root", type=pathlib.Path, help="folder that holds one folder a unit")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--out", type=pathlib.Path, help="also write the table here")
    parser.add_argument("--unit-list", type=pathlib.Path, help="the units with their black boxes")
    parser.add_argument("--build", action="append", default=[], metavar="TOP=FILE",
                        help="a build's top and the list of its module sources")
    args = parser.parse_args()

    lines = [format_row(name for name, _ in COLUMNS)]
    status = 0
    for unit in args.units:
        try:
            row = unit_row(args.root, unit)
        except (ReportError, json.JSONDecodeError) as error:
            lines.append(f"{unit.rjust(COLUMNS[0][1])} error: {error}")
            status = 1
            continue
        if row["result"] != "pass":
            status = 1
        lines.append(format_row([
            unit, row["cells"], row["macros"], row["hold_buffers"],
            f"{row['area']:.1f}", f"{row['die_area']:.1f}",
            *(f"{row[name]:.1f}" for name in ("setup_WC", "hold_WC", "setup_BC", "hold_BC")),
            row["nets"], row["unrouted"], row["drc"], row["result"],
        ]))

    # every module of every build must lie in some unit
    units = read_unit_list(args.unit_list) if args.unit_list else {}
    for build in args.build:
        top, _, path = build.partition("=")
        try:
            missing = unlaid_modules(read_build(pathlib.Path(path), top), units)
        except (ReportError, OSError) as error:
            lines.append(f"{top}: error: {error}")
            status = 1
            continue
        if missing:
            lines.append(f"{top}: in no unit: " + " ".join(missing))
            status = 1
        else:
            lines.append(f"{top}: every module lies in a unit")

    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.out:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(text)
    return status


if __name__ == "__main__":
    sys.exit(main())
