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
# The register files' abstracts obstruct M4 only from 100 nm inside their edges, while their power
# stripes start at 48 nm and their pins end at 24 nm. The router then runs pin wires into that
# strip and breaks M4 spacing to the stripes (hundreds of violations on every unit with register
# files). The layout reads copies, made by make pnr in the unit's folder by regfile_lef.awk, whose
# M4 obstruction covers the whole macro as the RAM macros' own abstracts do.
REGFILE_LEF_DIR ?= $(WORK_HOME)/lef
export ADDITIONAL_LEFS = $(filter-out $(ASAP7_REGFILES:%=$(ASAP7_LEF_DIR)/%.lef),$(ASAP7_MACRO_LEFS)) \
  $(ASAP7_REGFILES:%=$(REGFILE_LEF_DIR)/%.lef)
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

# Hold is repaired before detailed routing on estimated wires, so it is repaired to 20 ps (the
# libraries' time unit) to leave room for the routed wires.
export HOLD_SLACK_MARGIN = 20

# FLOORPLAN
# A unit whose ports need more edge than its cells give gets a fixed die from floorplan.mk.
ifneq ($(FLOORPLAN_DIE_$(DESIGN_NAME)),)
export DIE_AREA = $(FLOORPLAN_DIE_$(DESIGN_NAME))
export CORE_AREA = $(FLOORPLAN_CORE_$(DESIGN_NAME))
else
export CORE_UTILIZATION = $(or $(FLOORPLAN_UTILIZATION_$(DESIGN_NAME)),40)
endif
export PLACE_DENSITY = $(or $(FLOORPLAN_DENSITY_$(DESIGN_NAME)),0.55)
ifneq ($(FLOORPLAN_PINS_$(DESIGN_NAME)),)
export PLACE_PINS_ARGS = $(FLOORPLAN_PINS_$(DESIGN_NAME))
endif

# CLOCK TREE
# The tree builder spends skew on the data paths unless it is bounded. Units with many macros then
# got 500 ps of skew and trees of 17 to 23 levels, so inputs met hold only through long buffer
# chains that broke their setup. The skew is bounded to 80 ps.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 80

# CHECKS
# The final report's hook writes the figures that make pnr checks.
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_checks.tcl
