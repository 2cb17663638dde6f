#!/usr/bin/env python3
"""Prints the figures of a finished layout and checks them against the sign-off limits."""

import argparse
import math
import re
import sys
from pathlib import Path

GROUP = re.compile(r"^(max_delay/setup|min_delay/hold) group (.+)$")
HEADING = re.compile(r"^(Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")
ROW = re.compile(r"^(\S+) \(([^)]+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
CELLS = re.compile(r"cells (\d+)")
AREA = re.compile(r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.")
UNROUTED = re.compile(r"unrouted nets (\d+)")
PORTS = re.compile(r"ports (\d+) with min (\d+) with max (\d+)")
MISSING = re.compile(r"missing (min|max) (\S+)")
NO_PATHS = "No paths found."


class ReportError(Exception):
    pass


def read_sections(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    sections = {}
    title = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("== "):
            title = line[3:].strip()
            if title in sections:
                raise ReportError(f"{path}:{number}: section '{title}' twice")
            sections[title] = []
        elif title is None:
            if line.strip():
                raise ReportError(f"{path}:{number}: text before the first section")
        else:
            sections[title].append((number, line.strip()))
    if "end" not in sections:
        raise ReportError(f"{path}: cut short, no end section")
    return sections


def section(sections, path, title):
    if title not in sections:
        raise ReportError(f"{path}: section '{title}' missing")
    return [(number, line) for number, line in sections[title] if line]


def single(sections, path, title, pattern):
    lines = section(sections, path, title)
    if len(lines) != 1:
        raise ReportError(f"{path}: section '{title}' holds {len(lines)} lines, not one")
    number, line = lines[0]
    match = pattern.fullmatch(line)
    if not match:
        raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return match


def slacks(sections, path, title):
    """Slack of every row of one report_checks section in end format."""
    lines = section(sections, path, title)
    if len(lines) == 1 and lines[0][1] == NO_PATHS:
        return []
    values = []
    group = None
    for number, line in lines:
        match = GROUP.match(line)
        if match:
            group = match.group(2)
            continue
        if HEADING.match(line):
            continue
        match = ROW.match(line)
        if not match or group is None:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        slack = float(match.group(5))
        if (slack < 0) != (match.group(6) == "VIOLATED"):
            raise ReportError(f"{path}:{number}: slack and verdict disagree")
        values.append(slack)
    if not values:
        raise ReportError(f"{path}: section '{title}' holds no path")
    return values


def port_delays(sections, path):
    """Ports without a minimum or a maximum delay, by kind."""
    title = "port delays"
    lines = section(sections, path, title)
    if not lines:
        raise ReportError(f"{path}: section '{title}' is empty")
    number, line = lines[0]
    match = PORTS.fullmatch(line)
    if not match:
        raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    ports, with_min, with_max = (int(value) for value in match.groups())
    missing = {"min": [], "max": []}
    for number, line in lines[1:]:
        match = MISSING.fullmatch(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        missing[match.group(1)].append(match.group(2))
    if ports == 0:
        raise ReportError(f"{path}: section '{title}' counts no port")
    if len(missing["min"]) != ports - with_min or len(missing["max"]) != ports - with_max:
        raise ReportError(f"{path}: section '{title}' lists other ports than it counts")
    return ports, missing


def drc_count(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type:"))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="report folder of the layout")
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--clocks", nargs="+", required=True)
    args = parser.parse_args()

    signoff = args.reports / "6_signoff.rpt"
    failures = []
    try:
        sections = read_sections(signoff)
        cells = int(single(sections, signoff, "cells", CELLS).group(1))
        area_match = single(sections, signoff, "area", AREA)
        area, utilization = float(area_match.group(1)), float(area_match.group(2))
        unrouted = int(single(sections, signoff, "routing", UNROUTED).group(1))
        drc = drc_count(args.reports / "5_route_drc.rpt")
        ports, missing = port_delays(sections, signoff)

        print(f"cells {cells:,}")
        print(f"area {area:,.0f} um^2")
        print(f"utilization {utilization:.0f}%")
        print(f"unrouted nets {unrouted}")
        print(f"router DRC violations {drc}")
        for kind in ("min", "max"):
            print(f"ports with a {kind} delay {ports - len(missing[kind]):,} of {ports:,}")
        print()
        print(f"{'corner':<7}{'clock':<7}{'setup WNS':>11}{'setup TNS':>12}{'hold WNS':>11}{'hold TNS':>11}")
        for corner in args.corners:
            for clock in args.clocks:
                figures = {}
                for kind in ("setup", "hold"):
                    prefix = f"corner {corner} clock {clock} {kind}"
                    worst = slacks(sections, signoff, f"{prefix} worst")
                    failing = slacks(sections, signoff, f"{prefix} failing")
                    if any(value > 0 for value in failing):
                        raise ReportError(f"{signoff}: a passing end among the failing of {prefix}")
                    if not worst:
                        raise ReportError(f"{signoff}: no timed path in {prefix}")
                    figures[kind] = (min(worst), math.fsum(value for value in failing if value < 0))
                    if figures[kind][0] < 0:
                        failures.append(f"negative {kind} slack at {corner} on {clock}")
                setup, hold = figures["setup"], figures["hold"]
                print(f"{corner:<7}{clock:<7}{setup[0]:>11.1f}{setup[1]:>12.1f}{hold[0]:>11.1f}{hold[1]:>11.1f}")
    except (ReportError, ValueError) as error:
        print(f"read_reports: {error}", file=sys.stderr)
        return 1

    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    for kind, names in missing.items():
        if names:
            failures.append(f"{len(names)} ports without a {kind} delay, such as {', '.join(names[:4])}")
    print()
    for failure in failures:
        print(f"FAIL: {failure}")
    print("layout fails" if failures else "layout passes")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
