SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
include $(SYN_DIR)/asap7.mk
include $(SYN_DIR)/floorplan.mk

export PLATFORM = asap7
export DESIGN_NAME ?= ero_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
# The netlist of make synth, or of make synth-unit with DESIGN_NAME set to the unit
export SYNTH_NETLIST_FILES ?= $(abspath $(SYN_DIR)/../build/synth/$(DESIGN_NAME)/$(DESIGN_NAME).v)
export SDC_FILE = $(SYN_DIR)/ero_top.sdc

# MACROS
export ADDITIONAL_LEFS = $(ASAP7_MACRO_LEFS)
export ADDITIONAL_LIBS = $(ASAP7_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2

# The fake macros have no layout, so their GDS cells stay empty.
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# Setup at the slow corner, hold at the fast one.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# A unit whose ports need more edge than its cells give gets a fixed die from floorplan.mk.
ifneq ($(FLOORPLAN_DIE_$(DESIGN_NAME)),)
export DIE_AREA = $(FLOORPLAN_DIE_$(DESIGN_NAME))
export CORE_AREA = $(FLOORPLAN_CORE_$(DESIGN_NAME))
else
export CORE_UTILIZATION = $(or $(FLOORPLAN_UTILIZATION_$(DESIGN_NAME)),40)
endif
export PLACE_DENSITY = $(or $(FLOORPLAN_DENSITY_$(DESIGN_NAME)),0.55)

# CHECKS
# The final report's hook writes the figures that make pnr checks.
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_checks.tcl
