# SYNTHESIS
# make synth synthesizes the top, and make synth UNIT=NAME synthesizes rtl/NAME.sv alone, with its
# default parameters and the same constraints. Modules below the unit are read from rtl/ by name.
UNIT ?= $(TOP)
SYNTH_DIR := $(BUILD)/synth
SYNTH_UNIT_DIR := $(SYNTH_DIR)/$(UNIT)
SYNTH_SDC := syn/$(TOP).sdc
SYNTH_CONFIG := syn/config.mk
SYNTH_EFFORT ?= medium
SYNTH_THREADS ?= $(shell nproc)

# The inner stages guide the equivalence check of a unit. The whole top is not checked, so it
# writes none.
SYNTH_STAGES ?= $(if $(filter $(TOP),$(UNIT)),,$(abspath $(SYNTH_UNIT_DIR)/stages))

# Libraries, LEF files and barred cells are those of the layout flow at its slow corner.
SYNTH_FLOW_VARIABLES := WC_LIB_FILES TECH_LEF SC_LEF ADDITIONAL_LEFS DONT_USE_CELLS
SYNTH_FLOW_SETTINGS := $(SYNTH_UNIT_DIR)/flow_settings.txt

flow_setting = "$$(sed -n 's/^$(1): //p' $(SYNTH_FLOW_SETTINGS))"

SYNTH_ENV = SYNTH_TOP=$(UNIT) \
	SYNTH_OUT=$(SYNTH_UNIT_DIR) \
	SYNTH_SDC=$(SYNTH_SDC) \
	SYNTH_LIBS=$(call flow_setting,WC_LIB_FILES) \
	SYNTH_LEFS="$(call flow_setting,TECH_LEF) $(call flow_setting,SC_LEF) \
	  $(call flow_setting,ADDITIONAL_LEFS)" \
	SYNTH_DONT_USE=$(call flow_setting,DONT_USE_CELLS) \
	SYNTH_SOURCES="$(filter %_pkg.sv,$(RTL_FILES)) rtl/$(UNIT).sv" \
	SYNTH_LIBRARY_DIRS=rtl \
	SYNTH_THREADS=$(SYNTH_THREADS) \
	SYNTH_EFFORT=$(SYNTH_EFFORT) \
	SYNTH_STAGES=$(SYNTH_STAGES)

SYNTH_FIELDS := cells registers macros area_um2 worst_slack_ps worst_levels worst_start worst_end \
	register_slack_ps register_levels recovery_slack_ps estimate_slack_ps

.PHONY: synth

synth:
	@$(call require,gatesyn)
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@test -f rtl/$(UNIT).sv || { echo "error: rtl/$(UNIT).sv does not exist" >&2; exit 1; }
	@rm -rf $(SYNTH_UNIT_DIR)
	@mkdir -p $(SYNTH_UNIT_DIR)
	@$(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(SYNTH_CONFIG)) \
	  $(addprefix print-,$(SYNTH_FLOW_VARIABLES)) > $(SYNTH_FLOW_SETTINGS)
	@echo "synth $(UNIT)"
	@$(SYNTH_ENV) gatesyn tools/synth.tcl > $(SYNTH_UNIT_DIR)/synth.log 2>&1 \
	  || { tail -n 30 $(SYNTH_UNIT_DIR)/synth.log; exit 1; }
	@sed -n -E -e 's/.*\[FLOW-040\].* is met with ([0-9.]+) ps to spare.*/estimate_slack_ps \1/p' \
	  -e 's/.*\[FLOW-040\].* is missed by ([0-9.]+) ps.*/estimate_slack_ps -\1/p' \
	  $(SYNTH_UNIT_DIR)/synth.log >> $(SYNTH_UNIT_DIR)/summary.txt
	@for field in $(SYNTH_FIELDS); do \
	  grep -q -E "^$$field \S+" $(SYNTH_UNIT_DIR)/summary.txt \
	    || { echo "error: synth $(UNIT): no $$field in summary.txt" >&2; exit 1; }; \
	done
	@cat $(SYNTH_UNIT_DIR)/summary.txt
	@value() { sed -n "s/^$$1 //p" $(SYNTH_UNIT_DIR)/summary.txt; }; \
	table=$(SYNTH_DIR)/summary.txt; \
	header=$$(printf '%-20s %7s %6s %4s %9s %8s %7s %8s %4s  %s' unit cells regs mac area_um2 \
	  slack_ps est_ps rec_ps lvl 'worst path (start -> end)'); \
	line=$$(printf '%-20s %7s %6s %4s %9s %8s %7s %8s %4s  %s -> %s' $(UNIT) "$$(value cells)" \
	  "$$(value registers)" "$$(value macros)" "$$(value area_um2)" "$$(value worst_slack_ps)" \
	  "$$(value estimate_slack_ps)" "$$(value recovery_slack_ps)" "$$(value worst_levels)" \
	  "$$(value worst_start)" "$$(value worst_end)"); \
	{ echo "$$header"; { tail -n +2 $$table 2>/dev/null | grep -v -E "^$(UNIT) " || true; \
	  echo "$$line"; } | sort; } > $$table.new; \
	mv $$table.new $$table
