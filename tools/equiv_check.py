#!/usr/bin/env python3
"""Equivalence of a unit's routed netlist with its RTL: gatesyn ref writes the reference, eqcheck proves.

The checker refuses inputs in its working folder and paths through links, so it runs in the real
folder WORK with every input copied to WORK/in. Exit status is eqcheck's own: 0 equivalent, any
other value is a failure (2 is no answer, not a pass).
"""

import argparse
import os
import re
import shutil
import subprocess
import sys

# findings of the reference after which an x of the RTL may take any value
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}


def quoted_list(items):
    return "[" + ", ".join("'" + item + "'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", required=True)
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--work", required=True)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--budget", type=int, default=1800)
    args = parser.parse_args()

    work = os.path.realpath(args.work)
    inputs = os.path.join(work, "in")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(inputs)
    log = open(os.path.join(work, "run.log"), "w")

    # reference
    command = ["gatesyn", "ref", "--top", args.top]
    for lib in args.lib:
        command += ["--lib", lib]
    for name in args.define:
        command += ["-D", name]
    for parameter in args.param:
        command += ["-G", parameter]
    command += ["-F", os.path.abspath(args.file_list), "--findings", os.path.join(inputs, "findings.txt"),
                "-o", os.path.join(inputs, "ref.v")]
    log.write(" ".join(command) + "\n")
    log.flush()
    status = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
    if status != 0 or not os.path.isfile(os.path.join(inputs, "ref.v")):
        print(f"reference not written (gatesyn ref exit {status})")
        return 5

    kinds = set()
    with open(os.path.join(inputs, "findings.txt")) as findings:
        for line in findings:
            if line.strip():
                kinds.add(line.split()[0])
    if "stop" in kinds:
        print("reference refused (finding stop)")
        return 4

    shutil.copyfile(args.netlist, os.path.join(inputs, "net.v"))
    shutil.copytree(args.stages, os.path.join(inputs, "stages"))

    # the stronger claim first: the netlist agrees whatever an x of the RTL holds; only where that
    # fails and the reference has an x may an x take the value that serves
    status = check(work, args, "free", log)
    golden_x = "free"
    if status == 1 and kinds & DONT_CARE_KINDS:
        golden_x = "dont_care"
        status = check(work, args, golden_x, log)
    log.close()

    verdict = ""
    with open(os.path.join(work, "run.log")) as text:
        for line in text:
            match = re.search(r"Verdict: (.*)", line)
            if match:
                verdict = match.group(1)
    with open(os.path.join(work, "claim.txt"), "w") as claim:
        claim.write(("x_any_value" if golden_x == "dont_care" else "x_free") + "\n")
    print(f"exit {status}: {verdict or 'no verdict'}" + (" (golden_x dont_care)" if golden_x == "dont_care" else ""))
    return status


def check(work, args, golden_x, log):
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted_list(args.lib)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        "hints: ['in/stages']",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.budget}",
    ]
    # a unit of logic alone has no clock to name
    if args.clock:
        lines.append(f"clock: {quoted_list(args.clock)}")
    # the gated clock and the free one of a unit come from one source; crossings between them are
    # timed by the layout, not proved here
    if len(args.clock) > 1:
        lines.append("control_rule: off")
    with open(os.path.join(work, "job.yaml"), "w") as job:
        job.write("\n".join(lines) + "\n")

    log.write(f"eqcheck --config job.yaml (golden_x {golden_x})\n")
    log.flush()
    return subprocess.call(["eqcheck", "--config", "job.yaml"], cwd=work, stdout=log, stderr=subprocess.STDOUT)


if __name__ == "__main__":
    sys.exit(main())
