#!/usr/bin/env python3
"""Read the layout reports of every unit, print their figures and fail unless each passes."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
GROUP_HEADER = re.compile(r"^Group\s+Slack$")
RULE_LINE = re.compile(r"^-+$")
GROUP_LINE = re.compile(r"^(\S+)\s+(-?\d+(?:\.\d+)?)$")
ROUTED_LINE = re.compile(r"^routed nets (\d+) of (\d+)$")
UNROUTED_LINE = re.compile(r"^unrouted nets (\d+)$")
CORNER_LINE = re.compile(r"^corner (\w+) (setup|hold)$")
DRC_ENTRY = re.compile(r"^violation type:", re.IGNORECASE)


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    values = {}
    for key in keys:
        value = metrics[key]
        if not isinstance(value, (int, float)):
            raise ReportError(f"{path}: {key} is {value!r}, not a number")
        values[key] = value
    return values


def read_signoff(path):
    lines = [line.strip() for line in read_text(path).splitlines() if line.strip()]
    if not lines or lines[0].split()[0] != "corners":
        raise ReportError(f"{path}: no corner list on its first line")
    slacks = {}
    routed = unrouted = None
    current = None
    for line in lines[1:]:
        if match := CORNER_LINE.match(line):
            current = (match.group(1), match.group(2))
            if current in slacks:
                raise ReportError(f"{path}: {current[1]} of corner {current[0]} given twice")
            slacks[current] = None
        elif GROUP_HEADER.match(line) or RULE_LINE.match(line):
            if current is None:
                raise ReportError(f"{path}: slack table before any corner: {line}")
        elif match := ROUTED_LINE.match(line):
            routed = (int(match.group(1)), int(match.group(2)))
            current = None
        elif match := UNROUTED_LINE.match(line):
            unrouted = int(match.group(1))
            current = None
        elif (match := GROUP_LINE.match(line)) and current is not None:
            slack = float(match.group(2))
            slacks[current] = slack if slacks[current] is None else min(slacks[current], slack)
        else:
            raise ReportError(f"{path}: cannot read '{line}'")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if slacks.get((corner, kind)) is None:
                raise ReportError(f"{path}: no {kind} slack at corner {corner}")
    if routed is None or unrouted is None:
        raise ReportError(f"{path}: no count of routed nets")
    return slacks, routed, unrouted


def count_drc(path):
    return sum(1 for line in read_text(path).splitlines() if DRC_ENTRY.match(line.strip()))


def check_unit(unit_dir, unit, platform, variant):
    tail = Path(platform) / unit / variant
    logs = unit_dir / "logs" / tail
    reports = unit_dir / "reports" / tail
    results = unit_dir / "results" / tail
    finish = read_metrics(logs / "6_report.json", (
        "finish__design__instance__count", "finish__design__instance__count__macros",
        "finish__design__instance__area", "finish__design__instance__utilization"))
    route = read_metrics(logs / "5_2_route.json", ("detailedroute__route__drc_errors",))
    slacks, routed, unrouted = read_signoff(reports / "6_signoff.rpt")
    drc_entries = count_drc(reports / "5_route_drc.rpt")
    if not (results / "6_final.v").is_file() or not (results / "6_final.odb").is_file():
        raise ReportError(f"{results} lacks 6_final.v or 6_final.odb")
    drc_errors = int(route["detailedroute__route__drc_errors"])

    row = [unit, f"{finish['finish__design__instance__count']:.0f}",
           f"{finish['finish__design__instance__count__macros']:.0f}",
           f"{finish['finish__design__instance__area']:.0f}",
           f"{100 * finish['finish__design__instance__utilization']:.1f}"]
    row += [f"{slacks[(corner, kind)]:.1f}" for corner in CORNERS for kind in ("setup", "hold")]
    row += [f"{routed[0]}/{routed[1]}", str(drc_errors)]

    faults = [f"negative {kind} slack at {corner}" for (corner, kind), slack in sorted(slacks.items()) if slack < 0]
    if unrouted or routed[0] != routed[1]:
        faults.append(f"{unrouted} unrouted nets")
    if drc_errors or drc_entries:
        faults.append(f"{drc_errors} router DRC violations ({drc_entries} in the DRC report)")
    return row, faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit_dir", type=Path, help="the folder of the units' flow work folders")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    header = ["unit", "cells", "macros", "area um2", "util %", "WC setup", "WC hold", "BC setup", "BC hold",
              "routed", "DRC"]
    rows = [header]
    failed = []
    for unit in args.units:
        try:
            row, faults = check_unit(args.unit_dir / unit, unit, args.platform, args.variant)
        except ReportError as error:
            rows.append([unit] + ["-"] * (len(header) - 1))
            failed.append(f"{unit}: {error}")
            continue
        rows.append(row)
        failed.extend(f"{unit}: {fault}" for fault in faults)

    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.rjust(width) if column else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))
    print("slack in ps")
    if failed:
        for fault in failed:
            print(f"layout check: FAIL, {fault}")
        return 1
    print(f"layout check: pass, {len(args.units)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())
