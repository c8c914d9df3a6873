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
# Pins take every second track of M4 and M6 on the left and right edges and of M5 and M7 on the top and bottom,
# about 18 positions a micron of edge. A unit with more pins than the edge of its cells holds gets a lower
# utilization, which lengthens the edge, with about 15% of the positions left free.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
CORE_UTILIZATION_qd_cport = 13
CORE_UTILIZATION_qd_axib  = 22
CORE_UTILIZATION_qd_rxup  = 17
CORE_UTILIZATION_qd_lsm   = 16
CORE_UTILIZATION_qd_txpk  = 35
export CORE_UTILIZATION ?= $(or $(CORE_UTILIZATION_$(PNR_UNIT)),45)
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO ?= 2 2
export GDS_ALLOW_EMPTY   = fake.*

# Pins of a path from port to port sit side by side, the macros of a unit with many pins keep off the edges, and
# the flops of some outputs are moved beside their pins
export PRE_IO_PLACEMENT_TCL = $(abspath $(PNR_HOME)pins.tcl)
export PRE_MACRO_PLACE_TCL  = $(abspath $(PNR_HOME)macros.tcl)
export POST_GLOBAL_PLACE_TCL = $(abspath $(PNR_HOME)flops.tcl)

# Repair hold to 15 ps after the clock tree and global routing, because detailed routing took up to 12 ps off the
# slack of a repaired path
export HOLD_SLACK_MARGIN = 15

# Repair setup of the coherent port to 20 ps. Without it, hold repair padded the port's flop outputs, which have
# 200 ps to their pins, until detailed routing left them short of setup.
SETUP_SLACK_MARGIN_qd_cport = 20
export SETUP_SLACK_MARGIN = $(or $(SETUP_SLACK_MARGIN_$(PNR_UNIT)),0)

# Report the routed nets and each corner after the final report
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_HOME)signoff.tcl)
