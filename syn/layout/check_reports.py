#!/usr/bin/env python3
"""Reads the layout flow's reports and fails on a missing report, an unparsed line or a miss."""

import argparse
import json
import re
import sys
from pathlib import Path

DESIGN = "ihp-sg13g2/imb_layout/base"
CORNERS = ("slow", "fast")


class Miss(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Miss(f"missing report {path}")
    return path.read_text(errors="replace")


def corner_slacks(path):
    """Worst slack of every path group, by corner and by max (setup) or min (hold)."""
    slacks = {}
    key = None
    for number, line in enumerate(read(path).splitlines(), 1):
        fields = line.split()
        if not fields or set(line.strip()) == {"-"} or fields == ["Group", "Slack"]:
            continue
        if fields[0] == "corner" and len(fields) == 3 and fields[2] in ("max", "min"):
            key = (fields[1], fields[2])
            slacks.setdefault(key, [])
        elif fields[:4] == ["recovery", "and", "removal", "checks"] and len(fields) == 5:
            slacks["recovery"] = fields[4]
        elif key and len(fields) == 2 and re.fullmatch(r"-?\d+(\.\d+)?", fields[1]):
            slacks[key].append(float(fields[1]))
        else:
            raise Miss(f"{path.name}:{number}: unparsed line: {line.strip()}")
    return slacks


def metrics(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError as error:
        raise Miss(f"{path.name}: not JSON ({error})")


def metric(table, name, path):
    if name not in table:
        raise Miss(f"{path.name}: no metric {name}")
    return table[name]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="WORK_HOME of the flow")
    args = parser.parse_args()
    reports = args.work / "reports" / DESIGN
    logs = args.work / "logs" / DESIGN
    figures = []
    misses = []

    try:
        slack_path = reports / "6_corner_slack.rpt"
        slacks = corner_slacks(slack_path)
        if slacks.get("recovery") != "1":
            raise Miss(f"{slack_path.name}: recovery and removal checks were not on at sign-off")
        for corner in CORNERS:
            for delay, check in (("max", "setup"), ("min", "hold")):
                values = slacks.get((corner, delay))
                if not values:
                    raise Miss(f"{slack_path.name}: no {check} slack at the {corner} corner")
                worst = min(values)
                figures.append(f"{check} slack at {corner}: {worst:.3f} ns")
                if worst < 0:
                    misses.append(f"negative {check} slack at the {corner} corner: {worst:.3f} ns")
        wiring_path = reports / "5_wiring.rpt"
        lines = read(wiring_path).split("\n")
        found = re.fullmatch(r"wiring faults (\d+)", lines[0].strip())
        if not found or any(line.strip() for line in lines[1:]):
            raise Miss(f"{wiring_path.name}: unparsed report")
        faults = int(found.group(1))
        figures.append(f"open or broken signal wires: {faults}")
        if faults:
            misses.append(f"{faults} open or broken signal wires")

        route_path = logs / "5_2_route.json"
        route = metrics(route_path)
        drc = metric(route, "detailedroute__route__drc_errors", route_path)
        figures.append(f"router DRC violations: {drc}")
        if drc:
            misses.append(f"{drc} router DRC violations")

        finish_path = logs / "6_report.json"
        finish = metrics(finish_path)
        cells = metric(finish, "finish__design__instance__count__stdcell", finish_path)
        macros = metric(finish, "finish__design__instance__count__macros", finish_path)
        area = metric(finish, "finish__design__instance__area", finish_path)
        core = metric(finish, "finish__design__core__area", finish_path)
        utilization = metric(finish, "finish__design__instance__utilization", finish_path)
        figures.append(f"standard cells: {cells}, macros: {macros}")
        figures.append(f"cell area: {area / 1e6:.3f} mm2 in a core of {core / 1e6:.3f} mm2, "
                       f"utilization {100 * utilization:.1f}%")
    except Miss as error:
        misses.append(str(error))

    for line in figures:
        print(line)
    for line in misses:
        print(f"MISS {line}")
    print("layout checks " + ("failed" if misses else "passed"))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
