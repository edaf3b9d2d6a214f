include tools/tools.mk

PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
# run-id filter of the test runner, a regular expression
ONLY ?=
BUILDS := large small
export SIM_RUN_TEMPLATE SIM_ELAB_TEMPLATE

VERILATOR ?= verilator
SLANG ?= slang
LINT_WAIVERS := lint/verilator.vlt

FORMAL_JOBS := $(basename $(notdir $(wildcard formal/*.sby)))

.PHONY: formal synth tools-check all regs regs-check lint lint-verilator lint-slang elab test test-python test-unit test-unit-verilator test-top \
	test-idle-sweep mutants mutants-draw results clean

all: lint elab test

# register map
regs:
	$(PYTHON) regs/gen_regs.py

regs-check:
	$(PYTHON) regs/gen_regs.py --check

# lint
lint: regs-check lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "verilator lint, $$build build"; \
	  $(VERILATOR) --lint-only -Wall --top-module fmp_top $(LINT_WAIVERS) -Irtl -F rtl/fmp_$$build.f \
	    -f dv/models/fmp_macros.f || exit 1; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "slang, $$build build"; \
	  $(SLANG) --top fmp_top -Irtl -F rtl/fmp_$$build.f -f dv/models/fmp_macros.f -Werror || exit 1; \
	done

# elaboration check: no unintended latch, loop, undriven or multiply driven net, and no
# warning that lint/elab_waivers.txt does not list, on the RTL as synthesis reads it and on the
# simulation models of the clock gate and the RAM macros
MACRO_MODELS := $(shell grep -v '^\s*\#' dv/models/fmp_macros.f)
# the clock gate is read in its cell form, so the check sees the gate cell and not a box around it
ELAB_DEFINES := FMP_ASAP7_CELLS
ELAB_BOXES := $(foreach model,$(MACRO_MODELS),$(basename $(notdir $(model)))) ICGx1_ASAP7_75t_R
ELAB_WAIVERS := lint/elab_waivers.txt

elab:
	@mkdir -p $(BUILD)/elab
	@for build in $(BUILDS); do \
	  echo "elaboration check, $$build build"; \
	  $(ELAB_CMD) lint/elab_cells.v -F rtl/fmp_$$build.f $(MACRO_MODELS) > $(BUILD)/elab/$$build.log 2>&1; status=$$?; \
	  cat $(BUILD)/elab/$$build.log; \
	  if [ $$status -ne 0 ]; then echo "elaboration check failed: $$build build"; exit 1; fi; \
	  echo "elaboration check of the simulation models, $$build build"; \
	  $(ELAB_MODEL_CMD) -F rtl/fmp_$$build.f $(MACRO_MODELS) > $(BUILD)/elab/$$build.models.log 2>&1; status=$$?; \
	  cat $(BUILD)/elab/$$build.models.log; \
	  if [ $$status -ne 0 ]; then echo "elaboration check of the models failed: $$build build"; exit 1; fi; \
	done
	@$(PYTHON) lint/check_elab.py --waivers $(ELAB_WAIVERS) --warning-pattern '$(ELAB_WARNING_PATTERN)' \
	  --truncated-pattern '$(ELAB_TRUNCATED_PATTERN)' --quiet-pattern '$(ELAB_QUIET_PATTERN)' \
	  $(foreach build,$(BUILDS),$(BUILD)/elab/$(build).log $(BUILD)/elab/$(build).models.log) || { echo "elaboration check failed: warnings"; exit 1; }

# tests
test: test-python test-unit test-top mutants results

test-python:
	$(PYTHON) dv/python/test_filter_ref.py

test-unit:
	@rm -f $(BUILD)/results.txt
	$(PYTHON) dv/run_tests.py --unit-list dv/unit/units.txt --jobs $(JOBS) --cpus all --work $(BUILD)/unit --results $(BUILD)/results.txt $(if $(ONLY),--only '$(ONLY)')

test-top:
	$(PYTHON) dv/run_tests.py --top-list dv/tests/tests.txt --top-list dv/tests/lp_tests.txt --top-list dv/tests/osc_tests.txt --top-list dv/tests/train_tests.txt --top-list dv/tests/rel_tests.txt --top-list dv/tests/rev_tests.txt --top-list dv/tests/vtarget_tests.txt --top-list dv/tests/vref_tests.txt --top-list dv/tests/lv_tests.txt --top-list dv/tests/ca_tests.txt --top-list dv/tests/port_tests.txt --top-list dv/tests/window_tests.txt --jobs $(JOBS) --cpus all --work $(BUILD)/top --results $(BUILD)/results.txt $(if $(ONLY),--only '$(ONLY)')

# the idle-window target over many seeds of both builds, outside make test
test-idle-sweep:
	@rm -f $(BUILD)/idle-sweep/results.txt
	$(PYTHON) dv/run_tests.py --top-list dv/tests/idle_sweep.txt --jobs $(JOBS) --cpus all --work $(BUILD)/idle-sweep --results $(BUILD)/idle-sweep/results.txt $(if $(ONLY),--only '$(ONLY)')

# unit runs of dv/unit/units.txt in Verilator too, for the units whose result may hang on how the
# simulator orders a gated clock against its source
VERILATOR_UNITS ?= clock_gate
VERILATOR_UNIT_OPTIONS := --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
	-Wno-style -Irtl

test-unit-verilator:
	@mkdir -p $(BUILD)/unit-verilator
	@grep -v '^\s*\#' dv/unit/units.txt | grep -v '^\s*$$' > $(BUILD)/unit-verilator/units.txt; \
	status=0; runs=0; \
	while read -r name build seed top dut list plusargs; do \
	  case " $(VERILATOR_UNITS) " in *" $$name "*) ;; *) continue ;; esac; \
	  runs=$$((runs + 1)); run=$$name.$$build.$$seed; dir=$(BUILD)/unit-verilator/$$run; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  define=; if [ $$build = small ]; then define=+define+FMP_BUILD_SMALL; fi; \
	  if ! $(VERILATOR) $(VERILATOR_UNIT_OPTIONS) -j $(JOBS) $$define -f $$list --top-module $$top -Mdir $$dir \
	      -o sim > $$dir/build.log 2>&1; then \
	    echo "FAIL  $$run (did not build, log $$dir/build.log)"; status=1; continue; \
	  fi; \
	  $$dir/sim +verilator+seed+$$seed +verilator+rand+reset+2 $$plusargs > $$dir/run.log 2>&1 < /dev/null; code=$$?; \
	  if [ $$code -eq 0 ] && grep -q '^TEST PASSED' $$dir/run.log && ! grep -q '^TEST FAILED' $$dir/run.log; then \
	    echo "PASS  $$run"; \
	  else \
	    echo "FAIL  $$run (exit code $$code, log $$dir/run.log)"; status=1; \
	  fi; \
	done < $(BUILD)/unit-verilator/units.txt; \
	if [ $$runs -eq 0 ]; then echo "no unit runs of $(VERILATOR_UNITS)"; status=1; fi; \
	exit $$status

results:
	@echo "measured results (make test):"
	@sort $(BUILD)/results.txt 2>/dev/null || true

# planted faults; the table is drawn once and only grows
mutants:
	$(PYTHON) mutants/run_mutants.py --table mutants/mutants.tsv --jobs $(JOBS) --pin --work $(BUILD)/mutants

mutants-draw:
	$(PYTHON) mutants/draw_mutants.py --table mutants/mutants.tsv

clean:
	rm -rf $(BUILD)

tools-check:
	@$(SIM_VERSION_CMD) && $(ELAB_VERSION_CMD)

# synthesis and setup timing of both builds at the slow corner
synth:
	@mkdir -p $(BUILD)/synth
	@for build in $(BUILDS); do \
	  echo "synthesis, $$build build"; \
	  rm -f $(BUILD)/synth/$$build/summary.txt; \
	  $(SYNTH_CMD) tools/synth.tcl $$build $(BUILD)/synth/$$build $(JOBS) > $(BUILD)/synth/$$build.log 2>&1; status=$$?; \
	  cat $(BUILD)/synth/$$build/summary.txt 2>/dev/null; \
	  if [ $$status -ne 0 ]; then tail -n 20 $(BUILD)/synth/$$build.log; echo "synthesis failed: $$build build"; exit 1; fi; \
	done

# layout of every unit of pnr/units.txt, timed at the slow and fast corners, and the equivalence of
# each routed netlist with its RTL, then make gate-sim (release only, not in CI); one layout at a time on
# PNR_CORES threads
PNR_CORES ?= 4

.PHONY: pnr
pnr:
	$(PYTHON) pnr/run_pnr.py --work $(BUILD)/pnr --cores $(PNR_CORES) --synth-cmd '$(LAYOUT_SYNTH_CMD)' \
	  --equiv-cmd '$(EQUIV_CHECK_CMD)' $(foreach variable,$(LAYOUT_FLOW_VARIABLES),--flow-var $(variable)) \
	  $(if $(ONLY),--only '$(ONLY)')
	@$(if $(ONLY),echo "gate-level simulation not run: ONLY selects units",$(MAKE) --no-print-directory gate-sim BUILD=$(BUILD) JOBS=$(JOBS))

# gate-level simulation of both netlists, synthesized first where one is missing or older than its
# sources: each test of the lists in GATE_LIST beside its RTL run, and the reset from unknown state
GATE_NETLISTS := $(foreach build,$(BUILDS),$(BUILD)/synth/$(build)/fmp_top.v)
GATE_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/*.f) tools/synth.tcl pnr/top.sdc
GATE_LIST ?= dv/gate/gate_tests.txt
export SIM_GATE_TEMPLATE

.PHONY: gate-sim
gate-sim: $(GATE_NETLISTS)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set; it must point at the flow that holds platforms/asap7"; exit 1; }
	$(PYTHON) dv/gate/run_gate.py $(foreach list,$(GATE_LIST),--list $(list)) --netlists $(BUILD)/synth --work $(BUILD)/gate \
	  --jobs $(JOBS)

$(GATE_NETLISTS) &: $(GATE_SOURCES)
	$(MAKE) --no-print-directory synth BUILD=$(BUILD) JOBS=$(JOBS)

# proofs of the handshake engines and the arbiter, every task of every job; a task that
# fails or does not finish fails the target
# JOBS proofs run side by side, the arbiter's first because it has the most tasks; a job whose exit status
# is missing or not zero fails the target
FORMAL_ORDER := $(filter fmp_upd_arbiter,$(FORMAL_JOBS)) $(filter-out fmp_upd_arbiter,$(FORMAL_JOBS))
FORMAL_DIR = $(abspath $(BUILD))/formal

formal:
	@rm -rf $(BUILD)/formal; mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_ORDER) | xargs -P $(JOBS) -I{} sh -c \
	  'cd formal && sby -f --prefix $(FORMAL_DIR)/{} {}.sby > $(FORMAL_DIR)/{}.log 2>&1; echo $$? > $(FORMAL_DIR)/{}.rc'
	@status=0; for job in $(FORMAL_JOBS); do \
	  echo "proof $$job"; \
	  grep -h "DONE" $(BUILD)/formal/$$job.log; \
	  if [ "$$(cat $(BUILD)/formal/$$job.rc 2>/dev/null)" != 0 ]; then \
	    status=1; tail -n 20 $(BUILD)/formal/$$job.log; echo "proof failed: $$job"; \
	  fi; \
	done; exit $$status

# line, branch and cover-point coverage of the RTL in Verilator, from the runs of the coverage list
# dv/coverage/coverage_runs.txt, each a run of the test lists; fails when a listed run is not in the
# test lists, when a run fails that neither known-failure list holds, when a cover point of the test
# plan is missing or never hit, or when the total is below 90% of lines or of branches
COVERAGE_TESTS := --top-list dv/tests/tests.txt --top-list dv/tests/lp_tests.txt --top-list dv/tests/osc_tests.txt \
	--top-list dv/tests/train_tests.txt --top-list dv/tests/rel_tests.txt --top-list dv/tests/rev_tests.txt \
	--top-list dv/tests/vtarget_tests.txt --top-list dv/tests/vref_tests.txt --top-list dv/tests/lv_tests.txt --top-list dv/tests/ca_tests.txt \
	--top-list dv/tests/port_tests.txt --top-list dv/tests/window_tests.txt --unit-list dv/unit/units.txt
COVERAGE_LISTS := $(COVERAGE_TESTS) --known dv/tests/known_failures.txt --known dv/coverage/known_failures.txt
COVERAGE_RUNS := dv/coverage/coverage_runs.txt

# the coverage runs and the report; $(1) is the work folder, $(2) the selection of runs
define coverage_recipe
	@mkdir -p $(1)
	@status=0; \
	$(PYTHON) dv/coverage/run_coverage.py $(COVERAGE_LISTS) $(2) --jobs $(JOBS) --work $(1) \
	  $(if $(ONLY),--only '$(ONLY)') || status=1; \
	$(PYTHON) dv/coverage/report.py $(1)/coverage.dat --exclusions dv/coverage/exclusions.txt \
	  --plan doc/test_plan.rst --missed $(1)/missed.txt > $(1)/report.txt 2>&1 || status=1; \
	cat $(1)/report.txt; \
	if [ $$status -ne 0 ]; then echo "coverage failed"; fi; exit $$status
endef

.PHONY: coverage coverage-all coverage-list
coverage:
	$(call coverage_recipe,$(BUILD)/coverage,--select $(COVERAGE_RUNS))

# every run of the test lists, to choose the coverage list again (not in CI)
coverage-all:
	$(call coverage_recipe,$(BUILD)/coverage-all,)

# the coverage list chosen again from the data of make coverage-all
coverage-list:
	$(PYTHON) dv/coverage/choose_runs.py $(COVERAGE_TESTS) --work $(BUILD)/coverage-all --plan doc/test_plan.rst \
	  > $(BUILD)/coverage_runs.txt
	mv $(BUILD)/coverage_runs.txt $(COVERAGE_RUNS)
