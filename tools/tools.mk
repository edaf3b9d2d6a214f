# Commands of the simulator, synthesis, layout and equivalence tools.
# The Makefile and the scripts outside this folder use only these variables.

SIM_NAME := poppy
SIM_VERSION_CMD := poppy --version

# one compile-and-run of a testbench; the runner fills {top}, {dut}, {seed}, {files}, {plusargs} and {work}; the design under test starts from random state
SIM_RUN_TEMPLATE := poppy sim --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} {files} {plusargs}

ELAB_NAME := gatesyn
ELAB_VERSION_CMD := gatesyn --version
# design read with latches, loops, undriven and multiply driven nets refused; the clock-gate wrapper and
# the RAM macros are black boxes
ELAB_CMD = gatesyn lint --top fmp_top --rules chip --no-latches --blackbox fmp_clock_gate $(ELAB_BLACKBOXES)

SYNTH_NAME := gatesyn
SYNTH_CMD = gatesyn
LAYOUT_NAME := laypnr
LAYOUT_EXE := /usr/local/bin/laypnr
EQUIV_NAME := eqcheck
EQUIV_CMD := eqcheck

# compile only, to tell a copy that does not build from a failing test
SIM_ELAB_TEMPLATE := poppy elab --top {top} {files}
