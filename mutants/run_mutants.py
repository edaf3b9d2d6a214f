#!/usr/bin/env python3
"""Apply each planted fault of the active units to a copy of the tree and run its test.

A run that fails its test (a check, an assertion or the cycle watchdog) kills the
fault. A copy that does not build, or a wall-clock time-out, is not a kill. The
runs of a row go one at a time in the order the row names them and stop at the
first failure.
"""

import argparse
import concurrent.futures
import os
import queue
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402
COPIED = ["rtl", "dv", "regs"]


TOP_LISTS = ["dv/tests/tests.txt", "dv/tests/lp_tests.txt", "dv/tests/osc_tests.txt",
             "dv/tests/train_tests.txt", "dv/tests/rel_tests.txt", "dv/tests/rev_tests.txt",
             "dv/tests/vtarget_tests.txt", "dv/tests/vref_tests.txt", "dv/tests/lv_tests.txt",
             "dv/tests/ca_tests.txt", "dv/tests/port_tests.txt", "dv/tests/window_tests.txt"]


def read_rows(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 9:
                sys.exit(f"malformed row: {line!r}")
            rows.append(dict(zip(["id", "unit", "file", "line", "class", "operator", "old", "new", "test"],
                                 fields)))
    return rows


def read_words(path):
    words = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    key, _, rest = line.partition(" ")
                    words[key] = rest.strip()
    return words


def expected_seconds(row, seconds):
    """Sum of the measured seconds of every run the row names."""
    total = 0.0
    for test in row["test"].split("+"):
        name = test.split(":", 1)[1]
        pattern = re.compile("^" + re.escape(name) + r"\.")
        total += sum(value for run_id, value in seconds.items() if pattern.match(run_id))
    return total


def run_row(row, work_root, timeout, cpu=None):
    copy = os.path.join(work_root, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for name in COPIED:
        shutil.copytree(os.path.join(ROOT, name), os.path.join(copy, name))
    target = os.path.join(copy, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return row, "line gone", ""
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.writelines(lines)

    outputs = []
    for test in row["test"].split("+"):
        kind, name = test.split(":", 1)
        if kind == "unit":
            lists = ["--unit-list", "dv/unit/units.txt"]
        else:
            lists = []
            for test_list in TOP_LISTS:
                lists += ["--top-list", test_list]
        command = [sys.executable, "dv/run_tests.py"] + lists + [
                   "--only", "^" + name.replace(".", r"\.") + r"\.",
                   "--work", "work", "--results", "work/results.txt",
                   "--known", "none", "--timeout", str(timeout)]
        pinned = ["--cpus", str(cpu)] if cpu is not None else []
        result = subprocess.run(command + pinned + ["--stop-at-failure"], cwd=copy, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True)
        outputs.append(result.stdout)
        if result.returncode == 0:
            continue

        # the runs are not compiled apart, so a failing run is a kill only once the copy is known to build
        output = "".join(outputs)
        if "no runs selected" in result.stdout:
            return row, "no test", output
        if "wall-clock time-out" in result.stdout:
            return row, "time-out", output
        build = subprocess.run(command + ["--compile-only"], cwd=copy, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True)
        if build.returncode != 0:
            return row, "no build", output + build.stdout
        return row, "killed", output
    return row, "survived", "".join(outputs)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--active", default="mutants/active_units.txt")
    parser.add_argument("--waivers", default="mutants/waivers.txt")
    parser.add_argument("--equivalent", default="mutants/equivalent.txt")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", metavar="IDS", help="comma-separated row ids to run, for example M51,M52")
    parser.add_argument("--pin", action="store_true",
                        help="run the rows of each job slot on one CPU of those this process may use")
    parser.add_argument("--seconds", default="dv/run_seconds.txt",
                        help="measured seconds of each run, to start the longest rows first")
    args = parser.parse_args()

    rows = read_rows(os.path.join(ROOT, args.table))
    active = read_words(os.path.join(ROOT, args.active))
    waivers = read_words(os.path.join(ROOT, args.waivers))
    equivalent = read_words(os.path.join(ROOT, args.equivalent))
    selected = [row for row in rows if row["unit"] in active]
    print(f"{len(rows)} planted faults in the table, {len(selected)} in units that have joined: "
          f"{', '.join(sorted(active)) or 'none'}")
    if args.only:
        wanted = set(args.only.split(","))
        unknown = wanted - {row["id"] for row in selected}
        if unknown:
            sys.exit(f"not in a joined unit of the table: {', '.join(sorted(unknown))}")
        selected = [row for row in selected if row["id"] in wanted]
        print(f"running {len(selected)} of them: {', '.join(row['id'] for row in selected)}")
    if not selected:
        return 0
    work_root = os.path.join(ROOT, args.work)
    os.makedirs(work_root, exist_ok=True)
    seconds = run_tests.read_seconds(os.path.join(ROOT, args.seconds))
    selected.sort(key=lambda row: -expected_seconds(row, seconds))
    bad = []
    slots = None
    if args.pin:
        slots = queue.Queue()
        cpus = sorted(os.sched_getaffinity(0))
        for index in range(args.jobs):
            slots.put(cpus[index % len(cpus)])

    def pinned_row(row):
        cpu = slots.get() if slots else None
        try:
            return run_row(row, work_root, args.timeout, cpu)
        finally:
            if slots:
                slots.put(cpu)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(pinned_row, row) for row in selected]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, output = future.result()
            waived = row["id"] in waivers
            proved = row["id"] in equivalent and verdict == "survived"
            note = ""
            if verdict != "killed" and waived:
                note = f" (waived: {waivers[row['id']]})"
            elif proved:
                note = f" (proved equivalent: {equivalent[row['id']]})"
            print(f"{row['id']} {row['unit']:15} {row['file']}:{row['line']} {row['operator']:11} "
                  f"{verdict}{note}", flush=True)
            if verdict != "killed" and not waived and not proved:
                bad.append(row["id"])
    if len([w for w in waivers]) > 2:
        print("more than two waivers")
        return 1
    print(f"not killed: {', '.join(sorted(bad)) or 'none'}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
