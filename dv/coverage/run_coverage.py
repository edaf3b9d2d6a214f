#!/usr/bin/env python3
"""Build the test lists in Verilator with coverage, run them and merge the coverage data.

The lists and the verdict of a run are those of dv/run_tests.py. Each distinct
testbench build is compiled once; every run gets its seed, its plusargs and a
design started from random register state.
"""

import argparse
import concurrent.futures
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

# Verilator inlines every task into the process that calls it, and unrolls loops around them. Loops
# are unrolled up to two passes here, not 64, which keeps the testbench's loops over lanes and bits
# from multiplying the inlined code.
VERILATOR_OPTIONS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique", "--unroll-count", "2",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "dv/coverage/coverage.vlt", "-Irtl",
]

# C++ files over this size hold the test processes, which run once; GCC takes tens of minutes to
# optimize them, so they are compiled without optimization and the rest with -O1
COLD_FILE_BYTES = 2000000


def build(key, files, top, work, jobs):
    directory = os.path.join(work, "build", key)
    log_path = os.path.join(work, "build", f"{key}.log")
    if os.path.isdir(directory):
        shutil.rmtree(directory)
    os.makedirs(directory)
    verilate = (["verilator"] + VERILATOR_OPTIONS + shlex.split(files)
                + ["--top-module", top, "-Mdir", directory, "-o", "sim"])
    start = time.time()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(verilate) + "\n")
        log.flush()
        ok = subprocess.run(verilate, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode == 0
        if ok:
            cold = [name[:-4] + ".o" for name in sorted(os.listdir(directory))
                    if name.endswith(".cpp") and os.path.getsize(os.path.join(directory, name)) > COLD_FILE_BYTES]
            with open(os.path.join(directory, "speed.mk"), "w") as handle:
                handle.write(f"include V{top}.mk\nOPT_FAST = -O1\nOPT_GLOBAL = -O1\n")
                for name in cold:
                    handle.write(f"{name}: OPT_FAST = -O0\n")
            compile_command = ["make", "-C", directory, "-f", "speed.mk", f"-j{jobs}", "VM_PARALLEL_BUILDS=1",
                               "VK_PCH_I_FAST=", "VK_PCH_I_SLOW=", "sim"]
            log.write("$ " + " ".join(compile_command) + "\n")
            log.flush()
            ok = subprocess.run(compile_command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode == 0
    seconds = time.time() - start
    binary = os.path.join(directory, "sim")
    ok = ok and os.path.exists(binary)
    print(f"{'BUILT' if ok else 'BROKEN':6} {key:40} {seconds:7.1f} s", flush=True)
    return key, ok, binary, log_path, seconds


def run_one(run, binary, work, timeout):
    run_dir = os.path.join(work, "runs")
    data = os.path.join(run_dir, run["id"] + ".dat")
    log_path = os.path.join(run_dir, run["id"] + ".log")
    if os.path.exists(data):
        os.remove(data)
    command = ([binary, f"+verilator+seed+{run['seed']}", "+verilator+rand+reset+2",
                f"+verilator+coverage+file+{data}"] + shlex.split(run["plusargs"]))
    start = time.time()
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=timeout, text=True, errors="replace")
        output, code, timed_out = result.stdout, result.returncode, False
    except subprocess.TimeoutExpired as error:
        output = error.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        code, timed_out = -1, True
    seconds = time.time() - start
    with open(log_path, "w") as handle:
        handle.write("$ " + " ".join(command) + "\n" + output)
    passed_line = re.search(r"^TEST PASSED", output, re.M) is not None
    failed_line = re.search(r"^TEST FAILED", output, re.M) is not None
    if timed_out:
        verdict, reason = False, f"wall-clock time-out after {timeout} s"
    elif code != 0:
        verdict, reason = False, f"exit code {code}"
    elif failed_line or not passed_line:
        verdict, reason = False, "TEST FAILED" if failed_line else "no TEST PASSED line"
    elif not os.path.exists(data):
        verdict, reason = False, "no coverage data written"
    else:
        verdict, reason = True, ""
    return run, verdict, reason, seconds, log_path, data


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top-list", action="append", default=[])
    parser.add_argument("--unit-list", action="append", default=[])
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("--work", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default=None, help="regular expression on the run id")
    args = parser.parse_args()

    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            sys.exit(f"missing tool: {tool}")

    runs = []
    for path in args.unit_list:
        runs += run_tests.unit_runs(os.path.join(ROOT, path))
    for path in args.top_list:
        runs += run_tests.top_runs(os.path.join(ROOT, path))
    if args.only:
        runs = [run for run in runs if re.search(args.only, run["id"])]
    if not runs:
        sys.exit("no runs selected")
    known = run_tests.read_known(os.path.join(ROOT, args.known))
    work = os.path.join(ROOT, args.work)
    os.makedirs(os.path.join(work, "runs"), exist_ok=True)

    # one build per testbench and file list
    builds = {}
    for run in runs:
        key = f"{run['top']}.{run['id'].split('.')[-2]}"
        while key in builds and builds[key] != (run["files"], run["top"]):
            key += "+"
        builds[key] = (run["files"], run["top"])
        run["build"] = key
    start = time.time()
    binaries = {}
    broken = []
    build_jobs = min(args.jobs, len(builds))
    with concurrent.futures.ThreadPoolExecutor(max_workers=build_jobs) as pool:
        futures = [pool.submit(build, key, files, top, work, max(1, args.jobs // build_jobs))
                   for key, (files, top) in sorted(builds.items(), key=lambda item: not item[0].startswith("tb_top."))]
        for future in concurrent.futures.as_completed(futures):
            key, ok, binary, log_path, _ = future.result()
            if ok:
                binaries[key] = binary
            else:
                broken.append((key, log_path))
    print(f"{len(builds)} builds in {time.time() - start:.0f} s", flush=True)

    # runs
    failures, known_failures, passed_data = [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, run, binaries[run["build"]], work, args.timeout)
                   for run in runs if run["build"] in binaries]
        for future in concurrent.futures.as_completed(futures):
            run, verdict, reason, seconds, log_path, data = future.result()
            is_known = run["name"] in known or run["id"] in known
            if verdict:
                status = "PASS"
                passed_data.append(data)
            elif is_known:
                status = "KNOWN"
                known_failures.append(run["id"])
            else:
                status = "FAIL"
                failures.append((run["id"], reason, log_path))
            print(f"{status:5} {run['id']:45} {seconds:7.1f} s  {reason}", flush=True)
    for run in runs:
        if run["build"] not in binaries:
            failures.append((run["id"], "testbench did not build", ""))

    # merge
    merged = os.path.join(work, "coverage.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if passed_data:
        listing = os.path.join(work, "runs.txt")
        with open(listing, "w") as handle:
            handle.write("\n".join(sorted(passed_data)) + "\n")
        result = subprocess.run(["verilator_coverage", "--write", merged] + sorted(passed_data), cwd=ROOT,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0 or not os.path.exists(merged):
            print(result.stdout[-2000:])
            failures.append(("merge", "verilator_coverage --write failed", ""))

    print(f"{len(runs)} runs: {len(passed_data)} passed, {len(known_failures)} known failures, "
          f"{len(failures)} failed; coverage merged from the passing runs")
    for run_id in sorted(known_failures):
        print(f"known failure, coverage not merged: {run_id}")
    for key, log_path in broken:
        print(f"did not build: {key}, log {os.path.relpath(log_path, ROOT)}")
    for run_id, reason, log_path in failures:
        where = f", log {os.path.relpath(log_path, ROOT)}" if log_path else ""
        print(f"failed: {run_id} ({reason}){where}")
    return 1 if failures or broken or not passed_data else 0


if __name__ == "__main__":
    sys.exit(main())
