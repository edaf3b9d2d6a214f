#!/usr/bin/env python3
"""Choose the coverage list from the per-run data of a coverage run of every test.

Every point that some passing run hit is a point to keep: the line and branch
points of rtl/*.v and the cover points that the test plan names. Every point of
rtl/*.v that some run makes, hit or not, must be made too, so that none drops
out of the totals. Runs are taken greedily by new points per second, where a
run's seconds include the build of its testbench until a run of that testbench
has been taken. Runs made redundant by later choices are then dropped, the
longest first.
"""

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "coverage"))
import report  # noqa: E402
import run_tests  # noqa: E402


def passed(base):
    with open(base + ".rc") as handle:
        words = handle.read().split()
    with open(base + ".log", errors="replace") as handle:
        output = handle.read()
    ok = (words[0] == "0" and re.search(r"^TEST PASSED", output, re.M) is not None
          and re.search(r"^TEST FAILED", output, re.M) is None and os.path.exists(base + ".dat"))
    return ok, float(words[2]) - float(words[1])


def build_seconds(work, key):
    directory = os.path.join(work, "build", key)
    with open(os.path.join(directory, "start")) as handle:
        start = float(handle.read())
    return os.path.getmtime(os.path.join(directory, "sim")) - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top-list", action="append", default=[])
    parser.add_argument("--unit-list", action="append", default=[])
    parser.add_argument("--work", required=True, help="folder of a coverage run of every test")
    parser.add_argument("--plan", default="doc/test_plan.rst")
    parser.add_argument("--long", type=float, default=20.0,
                        help="seconds in Verilator above which a run is taken only when no shorter run will do")
    parser.add_argument("--keep", default=r"^clock_gate\.",
                        help="runs always taken, a regular expression on the run id")
    args = parser.parse_args()

    runs = []
    for path in args.top_list:
        runs += run_tests.top_runs(os.path.join(ROOT, path))
    for path in args.unit_list:
        runs += run_tests.unit_runs(os.path.join(ROOT, path))
    testbench = {run["id"]: f"{run['top']}.{run['id'].split('.')[-2]}" for run in runs}

    planned = report.plan_cover_points(os.path.join(ROOT, args.plan))
    points, seconds, unread = {}, {}, []
    for run in runs:
        base = os.path.join(args.work, "runs", run["id"])
        if not os.path.exists(base + ".rc"):
            unread.append(run["id"])
            continue
        ok, seconds[run["id"]] = passed(base)
        if not ok:
            continue
        lines, users = report.read_points(base + ".dat")
        rtl = {key: count for key, count in lines.items() if key[0].startswith("rtl/") and key[0].endswith(".v")}
        hit = {key for key, count in rtl.items() if count}
        hit |= {name for name, count in users.items()
                if count and any(name == plan or name.startswith(plan + ".") for plan in planned)}
        hit |= {("made",) + key for key in rtl}
        points[run["id"]] = hit
    if unread:
        sys.exit(f"no result in {args.work} for: {', '.join(unread)}")
    builds = {key: build_seconds(args.work, key) for key in set(testbench[run_id] for run_id in points)}

    chosen = [run_id for run_id in points if re.search(args.keep, run_id)]
    covered = set().union(*(points[run_id] for run_id in chosen))
    wanted = set().union(*points.values())
    while covered != wanted:
        built = {testbench[run_id] for run_id in chosen}

        def gain(run_id):
            cost = seconds[run_id] + (0 if testbench[run_id] in built else builds[testbench[run_id]])
            return len(points[run_id] - covered) / max(cost, 0.1)

        # a long run is taken only for points that no short run hits
        short = [run_id for run_id in points if run_id not in chosen and seconds[run_id] <= args.long
                 and points[run_id] - covered]
        best = max(short or (run_id for run_id in points if run_id not in chosen), key=gain)
        chosen.append(best)
        covered |= points[best]

    for run_id in sorted(chosen, key=lambda run_id: -seconds[run_id]):
        if re.search(args.keep, run_id):
            continue
        others = set().union(*(points[other] for other in chosen if other != run_id))
        if others == wanted:
            chosen.remove(run_id)

    made = sum(1 for key in wanted if key[0] == "made")
    hit = sum(1 for key in wanted if isinstance(key, tuple) and key[0] != "made")
    print("# Runs of make coverage, written by dv/coverage/choose_runs.py from the coverage data of every")
    print("# passing run of the test lists. Together they make every RTL point that those runs make")
    print(f"# ({made}), hit every one that they hit ({hit}) and every cover point of the test plan that")
    print(f"# they hit ({sum(1 for key in wanted if isinstance(key, str))}), counting each bin of a covergroup.")
    print("# One run per line: name build seed, each a run of the test lists.")
    print("# Seconds of the run in Verilator and the points that it alone hits among these runs follow.")
    order = sorted(chosen, key=lambda run_id: (not testbench[run_id].startswith("tb_top."), -seconds[run_id]))
    for run_id in order:
        alone = {key for key in points[run_id] - set().union(*(points[other] for other in chosen if other != run_id))
                 if key[0] != "made"}
        name, build, seed = run_id.rsplit(".", 2)
        print(f"{name} {build} {seed}  # {seconds[run_id]:.1f} s, {len(alone)} points")
    total = sum(seconds[run_id] for run_id in chosen)
    print(f"{len(chosen)} runs of {len(points)}, {total:.0f} s of {sum(seconds.values()):.0f} s in Verilator, "
          f"{len({testbench[run_id] for run_id in chosen})} testbenches of {len(builds)}", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
