#!/usr/bin/env python3
"""Sign-off check of one laypnr layout under the stock flow."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# Lines of report_checks -format slack_only and -format end
SKIPPED = [
    re.compile(r"^$"),
    re.compile(r"^-+$"),
    re.compile(r"^Group\s+Slack$"),
    re.compile(r"^\s+Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^No paths found\.$"),
    re.compile(r"^(max|min)_delay/(setup|hold) group \S+$"),
]
GROUP_SLACK = re.compile(r"^(\S+)\s+(-?[0-9.]+)$")
ENDPOINT = re.compile(r"^(\S+)(?: \(\S+\))?\s+-?[0-9.]+\s+-?[0-9.]+\s+(-?[0-9.]+) \((MET|VIOLATED)\)$")
COUNT = re.compile(r"^(signal nets|unrouted nets|cells) ([0-9]+)$")
ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)\.")


def fail(message):
    print(f"signoff: {message}")
    sys.exit(1)


def read_sections(path):
    if not path.is_file():
        fail(f"missing report {path}")
    sections = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("== "):
            current = line[3:]
            sections[current] = []
        elif current is None:
            fail(f"{path}:{number}: text before the first section")
        else:
            sections[current].append((number, line.rstrip()))
    return sections


def parse_worst(path, lines):
    worst = None
    for number, line in lines:
        if any(pattern.match(line) for pattern in SKIPPED):
            continue
        match = GROUP_SLACK.match(line)
        if not match:
            fail(f"{path}:{number}: unparsed line: {line}")
        slack = float(match.group(2))
        worst = slack if worst is None else min(worst, slack)
    return worst


def parse_failing(path, lines):
    total = 0.0
    for number, line in lines:
        if any(pattern.match(line) for pattern in SKIPPED):
            continue
        match = ENDPOINT.match(line)
        if not match:
            fail(f"{path}:{number}: unparsed line: {line}")
        slack = float(match.group(2))
        if slack < 0:
            total += slack
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--size", default="whole")
    parser.add_argument("--table", type=Path)
    args = parser.parse_args()

    layout = args.work / "layout"
    reports = layout / "reports" / "asap7" / args.unit / "base"
    logs = layout / "logs" / "asap7" / args.unit / "base"

    # Timing by corner
    signoff = reports / "6_signoff.rpt"
    sections = read_sections(signoff)
    timing = {}
    for corner in CORNERS:
        for check in CHECKS:
            for part in ("worst", "failing"):
                if f"{corner} {check} {part}" not in sections:
                    fail(f"{signoff}: no section '{corner} {check} {part}'")
            worst = parse_worst(signoff, sections[f"{corner} {check} worst"])
            if worst is None:
                fail(f"{signoff}: no timed path for {corner} {check}")
            tns = parse_failing(signoff, sections[f"{corner} {check} failing"])
            timing[(corner, check)] = (worst, tns)

    counts = {}
    for title in ("nets", "cells"):
        if title not in sections:
            fail(f"{signoff}: no section '{title}'")
        for number, line in sections[title]:
            match = COUNT.match(line)
            if not match:
                fail(f"{signoff}:{number}: unparsed line: {line}")
            counts[match.group(1)] = int(match.group(2))
    for key in ("signal nets", "unrouted nets", "cells"):
        if key not in counts:
            fail(f"{signoff}: no line '{key}'")
    if "constraints" not in sections:
        fail(f"{signoff}: no section 'constraints'")
    constraint_lines = [line for _, line in sections["constraints"] if line]
    if constraint_lines not in (["constraints complete"], ["constraints incomplete"]):
        fail(f"{signoff}: unparsed constraints section: {constraint_lines}")
    constrained = constraint_lines == ["constraints complete"]
    if "end" not in sections:
        fail(f"{signoff}: cut short, no end section")

    # Router violations: the last count of the detailed router
    route_log = logs / "5_2_route.log"
    if not route_log.is_file():
        fail(f"missing router log {route_log}")
    violations = ROUTE_VIOLATIONS.findall(route_log.read_text())
    if not violations:
        fail(f"{route_log}: no violation count")
    drc = int(violations[-1])
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        fail(f"missing router DRC report {drc_report}")
    if drc == 0 and drc_report.stat().st_size > 0:
        fail(f"{drc_report}: not empty while the router counts no violation")

    seconds_file = layout / "layout_seconds"
    seconds = seconds_file.read_text().split()[-1] if seconds_file.is_file() else "?"

    row = [args.unit, args.size, str(counts["cells"])]
    for corner in CORNERS:
        for check in CHECKS:
            worst, tns = timing[(corner, check)]
            row += [f"{worst:.1f}", f"{tns:.1f}"]
    row += [str(drc), str(counts["unrouted nets"]), seconds]
    if args.table:
        args.table.write_text("\t".join(row) + "\n")
    print("\t".join(row))

    problems = []
    for (corner, check), (worst, _) in timing.items():
        if worst < 0:
            problems.append(f"{check} slack {worst:.1f} ps at {corner}")
    if drc:
        problems.append(f"{drc} router DRC violations")
    if not constrained:
        problems.append("ports without delays, unconstrained endpoints, unclocked registers or loops (layout log)")
    if counts["unrouted nets"]:
        problems.append(f"{counts['unrouted nets']} unrouted nets")
    if seconds == "?":
        problems.append(f"no run time in {seconds_file}")
    for problem in problems:
        print(f"signoff: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
