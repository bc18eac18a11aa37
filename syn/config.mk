# Azurite-GNSS layout configuration for OpenROAD-flow-scripts on ASAP7

# Lay out the whole top from its sources, or one unit (AZ_UNIT) from its netlist (AZ_NETLIST)
export DESIGN_NAME = $(or $(AZ_UNIT),az_top)
export DESIGN_NICKNAME = azurite
export PLATFORM = asap7

# Read the design from its file list
AZ_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES := $(shell cd $(AZ_HOME) && sources() { sed 's#//.*##' "$$1" | tr -s ' \t' '\n' | \
  while read w; do case "$$w" in (*.f) sources "$$w" ;; (*.sv) echo "$(AZ_HOME)/$$w" ;; esac; done; }; \
  sources rtl/az_top.f | awk '!seen[$$0]++')
export VERILOG_INCLUDE_DIRS = $(AZ_HOME)/rtl
export SDC_FILE = $(AZ_HOME)/syn/constraints.sdc

# Take a unit's netlist and its constraints in place of the sources
ifneq ($(AZ_UNIT),)
export SYNTH_NETLIST_FILES = $(abspath $(AZ_NETLIST))
export SDC_FILE = $(AZ_HOME)/syn/unit.sdc
endif

# Place the RAM macros that the wrappers instantiate
AZ_MACROS := $(basename $(notdir $(shell grep -v '^\s*//' $(AZ_HOME)/rtl/az_macros_sim.f)))
export ADDITIONAL_LEFS = $(foreach m,$(AZ_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(AZ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
# Keep 4 um round each macro, because with 2 um the macro placer set two register files of the
# loop engine 2.3 um apart with their pins facing, and the router could not clear the pins between
# them
export MACRO_PLACE_HALO = 4 4
export GDS_ALLOW_EMPTY = fake.*

# Read a unit's own layout settings, where pnr/ holds a file named after the unit
-include $(AZ_HOME)/pnr/$(AZ_UNIT).mk

# Time the slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the core
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Let pins take every track, because the register unit has more pins than every second track of
# its die edge gives
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair hold to 20 ps, because hold slack moves by several picoseconds between the global-route
# estimate and the extracted layout
export HOLD_SLACK_MARGIN = 20

# Repair hold again after the clock tree, with a larger buffer budget
export POST_CTS_TCL = $(AZ_HOME)/pnr/hold.tcl
