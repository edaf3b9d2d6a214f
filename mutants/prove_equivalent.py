#!/usr/bin/env python3
"""Prove a planted fault equivalent to the original RTL.

The unit is read twice, once as committed and once with the fault applied, in
the small build. By default eqy compares every partition of the two netlists
with a bounded proof. A fault in a reset value changes the next-state logic of
a register that eqy matches by name, so such rows are checked with --from-reset
instead: both copies start from the same all-zero state, reset is held in the
first cycle, and a bounded check compares every output from the second cycle on.
"""

import argparse
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

UNIT_FILES = {
    "code_file": ("fmp_code_file", ["rtl/fmp_ram_sp.v", "rtl/fmp_delta_queue.v", "rtl/fmp_code_stream.v",
                  "rtl/fmp_code_file.v"]),
    "upd_arbiter": ("fmp_upd_arbiter", ["rtl/fmp_upd_policy.v", "rtl/fmp_upd_arbiter.v"]),
    "ctrlupd": ("fmp_ctrlupd", ["rtl/fmp_ctrlupd.v"]),
    "osc_tracker": ("fmp_osc_tracker", ["rtl/fmp_clock_gate.v", "rtl/fmp_osc_recip.v", "rtl/fmp_osc_filter.v",
                                        "rtl/fmp_osc_meas.v", "rtl/fmp_osc_need.v", "rtl/fmp_osc_tracker.v"]),
    "lp_freq": ("fmp_lp_clock_enables_seen", ["rtl/fmp_lp_clock_enables.v",
                                              "mutants/views/fmp_lp_clock_enables_seen.v"]),
    "train_seq": ("fmp_train_seq", ["rtl/fmp_ram_sp.v", "rtl/fmp_train_ucode.v", "rtl/fmp_train_eval.v",
                                    "rtl/fmp_train_cost.v", "rtl/fmp_train_results.v", "rtl/fmp_train_seq.v",
                                    "rtl/fmp_train_ctrl.v", "rtl/fmp_train_word.v"]),
}

TEMPLATE = """[gold]
read_verilog -lib {macros}
read_verilog -sv -DFMP_BUILD_SMALL -DSYNTHESIS -I{incdir} {gold}
prep -top {top}

[gate]
read_verilog -lib {macros}
read_verilog -sv -DFMP_BUILD_SMALL -DSYNTHESIS -I{incdir} {gate}
prep -top {top}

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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("row", help="fault id, e.g. M21")
    parser.add_argument("--table", default="mutants/mutants.tsv")
    parser.add_argument("--work", default="build/mutants-eqy")
    parser.add_argument("--depth", type=int, default=10)
    parser.add_argument("--top", help="module to compare instead of the unit's top, one that holds the fault")
    parser.add_argument("--from-reset", action="store_true",
                        help="compare the outputs from reset with a bounded check instead of eqy")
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
        depth=args.depth)
    job = os.path.join(work, "job.eqy")
    with open(job, "w") as handle:
        handle.write(config)
    result = subprocess.run(["eqy", "-f", job, "-d", os.path.join(work, "run")])
    print(f"{args.row}: {'proved equivalent' if result.returncode == 0 else 'not proved'}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
