SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := check

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD_DIR := $(ROOT)/build
INFRA_DIR := $(BUILD_DIR)/infra

# BUILDS
# Each build has a file list rtl/mth_<build>.f. The M = 4 build is the target.
BUILDS := default m4 m16 m8_t15 m4_w13
MTH_BUILD ?= default
PNR_BUILD := m4
MTH_UNIT ?= mth_ingress
UNITS := mth_ingress mth_guard_bank mth_guard mth_trim mth_gainoff mth_guard_det mth_pwrseq
UNITS += mth_regs mth_xcorr mth_solve mth_deriv mth_correct
UNITS += mth_correct_coef mth_correct_level mth_correct_skew_lane mth_deriv_lane mth_deriv_lane_x2

# Yosys abc hangs on a long TMPDIR.
export TMPDIR := /tmp

PYTHON ?= python3
FLOW_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk

# A missing tool fails the target.
need = for tool in $(1); do command -v $$tool >/dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; done
need_flow = test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "error: FLOW_HOME does not point to the OpenROAD flow" >&2; exit 1; }

.PHONY: check lint elab test sweep synth pnr gls mutants formal format-check clean
check: lint elab test

# LINT
# Waivers sit in the RTL next to the code they cover, each with its reason.
# Package-wide ones are in scripts/lint_waivers.vlt.
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@$(call need,verilator slang)
	@mkdir -p $(INFRA_DIR)/lint
	verilator --lint-only -Wall scripts/lint_waivers.vlt -F rtl/mth_$*.f 2>&1 | tee $(INFRA_DIR)/lint/$*.verilator.log
	slang -q -Werror -Wunassigned-variable -Wundriven-port -F rtl/mth_$*.f 2>&1 | tee $(INFRA_DIR)/lint/$*.slang.log
	@echo "lint $*: clean"

# ELABORATION
# slang checks the synthesis view for undriven variables and ports, because
# read_slang turns them into constants that Yosys cannot tell apart.
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@$(call need,slang yosys)
	@mkdir -p $(INFRA_DIR)/elab
	slang -q -D SYNTHESIS -Werror=unassigned-variable -Werror=undriven-port -Werror=undriven-net -F rtl/mth_$*.f
	MTH_FLIST=rtl/mth_$*.f yosys -q -l $(INFRA_DIR)/elab/$*.log -c scripts/elab.tcl
	@echo "elab $*: clean"

# SIMULATION
# The ci suite runs on the coverage builds, so make coverage afterwards only
# merges the data that each case left in build/coverage.
COVERAGE_DIR := $(BUILD_DIR)/coverage
test:
	@$(call need,$(PYTHON) verilator)
	$(PYTHON) dv/run_tests.py --suite ci --coverage $(COVERAGE_DIR) --wall-limit 1800

# SWEEP
# The full single-tone grid, MTH_JOBS points at a time. Each finished set is
# written to dv/sweep/set_<set>.txt, and a set whose table was made on the
# current rtl/ tree is skipped unless MTH_RERUN=1. MTH_SETS picks the skew sets.
MTH_JOBS ?= $(shell nproc)
MTH_SETS ?=
MTH_RERUN ?=
SWEEP_COMMAND = make sweep$(if $(strip $(MTH_SETS)), MTH_SETS="$(strip $(MTH_SETS))")$(if $(filter 1,$(MTH_RERUN)), MTH_RERUN=1)
.PHONY: sweep-summary
sweep:
	@$(call need,$(PYTHON) verilator nproc git)
	$(PYTHON) dv/scripts/sweep.py --full -j $(MTH_JOBS) --build $(BUILD_DIR)/sweep \
	  $(if $(strip $(MTH_SETS)),--sets $(MTH_SETS)) $(if $(filter 1,$(MTH_RERUN)),--rerun) \
	  --command '$(SWEEP_COMMAND)'

sweep-summary:
	@$(call need,$(PYTHON) git)
	$(PYTHON) dv/scripts/sweep.py --summary

# COVERAGE
# Line and branch coverage of rtl/ over the ci cases, 90 % of each. Cases
# without current data from make test are run first.
.PHONY: coverage
coverage:
	@$(call need,$(PYTHON) verilator verilator_coverage)
	$(PYTHON) dv/coverage.py --build $(COVERAGE_DIR)

# SYNTHESIS
# Stock flow synthesis of the whole block, then a timing and cell count summary.
synth:
	@$(call need,yosys openroad)
	@$(need_flow)
	@mkdir -p $(BUILD_DIR)/syn/$(MTH_BUILD)
	$(FLOW_MAKE) WORK_HOME=$(BUILD_DIR)/syn/$(MTH_BUILD) MTH_BUILD=$(MTH_BUILD) MTH_UNIT=mth_top synth
	$(FLOW_MAKE) WORK_HOME=$(BUILD_DIR)/syn/$(MTH_BUILD) MTH_BUILD=$(MTH_BUILD) MTH_UNIT=mth_top \
	  run RUN_SCRIPT=$(ROOT)/syn/synth_report.tcl RUN_LOG_NAME_STEM=synth_report \
	  MTH_SUMMARY=$(BUILD_DIR)/syn/$(MTH_BUILD)/summary.txt
	@cat $(BUILD_DIR)/syn/$(MTH_BUILD)/summary.txt

# LAYOUT
# One unit of the target build at a time, because the whole block is past the
# cell count that routes on this machine. The summary is also written to the
# generated table syn/results/pnr_<unit>.txt, and a summary line that does not
# parse fails the target. syn/pnr_report.tcl also fails it on unclocked
# register pins, unconstrained endpoints, ports without delay, combinational
# loops and any check_timing message it does not know. The layout and its
# table are keyed on the unit as synthesis elaborates it at the start of the
# run, without source positions, on every variable that syn/config.mk exports
# as the flow reads it for that unit, and on the text of syn/constraints.sdc
# and syn/cts_hold.tcl. An RTL edit that leaves the unit's logic and ports
# alone keeps the layout current, a setting of one unit leaves the others
# current, and an edit of either file makes every layout stale. The flow
# tracks none of them, so every run starts from an empty folder. The unit's
# table is removed when the run starts, so a run that ends without a summary
# leaves none, and the key is recorded in the layout folder (sources.txt)
# only when the run passes, so a power replay never reads a failed or
# unfinished layout.
pnr:
	@$(call need,yosys openroad $(PYTHON))
	@$(need_flow)
	@test -n "$(filter $(MTH_UNIT),$(UNITS))" || { echo "error: MTH_UNIT must be one of $(UNITS)" >&2; exit 1; }
	rm -rf $(BUILD_DIR)/pnr/$(MTH_UNIT) syn/results/pnr_$(MTH_UNIT).txt
	@mkdir -p $(BUILD_DIR)/pnr/$(MTH_UNIT)
	$(PYTHON) syn/pnr_table.py --print-revision --unit $(MTH_UNIT) --build $(PNR_BUILD) >$(BUILD_DIR)/pnr/$(MTH_UNIT)/pending.txt
	$(FLOW_MAKE) WORK_HOME=$(BUILD_DIR)/pnr/$(MTH_UNIT) MTH_BUILD=$(PNR_BUILD) MTH_UNIT=$(MTH_UNIT) finish
	rm -f $(BUILD_DIR)/pnr/$(MTH_UNIT)/summary.txt
	status=0; $(FLOW_MAKE) WORK_HOME=$(BUILD_DIR)/pnr/$(MTH_UNIT) MTH_BUILD=$(PNR_BUILD) MTH_UNIT=$(MTH_UNIT) \
	  run RUN_SCRIPT=$(ROOT)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report \
	  MTH_SUMMARY=$(BUILD_DIR)/pnr/$(MTH_UNIT)/summary.txt || status=$$?; \
	$(PYTHON) syn/pnr_table.py --summary $(BUILD_DIR)/pnr/$(MTH_UNIT)/summary.txt --unit $(MTH_UNIT) \
	  --build $(PNR_BUILD) --record $(BUILD_DIR)/pnr/$(MTH_UNIT)/pending.txt --command "make pnr MTH_UNIT=$(MTH_UNIT)" \
	  --out syn/results/pnr_$(MTH_UNIT).txt || status=1; \
	cat $(BUILD_DIR)/pnr/$(MTH_UNIT)/summary.txt; \
	if [ $$status = 0 ]; then mv $(BUILD_DIR)/pnr/$(MTH_UNIT)/pending.txt $(BUILD_DIR)/pnr/$(MTH_UNIT)/sources.txt; fi; \
	exit $$status

# GATE LEVEL
# Icarus on the netlist of make synth MTH_BUILD=m4. GLS_NETLIST overrides it.
gls:
	@$(call need,iverilog vvp)
	@$(need_flow)
	GLS_NETLIST="$(GLS_NETLIST)" dv/gls/run_gls.sh

# POWER
# Five-tone port trace of the unit instances in track, replayed into the
# routed netlist of each unit, then OpenSTA per instance. Every input that
# reaches a clock pin of the netlist is replayed as a clock with its own
# pulses, and OpenSTA gives each SDC clock the mean period of those pulses. A
# clock other than core_clock that never pulses is removed, so its pins take
# the zero activity of the VCD. Every replayed unit gets the generated table
# dv/power/results/<unit>.txt, which records the layout key of the replayed
# layout. A layout is replayed only when the key that make pnr recorded for it
# is the current key of the unit, and never when it has no such record (none,
# or the rtl_tree.txt of an older make pnr). A unit whose table was made on the
# current rtl/ tree, case and layout key is skipped unless POWER_RERUN=1. The
# summary step (also make power-summary) writes dv/power/summary.txt from the
# tables and fails while a unit's table is missing, older or incomplete, has no
# layout key, or has a key other than that of syn/results/pnr_<unit>.txt.
# POWER_PNR_DIR names the folder of the unit layouts, POWER_DIR the output
# folder, POWER_JOBS the replays run at once and POWER_SIM the replay
# simulator (verilator, icarus).
.PHONY: power power-summary
power:
	@$(call need,$(PYTHON) verilator iverilog vvp sta yosys git)
	@$(need_flow)
	POWER_LIBS="$$($(FLOW_MAKE) MTH_BUILD=m4 print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  dv/power/run_power.sh

power-summary:
	@$(call need,$(PYTHON) git)
	$(PYTHON) dv/power/unit_power.py summary --command 'make power-summary'

# MUTATION TESTING
# MUTANT_UNITS=ci runs the units listed in dv/mutants/ci_units.txt.
MUTANT_UNITS ?= all
mutants:
	@$(call need,$(PYTHON) verilator yosys sby yices-smt2 eqy mcy)
	$(PYTHON) scripts/mutants.py run --units $(MUTANT_UNITS)

# FORMAL
# SymbiYosys proofs at M = 4 and their concurrent-assertion twins in Verilator.
formal:
	@$(call need,sby yosys yices-smt2 verilator)
	dv/formal/run_formal.sh

# FORMAT
format-check:
	@$(call need,verible-verilog-format)
	status=0; for file in rtl/*.sv; do verible-verilog-format --verify $$file || status=1; done; exit $$status
	@echo "format: clean"

clean:
	rm -rf $(INFRA_DIR) $(BUILD_DIR)/mutants
