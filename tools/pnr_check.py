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
SETUP_CHECK = re.compile(r"^check_setup (clean|findings)$")
DELAY_GAPS = re.compile(r"^port delays missing ([0-9]+)$")
DELAY_GAP = re.compile(r"^port \S+: no (min|max) (input|output) delay for (rise|fall)$")
GAPS_LISTED = 20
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
            if current in sections:
                fail(f"{path}:{number}: section '{current}' a second time")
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
    constraint_lines = [(number, line) for number, line in sections["constraints"] if line]
    if len(constraint_lines) < 3:
        fail(f"{signoff}: constraints section cut short")
    (setup_number, setup_line), (gaps_number, gaps_line) = constraint_lines[:2]
    setup = SETUP_CHECK.match(setup_line)
    if not setup:
        fail(f"{signoff}:{setup_number}: unparsed line: {setup_line}")
    gaps = DELAY_GAPS.match(gaps_line)
    if not gaps:
        fail(f"{signoff}:{gaps_number}: unparsed line: {gaps_line}")
    gap_count = int(gaps.group(1))
    listed = constraint_lines[2:-1]
    for number, line in listed:
        if not DELAY_GAP.match(line):
            fail(f"{signoff}:{number}: unparsed line: {line}")
    if len(listed) != min(gap_count, GAPS_LISTED):
        fail(f"{signoff}: {len(listed)} port delay gaps listed of {gap_count}")
    verdict_number, verdict = constraint_lines[-1]
    if verdict not in ("constraints complete", "constraints incomplete"):
        fail(f"{signoff}:{verdict_number}: unparsed line: {verdict}")
    constrained = setup.group(1) == "clean" and gap_count == 0
    if constrained != (verdict == "constraints complete"):
        fail(f"{signoff}:{verdict_number}: verdict disagrees with the lines above it")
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
        problems.append("constraints incomplete: a port without its minimum or maximum delay "
                        "(sign-off report), or an unconstrained endpoint, unclocked register "
                        "or loop (check_setup in the layout log)")
    if counts["unrouted nets"]:
        problems.append(f"{counts['unrouted nets']} unrouted nets")
    if seconds == "?":
        problems.append(f"no run time in {seconds_file}")
    for problem in problems:
        print(f"signoff: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
