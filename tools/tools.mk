# Commands of the simulator, synthesis, layout and equivalence tools.
# The Makefile and the scripts outside this folder use only these variables.

SIM_NAME := poppy
SIM_VERSION_CMD := poppy --version

# one compile-and-run of a testbench; the runner fills {top}, {dut}, {seed}, {files}, {plusargs} and {work}; the design under test starts from random state
# The build of each run is held to one thread, because the runner already starts JOBS runs side by side
# and the extra build threads only add CPU time.
SIM_RUN_TEMPLATE := poppy sim --build-threads 1 --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} {files} {plusargs}

ELAB_NAME := gatesyn
ELAB_VERSION_CMD := gatesyn --version
# design read as synthesis reads it, with latches, loops, undriven and multiply driven nets refused; the
# RAM macros and the ASAP7 gate cell stay black boxes, and a box with the pins CLK, ENA, SE and GCLK is
# taken as a clock gate whose own latch samples ENA
ELAB_CMD = gatesyn lint --top fmp_top --rules chip --no-latches $(foreach name,$(ELAB_DEFINES),-D $(name)) \
	$(foreach name,$(ELAB_BOXES),--blackbox $(name))
# the same rules on the simulation models of the gate and the RAM macros, with latches permitted, for
# races of the code that simulation runs
ELAB_MODEL_CMD = gatesyn lint --top fmp_top --rules chip
# lines of the logs: a warning with code, file and register; the note that warnings of one code were left
# out (at most 20 of a code are printed); the version line and the notes that need no action
ELAB_WARNING_PATTERN := ^Warning: \[(?P<code>[A-Z]+-[0-9]+)\] (?P<file>[^ :]+):[0-9]+: (?P<name>[^ ]+)
ELAB_TRUNCATED_PATTERN := ^Note: \[[A-Z]+-[0-9]+\] [0-9]+ more like these
ELAB_QUIET_PATTERN := ^(generated-by: gatesyn |Note: \[BASE-008\] inputs generated-by: )

SYNTH_NAME := gatesyn
SYNTH_CMD = gatesyn
LAYOUT_NAME := laypnr
LAYOUT_EXE := /usr/local/bin/laypnr
EQUIV_NAME := eqcheck
EQUIV_CMD := eqcheck

# compile only, to tell a copy that does not build from a failing test
SIM_ELAB_TEMPLATE := poppy elab --top {top} {files}

# layout release flow (make pnr): unit synthesis with the stages that guide the equivalence check, the
# router under the stock flow scripts, and the equivalence check of each routed netlist
LAYOUT_SYNTH_CMD := gatesyn tools/layout_synth.tcl
LAYOUT_FLOW_VARIABLES := OPENROAD_EXE=$(LAYOUT_EXE) LAYOUT_CHECKS_TCL=tools/layout_checks.tcl
EQUIV_CHECK_CMD = $(PYTHON) tools/equiv_check.py

# gate-level run of a netlist with the ASAP7 RVT cell models: four-state, so every register and RAM word
# starts unknown, and zero-delay cells with specify paths and timing checks off; the runner fills {top},
# {seed}, {files} and {plusargs}
SIM_GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
SIM_GATE_CELLS = $(sort $(wildcard $(SIM_GATE_CELL_DIR)/*RVT*.v)) $(SIM_GATE_CELL_DIR)/empty.v
SIM_GATE_TEMPLATE = poppy sim --top {top} --seed {seed} -nospecify --timescale 1ns/1ps $(SIM_GATE_CELLS) {files} {plusargs}
