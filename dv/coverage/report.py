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
  cover   cover properties (points of type user), named checker.label after
          the file of the checker, and covergroup bins, named
          covergroup.coverpoint.bin

The test plan names cover points in a table whose first column is headed
"Cover point". Each must be in the data and hit, unless the exclusions list
it as not reached, with the reason; a name that stands for several points (a
coverpoint with its bins) is hit when every one is.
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
                stem = os.path.splitext(os.path.basename(fields["f"]))[0]
                users[f"{stem}.{fields.get('o', '')}"] += count
                continue
            if kind == "covergroup":
                users[fields["h"]] += count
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
            if len(words) == 3 and words[0] == "cover":
                exclusions.append(("cover", words[1], words[2], number))
                continue
            match = re.fullmatch(r"(\d+)(?::(\d+))?", words[1]) if len(words) == 3 else None
            if not match:
                sys.exit(f"{path}:{number}: expected 'file line[:column] reason' or 'cover name reason'")
            column = int(match.group(2)) if match.group(2) else None
            exclusions.append((words[0], (int(match.group(1)), column), words[2], number))
    return exclusions


def pragma_regions(root):
    """Source lines between coverage_off and coverage_on pragmas in rtl/, with the comment that opens
    the region, if any."""
    regions = []
    for name in sorted(os.listdir(os.path.join(root, "rtl"))):
        if not name.endswith(".v"):
            continue
        start, reason = None, ""
        with open(os.path.join(root, "rtl", name)) as handle:
            for number, line in enumerate(handle, 1):
                if re.search(r"verilator\s+coverage_off", line):
                    start, reason = number, ""
                elif re.search(r"verilator\s+coverage_on", line) and start:
                    regions.append((f"rtl/{name}", start, number, reason))
                    start = None
                elif start and number == start + 1 and line.strip().startswith("//"):
                    reason = line.strip()[2:].strip()
    return regions


def plan_cover_points(path):
    """Names in the first column of the test plan's tables headed "Cover point"."""
    names = []
    in_table = False
    with open(path) as handle:
        for line in handle:
            if re.match(r"\s*\* - Cover point\s*$", line):
                in_table = True
                continue
            if in_table and line.strip() and not line[0].isspace():
                in_table = False
            match = re.match(r"\s*\* - ``([^`]+)``", line)
            if in_table and match:
                names.append(match.group(1))
    return names


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--missed", help="file to list the points not hit")
    parser.add_argument("--plan", help="test plan whose named cover points must be hit")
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
    regions = pragma_regions(args.root)
    region_starts = {(path, first) for path, first, _, _ in regions}
    region_reasons = {}
    unreached = {}
    for path, place, reason, number in exclusions:
        if path == "cover":
            unreached[place] = (reason, number)
            continue
        line, column = place
        where = f"{path}:{line}" if column is None else f"{path}:{line}:{column}"
        if column is None and (path, line) in region_starts:
            region_reasons[(path, line)] = reason
            continue
        matched = [key for key in rtl
                   if key[0] == path and key[1] == line and (column is None or key[2] == column)]
        if not matched:
            print(f"  ERROR line {number}: no coverage point at {where}")
            status = 1
            continue
        if any(rtl[key] for key in matched):
            print(f"  ERROR line {number}: {where} is excluded but was hit")
            status = 1
        excluded.update(matched)
        print(f"  {where}  {len(matched)} points  {reason}")
    print("exclusions by coverage_off pragma in the RTL (no point is made):")
    for path, first, last, comment in regions:
        reason = comment or region_reasons.get((path, first), "")
        if reason:
            print(f"  {path}:{first}-{last}  {reason}")
        else:
            print(f"  ERROR {path}:{first}-{last} gives no reason, in a comment below the pragma or in {args.exclusions}")
            status = 1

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

    print()
    print("cover points, times hit over all runs (* named in the test plan):")
    planned = plan_cover_points(args.plan) if args.plan else []
    covered = set()
    for name in planned:
        covered.update(key for key in users if key == name or key.startswith(name + "."))
    for name, count in sorted(users.items()):
        print(f"  {count:10d} {'*' if name in covered else ' '} {name}")
    never = sum(1 for count in users.values() if count == 0)
    print(f"  {len(users) - never} of {len(users)} cover points hit")
    if args.plan:
        missing, excused = [], []
        for name in planned:
            members = [key for key in users if key == name or key.startswith(name + ".")]
            hit = bool(members) and all(users[key] for key in members)
            if name in unreached:
                if hit:
                    missing.append(f"{name} (hit, but line {unreached[name][1]} of {args.exclusions} says it is not)")
                else:
                    excused.append(f"{name}: {unreached[name][0]}")
            elif not members:
                missing.append(f"{name} (not in the coverage data)")
            elif not hit:
                missing.append(f"{name} (never hit)")
        for name, (_, number) in sorted(unreached.items()):
            if name not in planned:
                missing.append(f"{name} (line {number} of {args.exclusions} names no cover point of the plan)")
        print(f"  {len(planned) - len(missing) - len(excused)} of {len(planned)} cover points of {args.plan} hit")
        for entry in excused:
            print(f"  not reached, listed in {args.exclusions}: {entry}")
        for entry in missing:
            print(f"  ERROR cover point of the test plan: {entry}")
        if not planned:
            print(f"  ERROR no cover point named in {args.plan}")
        if missing or not planned:
            status = 1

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
