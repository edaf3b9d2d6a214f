#!/usr/bin/env python3
"""Prove that a unit ignores one of its inputs while another input is low.

The unit is read twice in the small build, once as committed and once with the
input replaced inside the unit by a copy that is zero while the qualifying input
is low. Both are flattened, every signal of the same name is paired, and each
pair is proved equal from the pairs that feed it, registers included. Because
every register is paired, the result holds for every clock and reset sequence,
gated clocks included.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys

from prove_equivalent import ROOT, UNIT_FILES

SCRIPT = """read_verilog -sv -DFMP_BUILD_SMALL -DSYNTHESIS -I{incdir} {gold}
prep -top {top}
flatten
memory_map
opt_clean
rename {top} gold
design -stash gold
read_verilog -sv -DFMP_BUILD_SMALL -DSYNTHESIS -I{incdir} {gate}
prep -top {top}
flatten
memory_map
opt_clean
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple
equiv_induct
equiv_status -assert
"""


def mask_input(path, top, unread, qualifier):
    """Read the input only through a copy that is zero while the qualifier is low."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    seen = f"{unread}_seen"
    result = []
    header = None
    width = None
    for line in lines:
        if header is None and re.match(rf"\s*module\s+{top}\b", line):
            header = True
        if header:
            match = re.match(rf"\s*input\s+wire\s+(\[[^]]+\])\s+{unread}\s*,?\s*$", line)
            if match:
                width = match.group(1)
            result.append(line)
            if re.match(r"\s*\);", line):
                header = False
                if width is None:
                    sys.exit(f"{top} has no vector input {unread}")
                result.append(f"  wire {width} {seen} = {qualifier} ? {unread} : {{$bits({unread}){{1'b0}}}};")
            continue
        result.append(re.sub(rf"(?<!\.)\b{unread}\b", seen, line))
    with open(path, "w") as handle:
        handle.write("\n".join(result))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", help="unit of the fault table, e.g. osc_tracker")
    parser.add_argument("--input", required=True, help="input the unit should ignore")
    parser.add_argument("--unless", required=True, help="input that must be high for the first one to be read")
    parser.add_argument("--work", default="build/mutants-unread")
    args = parser.parse_args()

    if args.unit not in UNIT_FILES:
        sys.exit(f"no set-up for unit {args.unit}")
    top, files = UNIT_FILES[args.unit]
    work = os.path.join(ROOT, args.work, args.unit)
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        os.makedirs(os.path.join(work, side))
        for name in files:
            shutil.copy(os.path.join(ROOT, name), os.path.join(work, side, os.path.basename(name)))
    top_file = [name for name in files if os.path.basename(name) == f"{top}.v"]
    if not top_file:
        sys.exit(f"no file {top}.v in unit {args.unit}")
    mask_input(os.path.join(work, "gate", f"{top}.v"), top, args.input, args.unless)

    script = os.path.join(work, "unread.ys")
    with open(script, "w") as handle:
        handle.write(SCRIPT.format(
            incdir=os.path.join(ROOT, "rtl"), top=top,
            gold=" ".join(os.path.join(work, "gold", os.path.basename(name)) for name in files),
            gate=" ".join(os.path.join(work, "gate", os.path.basename(name)) for name in files)))
    log = os.path.join(work, "unread.log")
    result = subprocess.run(["yosys", "-q", "-l", log, script], stdout=subprocess.DEVNULL,
                            stderr=subprocess.DEVNULL)
    with open(log) as handle:
        status = [line.strip() for line in handle if "are proven and" in line]
    proved = result.returncode == 0 and bool(status)
    print(f"{top}: {args.input} {'proved' if proved else 'not proved'} unread while {args.unless} is low"
          f" ({status[-1] if status else 'no result'})")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
