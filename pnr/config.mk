# Layout of one unit on ASAP7

PNR_UNIT    ?= qd_crc
PNR_NETLIST ?= $(error PNR_NETLIST must name the unit's synthesized netlist)
PNR_HOME    := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(abspath $(PNR_HOME)qd_unit.sdc)

# Take the macros that synthesis put into this unit
PNR_MACROS := $(sort $(shell grep -oE '^\s*fake(ram|regfile)[0-9a-z_]+' $(PNR_NETLIST) 2> /dev/null))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Time every step at the slow and the fast corner
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# Let pins take every track, because the widest units have more pins than every second track of the edge holds
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Report the routed nets and each corner after the final report
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_HOME)signoff.tcl)
