#!/usr/bin/env python3
"""Line and branch coverage of rtl/*.v from a Verilator coverage file.

Points are read from the file written by verilator_coverage --write. A point is
identified by file, line, column and kind; the instances of one point are
merged, and a point is hit when any instance counted it.

  line    every point of type line: statement blocks (block) and the arms of
          if/else-if chains and case items (if, elsif, else, case)
  branch  every arm of a decision: points of type branch (if and else of an
          if, also the implicit else; cond_then and cond_else of ?:) and the
          line points of the arms (if, elsif, else, case)
  cover   points of type user: cover properties and covergroup bins, by
          source line
"""

import argparse
import collections
import os
import re
import sys

ARMS = {"if", "elsif", "else", "case"}


def read_points(path):
    points = collections.defaultdict(int)
    users = collections.defaultdict(int)
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)\s*$", line)
            if not match:
                sys.exit(f"{path}:{number}: line not understood")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            count = int(match.group(2))
            kind = fields.get("t", "")
            if kind == "user":
                users[(fields["f"], int(fields["l"]))] += count
                continue
            if kind not in ("line", "branch"):
                continue
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
            points[key] += count
    return points, users


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 2)
            if len(words) < 3 or not words[1].isdigit():
                sys.exit(f"{path}:{number}: expected 'file line reason'")
            exclusions.append((words[0], int(words[1]), words[2], number))
    return exclusions


def pragma_regions(root):
    """Source lines between coverage_off and coverage_on pragmas in rtl/."""
    regions = []
    for name in sorted(os.listdir(os.path.join(root, "rtl"))):
        if not name.endswith(".v"):
            continue
        start = None
        with open(os.path.join(root, "rtl", name)) as handle:
            for number, line in enumerate(handle, 1):
                if re.search(r"verilator\s+coverage_off", line):
                    start = number
                elif re.search(r"verilator\s+coverage_on", line) and start:
                    regions.append((f"rtl/{name}", start, number))
                    start = None
    return regions


def source_line(root, path, line):
    try:
        with open(os.path.join(root, path)) as handle:
            return handle.readlines()[line - 1].strip()
    except (OSError, IndexError):
        return ""


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--missed", help="file to list the points not hit")
    args = parser.parse_args()

    if not os.path.exists(args.data):
        sys.exit(f"no coverage data: {args.data}")
    points, users = read_points(args.data)
    exclusions = read_exclusions(args.exclusions)
    rtl = {key: count for key, count in points.items()
           if key[0].startswith("rtl/") and key[0].endswith(".v")}
    if not rtl:
        sys.exit("no coverage point of rtl/*.v in " + args.data)

    status = 0
    excluded = set()
    print("exclusions (dv/coverage/exclusions.txt):")
    for path, line, reason, number in exclusions:
        matched = [key for key in rtl if key[0] == path and key[1] == line]
        if not matched:
            print(f"  ERROR line {number}: no coverage point at {path}:{line}")
            status = 1
            continue
        if any(rtl[key] for key in matched):
            print(f"  ERROR line {number}: {path}:{line} is excluded but was hit")
            status = 1
        excluded.update(matched)
        print(f"  {path}:{line}  {len(matched)} points  {reason}")
    print("exclusions by coverage_off pragma in the RTL (no point is made):")
    for path, first, last in pragma_regions(args.root):
        print(f"  {path}:{first}-{last}")

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for key, count in sorted(rtl.items()):
        if key in excluded:
            continue
        path, line, column, kind, comment = key
        row = table[path]
        if kind == "line":
            row[1] += 1
            row[0] += count > 0
        if kind == "branch" or comment in ARMS:
            row[3] += 1
            row[2] += count > 0
        if count == 0:
            missed.append(f"{path}:{line}:{column} {kind} {comment}")

    print()
    print(f"{'file':32} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    totals = [0, 0, 0, 0]
    for path in sorted(table):
        row = table[path]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{path:32} {row[0]:6d}/{row[1]:<6d} {percent(row[0], row[1])} "
              f"{row[2]:6d}/{row[3]:<6d} {percent(row[2], row[3])}")
    print(f"{'total':32} {totals[0]:6d}/{totals[1]:<6d} {percent(totals[0], totals[1])} "
          f"{totals[2]:6d}/{totals[3]:<6d} {percent(totals[2], totals[3])}")

    if users:
        print()
        print("cover points, times hit over all runs:")
        for (path, line), count in sorted(users.items()):
            print(f"  {count:10d}  {path}:{line}  {source_line(args.root, path, line)}")
        never = sum(1 for count in users.values() if count == 0)
        print(f"  {len(users) - never} of {len(users)} cover points hit")

    if args.missed:
        with open(args.missed, "w") as handle:
            handle.write("\n".join(missed) + "\n")

    line_rate = 100.0 * totals[0] / totals[1] if totals[1] else 0.0
    branch_rate = 100.0 * totals[2] / totals[3] if totals[3] else 0.0
    below = [f"{path} ({percent(row[0], row[1]).strip()}% lines, {percent(row[2], row[3]).strip()}% branches)"
             for path, row in sorted(table.items())
             if (row[1] and 100.0 * row[0] / row[1] < args.limit) or (row[3] and 100.0 * row[2] / row[3] < args.limit)]
    if below:
        print()
        print(f"files below {args.limit:.0f}% of lines or of branches:")
        for entry in below:
            print(f"  {entry}")
    print()
    if line_rate < args.limit or branch_rate < args.limit:
        print(f"COVERAGE BELOW {args.limit:.0f}%: lines {line_rate:.1f}%, branches {branch_rate:.1f}%")
        status = 1
    else:
        print(f"coverage met: lines {line_rate:.1f}%, branches {branch_rate:.1f}%")
    return status


if __name__ == "__main__":
    sys.exit(main())
