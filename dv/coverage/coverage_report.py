#!/usr/bin/env python3
"""Merges the coverage runs' data and checks it against the aim.

  coverage_report.py merge --data DIR --out DIR --rtl DIR --exclusions FILE
                           [--files PATTERN] --covers MODULE... -- RUN...
  coverage_report.py check lines|branches|points --out DIR
"""

import argparse
import fnmatch
import glob
import json
import os
import re
import shutil
import subprocess
import sys

AIM_PERCENT = 90.0

# keys and values of a point are separated by these bytes in the data file
KEY_START = "\x01"
VALUE_START = "\x02"
POINT_LINE = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")


class ReportError(Exception):
    pass


def parse_point(key):
    fields = {}
    for item in key.split(KEY_START)[1:]:
        if VALUE_START not in item:
            raise ReportError(f"point key without a value: {item!r}")
        name, value = item.split(VALUE_START, 1)
        fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if line.startswith("#") or not line:
                continue
            match = POINT_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line: {line[:120]!r}")
            fields = parse_point(match["key"])
            fields["count"] = int(match["count"])
            points.append(fields)
    return points


def source_lines(point):
    """Lines a line or branch point stands for: its S ranges, else its own line."""
    spec = point.get("S", "")
    if not spec:
        return {int(point["l"])}
    lines = set()
    for part in spec.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# exclusions

def function_lines(path, name):
    """First and last line of a function, found in the source so that the
    exclusion follows the function when lines above it change."""
    with open(path, encoding="utf-8") as source:
        text = source.read().splitlines()
    start = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
    for number, line in enumerate(text, 1):
        if start.search(line):
            for end, later in enumerate(text[number - 1:], number):
                if re.match(r"\s*endfunction\b", later):
                    return number, end
    raise ReportError(f"no function {name} in {path}")


def checker_lines(path):
    """Line ranges of the file's `ifndef SYNTHESIS blocks."""
    with open(path, encoding="utf-8") as source:
        text = source.read().splitlines()
    ranges = []
    first = None
    for number, line in enumerate(text, 1):
        if re.match(r"\s*`ifndef\s+SYNTHESIS\b", line):
            first = number
        elif first and re.match(r"\s*`(endif|else)\b", line):
            ranges.append((first, number))
            first = None
    if not ranges:
        raise ReportError(f"no `ifndef SYNTHESIS block in {path}")
    return ranges


def read_exclusions(path):
    """Each line: file PATH REASON, lines PATH FIRST[-LAST] REASON,
    function PATH NAME REASON, checkers PATH REASON, or point NAME REASON."""
    rules = []
    with open(path, encoding="utf-8") as rules_file:
        for number, line in enumerate(rules_file, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split()
            kind = words[0]
            need = {"file": 3, "point": 3, "lines": 4, "function": 4, "checkers": 3}.get(kind)
            if need is None or len(words) < need:
                raise ReportError(f"{path}:{number}: unparsed exclusion: {text}")
            rule = {"kind": kind, "where": f"{path}:{number}", "used": False}
            if kind == "lines":
                match = re.fullmatch(r"(\d+)(?:-(\d+))?", words[2])
                if not match:
                    raise ReportError(f"{path}:{number}: bad line range {words[2]}")
                rule["file"] = os.path.normpath(words[1])
                rule["first"] = int(match[1])
                rule["last"] = int(match[2] or match[1])
                rule["reason"] = " ".join(words[3:])
            elif kind == "checkers":
                for first, last in checker_lines(words[1]):
                    rules.append({"kind": "lines", "where": f"{path}:{number}", "used": False,
                                  "file": os.path.normpath(words[1]), "first": first,
                                  "last": last, "reason": " ".join(words[2:])})
                continue
            elif kind == "function":
                rule["kind"] = "lines"
                rule["file"] = os.path.normpath(words[1])
                rule["first"], rule["last"] = function_lines(words[1], words[2])
                rule["reason"] = " ".join(words[3:])
            else:
                rule["target"] = os.path.normpath(words[1]) if kind == "file" else words[1]
                rule["reason"] = " ".join(words[2:])
            rules.append(rule)
    return rules


def line_excluded(rules, path, line):
    for rule in rules:
        if rule["kind"] == "file" and rule["target"] == path:
            rule["used"] = True
            return True
        if rule["kind"] == "lines" and rule["file"] == path and rule["first"] <= line <= rule["last"]:
            rule["used"] = True
            return True
    return False


def point_exclusion(rules, name):
    for rule in rules:
        if rule["kind"] == "point" and rule["target"] == name:
            rule["used"] = True
            return rule
    return None


# merge

def rtl_path(raw, rtl_dir, pattern):
    """Repository path of an RTL source that the report counts, or None for
    testbench and generated files and for sources outside the pattern."""
    full = os.path.realpath(raw)
    if os.path.dirname(full) != rtl_dir or not full.endswith(".sv"):
        return None
    if not fnmatch.fnmatch(os.path.basename(full), pattern):
        return None
    return os.path.relpath(full)


def cover_name(point):
    """Report name of a cover property or covergroup bin."""
    stem = os.path.splitext(os.path.basename(point["f"]))[0]
    if point.get("t") == "covergroup":
        return f"{stem}.{point['h']}"
    return f"{stem}.{point['h'].rsplit('.', 1)[-1]}"


def merge(args):
    rtl_dir = os.path.realpath(args.rtl)
    cover_modules = {os.path.realpath(module) for module in args.covers}
    for module in sorted(cover_modules):
        if not os.path.exists(module):
            raise ReportError(f"no cover module {module}")
    shutil.rmtree(args.out, ignore_errors=True)
    os.makedirs(args.out)

    # one or more data files per run
    files = []
    missing = []
    for run in args.runs:
        found = sorted(glob.glob(os.path.join(args.data, f"{run}.*.dat")))
        if not found:
            missing.append(run)
        files.extend(found)
    if missing:
        raise ReportError("no coverage data from: " + " ".join(missing))

    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    annotated = os.path.join(args.out, "annotated")
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-all", merged],
                   check=True, stdout=subprocess.DEVNULL)

    rules = read_exclusions(args.exclusions)
    lines = {}      # path -> line -> hit
    branches = {}   # path -> (line, column, arm) -> hit
    covers = {}     # name -> [count, instances, instances hit]
    for point in read_points(merged):
        kind = point.get("t", "")
        if kind in ("line", "branch"):
            path = rtl_path(point["f"], rtl_dir, args.files)
            if path is None:
                continue
            hit = point["count"] > 0
            per_line = lines.setdefault(path, {})
            for line in source_lines(point):
                if not line_excluded(rules, path, line):
                    per_line[line] = per_line.get(line, False) or hit
            if kind == "branch" and not line_excluded(rules, path, int(point["l"])):
                arm = (int(point["l"]), int(point.get("n", 0)), point.get("o", ""))
                arms = branches.setdefault(path, {})
                arms[arm] = arms.get(arm, False) or hit
        elif kind in ("user", "covergroup"):
            source = os.path.realpath(point["f"])
            if source not in cover_modules and rtl_path(source, rtl_dir, args.files) is None:
                continue
            entry = covers.setdefault(cover_name(point), [0, 0, 0])
            entry[0] += point["count"]
            entry[1] += 1
            entry[2] += 1 if point["count"] > 0 else 0
        else:
            raise ReportError(f"unexpected point type {kind!r} in {point.get('f')}")

    # every cover module must have reached the data
    for module in sorted(cover_modules):
        stem = os.path.splitext(os.path.basename(module))[0]
        if not any(name.startswith(stem + ".") for name in covers):
            raise ReportError(f"no cover point of {stem} in the data")

    summary = {"modules": [], "covers": []}
    total = [0, 0, 0, 0]
    for path in sorted(set(lines) | set(branches)):
        line_hits = lines.get(path, {})
        arm_hits = branches.get(path, {})
        row = {
            "module": os.path.splitext(os.path.basename(path))[0],
            "lines": [sum(line_hits.values()), len(line_hits)],
            "branches": [sum(arm_hits.values()), len(arm_hits)],
            "missed_lines": sorted(line for line, hit in line_hits.items() if not hit),
            "missed_branches": sorted(f"{line}:{arm}" for (line, _, arm), hit in arm_hits.items()
                                      if not hit),
        }
        summary["modules"].append(row)
        total = [a + b for a, b in zip(total, row["lines"] + row["branches"])]
    summary["total"] = {"lines": total[:2], "branches": total[2:]}

    for name in sorted(covers):
        count, instances, hit = covers[name]
        rule = point_exclusion(rules, name) if count == 0 else None
        summary["covers"].append({
            "name": name, "count": count, "instances": instances, "instances_hit": hit,
            "excluded": rule["reason"] if rule else None,
        })

    used = {rule["where"] for rule in rules if rule["used"]}
    stale = sorted({rule["where"] for rule in rules} - used)
    if stale:
        raise ReportError("exclusions that match nothing: " + " ".join(stale))

    with open(os.path.join(args.out, "summary.json"), "w", encoding="utf-8") as out:
        json.dump(summary, out, indent=1)
    text = format_summary(summary)
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as out:
        out.write(text)
    print(text, end="")
    print(f"data files: {len(files)}, annotated sources in {annotated}")


def percent(pair):
    hit, count = pair
    return 100.0 * hit / count if count else 100.0


def format_summary(summary):
    rows = ["module                     lines              branches"]
    for row in summary["modules"] + [dict(module="total", **summary["total"])]:
        rows.append("{:<24} {:>6}/{:<6} {:5.1f}%  {:>6}/{:<6} {:5.1f}%".format(
            row["module"], *row["lines"], percent(row["lines"]), *row["branches"],
            percent(row["branches"])))
    rows.append("")
    rows.append("cover point                                          count  instances hit")
    for cover in summary["covers"]:
        state = "hit" if cover["count"] else ("excluded" if cover["excluded"] else "MISSED")
        rows.append("{:<52} {:>6}  {}/{}  {}".format(
            cover["name"], cover["count"], cover["instances_hit"], cover["instances"], state))
    return "\n".join(rows) + "\n"


# checks

def check(args):
    path = os.path.join(args.out, "summary.json")
    if not os.path.exists(path):
        raise ReportError(f"missing {path}: the merge did not run or failed")
    with open(path, encoding="utf-8") as source:
        summary = json.load(source)
    if args.figure in ("lines", "branches"):
        figure = summary["total"][args.figure]
        value = percent(figure)
        print(f"{args.figure}: {figure[0]} of {figure[1]}, {value:.1f}% (aim {AIM_PERCENT:.0f}%)")
        if figure[1] == 0:
            raise ReportError(f"no {args.figure} in the data")
        for row in summary["modules"]:
            print("  {:<24} {:5.1f}%".format(row["module"], percent(row[args.figure])))
        return value >= AIM_PERCENT
    missed = [c["name"] for c in summary["covers"] if c["count"] == 0 and not c["excluded"]]
    excluded = [c for c in summary["covers"] if c["count"] == 0 and c["excluded"]]
    print(f"cover points: {len(summary['covers'])}, missed {len(missed)}, excluded {len(excluded)}")
    for cover in excluded:
        print(f"  excluded {cover['name']}: {cover['excluded']}")
    for name in missed:
        print(f"  missed {name}")
    return not missed and bool(summary["covers"])


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    merge_args = commands.add_parser("merge")
    merge_args.add_argument("--data", required=True)
    merge_args.add_argument("--out", required=True)
    merge_args.add_argument("--rtl", required=True)
    merge_args.add_argument("--exclusions", required=True)
    merge_args.add_argument("--files", default="*.sv",
                            help="RTL file names counted, as a shell pattern")
    merge_args.add_argument("--covers", nargs="+", required=True,
                            help="cover modules whose points the report holds")
    merge_args.add_argument("runs", nargs="+")
    check_args = commands.add_parser("check")
    check_args.add_argument("figure", choices=["lines", "branches", "points"])
    check_args.add_argument("--out", required=True)
    args = parser.parse_args()
    try:
        if args.command == "merge":
            merge(args)
            return 0
        return 0 if check(args) else 1
    except (ReportError, OSError, subprocess.CalledProcessError, KeyError, ValueError) as error:
        print(f"error: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
