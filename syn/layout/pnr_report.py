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


class ReportError(Exception):
    pass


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

    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.out:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(text)
    return status


if __name__ == "__main__":
    sys.exit(main())
