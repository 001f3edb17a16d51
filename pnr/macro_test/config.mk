# Layout test of the register-file macros on ASAP7, read by the
# OpenROAD-flow-scripts Makefile. The caller gives NETLIST.

MACRO_TEST_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PNR_DIR := $(patsubst %/,%,$(dir $(MACRO_TEST_DIR)))

ifeq ($(strip $(NETLIST)),)
  $(error NETLIST must name the synthesized netlist)
endif

export DESIGN_NAME = akt_macro_test
export DESIGN_NICKNAME = akt_macro_test
export PLATFORM = asap7

export SYNTH_NETLIST_FILES = $(abspath $(NETLIST))
export SDC_FILE = $(MACRO_TEST_DIR)/akt_macro_test.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros, placed by hand and with the block's pin-strip blockage
RAM_MACROS = fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(MACRO_TEST_DIR)/place.tcl
export POST_PDN_TCL = $(PNR_DIR)/macro_pin_blockage.tcl

# Floorplan
export DIE_AREA = 0 0 80 75
export CORE_AREA = 2 2 78 73
export PLACE_DENSITY = 0.40

export POST_GLOBAL_ROUTE_TCL = $(PNR_DIR)/global_route_checks.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final_checks.tcl

export NUM_CORES ?= 4
