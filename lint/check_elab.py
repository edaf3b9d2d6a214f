#!/usr/bin/env python3
import argparse
import os
import re
import sys


def read_waivers(path):
    waivers = []
    problems = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 3)
            if len(words) < 4:
                problems.append(f"{path}:{number}: expected 'code file register reason'")
                continue
            code, file_name, name, reason = words
            waivers.append({"code": code, "file": file_name, "name": name, "reason": reason,
                            "where": f"{path}:{number}", "used": 0})
    return waivers, problems


def read_log(path, patterns):
    warnings = []
    problems = []
    if not os.path.isfile(path):
        return warnings, [f"{path}: no log"]
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    if not any(patterns["quiet"].search(line) for line in lines):
        problems.append(f"{path}: no version line, so the log is not from the elaboration check")
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        if patterns["truncated"].search(line):
            problems.append(f"{path}:{number}: warnings left out of the log: {line.strip()}")
            continue
        match = patterns["warning"].search(line)
        if match:
            warnings.append({"code": match.group("code"), "file": match.group("file"),
                             "name": match.group("name"), "text": line.strip(),
                             "where": f"{path}:{number}"})
        elif not patterns["quiet"].search(line):
            problems.append(f"{path}:{number}: line not understood: {line.strip()}")
    return warnings, problems


def main():
    parser = argparse.ArgumentParser(description="Compare elaboration logs with the waiver list.")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--warning-pattern", required=True,
                        help="regular expression with the groups code, file and name")
    parser.add_argument("--truncated-pattern", required=True,
                        help="regular expression of the line that tells of warnings left out")
    parser.add_argument("--quiet-pattern", required=True,
                        help="regular expression of the version lines and notes that need no action")
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()

    patterns = {}
    for key, text in (("warning", args.warning_pattern), ("truncated", args.truncated_pattern),
                      ("quiet", args.quiet_pattern)):
        if not text:
            sys.exit(f"empty {key} pattern")
        patterns[key] = re.compile(text)
    if set(patterns["warning"].groupindex) < {"code", "file", "name"}:
        sys.exit("the warning pattern needs the groups code, file and name")

    waivers, problems = read_waivers(args.waivers)
    warnings = []
    for path in args.logs:
        found, log_problems = read_log(path, patterns)
        warnings += found
        problems += log_problems

    unwaived = []
    for warning in warnings:
        match = [waiver for waiver in waivers
                 if (waiver["code"], waiver["file"], waiver["name"])
                 == (warning["code"], warning["file"], warning["name"])]
        for waiver in match:
            waiver["used"] += 1
        if not match:
            unwaived.append(warning)

    for warning in unwaived:
        problems.append(f"{warning['where']}: not waived: {warning['text']}")
    for waiver in waivers:
        if waiver["used"] == 0:
            problems.append(f"{waiver['where']}: stale waiver, no warning {waiver['code']} on "
                            f"{waiver['name']} in {waiver['file']}")

    waived = len(warnings) - len(unwaived)
    print(f"elaboration logs: {len(args.logs)}, warnings: {len(warnings)}, waived: {waived}, "
          f"waivers: {len(waivers)}")
    for problem in problems:
        print(problem)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
