SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all
MAKEFLAGS += --no-print-directory

TOP := rwb_pdcch_top
BUILD ?= build
SEED ?= 1
PYTHON ?= python3
SIM_TIMEOUT ?= 900
JOBS ?= $(shell nproc)
COVERAGE_CONFIG := dv/coverage/coverage.vlt

# Vector folders are shared by every target and kept by a stamp of their inputs (dv/tests/run_top.sh).
export VECTORS ?= $(BUILD)/vectors

RTL_LIST := rtl/$(TOP).f
ASSERT_LIST := rtl/rwb_pdcch_assert.f
MACRO_LIST := rtl/macros/fakeram_models.f
LINT_WAIVERS := rtl/lint_waivers.vlt

# FILE LISTS
# A list holds one path per line, and lines starting with # or // are comments.
read_list = $(shell sed -e 's/\s*\(#\|\/\/\).*//' -e '/^\s*$$/d' $(1) 2>/dev/null)

MACRO_MODELS := $(call read_list,$(MACRO_LIST))
MACRO_NAMES := $(filter-out rwb_%,$(basename $(notdir $(MACRO_MODELS))))

RTL_FILES := $(call read_list,$(RTL_LIST))
RTL_MISSING := $(filter-out $(wildcard $(RTL_FILES)),$(RTL_FILES))
ASSERT_FILES := $(call read_list,$(ASSERT_LIST))
LINT_TOPS := $(TOP)
LINT_FILES := $(RTL_FILES)
LINT_CHECKERS := $(ASSERT_FILES)

# UNIT BENCHES
# A unit bench is a folder dv/unit/NAME holding NAME.f with top tb_NAME. A file named verilator in
# the folder adds a run in Verilator, with the options it holds, unless SIM_ONLY is set. A bench
# writes its vector files under +unit_dir, which is BUILD/unit/NAME. UNIT_PLUSARGS is added to
# both runs.
UNITS := $(foreach dir,$(wildcard dv/unit/*/), \
	$(if $(wildcard $(dir)$(notdir $(dir:/=)).f),$(notdir $(dir:/=))))

# The three slowest benches start first when the benches run side by side.
UNITS_FIRST := decode osd construct
UNITS_ORDERED := $(filter $(UNITS_FIRST),$(UNITS)) $(filter-out $(UNITS_FIRST),$(UNITS))

# Build jobs of one Verilator bench, where 0 takes every core
UNIT_BUILD_JOBS ?= 0
VERILATOR_SIM = verilator --binary --assert --timing --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -j $(UNIT_BUILD_JOBS)

# Verilator's C++ builds go through ccache where it is installed, with the cache in the build
# folder. Most objects, the Verilator runtime above all, are then compiled once per run
# however often a bench is rebuilt.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

include tools/tools.mk
include tools/synth.mk
include dv/mutants/mutants.mk

require = for tool in $(1); do command -v $$tool >/dev/null || \
	{ echo "error: $$tool is not on PATH" >&2; exit 1; }; done

.PHONY: all ci ci-checks ci-formal lint lint-verilator lint-verilator-design lint-verilator-checkers \
	lint-slang elab test test-model test-units test-top perf accuracy osd-targets osd-targets-48 \
	osd-other-rnti coverage formal pnr equiv gate $(addprefix unit-,$(UNITS))

all: lint test elab

# CI
# The proofs keep few cores busy for most of their time, so CI runs them beside the other
# checks, which follow one another and each spread over every core. The output of each target
# is printed whole when it ends, and any failure fails the run.
CI_CHECKS := lint test elab perf coverage mutants

ci:
	@$(MAKE) -j2 --output-sync=target ci-formal ci-checks

# Each target's wall and CPU time (its own and its children's) is printed when it ends.
ci-formal:
	@TIMEFORMAT="ci: make formal took %0R s, %0U s user and %0S s system on $$(nproc) cores"; \
	  time $(MAKE) formal

ci-checks:
	@for target in $(CI_CHECKS); do \
	  TIMEFORMAT="ci: make $$target took %0R s, %0U s user and %0S s system on $$(nproc) cores"; \
	  time $(MAKE) $$target; \
	done

# LINT
# The three reads are independent and each runs on one core, so they run at once.
lint:
	@$(MAKE) -j$(JOBS) --output-sync=target lint-verilator lint-slang

lint-verilator: lint-verilator-design lint-verilator-checkers

lint-verilator-design lint-verilator-checkers: lint-verilator-%:
	@$(call require,verilator)
	@$(if $(RTL_MISSING),echo "error: missing design files: $(RTL_MISSING)" >&2; exit 1)
	@for top in $(LINT_TOPS); do \
	  echo "verilator lint $$top, $*"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) --top-module $$top \
	    $(LINT_FILES) $(MACRO_MODELS) $(if $(filter checkers,$*),$(LINT_CHECKERS)); \
	done

lint-slang:
	@$(call require,slang)
	@for top in $(LINT_TOPS); do \
	  echo "slang $$top"; \
	  slang -q -Werror --top $$top $(LINT_FILES) $(MACRO_MODELS) $(LINT_CHECKERS); \
	done

# ELABORATION
elab:
	@$(call require,$(ELAB_TOOL))
	@$(if $(RTL_MISSING),echo "error: missing design files: $(RTL_MISSING)" >&2; exit 1)
	@for top in $(LINT_TOPS); do \
	  echo "elab $$top"; \
	  $(call elab_check,$$top,$(LINT_FILES)); \
	done

# TESTS
# The three parts run side by side on JOBS cores, the top-level runner first because it takes
# longest, and the output of each target is printed whole when the target ends. The benches
# build on two cores each, because several build at once.
test:
	@$(MAKE) -j$(JOBS) --output-sync=target UNIT_BUILD_JOBS=2 UNIT_COVERAGE=$(COVERAGE_CONFIG) \
	  TOP_COVERAGE=$(COVERAGE_CONFIG) test-top test-units test-model

test-model:
	@$(PYTHON) -m pytest -p no:cacheprovider dv/model -q

test-units: $(addprefix unit-,$(UNITS_ORDERED))

# A passing run leaves a stamp of its inputs (dv/tests/stamp.sh) beside its log, so that make perf
# and make coverage can take the run over instead of repeating it. With UNIT_COVERAGE, which make
# test sets, the Verilator run is built with coverage and leaves its data for make coverage.
UNIT_COVERAGE ?=

$(addprefix unit-,$(UNITS)): unit-%:
	@$(call require,$(SIM_TOOL))
	@mkdir -p $(BUILD)/unit/$*
	@rm -f $(BUILD)/unit/$*/{sim,verilator}.stamp $(BUILD)/unit/$*/verilator.dat
	@echo "unit $* in the simulator, seed $(SEED)"
	@if [ -n "$(COMPILE_ONLY)" ]; then \
	  $(call sim_unit_compile,dv/unit/$*/$*.f,tb_$*) > $(BUILD)/unit/$*/sim.log 2>&1 \
	    || { tail -n 40 $(BUILD)/unit/$*/sim.log; exit 1; }; \
	else \
	  stamp=$$(bash dv/tests/stamp.sh sim $* $(SEED) $(SIM_TIMEOUT) $(UNIT_PLUSARGS)) || stamp=; \
	  timeout $(SIM_TIMEOUT) $(call sim_unit,dv/unit/$*/$*.f,tb_$*,$(SEED)) +unit_dir=$(BUILD)/unit/$* \
	    $(UNIT_PLUSARGS) > $(BUILD)/unit/$*/sim.log 2>&1 || { tail -n 40 $(BUILD)/unit/$*/sim.log; exit 1; }; \
	  tail -n 1 $(BUILD)/unit/$*/sim.log; \
	  [ -z "$$stamp" ] || echo "$$stamp" > $(BUILD)/unit/$*/sim.stamp; \
	fi
	@if [ -z "$(SIM_ONLY)" ] && [ -f dv/unit/$*/verilator ]; then \
	  $(call require,verilator); \
	  echo "unit $* in Verilator, seed $(SEED)"; \
	  stamp=$$(bash dv/tests/stamp.sh verilator $* $(SEED) $(SIM_TIMEOUT) $(UNIT_COVERAGE) $(UNIT_PLUSARGS)) || stamp=; \
	  $(VERILATOR_SIM) $(if $(UNIT_COVERAGE),--coverage-line --coverage-user $(UNIT_COVERAGE)) \
	    $$(cat dv/unit/$*/verilator) --top-module tb_$* -f dv/unit/$*/$*.f \
	    -Mdir $(BUILD)/unit/$*/verilator > $(BUILD)/unit/$*/verilator_build.log 2>&1 \
	    || { tail -n 40 $(BUILD)/unit/$*/verilator_build.log; exit 1; }; \
	  if [ -z "$(COMPILE_ONLY)" ]; then \
	    timeout $(SIM_TIMEOUT) $(BUILD)/unit/$*/verilator/Vtb_$* +unit_dir=$(BUILD)/unit/$* \
	      +verilator+seed+$(SEED) +verilator+rand+reset+2 $(UNIT_PLUSARGS) \
	      $(if $(UNIT_COVERAGE),+verilator+coverage+file+$(BUILD)/unit/$*/verilator.dat) \
	      > $(BUILD)/unit/$*/verilator.log 2>&1 || { tail -n 40 $(BUILD)/unit/$*/verilator.log; exit 1; }; \
	    grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/unit/$*/verilator.log || true; \
	    [ -z "$$stamp" ] || echo "$$stamp" > $(BUILD)/unit/$*/verilator.stamp; \
	  fi; \
	fi

# The top-level runner takes its batch wrapper from SIM_BATCH and each test's seed from the list.
# Its Verilator runs build with coverage when TOP_COVERAGE names the configuration, into one
# object folder that make coverage builds into too.
TOP_COVERAGE ?=

test-top:
	@SIM_BATCH="$(SIM_BATCH)" BUILD=$(BUILD) COMPILE_ONLY=$(COMPILE_ONLY) \
	  VERILATOR_COVERAGE=$(TOP_COVERAGE) VERILATOR_OBJ=$(BUILD)/verilator/tb_top$(if $(TOP_COVERAGE),_coverage) \
	  bash dv/tests/run_top.sh

# PERFORMANCE
# Prints the candidate and job latency against their targets, and fails when either is missed.
perf:
	@BUILD=$(BUILD) SEED=$(SEED) SIM_TIMEOUT=$(SIM_TIMEOUT) bash dv/tests/perf.sh

# COVERAGE
# Line and branch coverage of rtl/ and the test plan's cover points in Verilator, over the
# top-level list and the unit benches. Fails under MIN_LINE or MIN_BRANCH percent (90 each) and
# on a cover point that no test hits unless dv/coverage/known_misses.txt lists it.
coverage:
	@SEED=$(SEED) SIM_TIMEOUT=$(SIM_TIMEOUT) bash dv/coverage/run.sh $(BUILD)

# FORMAL
# Proofs of the library, register, result writer, OSD, list and record count properties, about
# eight to eleven minutes beside the other CI checks.
formal:
	@$(call require,sby yosys)
	@BUILD=$(BUILD) bash dv/formal/run.sh

# ACCURACY
# Bit-exact against floating-point list decoding at 1% BLER, about half an hour on 8 cores.
accuracy:
	@$(PYTHON) dv/model/accuracy.py
	@$(MAKE) --no-print-directory accuracy-pbch

# OSD TARGETS
# Recovery of the frames that list decoding loses at 10% BLER at every level, with each pair's
# threshold chosen on a tuning set of noise-only candidates at its class's floor, the recovery at
# the reset values by class, where the lost frames go, and the floating-point OSD on the same
# frames. False alarms are counted on a fresh set of noise-only candidates, and a pair over the
# limit there fails the target. It keeps the trials for a later --load, which also adds the
# chunks that a saved run lacks.
osd-targets:
	@$(PYTHON) dv/model/osd_targets.py --processes 3 --save $(BUILD)/osd_targets.pkl
	@$(MAKE) --no-print-directory osd-targets-pbch

# False alarms of a 48-bit code at the reset values of the classes for 41 to 56 bits, at AL1 and
# AL2, where those values are set by the 56-bit code
osd-targets-48:
	@$(PYTHON) dv/model/osd_targets.py --processes 3 --levels 0 1 --sizes 48 --frames 5000 \
		--trials 100000 --fresh 100000 --reset-values --save $(BUILD)/osd_targets_48.pkl

# DCIs sent to other RNTIs at the reset values, on the trials of the last osd-targets run
osd-other-rnti:
	@$(PYTHON) dv/model/osd_targets.py --processes 3 --load $(BUILD)/osd_targets.pkl --other 5000 \
		--reset-values

# PBCH
# PBCH_FLOOR: eight-path decoding's 10% point and the largest floor under which at most one
# block in 10,000 there falls, about a minute on 3 processes. accuracy-pbch compares the
# bit-exact decoder with and without adaptive and early_reject against float list-8 at 1% BLER,
# about ten minutes, and osd-targets-pbch gives the false alarms of noise-only blocks and the
# recovery at the 10% point at the reset OSD values, with eight paths and with adaptive and
# early_reject together, about five minutes.
PBCH_PROCESSES ?= 3
PBCH_NOISE_TRIALS ?= 100000
PBCH_FRAMES ?= 20000
.PHONY: pbch-floor accuracy-pbch osd-targets-pbch
pbch-floor:
	@$(PYTHON) dv/model/pbch_floor.py --processes $(PBCH_PROCESSES) --out $(BUILD)/model/pbch_floor.rst

accuracy-pbch:
	@$(PYTHON) dv/model/accuracy.py --pbch --processes $(PBCH_PROCESSES) \
		--out $(BUILD)/model/accuracy_pbch.rst

osd-targets-pbch:
	@$(PYTHON) dv/model/osd_targets.py --pbch --processes $(PBCH_PROCESSES) \
		--trials $(PBCH_NOISE_TRIALS) --frames $(PBCH_FRAMES)

# ESCALATION THRESHOLDS
# The smallest ESC_THRESHOLD of each class at which adaptive decoding loses at most one frame in
# 1,000 that eight-path decoding decodes, at the SNRs of eight-path decoding's 10% and 1% BLER,
# with the noise-only candidates that escalate there. QUICK=1 gives a first look in minutes.
.PHONY: esc-thresholds
esc-thresholds:
	@$(PYTHON) dv/model/esc_thresholds.py --processes 3 $(if $(QUICK),,--full) \
		--save $(BUILD)/esc_thresholds.pkl

# REJECTION THRESHOLDS
# The (BASE, SLOPE) of each rejection class: per SLOPE of a grid the smallest BASE at which early
# rejection loses at most one frame in 1,000 that eight-path decoding decodes, over the band's
# smallest and largest size, the 10% and 1% points, two soft-value scales and both modes, and of
# those the pair whose noise-only candidates stop earliest. 20,000 frames per condition and 4,000
# noise-only candidates per size and scale, under an hour on 4 processes. QUICK=1 gives a first
# look in minutes.
REJECT_PROCESSES ?= 4
.PHONY: reject-thresholds
reject-thresholds:
	@$(PYTHON) dv/model/reject_thresholds.py --processes $(REJECT_PROCESSES) $(if $(QUICK),,--full) \
		--save $(BUILD)/reject_thresholds$(if $(QUICK),_quick).pkl

# The 1% BLER with early rejection at REJECT_THRESHOLDS (register values BASE | SLOPE << 16 of
# classes 0 to 19, the model's reset values when empty) against float list-8, at the accuracy
# sizes and at 12, 24, 41 and 72 bits, with and
# without adaptive decoding, and the OSD targets at the reset OSD values with every eight-path
# decode tested for rejection. ADAPTIVE=1 runs the OSD targets in adaptive mode, and
# OSD_REJECT_SIZES sets their DCI sizes.
REJECT_THRESHOLDS ?=
OSD_REJECT_TRIALS ?= 100000
OSD_REJECT_SIZES ?= 40 56
empty :=
space := $(empty) $(empty)
.PHONY: accuracy-reject osd-targets-reject
accuracy-reject:
	@$(PYTHON) dv/model/accuracy.py --processes $(REJECT_PROCESSES) --early-reject $(REJECT_THRESHOLDS) \
		--adaptive $(ESC_THRESHOLDS) --out $(BUILD)/model/accuracy_reject.rst

osd-targets-reject:
	@$(PYTHON) dv/model/osd_targets.py --processes $(REJECT_PROCESSES) --reset-values \
		--early-reject $(REJECT_THRESHOLDS) $(if $(ADAPTIVE),--adaptive $(ESC_THRESHOLDS)) \
		--sizes $(OSD_REJECT_SIZES) --trials $(OSD_REJECT_TRIALS) --fresh $(OSD_REJECT_TRIALS) \
		--save $(BUILD)/osd_targets_reject_$(subst $(space),_,$(strip $(OSD_REJECT_SIZES)))$(if $(ADAPTIVE),_adaptive).pkl

# The 1% BLER of adaptive decoding at ESC_THRESHOLDS (classes 0 to 9, the reset values when
# empty) against float list-8, and the OSD false alarms of noise-only candidates decoded in
# adaptive mode at the reset OSD values
ESC_THRESHOLDS ?=
ADAPTIVE_PROCESSES ?= 3
OSD_ADAPTIVE_TRIALS ?= 100000
.PHONY: accuracy-adaptive osd-targets-adaptive
accuracy-adaptive:
	@$(PYTHON) dv/model/accuracy.py --processes $(ADAPTIVE_PROCESSES) --adaptive $(ESC_THRESHOLDS)

osd-targets-adaptive:
	@$(PYTHON) dv/model/osd_targets.py --processes $(ADAPTIVE_PROCESSES) --reset-values \
		--adaptive $(ESC_THRESHOLDS) --trials $(OSD_ADAPTIVE_TRIALS) --fresh $(OSD_ADAPTIVE_TRIALS) \
		--frames 2500 --save $(BUILD)/osd_targets_adaptive.pkl

# LAYOUT
# make pnr lays out every unit of PNR_UNITS, and make pnr UNIT=NAME one of them, each from its own
# synthesis with syn/config.mk and the same SDC, at both corners. The whole top is too large for
# one layout on this machine, so it is laid out unit by unit.
PNR_UNITS ?= $(if $(filter command line,$(origin UNIT)),$(UNIT),$(call read_list,syn/units.txt))
PNR_WORK := $(abspath $(BUILD)/pnr)
PNR_CORES ?= 4
PNR_FLOW = WIRING_HOOK=$(PNR_WIRING_HOOK) $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$$(command -v $(PNR_TOOL))
pnr_results = $(PNR_WORK)/results/asap7/rowanberry/$(1)

pnr:
	@$(call require,$(PNR_TOOL))
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@test -n "$(PNR_UNITS)" || { echo "error: no unit to lay out" >&2; exit 1; }
	@mkdir -p $(PNR_WORK)
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) synth UNIT=$$unit SYNTH_THREADS=$(PNR_CORES) || exit 1; \
	  results=$(call pnr_results,$$unit); \
	  rm -rf $$results $(PNR_WORK)/logs/asap7/rowanberry/$$unit \
	    $(PNR_WORK)/reports/asap7/rowanberry/$$unit; \
	  mkdir -p $$results; \
	  cp $(BUILD)/synth/$$unit/$$unit.v $$results/1_2_yosys.v; \
	  cp syn/$(TOP).sdc $$results/1_2_yosys.sdc; \
	  echo "pnr $$unit"; \
	  $(PNR_FLOW) DESIGN_NAME=$$unit FLOW_VARIANT=$$unit \
	    -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish \
	    > $(PNR_WORK)/$$unit.log 2>&1 || { tail -n 20 $(PNR_WORK)/$$unit.log; echo "error: pnr $$unit failed"; }; \
	done
	@$(PYTHON) syn/check_layout.py $(PNR_WORK) $(PNR_UNITS) \
	  $(if $(filter command line,$(origin UNIT) $(origin PNR_UNITS)),,--top rtl/$(TOP).sv)

# EQUIVALENCE
# Each routed netlist of PNR_UNITS is proved equal to its RTL, guided by the stages of the synthesis
# that the layout started from. Only a proof passes.
EQUIV_UNITS ?= $(PNR_UNITS)

equiv:
	@$(call require,$(EQUIV_TOOL))
	@test -n "$(EQUIV_UNITS)" || { echo "error: no unit to check" >&2; exit 1; }
	@failed=""; \
	for unit in $(EQUIV_UNITS); do \
	  echo "equiv $$unit"; \
	  libs=$$(sed -n 's/^WC_LIB_FILES: //p' $(BUILD)/synth/$$unit/flow_settings.txt 2>/dev/null); \
	  $(call equiv_check,$$unit,$(call pnr_results,$$unit)/6_final.v,$(BUILD)/synth/$$unit/stages,$(BUILD)/equiv/$$unit,$$libs,$(filter %_pkg.sv,$(RTL_FILES)) rtl/$$unit.sv) \
	    || failed="$$failed $$unit"; \
	done; \
	[ -z "$$failed" ] || { echo "error: not proved:$$failed" >&2; exit 1; }

# GATE LEVEL
# The synthesized top runs the smoke test in the simulator from X, with a bound check that fails
# the run if a control output is unknown once the reset has been applied. The netlist's top is
# renamed and held by a shell with the testbench's parameters. GATE_NETLIST names an earlier
# netlist of the top to skip synthesis.
GATE_DIR := $(BUILD)/gate
GATE_NETLIST ?=
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_TB := dv/gate/rwb_pdcch_top.sv dv/tb/tb_pkg.sv dv/tb/tb_top.sv dv/gate/tb_reset_known.sv \
	dv/gate/tb_reset_known_bind.sv

gate:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@if [ -z "$(GATE_NETLIST)" ]; then $(MAKE) synth UNIT=$(TOP); fi
	@netlist=$(or $(GATE_NETLIST),$(BUILD)/synth/$(TOP)/$(TOP).v); \
	test -f $$netlist || { echo "error: no netlist $$netlist" >&2; exit 1; }; \
	mkdir -p $(GATE_DIR); \
	sed 's/^module $(TOP)\b/module $(TOP)_netlist/' $$netlist > $(GATE_DIR)/netlist.v; \
	grep -q '^module $(TOP)_netlist\b' $(GATE_DIR)/netlist.v \
	  || { echo "error: no module $(TOP) in $$netlist" >&2; exit 1; }; \
	{ echo $(GATE_DIR)/netlist.v; printf '%s\n' $(GATE_CELLS); \
	  echo "-f $(MACRO_LIST)"; echo "-f dv/bfm/rwb_bfm.f"; \
	  printf '%s\n' $(GATE_TB); } > $(GATE_DIR)/tb_gate.f
	@SIM_BATCH=$(GATE_SIM_BATCH) SIM_OPTIONS="$(GATE_SIM_OPTIONS)" SECOND_SIMULATOR= \
	  BUILD=$(GATE_DIR) FILE_LIST=$(GATE_DIR)/tb_gate.f TEST_LIST=dv/gate/tests.txt \
	  KNOWN_LIST=/dev/null bash dv/tests/run_top.sh
