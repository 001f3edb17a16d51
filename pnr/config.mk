# Layout of akt_top on ASAP7, read by the OpenROAD-flow-scripts Makefile.
# The caller gives NETLIST, the synthesized netlist of the build to lay out.

PNR_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

ifeq ($(strip $(NETLIST)),)
  $(error NETLIST must name the synthesized netlist)
endif

export DESIGN_NAME = akt_top
export DESIGN_NICKNAME ?= akt_top
export PLATFORM = asap7

export SYNTH_NETLIST_FILES = $(abspath $(NETLIST))
export SDC_FILE = $(abspath $(PNR_DIR)/../syn/akt_top.sdc)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
RAM_MACROS = fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# M5 is blocked over the strip beside each register file's pins, which holds
# its M4 power stripes, so the router reaches those pins along M4
export POST_PDN_TCL = $(PNR_DIR)/macro_pin_blockage.tcl

# Floorplan and placement
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.40

# The reset nets get their final buffer trees only in placement, so the
# floorplan's timing repair times data paths alone and leaves out the paths
# from the reset port. They are timed again from placement on.
export PRE_FLOORPLAN_TCL = $(PNR_DIR)/floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(PNR_DIR)/floorplan_post.tcl

# The constraints' setup uncertainty holds skew only until the clock tree
# exists
export POST_CTS_TCL = $(PNR_DIR)/clock_tree_post.tcl

# Slack per corner after global routing, and at the end with the unrouted
# nets, for the report
export POST_GLOBAL_ROUTE_TCL = $(PNR_DIR)/global_route_checks.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final_checks.tcl

export NUM_CORES ?= 4
