SIM_TOOL := poppy
ELAB_TOOL := gatesyn

# SIMULATOR
# Compiles and runs at once, and exits 1 on $error or a failed assertion.
SIM_RUN := poppy sim --timescale 1ns/1ps
SIM_COMPILE := poppy sim --timescale 1ns/1ps --lint-only

# Top-level runs compile once and run every test of the list.
SIM_BATCH := tools/sim_poppy.sh

# $(call sim_unit,LIST,TOP,SEED)
sim_unit = $(SIM_RUN) -f $(1) --top $(2) --seed $(3)

# $(call sim_unit_compile,LIST,TOP)
sim_unit_compile = $(SIM_COMPILE) -f $(1) --top $(2)

# ELABORATION CHECK
# The macro models are read as trusted sources and the macros kept as black boxes.
ELAB_MACROS = $(foreach file,$(MACRO_MODELS),--ours $(file)) \
	$(foreach name,$(MACRO_NAMES),--blackbox $(name))

# $(call elab_check,TOP,FILES)
elab_check = gatesyn lint --top $(1) --rules chip --no-latches $(ELAB_MACROS) $(2)

# LAYOUT
# The stock flow runs with the router in place of OpenROAD.
PNR_TOOL := laypnr
# The sign-off hook takes its wiring count from this file.
PNR_WIRING_HOOK := $(abspath tools/pnr_wiring.tcl)

# EQUIVALENCE
# $(call equiv_check,UNIT,NETLIST,STAGES,OUT_DIR,LIBERTY_FILES,SOURCES)
EQUIV_TOOL := eqcheck
equiv_check = tools/equiv.sh $(1) $(2) $(3) $(4) "$(5)" "$(6)"

# GATE LEVEL
# A netlist runs from X with the kit's cell models and without their specify blocks.
GATE_SIM_BATCH := tools/sim_poppy.sh
GATE_SIM_OPTIONS := -nospecify
