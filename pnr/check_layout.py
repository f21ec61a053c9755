#!/usr/bin/env python3
"""Read the layout reports of every unit, print their figures and fail unless each passes."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
KINDS = ("setup", "hold")
CONSTRAINT_CHECKS = ("no_input_delay", "no_output_delay", "no_clock", "multiple_clock", "unconstrained_endpoints",
                     "loops", "generated_clocks")
SDC = Path(__file__).resolve().parent.parent / "syn" / "ery_pce.sdc"
PERIOD_SETTING = re.compile(r"^set clock_period (\d+(?:\.\d+)?)\s*$", re.MULTILINE)

CORNERS_LINE = re.compile(r"^corners(( \w+)+)$")
CLOCK_LINE = re.compile(r"^clock (\S+) period (\d+(?:\.\d+)?) propagated ([01]) registers (\d+)$")
CORNER_LINE = re.compile(r"^corner (\w+) (setup|hold)$")
GROUP_HEADER = re.compile(r"^Group\s+Slack$")
RULE_LINE = re.compile(r"^-+$")
GROUP_LINE = re.compile(r"^(\S+)\s+(-?\d+(?:\.\d+)?)$")
CONSTRAINT_LINE = re.compile(r"^constraint (\w+) (pass|fail)$")
COUNT_LINES = {
    "unconstrained endpoints": re.compile(r"^unconstrained endpoints (\d+), undriven output ports (\d+)$"),
    "ports timed one way": re.compile(r"^ports timed one way (\d+) and both ways (\d+) of (\d+)$"),
    "register pins timed one way": re.compile(r"^register pins timed one way (\d+) and both ways (\d+) of (\d+)$"),
    "register pins reached and untimed": re.compile(r"^register pins reached and untimed (\d+)$"),
    "loaded drivers without parasitics": re.compile(r"^loaded drivers without parasitics (\d+)$"),
    "routed nets": re.compile(r"^routed nets (\d+) of (\d+)$"),
    "unrouted nets": re.compile(r"^unrouted nets (\d+)$"),
}
DRC_ENTRY = re.compile(r"^violation type:", re.IGNORECASE)
DRC_DETAIL = re.compile(r"^(srcs:|comment:|bbox\s*=)", re.IGNORECASE)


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


def clock_period(sdc):
    periods = PERIOD_SETTING.findall(read_text(sdc))
    if len(periods) != 1:
        raise ReportError(f"{sdc}: no single clock_period setting")
    return float(periods[0])


def read_status(path):
    fields = read_text(path).split()
    if not fields or not re.fullmatch(r"-?\d+", fields[0]):
        raise ReportError(f"{path}: no exit status")
    return int(fields[0])


def read_signoff(path):
    lines = [line.strip() for line in read_text(path).splitlines() if line.strip()]
    if not lines or not (match := CORNERS_LINE.match(lines[0])):
        raise ReportError(f"{path}: no corner list on its first line")
    report = {"corners": match.group(1).split(), "clocks": {}, "groups": {}, "constraints": {}, "counts": {}}
    current = None
    for line in lines[1:]:
        if match := CORNER_LINE.match(line):
            current = (match.group(1), match.group(2))
            if current in report["groups"]:
                raise ReportError(f"{path}: {current[1]} of corner {current[0]} given twice")
            report["groups"][current] = {}
            continue
        if GROUP_HEADER.match(line) or RULE_LINE.match(line):
            if current is None:
                raise ReportError(f"{path}: slack table before any corner: {line}")
            continue
        if current is not None and (match := GROUP_LINE.match(line)):
            group, slack = match.group(1), float(match.group(2))
            if group in report["groups"][current]:
                raise ReportError(f"{path}: group {group} given twice for {current[1]} at {current[0]}")
            report["groups"][current][group] = slack
            continue
        current = None
        if match := CLOCK_LINE.match(line):
            name = match.group(1)
            if name in report["clocks"]:
                raise ReportError(f"{path}: clock {name} given twice")
            report["clocks"][name] = (float(match.group(2)), match.group(3) == "1", int(match.group(4)))
        elif match := CONSTRAINT_LINE.match(line):
            if match.group(1) in report["constraints"]:
                raise ReportError(f"{path}: constraint check {match.group(1)} given twice")
            report["constraints"][match.group(1)] = match.group(2) == "pass"
        else:
            for name, pattern in COUNT_LINES.items():
                if match := pattern.match(line):
                    if name in report["counts"]:
                        raise ReportError(f"{path}: {name} given twice")
                    report["counts"][name] = tuple(int(value) for value in match.groups())
                    break
            else:
                raise ReportError(f"{path}: cannot read '{line}'")

    for corner in CORNERS:
        if corner not in report["corners"]:
            raise ReportError(f"{path}: corner {corner} is not in its corner list")
        for kind in KINDS:
            if not report["groups"].get((corner, kind)):
                raise ReportError(f"{path}: no {kind} slack at corner {corner}")
    if not report["clocks"]:
        raise ReportError(f"{path} lacks clock lines")
    missing = [check for check in CONSTRAINT_CHECKS if check not in report["constraints"]]
    missing += [name for name in COUNT_LINES if name not in report["counts"]]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return report


def count_drc(path):
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        if DRC_ENTRY.match(text):
            count += 1
        elif not (count and DRC_DETAIL.match(text)):
            raise ReportError(f"{path}, line {number}: cannot read '{text}'")
    return count


def timing_faults(report, period):
    faults = []
    clocked = {name: clock for name, clock in report["clocks"].items() if clock[2] > 0}
    if not clocked:
        faults.append("no clock reaches a register")
    for name, (clock_period_ps, propagated, _) in sorted(clocked.items()):
        if clock_period_ps != period:
            faults.append(f"clock {name} timed at {clock_period_ps:g} ps, not {period:g} ps")
        if not propagated:
            faults.append(f"clock {name} is ideal")

    sections = {(corner, kind) for corner in CORNERS for kind in KINDS}
    for corner, kind in sorted(sections):
        groups = report["groups"][(corner, kind)]
        for name in sorted(set(clocked) - set(groups)):
            faults.append(f"no {kind} paths of clock {name} at {corner}")
        for group, slack in sorted(groups.items()):
            if slack < 0:
                faults.append(f"negative {kind} slack at {corner}, group {group}")
    every_group = set().union(*(report["groups"][section] for section in sections))
    for corner, kind in sorted(sections):
        for group in sorted(every_group - set(report["groups"][(corner, kind)])):
            faults.append(f"group {group} has no {kind} slack at {corner}")

    faults += [f"constraint check {check} fails" for check in CONSTRAINT_CHECKS
               if check != "unconstrained_endpoints" and not report["constraints"][check]]

    # the endpoint check fails exactly when it lists endpoints, and only undriven output ports may be among them
    counts = report["counts"]
    listed, undriven = counts["unconstrained endpoints"]
    if report["constraints"]["unconstrained_endpoints"] != (listed == 0):
        faults.append(f"constraint check unconstrained_endpoints does not agree with the {listed} endpoints it lists")
    if listed > undriven:
        faults.append(f"{listed - undriven} unconstrained endpoints")

    for name in ("ports", "register pins"):
        if not counts[f"{name} timed one way"][1]:
            faults.append(f"no {name} timed both ways")
    for name in ("ports timed one way", "register pins timed one way", "register pins reached and untimed",
                 "loaded drivers without parasitics"):
        if counts[name][0]:
            faults.append(f"{counts[name][0]} {name}")
    return faults


def order_faults(paths):
    faults = []
    for earlier, later in zip(paths, paths[1:]):
        if earlier.stat().st_mtime > later.stat().st_mtime:
            faults.append(f"{later.name} is older than {earlier.name}")
    return faults


def check_unit(unit_dir, unit, platform, variant, period, hollow):
    if not unit_dir.is_dir():
        raise ReportError(f"no layout folder {unit_dir}")
    status = read_status(unit_dir / "flow.status")
    if status != 0:
        raise ReportError(f"its flow ended with status {status}")
    tail = Path(platform) / unit / variant
    logs = unit_dir / "logs" / tail
    reports = unit_dir / "reports" / tail
    results = unit_dir / "results" / tail
    finish = read_metrics(logs / "6_report.json", (
        "finish__design__instance__count", "finish__design__instance__count__macros",
        "finish__design__instance__area", "finish__design__instance__utilization"))
    route = read_metrics(logs / "5_2_route.json", ("detailedroute__route__drc_errors",))
    report = read_signoff(reports / "6_signoff.rpt")
    route_entries = count_drc(reports / "5_route_drc.rpt")
    final_entries = count_drc(reports / "6_final_drc.rpt")
    for name in ("5_1_grt.odb", "5_2_route.odb", "6_final.v", "6_final.odb"):
        if not (results / name).is_file():
            raise ReportError(f"{results} lacks {name}")
    drc_errors = int(route["detailedroute__route__drc_errors"])
    routed, total = report["counts"]["routed nets"]
    unrouted = report["counts"]["unrouted nets"][0]
    slacks = {section: min(groups.values()) for section, groups in report["groups"].items()}

    row = [unit, f"{finish['finish__design__instance__count']:.0f}",
           f"{finish['finish__design__instance__count__macros']:.0f}",
           f"{finish['finish__design__instance__area']:.0f}",
           f"{100 * finish['finish__design__instance__utilization']:.1f}"]
    row += [f"{slacks[(corner, kind)]:.1f}" for corner in CORNERS for kind in KINDS]
    row += [f"{routed}/{total}", str(drc_errors)]

    faults = timing_faults(report, period)
    undriven = report["counts"]["unconstrained endpoints"][1]
    if unrouted or routed != total:
        faults.append(f"{unrouted} unrouted nets")
    if drc_errors or route_entries:
        faults.append(f"{drc_errors} router DRC violations ({route_entries} in the router's report)")
    if final_entries:
        faults.append(f"{final_entries} DRC violations in the final layout")

    # reports of this run, in the order that the flow writes them
    faults += order_faults([results / "5_1_grt.odb", reports / "5_route_drc.rpt", results / "5_2_route.odb",
                            logs / "5_2_route.json", results / "6_final.odb", reports / "6_signoff.rpt",
                            reports / "6_final_drc.rpt", logs / "6_report.json", unit_dir / "flow.status"])
    # only a hollow unit has outputs that a unit inside it drives from a layout of its own
    notes = []
    if undriven and hollow:
        notes.append(f"{undriven} output ports driven by the units inside it")
    elif undriven:
        faults.append(f"{undriven} output ports without a driver")
    return row, faults, notes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit_dir", type=Path, help="the folder of the units' flow work folders")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--hollow", nargs="*", default=[], help="units whose kept instances have layouts of their own")
    parser.add_argument("--sdc", type=Path, default=SDC, help="the constraints whose clock period the layouts must meet")
    args = parser.parse_args()

    header = ["unit", "cells", "macros", "area um2", "util %", "WC setup", "WC hold", "BC setup", "BC hold",
              "routed", "DRC"]
    rows = [header]
    failed = []
    notes = []
    try:
        period = clock_period(args.sdc)
    except ReportError as error:
        print(f"layout check: FAIL, {error}")
        return 1
    for unit in args.units:
        try:
            row, faults, unit_notes = check_unit(args.unit_dir / unit, unit, args.platform, args.variant, period,
                                                 unit in args.hollow)
        except ReportError as error:
            rows.append([unit] + ["-"] * (len(header) - 1))
            failed.append(f"{unit}: {error}")
            continue
        rows.append(row)
        failed.extend(f"{unit}: {fault}" for fault in faults)
        notes.extend(f"{unit}: {note}" for note in unit_notes)

    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.rjust(width) if column else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))
    print("slack in ps")
    for note in notes:
        print(f"layout check: note, {note}")
    if failed:
        for fault in failed:
            print(f"layout check: FAIL, {fault}")
        return 1
    print(f"layout check: pass, {len(args.units)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())
