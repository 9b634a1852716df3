# Unit layout settings

# DESIGN_NAME (klt_<unit>_pnr) and SYNTH_NETLIST_FILES come from the caller,
# one unit at a time
export PLATFORM = asap7
export PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(PNR_DIR)/../klt_isp.sdc
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# RAM macros
RAM_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_64x256 fakeram7_256x256 \
             fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Hooks
export PRE_FLOORPLAN_TCL = $(PNR_DIR)/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(PNR_DIR)/reset_timed.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/unit_report.tcl
