#!/usr/bin/env python3
"""Pass or fail of one unit's layout from the flow's reports.

Usage: pnr/check_reports.py WORK_HOME UNIT BUILD

Fails on negative setup or hold slack, a hold or setup violation, a router DRC violation, an
unrouted net, a corner that was not timed in its own mode for setup and hold, and on any report,
section, line or value that is missing or cannot be read.
"""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Miss(Exception):
    pass


def number(text, what):
    try:
        return float(text)
    except ValueError:
        raise Miss(f"{what}: cannot read '{text}'")


def metrics(path, keys):
    if not path.is_file():
        raise Miss(f"missing {path}")
    try:
        data = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise Miss(f"{path}: {error}")
    values = {}
    for key in keys:
        if key not in data:
            raise Miss(f"{path.name} has no {key}")
        values[key] = number(str(data[key]), key)
    return values


def line_value(text, pattern, path):
    found = re.findall(pattern, text, re.MULTILINE)
    if len(found) != 1:
        raise Miss(f"{path.name}: expected one line '{pattern}', found {len(found)}")
    return number(found[0], pattern)


def corner_slacks(path):
    """Worst slack by corner and check from the slack tables of pnr/corner_timing.tcl."""
    if not path.is_file():
        raise Miss(f"missing {path}")
    slacks = {}
    section = None
    for line in path.read_text().splitlines():
        words = line.split()
        if not words or set(line.strip()) == {"-"} or words == ["Group", "Slack"]:
            continue
        if len(words) == 3 and words[0] == "corner" and words[2] in ("setup", "hold"):
            section = (words[1], words[2])
            if section in slacks:
                raise Miss(f"{path.name}: corner {words[1]} {words[2]} appears twice")
            slacks[section] = []
        elif len(words) == 2 and section is not None:
            slacks[section].append(number(words[1], f"{path.name}: {line.strip()}"))
        else:
            raise Miss(f"{path.name}: cannot read '{line.strip()}'")
    worst = {}
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            values = slacks.get((corner, kind))
            if not values:
                raise Miss(f"{path.name}: no {kind} slack of corner {corner}")
            worst[(corner, kind)] = min(values)
    return worst


def check(work, unit, build):
    name = f"{unit}_{build}"
    logs = work / "logs" / "asap7" / name / "base"
    reports = work / "reports" / "asap7" / name / "base"
    misses = []

    final = metrics(logs / "6_report.json", [
        "finish__timing__setup__ws",
        "finish__timing__hold__ws",
        "finish__timing__drv__setup_violation_count",
        "finish__timing__drv__hold_violation_count",
        "finish__design__instance__count",
        "finish__design__instance__area",
    ])
    route = metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])

    finish = reports / "6_finish.rpt"
    if not finish.is_file():
        raise Miss(f"missing {finish}")
    text = finish.read_text()
    setup_count = line_value(text, r"^setup violation count (\S+)$", finish)
    hold_count = line_value(text, r"^hold violation count (\S+)$", finish)
    worst_setup = line_value(text, r"^worst slack max (\S+)$", finish)
    for corner in CORNERS:
        if not re.search(rf"^Corner: {corner}$", text, re.MULTILINE):
            raise Miss(f"{finish.name}: corner {corner} was not timed")

    corners = corner_slacks(reports / "6_corner_timing.rpt")

    drc = reports / "5_route_drc.rpt"
    if not drc.is_file():
        raise Miss(f"missing {drc}")
    drc_lines = [line for line in drc.read_text().splitlines() if line.strip()]

    routed = reports / "6_route_check.rpt"
    if not routed.is_file():
        raise Miss(f"missing {routed}")
    route_text = routed.read_text()
    nets = line_value(route_text, r"^nets (\S+)$", routed)
    unrouted = line_value(route_text, r"^unrouted (\S+)$", routed)

    setup = final["finish__timing__setup__ws"]
    hold = final["finish__timing__hold__ws"]
    if setup < 0 or worst_setup < 0:
        misses.append(f"setup slack {min(setup, worst_setup)}")
    if hold < 0:
        misses.append(f"hold slack {hold}")
    for (corner, kind), slack in corners.items():
        if slack < 0:
            misses.append(f"{kind} slack {slack} at {corner}")
    if setup_count or hold_count or final["finish__timing__drv__setup_violation_count"] \
            or final["finish__timing__drv__hold_violation_count"]:
        misses.append(f"{setup_count:.0f} setup and {hold_count:.0f} hold violations")
    if route["detailedroute__route__drc_errors"] or drc_lines:
        misses.append(f"{route['detailedroute__route__drc_errors']:.0f} router DRC violations "
                      f"({len(drc_lines)} lines in {drc.name})")
    if nets <= 0:
        misses.append("no routed nets counted")
    if unrouted:
        misses.append(f"{unrouted:.0f} unrouted nets")

    by_corner = ", ".join(f"{corner} setup {corners[(corner, 'setup')]:.1f} hold "
                          f"{corners[(corner, 'hold')]:.1f}" for corner in CORNERS)
    summary = (f"{name}: setup {setup:.1f} ps, hold {hold:.1f} ps ({by_corner}), "
               f"{route['detailedroute__route__drc_errors']:.0f} DRC, {unrouted:.0f} of "
               f"{nets:.0f} nets unrouted, {final['finish__design__instance__count']:.0f} "
               f"instances, {final['finish__design__instance__area']:.0f} um2")
    return summary, misses


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    work, unit, build = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    try:
        summary, misses = check(work, unit, build)
    except Miss as miss:
        print(f"FAIL {unit}_{build}: {miss}")
        return 1
    if misses:
        print(f"FAIL {summary}: " + ", ".join(misses))
        return 1
    print(f"PASS {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
