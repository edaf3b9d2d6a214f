#!/usr/bin/env python3
"""Build the test lists in Verilator with coverage, run them and merge the coverage data.

The lists and the verdict of a run are those of dv/run_tests.py. With --select
only the runs of the coverage list are made, each of which must be a run of the
test lists. Each distinct testbench is verilated once per build; every run gets
its seed, its plusargs and a design started from random register state. One
make with the job count drives all of it, so the C++ compiles of every
testbench share the job slots and the runs of a testbench start as soon as it
is linked.
"""

import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

# Verilator inlines every task into the process that calls it and unrolls the loops around them.
# Loops are unrolled up to two passes, not 64, which keeps the testbench's loops over lanes and bits
# from multiplying the inlined code. Verilator joins the many small files of the testbench's classes
# into a few larger ones, because each compile of tb_top first loads a precompiled header of over
# 100 MB.
VERILATOR_OPTIONS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique", "--unroll-count", "2", "--output-groups", "8",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "dv/coverage/coverage.vlt", "-Irtl",
]

SPEED_MAKEFILE = "dv/coverage/speed.mk"


def make_word(text):
    return text.replace("$", "$$")


def shell_words(words):
    return " ".join(make_word(shlex.quote(word)) for word in words)


def read_known(path):
    """Lines: run id or test name, then the reason."""
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}:{number}: expected 'run-id reason'")
            known[name] = reason.strip()
    return known


def read_selection(path):
    """Lines: name build seed, in the order the runs are to start."""
    selected = []
    for number, words in run_tests.read_list(path):
        if len(words) != 3:
            sys.exit(f"{path}:{number}: expected 'name build seed'")
        run_id = ".".join(words)
        if run_id in selected:
            sys.exit(f"{path}:{number}: {run_id} is listed twice")
        selected.append(run_id)
    if not selected:
        sys.exit(f"{path}: no run listed")
    return selected


def write_command(path, words):
    with open(path, "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in words) + "\n")


def write_makefile(path, builds, runs, work, timeout):
    relative = os.path.relpath(work, ROOT)
    os.makedirs(os.path.join(work, "build"), exist_ok=True)
    runtime = f"{relative}/build/runtime"
    lines = [".PHONY: all", "all: " + " ".join(f"{relative}/runs/{run['id']}.rc" for run in runs), ""]

    # the run-time library is compiled once and copied into every testbench
    lines += [
        f"{runtime}/stamp:",
        f"\t@mkdir -p {runtime}",
        f"\t@printf 'module fmp_cov_runtime;\\nendmodule\\n' > {runtime}/fmp_cov_runtime.sv",
        f"\t@verilator {shell_words(VERILATOR_OPTIONS)} {runtime}/fmp_cov_runtime.sv "
        f"--top-module fmp_cov_runtime -Mdir {runtime} -o sim > {runtime}.log 2>&1",
        f"\t@$(MAKE) -C {runtime} -f {ROOT}/{SPEED_MAKEFILE} PREFIX=Vfmp_cov_runtime OPT_FAST=-O1 OPT_GLOBAL=-O1 sim "
        f">> {runtime}.log 2>&1",
        f"\t@touch $@",
        "",
    ]

    for key, (files, top) in builds.items():
        directory = f"{relative}/build/{key}"
        log = f"{relative}/build/{key}.log"
        verilate = (["verilator"] + VERILATOR_OPTIONS + shlex.split(files)
                    + ["--top-module", top, "-Mdir", directory, "-o", "sim"])
        write_command(os.path.join(ROOT, directory + ".cmd"), verilate)
        lines += [
            f"{directory}/verilated:",
            f"\t@mkdir -p {directory}",
            f"\t@date +%s > {directory}/start",
            f"\t@echo \"\$$ $$(cat {directory}.cmd)\" > {log}",
            f"\t@{shell_words(verilate)} >> {log} 2>&1 || {{ echo 'BROKEN {key} (verilator)'; exit 1; }}",
            f"\t@touch $@",
            "",
            f"{directory}/sim: {directory}/verilated {runtime}/stamp",
            f"\t@cp {runtime}/verilated*.o {directory}/",
            f"\t@$(MAKE) -C {directory} -f {ROOT}/{SPEED_MAKEFILE} PREFIX=V{top} cold sim >> {log} 2>&1 "
            f"|| {{ echo 'BROKEN {key} (C++ compile)'; exit 1; }}",
            f"\t@echo \"BUILT  {key:40} $$(( $$(date +%s) - $$(cat {directory}/start) )) s\"",
            "",
        ]

    for run in runs:
        base = f"{relative}/runs/{run['id']}"
        command = ([f"{relative}/build/{run['build']}/sim", f"+verilator+seed+{run['seed']}",
                    "+verilator+rand+reset+2", f"+verilator+coverage+file+{base}.dat"]
                   + shlex.split(run["plusargs"]))
        write_command(os.path.join(ROOT, base + ".cmd"), command)
        lines += [
            f"{base}.rc: {relative}/build/{run['build']}/sim",
            f"\t@echo \"\$$ $$(cat {base}.cmd)\" > {base}.log",
            f"\t@start=$$(date +%s.%N); timeout {timeout} {shell_words(command)} >> {base}.log 2>&1; "
            f"status=$$?; echo \"$$status $$start $$(date +%s.%N)\" > {base}.rc.part; mv {base}.rc.part $@",
            "",
        ]

    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def verdict(run, work, timeout):
    base = os.path.join(work, "runs", run["id"])
    data, log_path = base + ".dat", base + ".log"
    with open(base + ".rc") as handle:
        words = handle.read().split()
    code, seconds = int(words[0]), float(words[2]) - float(words[1])
    with open(log_path, errors="replace") as handle:
        output = handle.read()
    passed_line = re.search(r"^TEST PASSED", output, re.M) is not None
    failed_line = re.search(r"^TEST FAILED", output, re.M) is not None
    if code == 124:
        return False, f"wall-clock time-out after {timeout} s", seconds, log_path, data
    if code != 0:
        return False, f"exit code {code}", seconds, log_path, data
    if failed_line or not passed_line:
        return False, "TEST FAILED" if failed_line else "no TEST PASSED line", seconds, log_path, data
    if not os.path.exists(data):
        return False, "no coverage data written", seconds, log_path, data
    return True, "", seconds, log_path, data


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top-list", action="append", default=[])
    parser.add_argument("--unit-list", action="append", default=[])
    parser.add_argument("--known", action="append", default=[],
                        help="list of runs known to fail ('run-id reason' or 'test-name reason')")
    parser.add_argument("--work", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit of one run, seconds")
    parser.add_argument("--only", default=None, help="regular expression on the run id")
    parser.add_argument("--select", help="coverage list: the runs of the test lists to make, one per line")
    args = parser.parse_args()

    for tool in ("verilator", "verilator_coverage", "make", "timeout"):
        if shutil.which(tool) is None:
            sys.exit(f"missing tool: {tool}")

    runs = []
    for path in args.top_list:
        runs += run_tests.top_runs(os.path.join(ROOT, path))
    for path in args.unit_list:
        runs += run_tests.unit_runs(os.path.join(ROOT, path))
    if args.select:
        by_id = {run["id"]: run for run in runs}
        selected = read_selection(os.path.join(ROOT, args.select))
        missing = [run_id for run_id in selected if run_id not in by_id]
        if missing:
            sys.exit(f"not a run of the test lists, in {args.select}: {', '.join(missing)}")
        runs = [by_id[run_id] for run_id in selected]
        print(f"{len(runs)} runs of {len(by_id)} from {args.select}")
    if args.only:
        runs = [run for run in runs if re.search(args.only, run["id"])]
    if not runs:
        sys.exit("no runs selected")
    known = {}
    for path in args.known:
        for name, reason in read_known(os.path.join(ROOT, path)).items():
            known[name] = (reason, path)
    work = os.path.join(ROOT, args.work)
    for folder in ("build", "runs"):
        shutil.rmtree(os.path.join(work, folder), ignore_errors=True)
    os.makedirs(os.path.join(work, "runs"), exist_ok=True)

    # one build per testbench and file list; the top-level testbenches come first, being the longest
    builds = {}
    for run in runs:
        key = f"{run['top']}.{run['id'].split('.')[-2]}"
        while key in builds and builds[key] != (run["files"], run["top"]):
            key += "+"
        builds[key] = (run["files"], run["top"])
        run["build"] = key
    makefile = os.path.join(work, "coverage.mk")
    write_makefile(makefile, builds, runs, work, args.timeout)

    start = time.time()
    # the make that runs this script may hold a job server of its own, which the inner make must not join
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEFILES")}
    process = subprocess.Popen(["make", "-k", f"-j{args.jobs}", "-f", makefile], cwd=ROOT, env=environment)
    failures, known_failures, passing_known, passed_data = [], [], [], []
    pending = list(runs)
    linked = {}
    while pending:
        finished = process.poll() is not None
        for key in builds:
            if key not in linked and os.path.exists(os.path.join(work, "build", key, "sim")):
                linked[key] = time.time() - start
        waiting = []
        for run in pending:
            if not os.path.exists(os.path.join(work, "runs", run["id"] + ".rc")):
                waiting.append(run)
                continue
            ok, reason, seconds, log_path, data = verdict(run, work, args.timeout)
            listed = known.get(run["id"]) or known.get(run["name"])
            if ok:
                status = "PASS"
                passed_data.append(data)
                if listed:
                    passing_known.append((run["id"], listed[1]))
            elif listed:
                status = "KNOWN"
                known_failures.append((run["id"], reason, listed[0]))
            else:
                status = "FAIL"
                failures.append((run["id"], reason, log_path))
            print(f"{status:5} {run['id']:45} {seconds:7.1f} s  {reason}", flush=True)
        pending = waiting
        if finished:
            break
        time.sleep(1)
    process.wait()
    for run in pending:
        failures.append((run["id"], f"testbench {run['build']} did not build",
                         os.path.join(work, "build", run["build"] + ".log")))
    print(f"{len(linked)} of {len(builds)} testbenches built, the last after {max(linked.values(), default=0):.0f} s; "
          f"{len(runs)} runs done after {time.time() - start:.0f} s with {args.jobs} jobs", flush=True)

    merged = os.path.join(work, "coverage.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if passed_data:
        with open(os.path.join(work, "runs.txt"), "w") as handle:
            handle.write("\n".join(sorted(passed_data)) + "\n")
        result = subprocess.run(["verilator_coverage", "--write", merged] + sorted(passed_data), cwd=ROOT,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0 or not os.path.exists(merged):
            print(result.stdout[-2000:])
            failures.append(("merge", "verilator_coverage --write failed", ""))

    print(f"{len(runs)} runs: {len(passed_data)} passed, {len(known_failures)} known failures, "
          f"{len(failures)} failed; coverage merged from the passing runs")
    for run_id, reason, why in sorted(known_failures):
        print(f"known failure, not merged: {run_id} ({reason}): {why}")
    for run_id, path in sorted(passing_known):
        print(f"note: {run_id} is listed in {path} but passed")
    for run_id, reason, log_path in failures:
        where = f", log {os.path.relpath(log_path, ROOT)}" if log_path else ""
        print(f"failed: {run_id} ({reason}){where}")
    return 1 if failures or not passed_data else 0


if __name__ == "__main__":
    sys.exit(main())
