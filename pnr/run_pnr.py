#!/usr/bin/env python3
"""Layout of every unit in pnr/units.txt: synthesis, place and route, checks, equivalence."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CORNERS = ("WC", "BC")
CHECK_KEYS = ["setup_WC", "hold_WC", "setup_BC", "hold_BC", "signal_nets", "unrouted_nets",
              "cells", "macros", "area", "die_area", "core_area"]
CLOCK_PORTS = ("clk", "free_clk")


def flow_home():
    home = os.environ.get("FLOW_HOME", "")
    if not os.path.isfile(os.path.join(home, "Makefile")):
        sys.exit("FLOW_HOME must point at the OpenROAD flow scripts")
    return home


def slow_libraries(home):
    folder = os.path.join(home, "platforms", "asap7", "lib", "NLDM")
    names = [
        "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
        "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
        "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
        "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
        "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
        "fakeram7_256x32.lib",
    ]
    return [os.path.join(folder, name) for name in names]


def read_units(path):
    units = []
    with open(path) as text:
        for number, line in enumerate(text, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 3 or words[1] not in ("large", "small"):
                sys.exit(f"{path}:{number}: expected 'name build module [NAME=VALUE ..] [flow:NAME=VALUE ..] [sdc:FILE]'")
            unit = {"name": words[0], "build": words[1], "module": words[2], "params": [], "flow": [],
                    "sdc": "unit.sdc"}
            for word in words[3:]:
                if re.fullmatch(r"sdc:[\w.-]+\.sdc", word):
                    unit["sdc"] = word[4:]
                    if not os.path.isfile(os.path.join(os.path.dirname(os.path.abspath(path)), unit["sdc"])):
                        sys.exit(f"{path}:{number}: no constraint file {unit['sdc']}")
                    continue
                if not re.fullmatch(r"(flow:)?[A-Z_][A-Z0-9_]*=\S+", word):
                    sys.exit(f"{path}:{number}: cannot read '{word}'")
                if word.startswith("flow:"):
                    unit["flow"].append(word[5:])
                else:
                    unit["params"].append(word)
            units.append(unit)
    return units


def run(command, log_path, env=None, cwd=None):
    start = time.time()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        status = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, env=env, cwd=cwd)
    return status, time.time() - start


def drc_count(path, failures, label):
    # an empty report is a clean one; every violation opens with its type
    if not os.path.isfile(path):
        failures.append(f"{label}: no report")
        return None
    with open(path) as text:
        content = text.read()
    count = len(re.findall(r"^\s*violation type:", content, re.M))
    if content.strip() and count == 0:
        failures.append(f"{label}: report not understood")
        return None
    return count


def read_checks(path, failures):
    figures = {}
    if not os.path.isfile(path):
        failures.append("no check figures from the layout")
        return figures
    with open(path) as text:
        for line in text:
            words = line.split()
            if not words:
                continue
            if len(words) != 2:
                failures.append(f"check figures: cannot read '{line.strip()}'")
                continue
            if words[0] == "drc_report":
                figures[words[0]] = words[1]
                continue
            try:
                figures[words[0]] = float(words[1])
            except ValueError:
                failures.append(f"check figures: cannot read '{line.strip()}'")
    for key in CHECK_KEYS + ["drc_report"]:
        if key not in figures:
            failures.append(f"check figures: {key} missing")
    return figures


def clocks_of(netlist):
    with open(netlist) as text:
        header = text.read(200000)
    return [port for port in CLOCK_PORTS if re.search(r"^\s*input\s+" + port + r"\s*;", header, re.M)]


def lay_out(unit, args, home, libraries):
    name = f"{unit['name']}.{unit['build']}"
    work = os.path.join(args.work, name)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    file_list = os.path.join(REPO, "rtl", f"fmp_{unit['build']}.f")
    sdc = os.path.join(os.path.dirname(os.path.abspath(args.units)), unit["sdc"])
    row = {"unit": unit["name"], "build": unit["build"], "failures": [], "times": {}}
    failures = row["failures"]

    # synthesis
    synth_dir = os.path.join(work, "synth")
    command = args.synth_cmd.split() + [file_list, unit["module"], sdc, synth_dir, str(args.cores),
                                        " ".join(libraries)] + unit["params"]
    status, row["times"]["synthesis"] = run(command, os.path.join(work, "synth.log"))
    netlist = os.path.join(synth_dir, unit["module"] + ".v")
    if status != 0 or not os.path.isfile(netlist):
        failures.append(f"synthesis failed (exit {status})")
        return row
    clocks = clocks_of(netlist)

    # place and route to the finished layout; the netlist goes in as the flow's synthesis result,
    # and -o keeps make from building it again
    layout = os.path.join(work, "layout")
    results = os.path.join(layout, "results", "asap7", name, "base")
    reports = os.path.join(layout, "reports", "asap7", name, "base")
    os.makedirs(results)
    shutil.copyfile(netlist, os.path.join(results, "1_2_yosys.v"))
    shutil.copyfile(sdc, os.path.join(results, "1_2_yosys.sdc"))
    env = dict(os.environ)
    env.update({
        "UNIT_NAME": name,
        "UNIT_MODULE": unit["module"],
        "UNIT_NETLIST": netlist,
        "UNIT_SDC": sdc,
        "UNIT_SETTINGS": os.path.join(REPO, "pnr"),
    })
    # hook scripts are named from the repository, the flow runs in the layout folder
    flow_variables = []
    for variable in args.flow_var + unit["flow"]:
        key, value = variable.split("=", 1)
        flow_variables.append(f"{key}={os.path.abspath(value)}" if key.endswith("_TCL") else variable)
    make = ["make", "-f", os.path.join(home, "Makefile"), f"DESIGN_CONFIG={os.path.join(REPO, 'pnr', 'config.mk')}",
            f"WORK_HOME={layout}", f"NUM_CORES={args.cores}"] + flow_variables + \
           ["-o", os.path.join(results, "1_2_yosys.v"), "-o", os.path.join(results, "1_2_yosys.sdc")]
    row["times"]["layout"] = 0.0
    for target in ("route", "finish"):
        status, seconds = run(make + [target], os.path.join(work, f"{target}.log"), env=env, cwd=layout)
        row["times"]["layout"] += seconds
        if status != 0:
            failures.append(f"layout stopped at {target} (exit {status}, log {work}/{target}.log)")
            return row

    # checks of the finished layout
    figures = read_checks(os.path.join(reports, "unit_checks.txt"), failures)
    row.update(figures)
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = figures.get(f"{kind}_{corner}")
            if slack is not None and slack < 0:
                failures.append(f"{kind} slack {slack:.1f} ps at {corner}")
    for key in ("unrouted_nets", "wiring_faults"):
        if figures.get(key, 0) > 0:
            failures.append(f"{key.replace('_', ' ')}: {figures[key]:.0f}")
    route_drc = drc_count(os.path.join(reports, "5_route_drc.rpt"), failures, "router DRC")
    final_drc = drc_count(figures.get("drc_report", os.path.join(reports, "missing")), failures, "final DRC")
    counts = [count for count in (route_drc, final_drc) if count is not None]
    row["drc"] = max(counts) if len(counts) == 2 else None
    if row["drc"]:
        failures.append(f"DRC violations: {route_drc} after routing, {final_drc} in the finished layout")

    # equivalence of the routed netlist with the RTL
    final_netlist = os.path.join(results, "6_final.v")
    if not os.path.isfile(final_netlist):
        failures.append("no routed netlist")
        return row
    command = args.equiv_cmd.split() + ["--top", unit["module"], "--file-list", file_list, "--define", "FMP_ASAP7_CELLS",
                                        "--netlist", final_netlist, "--stages", os.path.join(synth_dir, "stages"),
                                        "--work", os.path.join(work, "equiv"), "--threads", str(args.cores)]
    for library in libraries:
        command += ["--lib", library]
    for parameter in unit["params"]:
        command += ["--param", parameter]
    for clock in clocks:
        command += ["--clock", clock]
    status, row["times"]["equivalence"] = run(command, os.path.join(work, "equiv.log"))
    row["equivalence"] = f"exit {status}"
    if status != 0:
        failures.append(f"equivalence not proved (exit {status}, log {work}/equiv.log)")
        return row
    # whether an x of the RTL had to be taken as any value for the proof
    claim_path = os.path.join(work, "equiv", "claim.txt")
    claim = open(claim_path).read().strip() if os.path.isfile(claim_path) else ""
    if claim == "x_free":
        row["equivalence"] = "equal"
    elif claim == "x_any_value":
        row["equivalence"] = "equal, x any"
    else:
        failures.append(f"equivalence: claim not understood ({claim_path})")
    return row


def figure(row, key, digits=0):
    value = row.get(key)
    if value is None:
        return "-"
    if isinstance(value, float):
        return f"{value:,.{digits}f}"
    return str(value)


def source_state():
    try:
        commit = subprocess.check_output(["git", "rev-parse", "--short", "HEAD"], cwd=REPO, text=True).strip()
        changed = subprocess.check_output(["git", "status", "--porcelain", "--untracked-files=no"], cwd=REPO,
                                          text=True).strip()
    except (OSError, subprocess.CalledProcessError):
        return "commit unknown"
    return f"commit {commit}" + (" with uncommitted changes" if changed else "")


def summary_lines(rows, state):
    header = ("unit", "build", "cells", "macros", "area um2", "util %", "setup WC", "hold WC", "setup BC", "hold BC", "DRC",
              "unrouted", "equivalence", "minutes", "result")
    table = [header]
    for row in rows:
        minutes = sum(row["times"].values()) / 60.0
        utilization = None
        if row.get("area") is not None and row.get("core_area"):
            utilization = 100.0 * row["area"] / row["core_area"]
        table.append((row["unit"], row["build"], figure(row, "cells"), figure(row, "macros"), figure(row, "area", 1),
                      figure({"utilization": utilization}, "utilization", 1),
                      figure(row, "setup_WC", 1), figure(row, "hold_WC", 1), figure(row, "setup_BC", 1),
                      figure(row, "hold_BC", 1), figure(row, "drc"), figure(row, "unrouted_nets"),
                      row.get("equivalence", "-"), f"{minutes:.1f}", "FAIL" if row["failures"] else "pass"))
    widths = [max(len(line[column]) for line in table) for column in range(len(header))]
    lines = [state, ""] + ["  ".join(cell.rjust(width) if index else cell.ljust(width)
                       for index, (cell, width) in enumerate(zip(line, widths))) for line in table]
    for row in rows:
        for failure in row["failures"]:
            lines.append(f"{row['unit']}: {failure}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default=os.path.join(REPO, "pnr", "units.txt"))
    parser.add_argument("--only", default="")
    parser.add_argument("--work", required=True)
    parser.add_argument("--cores", type=int, default=4)
    parser.add_argument("--synth-cmd", required=True)
    parser.add_argument("--equiv-cmd", required=True)
    parser.add_argument("--flow-var", action="append", default=[])
    args = parser.parse_args()
    args.work = os.path.abspath(args.work)

    home = flow_home()
    libraries = slow_libraries(home)
    units = [unit for unit in read_units(args.units) if re.search(args.only, f"{unit['name']}.{unit['build']}")]
    if not units:
        sys.exit("no unit selected")
    os.makedirs(args.work, exist_ok=True)

    state = source_state()
    rows = []
    for unit in units:
        print(f"layout of {unit['name']} ({unit['module']}, {unit['build']} build)", flush=True)
        row = lay_out(unit, args, home, libraries)
        rows.append(row)
        times = ", ".join(f"{step} {seconds / 60.0:.1f} min" for step, seconds in row["times"].items())
        print(f"  {'FAIL' if row['failures'] else 'pass'} ({times})", flush=True)
        for failure in row["failures"]:
            print(f"  {failure}", flush=True)
        with open(os.path.join(args.work, "summary.txt"), "w") as summary:
            summary.write("\n".join(summary_lines(rows, state)) + "\n")

    print("\n".join(summary_lines(rows, state)))
    return 1 if any(row["failures"] for row in rows) else 0


if __name__ == "__main__":
    sys.exit(main())
