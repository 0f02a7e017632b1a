# Layout of the reduced configuration on ASAP7, from a netlist made by synthesis

PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = adc_top
export DESIGN_NICKNAME = adc

# The netlist comes from synthesis, outside the flow
export SYNTH_NETLIST_FILES ?= $(error give SYNTH_NETLIST_FILES, the synthesized netlist)
export SDC_FILE = $(PNR_DIR)../syn/adc.sdc

# Slow corner for optimization, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macro of the RAM wrapper. The reduced arrays all stay under 4,096 bits and become
# flops, but the views are listed so that a netlist with the macro links and places.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# The reset net is one unbuffered net until placement, so its recovery and removal checks
# are left out until the clock tree is built.
export PRE_FLOORPLAN_TCL = $(PNR_DIR)untime_resets.tcl
export PRE_CTS_TCL = $(PNR_DIR)time_resets.tcl

# Slack per corner and unrouted nets, written beside the flow's final report
export POST_FINAL_REPORT_TCL = $(PNR_DIR)signoff_report.tcl
