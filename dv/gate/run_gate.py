#!/usr/bin/env python3
"""Gate-level simulation of the synthesized netlists, each test beside its RTL run."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILDS = ("large", "small")

RTL_FILES = "-F rtl/fmp_{build}.f -f dv/models/fmp_macros.f -f dv/sva/sva.f -f dv/tb/tb.f"
GATE_NETLIST_FILES = "+define+FMP_GATE_LEVEL {small}+incdir+rtl {netlist} -f dv/models/fmp_macros.f"
GATE_TB_FILES = "dv/gate/fmp_gate_defs.sv dv/gate/fmp_gate_top.sv -f dv/tb/tb.f"
RESET_FILES = "dv/gate/tb_gate_reset.sv"

# the power-up reset of tb_top, and the shortest low pulse that takes effect
RESET_LENGTHS = (8, 1)

# lines of the testbench's port trace start with the cycle number
TRACE_LINE = re.compile(r"^[0-9]+ ")


def read_list(path):
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 3 or words[1] not in BUILDS or not words[2].isdigit():
                sys.exit(f"{path}:{number}: expected 'name build seed [plusargs]'")
            runs.append({"name": words[0], "build": words[1], "seed": words[2], "plusargs": words[3:]})
    return runs


def gate_files(build, netlist, files):
    small = "+define+FMP_BUILD_SMALL " if build == "small" else ""
    return GATE_NETLIST_FILES.format(small=small, netlist=netlist) + " " + files


def simulate(job, work_root, timeout):
    work = os.path.join(work_root, job["id"])
    os.makedirs(work, exist_ok=True)
    command = job["template"].format(top=job["top"], dut="fmp_top", seed=job["seed"], files=job["files"],
                                     plusargs=" ".join(job["plusargs"]), work=os.path.join(work, "cache"))
    start = time.time()
    try:
        result = subprocess.run(shlex.split(command), cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=timeout, text=True, errors="replace")
        output, code, reason = result.stdout, result.returncode, ""
    except subprocess.TimeoutExpired as error:
        output = error.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        code, reason = -1, f"wall-clock time-out after {timeout} s"
    except OSError as error:
        output, code, reason = "", -1, f"simulator did not start: {error}"
    seconds = time.time() - start
    log_path = os.path.join(work, "run.log")
    with open(log_path, "w") as handle:
        handle.write(f"$ {command}\n{output}")
    if not reason:
        if code != 0:
            reason = f"simulator exit code {code}"
        elif re.search(r"^TEST FAILED", output, re.M):
            reason = "TEST FAILED"
        elif not re.search(r"^TEST PASSED", output, re.M):
            reason = "no TEST PASSED line"
    trace = [line for line in output.splitlines() if TRACE_LINE.match(line)]
    return job, reason, seconds, os.path.relpath(log_path, ROOT), trace


def compare_traces(rtl_trace, gate_trace):
    """Empty when the two port traces agree, else the first difference."""
    if not rtl_trace:
        return "the RTL run printed no port trace"
    for number, (rtl_line, gate_line) in enumerate(zip(rtl_trace, gate_trace), 1):
        if rtl_line != gate_line:
            return f"port trace line {number} differs: RTL '{rtl_line}', netlist '{gate_line}'"
    if len(rtl_trace) != len(gate_trace):
        return f"port trace of {len(rtl_trace)} lines on the RTL and {len(gate_trace)} on the netlist"
    return ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append", help="test list, may be given more than once")
    parser.add_argument("--netlists", required=True, help="folder with <build>/fmp_top.v")
    parser.add_argument("--work", required=True)
    parser.add_argument("--builds", nargs="+", default=list(BUILDS), choices=BUILDS)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    templates = {name: os.environ.get(name) for name in ("SIM_RUN_TEMPLATE", "SIM_GATE_TEMPLATE")}
    for name, value in templates.items():
        if not value:
            sys.exit(f"{name} is not set; run through make")

    failures = []
    netlists = {}
    for build in args.builds:
        path = os.path.join(args.netlists, build, "fmp_top.v")
        if os.path.isfile(os.path.join(ROOT, path)):
            netlists[build] = path
        else:
            failures.append(f"gate.{build}: netlist {path} is missing")

    jobs = []
    lists = args.list or ["dv/gate/gate_tests.txt"]
    tests = []
    for path in lists:
        tests += [run for run in read_list(os.path.join(ROOT, path)) if run["build"] in args.builds]
    for build in args.builds:
        if not any(run["build"] == build for run in tests):
            failures.append(f"gate.{build}: no test of this build in {' '.join(lists)}")
    for run in tests:
        if run["build"] not in netlists:
            continue
        run_id = f"{run['name']}.{run['build']}.{run['seed']}"
        plusargs = [f"+TEST={run['name']}", "+UPD_TRACE"] + run["plusargs"]
        jobs.append({"id": f"gate.{run_id}", "pair": run_id, "top": "tb_top", "seed": run["seed"],
                     "template": templates["SIM_GATE_TEMPLATE"], "plusargs": plusargs,
                     "files": gate_files(run["build"], netlists[run["build"]], GATE_TB_FILES)})
        jobs.append({"id": f"rtl.{run_id}", "pair": run_id, "top": "tb_top", "seed": run["seed"],
                     "template": templates["SIM_RUN_TEMPLATE"], "plusargs": plusargs,
                     "files": RTL_FILES.format(build=run["build"])})
    for build in netlists:
        for cycles in RESET_LENGTHS:
            jobs.append({"id": f"gate.reset.{build}.{cycles}", "pair": None, "top": "tb_gate_reset", "seed": "1",
                         "template": templates["SIM_GATE_TEMPLATE"], "plusargs": [f"+RESET_CYCLES={cycles}"],
                         "files": gate_files(build, netlists[build], RESET_FILES)})

    work_root = os.path.join(ROOT, args.work)
    traces = {}
    lines = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(simulate, job, work_root, args.timeout) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            job, reason, seconds, log_path, trace = future.result()
            status = "FAIL" if reason else "PASS"
            line = f"{status:5} {job['id']:42} {seconds:7.1f} s  {reason}"
            print(line, flush=True)
            lines.append(line)
            if reason:
                failures.append(f"{job['id']}: {reason}, log {log_path}")
            if job["pair"]:
                traces.setdefault(job["pair"], {})[job["id"].split(".", 1)[0]] = trace

    for run_id in sorted(traces):
        pair = traces[run_id]
        if len(pair) != 2:
            continue
        difference = compare_traces(pair["rtl"], pair["gate"])
        if difference:
            line = f"FAIL  trace {run_id}: {difference}"
            failures.append(f"trace {run_id}: {difference}")
        else:
            line = f"PASS  trace {run_id}: {len(pair['rtl'])} lines the same on the RTL and the netlist"
        print(line)
        lines.append(line)

    os.makedirs(work_root, exist_ok=True)
    with open(os.path.join(work_root, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines + [f"failed: {failure}" for failure in failures]) + "\n")
    for failure in failures:
        print(f"failed: {failure}")
    print(f"gate-level simulation: {len(jobs)} runs, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
