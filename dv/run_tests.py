#!/usr/bin/env python3
"""Run simulation test lists and collect their results.

The simulator command comes from the SIM_RUN_TEMPLATE environment variable,
which the Makefile takes from the tool include.
"""

import argparse
import concurrent.futures
import os
import queue
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

BUILD_FILES = {
    "large": "-F rtl/fmp_large.f -f dv/models/fmp_macros.f",
    "small": "-F rtl/fmp_small.f -f dv/models/fmp_macros.f",
}


def read_list(path):
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            runs.append((number, line.split()))
    return runs


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def top_runs(path):
    """Lines: name build seed [plusargs]."""
    runs = []
    for number, words in read_list(path):
        if len(words) < 3 or words[1] not in BUILD_FILES:
            sys.exit(f"{path}:{number}: expected 'name build seed [plusargs]'")
        name, build, seed = words[0], words[1], words[2]
        files = f"{BUILD_FILES[build]} -f dv/sva/sva.f -f dv/tb/tb.f"
        plusargs = " ".join([f"+TEST={name}"] + words[3:])
        runs.append({
            "id": f"{name}.{build}.{seed}",
            "name": name,
            "top": "tb_top",
            "dut": "fmp_top",
            "seed": seed,
            "files": files,
            "plusargs": plusargs,
            "collect": True,
        })
    return runs


def list_paths_from_root(path):
    """True when the file names in a list are written from the repository root."""
    with open(path) as handle:
        for line in handle:
            word = line.split("//", 1)[0].strip()
            if word and not word.startswith("+") and not word.startswith("-"):
                return os.path.exists(os.path.join(ROOT, word))
    return True


def unit_runs(path):
    """Lines: name build seed top dut list [plusargs]."""
    runs = []
    for number, words in read_list(path):
        if len(words) < 6 or words[1] not in ("large", "small"):
            sys.exit(f"{path}:{number}: expected 'name build seed top dut list [plusargs]'")
        name, build, seed, top, dut, filelist = words[:6]
        define = "+define+FMP_BUILD_SMALL " if build == "small" else ""
        option = "-f" if list_paths_from_root(os.path.join(ROOT, filelist)) else "-F"
        runs.append({
            "id": f"{name}.{build}.{seed}",
            "name": name,
            "top": top,
            "dut": dut,
            "seed": seed,
            "files": f"{define}+incdir+rtl {option} {filelist}",
            "plusargs": " ".join(words[6:]),
            "collect": False,
        })
    return runs


def read_seconds(path):
    """Lines: run id, then its measured seconds."""
    seconds = {}
    if not path or not os.path.exists(path):
        return seconds
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            try:
                seconds[words[0]] = float(words[1])
            except (IndexError, ValueError):
                sys.exit(f"{path}:{number}: expected 'run-id seconds'")
    return seconds


def longest_first(runs, seconds):
    """Runs with no recorded time go first, then the others from the longest down."""
    return sorted(runs, key=lambda run: -seconds.get(run["id"], float("inf")))


def cpu_slots(option, jobs):
    """One CPU per job slot, from --cpus: 'all' takes the CPUs this process may use in turn."""
    if not option:
        return None
    if option == "all":
        cpus = sorted(os.sched_getaffinity(0))
    else:
        try:
            cpus = [int(word) for word in option.split(",")]
        except ValueError:
            sys.exit(f"--cpus: expected 'all' or a comma-separated list of CPU numbers, got {option!r}")
    if shutil.which("taskset") is None:
        sys.exit("missing tool: taskset (needed by --cpus)")
    slots = queue.Queue()
    for index in range(max(jobs, 1)):
        slots.put(cpus[index % len(cpus)])
    return slots


def run_one(run, template, work_root, timeout, slots=None):
    work = os.path.join(work_root, run["id"])
    os.makedirs(work, exist_ok=True)
    command = template.format(top=run["top"], dut=run["dut"], seed=run["seed"],
                              files=run["files"], plusargs=run["plusargs"],
                              work=os.path.join(work, "cache"))
    words = shlex.split(command)
    cpu = slots.get() if slots else None
    if cpu is not None:
        words = ["taskset", "-c", str(cpu)] + words
    log_path = os.path.join(work, "run.log")
    start = time.time()
    try:
        result = subprocess.run(words, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout, text=True,
                                errors="replace")
        output = result.stdout
        code = result.returncode
        timed_out = False
    except subprocess.TimeoutExpired as error:
        output = error.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        code = -1
        timed_out = True
    seconds = time.time() - start
    if cpu is not None:
        slots.put(cpu)
    with open(log_path, "w") as handle:
        handle.write(f"$ {command}\n{output}")
    passed_line = re.search(r"^TEST PASSED", output, re.M) is not None
    failed_line = re.search(r"^TEST FAILED", output, re.M) is not None
    if timed_out:
        verdict, reason = False, f"wall-clock time-out after {timeout} s"
    elif code != 0:
        verdict, reason = False, f"simulator exit code {code}"
    elif failed_line or not passed_line:
        verdict, reason = False, "no TEST PASSED line" if not failed_line else "TEST FAILED"
    else:
        verdict, reason = True, ""
    results = re.findall(r"^RESULT (\S+) (\S+)", output, re.M) if run["collect"] else []
    return run, verdict, reason, seconds, log_path, results


def finished_runs(runs, template, work_root, args):
    """Results in the order the runs finish, or one run at a time in list order with --stop-at-failure."""
    slots = cpu_slots(args.cpus, 1 if args.stop_at_failure else args.jobs)
    if args.stop_at_failure:
        for run in runs:
            yield run_one(run, template, work_root, args.timeout, slots)
        return
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, run, template, work_root, args.timeout, slots) for run in runs]
        for future in concurrent.futures.as_completed(futures):
            yield future.result()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top-list", action="append", default=[])
    parser.add_argument("--unit-list", action="append", default=[])
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("--work", default="build/tests")
    parser.add_argument("--results", default="build/results.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default=None, help="regular expression on the run id")
    parser.add_argument("--compile-only", action="store_true",
                        help="only compile the selected runs; exit 1 if one does not build")
    parser.add_argument("--seconds", default="dv/run_seconds.txt",
                        help="measured seconds of each run, to start the longest first")
    parser.add_argument("--cpus", default=None,
                        help="run each job slot on one CPU: 'all' (the CPUs this process may use) or a list")
    parser.add_argument("--stop-at-failure", action="store_true",
                        help="run one at a time in list order and stop at the first failing run")
    args = parser.parse_args()

    template = os.environ.get("SIM_RUN_TEMPLATE")
    if not template:
        sys.exit("SIM_RUN_TEMPLATE is not set; run through make")

    runs = []
    for path in args.unit_list:
        runs += unit_runs(os.path.join(ROOT, path))
    for path in args.top_list:
        runs += top_runs(os.path.join(ROOT, path))
    if args.only:
        runs = [run for run in runs if re.search(args.only, run["id"])]
    if not runs:
        sys.exit("no runs selected")
    known = read_known(os.path.join(ROOT, args.known))

    if args.compile_only:
        elab = os.environ.get("SIM_ELAB_TEMPLATE")
        if not elab:
            sys.exit("SIM_ELAB_TEMPLATE is not set; run through make")
        status = 0
        for run in runs:
            command = elab.format(top=run["top"], files=run["files"])
            result = subprocess.run(shlex.split(command), cwd=ROOT, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, text=True)
            print(f"{'BUILDS' if result.returncode == 0 else 'BROKEN'} {run['id']}")
            if result.returncode != 0:
                print(result.stdout[-2000:])
                status = 1
        return status

    work_root = os.path.join(ROOT, args.work)
    os.makedirs(work_root, exist_ok=True)
    if not args.stop_at_failure:
        runs = longest_first(runs, read_seconds(os.path.join(ROOT, args.seconds)))
    failures, known_failures, newly_passing = [], [], []
    collected, measured = [], []
    for run, verdict, reason, seconds, log_path, results in finished_runs(runs, template, work_root, args):
        measured.append(f"{run['id']} {seconds:.1f}")
        is_known = run["name"] in known or run["id"] in known
        if verdict:
            status = "PASS"
            if is_known:
                newly_passing.append(run["id"])
        elif is_known:
            status = "KNOWN"
            known_failures.append(run["id"])
        else:
            status = "FAIL"
            failures.append((run["id"], reason, log_path))
        print(f"{status:5} {run['id']:45} {seconds:7.1f} s  {reason}", flush=True)
        for key, value in results:
            collected.append(f"{key} {value} {run['id']}")
        if args.stop_at_failure and status == "FAIL":
            break

    skipped = len(runs) - len(measured)
    with open(os.path.join(work_root, "seconds.txt"), "w") as handle:
        handle.write("\n".join(sorted(measured)) + "\n")
    os.makedirs(os.path.dirname(os.path.join(ROOT, args.results)), exist_ok=True)
    with open(os.path.join(ROOT, args.results), "a") as handle:
        for line in sorted(collected):
            handle.write(line + "\n")
    for line in sorted(collected):
        print(f"RESULT {line}")
    print(f"{len(runs)} runs: {len(measured) - len(failures) - len(known_failures)} passed, "
          f"{len(known_failures)} known failures, {len(failures)} failed"
          + (f", {skipped} not run after the first failure" if skipped else ""))
    for run_id in newly_passing:
        print(f"note: {run_id} is listed as a known failure but passed")
    for run_id, reason, log_path in failures:
        print(f"failed: {run_id} ({reason}), log {os.path.relpath(log_path, ROOT)}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
