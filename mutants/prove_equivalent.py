#!/usr/bin/env python3
"""Prove a planted fault equivalent to the original RTL.

The unit is read twice, once as committed and once with the fault applied, in
the small build. By default eqy compares every partition of the two netlists
by k-induction of depth 10, and a pass of every partition is unbounded. A fault in a reset value changes the next-state logic of
a register that eqy matches by name, so such rows are checked with --from-reset
instead: both copies start from the same all-zero state, reset is held in the
first cycle, and a bounded check compares every output from the second cycle on.

With --prove the comparison from reset is unbounded: a miter of the two copies,
reset in its first cycle and compared from the second, is proved by SymbiYosys
(abc pdr by default, or k-induction with --engine smtbmc). Both copies start
from one arbitrary state, as a power-up would leave them, so registers without
a reset need not agree with the reset. The RAM macros are read as their
simulation models, because two boxes would give the two copies different read
data.
"""

import argparse
import json
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

UNIT_FILES = {
    "code_file": ("fmp_code_file", ["rtl/fmp_ram_sp.v", "rtl/fmp_delta_queue.v", "rtl/fmp_code_stream.v",
                  "rtl/fmp_code_file.v"]),
    "upd_arbiter": ("fmp_upd_arbiter", ["rtl/fmp_upd_policy.v", "rtl/fmp_meas_sched.v", "rtl/fmp_upd_arbiter.v"]),
    "ctrlupd": ("fmp_ctrlupd", ["rtl/fmp_ctrlupd.v"]),
    "osc_tracker": ("fmp_osc_tracker", ["rtl/fmp_clock_gate.v", "rtl/fmp_osc_recip.v", "rtl/fmp_osc_filter.v",
                                        "rtl/fmp_osc_meas.v", "rtl/fmp_osc_need.v", "rtl/fmp_osc_tracker.v"]),
    "osc_lv": ("fmp_osc_tracker", ["rtl/fmp_clock_gate.v", "rtl/fmp_osc_recip.v", "rtl/fmp_osc_filter.v",
                                   "rtl/fmp_osc_meas.v", "rtl/fmp_osc_need.v", "rtl/fmp_osc_tracker.v",
                                   "rtl/fmp_csr_shadow_word.v", "rtl/fmp_csr_shadow.v"]),
    "lp_freq": ("fmp_lp_clock_enables_seen", ["rtl/fmp_lp_clock_enables.v",
                                              "mutants/views/fmp_lp_clock_enables_seen.v"]),
    "vref_tracker": ("fmp_vref_tracker", ["rtl/fmp_vref_sample.v", "rtl/fmp_vref_tracker.v"]),
    "train_seq": ("fmp_train_seq", ["rtl/fmp_ram_sp.v", "rtl/fmp_train_ucode.v", "rtl/fmp_train_eval.v",
                                    "rtl/fmp_train_cost.v", "rtl/fmp_train_results.v", "rtl/fmp_train_seq.v",
                                    "rtl/fmp_train_ctrl.v", "rtl/fmp_train_word.v"]),
    "ca_code": ("fmp_code_file", ["rtl/fmp_ram_sp.v", "rtl/fmp_delta_queue.v", "rtl/fmp_code_stream.v",
                "rtl/fmp_code_file.v"]),
    "ca_arb": ("fmp_upd_arbiter", ["rtl/fmp_upd_policy.v", "rtl/fmp_meas_sched.v", "rtl/fmp_upd_arbiter.v"]),
    "ca_train": ("fmp_train_seq", ["rtl/fmp_ram_sp.v", "rtl/fmp_train_ucode.v", "rtl/fmp_train_eval.v",
                 "rtl/fmp_train_cost.v", "rtl/fmp_train_results.v", "rtl/fmp_train_seq.v",
                 "rtl/fmp_train_ctrl.v", "rtl/fmp_train_word.v"]),
    "retrain": ("fmp_retrain", ["rtl/fmp_retrain.v"]),
}

TEMPLATE = """[gold]
read_verilog -lib {macros}
read_verilog -sv -DFMP_BUILD_SMALL -DSYNTHESIS -I{incdir} {gold}
prep -top {top}

[gate]
read_verilog -lib {macros}
read_verilog -sv -DFMP_BUILD_SMALL -DSYNTHESIS -I{incdir} {gate}
prep -top {top}
{gate_renames}

[strategy sby]
use sby
depth {depth}
engine smtbmc yices
"""

RESET_TEMPLATE = """read_verilog -lib {macros}
read_verilog -sv -DFMP_BUILD_SMALL -DSYNTHESIS -I{incdir} {gold}
prep -top {top}
flatten
rename {top} gold
design -stash gold
read_verilog -lib {macros}
read_verilog -sv -DFMP_BUILD_SMALL -DSYNTHESIS -I{incdir} {gate}
prep -top {top}
flatten
rename {top} gate
design -copy-from gold -as gold gold
miter -equiv -flatten -make_outputs gold gate miter
hierarchy -top miter
memory_map
async2sync
dffunmap
opt_clean
sat -verify -seq {depth} -set-init-zero -set-at 1 in_rst_n 0 -prove trigger 0 -prove-skip 1 -show-inputs miter
"""


PREPARE_SCRIPT = """read_verilog -sv -DFMP_BUILD_SMALL -DSYNTHESIS -I{incdir} {macros} {files}
prep -top {top}
flatten
memory_map
opt_clean
write_json {ports}
expose -dff
rename {top} {name}
write_json {registers}
write_rtlil {netlist}
"""

PROVE_CONFIG = """[options]
mode prove
{depth}
[engines]
{engine}

[script]
read_rtlil {gold}
read_rtlil {gate}
read_verilog -formal {miter}
prep -top fmp_equiv_miter
"""


def prepare(work, side, top, files, macros):
    """Flatten one copy and expose its registers; return its ports and its registers."""
    paths = {key: os.path.join(work, f"{side}_{key}.{ext}")
             for key, ext in (("ports", "json"), ("registers", "json"), ("netlist", "il"))}
    script = os.path.join(work, f"{side}.ys")
    with open(script, "w") as handle:
        handle.write(PREPARE_SCRIPT.format(incdir=os.path.join(ROOT, "rtl"), macros=macros, top=top,
                                           files=" ".join(files), name=f"fmp_equiv_{side}", **paths))
    subprocess.run(["yosys", "-q", "-l", os.path.join(work, f"{side}.log"), script], check=True,
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    with open(paths["ports"]) as handle:
        ports = json.load(handle)["modules"][top]["ports"]
    with open(paths["registers"]) as handle:
        exposed = json.load(handle)["modules"][f"fmp_equiv_{side}"]["ports"]
    ports = [(name, port["direction"], len(port["bits"])) for name, port in ports.items()]
    names = {name for name, _, _ in ports}
    registers = {name: len(port["bits"]) for name, port in exposed.items() if name not in names}
    return ports, registers, paths["netlist"]


def escape(name):
    """A flattened name as a Verilog identifier."""
    return name if name.replace("_", "a").isalnum() and not name[0].isdigit() else f"\\{name} "


def write_miter(path, ports, registers, clock, reset):
    """Both copies on shared inputs from one initial state, reset in the first cycle, outputs compared after it."""
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    lines = ["module fmp_equiv_miter ("]
    lines.append(",\n".join(f"    input wire [{width - 1}:0] {name}" for name, width in inputs))
    lines.append(");")
    lines.append("")
    for side in ("gold", "gate"):
        for name, width in outputs:
            lines.append(f"  wire [{width - 1}:0] {side}_{name};")
        for index, (name, width) in enumerate(registers):
            lines.append(f"  wire [{width - 1}:0] {side}_register_{index};")
    lines.append("")
    for side in ("gold", "gate"):
        connections = [f"      .{name}({name})" for name, _ in inputs]
        connections += [f"      .{name}({side}_{name})" for name, _ in outputs]
        connections += [f"      .{escape(name)}({side}_register_{index})"
                        for index, (name, _) in enumerate(registers)]
        lines.append(f"  fmp_equiv_{side} {side} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
        lines.append("")
    lines.append("  reg reset_seen = 1'b0;")
    lines.append("")
    lines.append(f"  always @(posedge {clock}) begin")
    lines.append(f"    if (!{reset}) begin")
    lines.append("      reset_seen <= 1'b1;")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("  always @(*) begin")
    lines.append("    if ($initstate) begin")
    for index in range(len(registers)):
        lines.append(f"      assume (gold_register_{index} == gate_register_{index});")
    lines.append("    end")
    lines.append("    if (!reset_seen) begin")
    lines.append(f"      assume (!{reset});")
    lines.append("    end")
    lines.append("    if (reset_seen) begin")
    for name, _ in outputs:
        lines.append(f"      assert (gold_{name} == gate_{name});")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def prove(args, work, top, files):
    macros = os.path.join(ROOT, "dv/models/fakeram7_256x32.v")
    gold_ports, gold_registers, gold = prepare(
        work, "gold", top, [os.path.join(work, "gold", os.path.basename(name)) for name in files], macros)
    gate_ports, gate_registers, gate = prepare(
        work, "gate", top, [os.path.join(work, "gate", os.path.basename(name)) for name in files], macros)
    if gold_ports != gate_ports:
        sys.exit(f"{args.row}: the fault changes the ports of {top}")
    names = [name for name, _, _ in gold_ports]
    if "clk" not in names or "rst_n" not in names:
        sys.exit(f"{top} has no clk and rst_n to prove from reset")
    registers = sorted((name, width) for name, width in gold_registers.items()
                       if gate_registers.get(name) == width)
    miter = os.path.join(work, "miter.v")
    write_miter(miter, gold_ports, registers, "clk", "rst_n")
    if args.engine == "smtbmc":
        engine = "smtbmc yices"
        depth = f"depth {args.depth}"
    else:
        engine = "abc pdr"
        depth = ""
    job = os.path.join(work, "miter.sby")
    with open(job, "w") as handle:
        handle.write(PROVE_CONFIG.format(depth=depth, engine=engine, gold=gold, gate=gate, miter=miter))
    log = os.path.join(work, "miter.log")
    with open(log, "w") as handle:
        result = subprocess.run(["sby", "-f", "-d", os.path.join(work, "run"), job], stdout=handle,
                                stderr=subprocess.STDOUT)
    with open(log) as handle:
        status = [line.strip() for line in handle if "DONE" in line]
    proved = result.returncode == 0 and any("PASS" in line for line in status)
    what = "abc pdr" if args.engine == "pdr" else f"k-induction of depth {args.depth}"
    print(f"{args.row}: {'proved equivalent' if proved else 'not proved'} "
          f"(outputs of {top} from reset, unbounded, {what}, {len(registers)} registers in one initial state); "
          f"{status[-1].split('] ')[-1] if status else 'no result'}")
    return 0 if proved else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("row", help="fault id, e.g. M21")
    parser.add_argument("--table", default="mutants/mutants.tsv")
    parser.add_argument("--work", default="build/mutants-eqy")
    parser.add_argument("--depth", type=int, default=10)
    parser.add_argument("--top", help="module to compare instead of the unit's top, one that holds the fault")
    parser.add_argument("--unmatch", action="append", default=[],
                        help="register of the faulty copy that eqy must not pair with the original's, because "
                             "the fault changes its value but not what is read from it")
    parser.add_argument("--from-reset", action="store_true",
                        help="compare the outputs from reset with a bounded check instead of eqy")
    parser.add_argument("--prove", action="store_true",
                        help="compare the outputs from reset with an unbounded proof instead of eqy")
    parser.add_argument("--jobs", type=int, help="partitions eqy proves at once (default: its own)")
    parser.add_argument("--engine", choices=["pdr", "smtbmc"], default="pdr",
                        help="engine of --prove: abc pdr, or k-induction of --depth steps")
    args = parser.parse_args()

    rows = {}
    with open(os.path.join(ROOT, args.table)) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                fields = line.rstrip("\n").split("\t")
                rows[fields[0]] = fields
    if args.row not in rows:
        sys.exit(f"{args.row} is not in the table")
    _, unit, path, number, _, _, old, new, _ = rows[args.row]
    if unit not in UNIT_FILES:
        sys.exit(f"no equivalence set-up for unit {unit}")
    top, files = UNIT_FILES[unit]
    if args.top:
        top = args.top

    work = os.path.join(ROOT, args.work, args.row)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, "gold"))
    os.makedirs(os.path.join(work, "gate"))
    for name in files:
        for side in ("gold", "gate"):
            shutil.copy(os.path.join(ROOT, name), os.path.join(work, side, os.path.basename(name)))
    target = os.path.join(work, "gate", os.path.basename(path))
    with open(target) as handle:
        lines = handle.readlines()
    index = int(number) - 1
    if old not in lines[index]:
        sys.exit(f"{args.row}: line {number} of {path} no longer holds the old text")
    lines[index] = lines[index].replace(old, new, 1)
    with open(target, "w") as handle:
        handle.writelines(lines)

    if args.prove:
        return prove(args, work, top, files)

    if args.from_reset:
        script = RESET_TEMPLATE.format(
            macros=os.path.join(ROOT, "dv/models/fakeram7_256x32.v"), incdir=os.path.join(ROOT, "rtl"), top=top,
            gold=" ".join(os.path.join(work, "gold", os.path.basename(name)) for name in files),
            gate=" ".join(os.path.join(work, "gate", os.path.basename(name)) for name in files),
            depth=args.depth)
        job = os.path.join(work, "miter.ys")
        with open(job, "w") as handle:
            handle.write(script)
        log = os.path.join(work, "miter.log")
        result = subprocess.run(["yosys", "-q", "-l", log, job])
        print(f"{args.row}: {'proved equivalent' if result.returncode == 0 else 'not proved'} "
              f"(outputs from reset, depth {args.depth})")
        return result.returncode

    config = TEMPLATE.format(
        macros=os.path.join(ROOT, "dv/models/fakeram7_256x32.v"), incdir=os.path.join(ROOT, "rtl"), top=top,
        gold=" ".join(os.path.join(work, "gold", os.path.basename(name)) for name in files),
        gate=" ".join(os.path.join(work, "gate", os.path.basename(name)) for name in files),
        gate_renames="".join(f"cd {top}\nrename {name} {name}_faulty\ncd ..\n" for name in args.unmatch),
        depth=args.depth)
    job = os.path.join(work, "job.eqy")
    with open(job, "w") as handle:
        handle.write(config)
    jobs = ["-j", str(args.jobs)] if args.jobs else []
    result = subprocess.run(["eqy", "-f", job, "-d", os.path.join(work, "run")] + jobs)
    print(f"{args.row}: {'proved equivalent' if result.returncode == 0 else 'not proved'}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
