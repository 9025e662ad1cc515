SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
ROOT_DIR := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME ?= rwb_pdcch_top
export DESIGN_NICKNAME = rowanberry

# SOURCES
# Layout starts from the synthesized netlist of DESIGN_NAME, either the top or one unit below it,
# so the sources are listed for the flow's bookkeeping only.
RTL_FILES := $(shell sed -e 's/\s*\(\#\|\/\/\).*//' -e '/^\s*$$/d' $(ROOT_DIR)/rtl/rwb_pdcch_top.f)
export VERILOG_FILES = $(addprefix $(ROOT_DIR)/,$(RTL_FILES))
export SDC_FILE = $(SYN_DIR)rwb_pdcch_top.sdc

# MACROS
MACRO_NAMES := $(basename $(notdir $(wildcard $(ROOT_DIR)/rtl/macros/fake*.sv)))
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The reset synchronizer alone is a few cells, for which a die sized by utilization has no room
# for the taps and the power grid, so it gets a fixed die.
# The construction unit's two position store macros have all their pins on one edge. The macro
# placer set them side by side with one pin edge 2 um from the other macro, where the router left
# spacing faults at every pin, so they are placed in one column with both pin edges facing the
# cells.
ifeq ($(DESIGN_NAME),rwb_reset_sync)
export DIE_AREA = 0 0 20 20
export CORE_AREA = 2 2 18 18
export PLACE_DENSITY = 0.55
else
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
endif
ifeq ($(DESIGN_NAME),rwb_code_construct)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)place_macros_west.tcl
endif

# SIGN-OFF
export POST_FINAL_REPORT_TCL = $(SYN_DIR)final_checks.tcl
