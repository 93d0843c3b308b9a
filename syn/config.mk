# Layout of the slice, or of one unit, on ASAP7 under OpenROAD-flow-scripts

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= atc_slc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Netlist from synthesis
# The flow's own synthesis is skipped: SYNTH_NETLIST_FILES is set on the
# command line to the synthesized netlist, which also stands in for the
# sources.
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)/atc_slc.sdc

# RAM macros
MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# The macro placer keeps the halo on the pin edge of each macro only. At 2 um
# it set the pin edge of each 128x64 register file 2.1 um from the back of the
# next one, and the router left over 1,600 spacing violations and shorts on M4
# there. 10 um (the platform's own default) gives the pins room.
export MACRO_PLACE_HALO = 10 10

# Corners
# The macros have one typical Liberty view, which is used at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Timing repair
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT = 100
export SKIP_LAST_GASP = 1

# Sign-off figures
# report.tcl runs after the final report and writes per-corner slack, the
# routed net count and the router's violation count for syn/pnr_report.py.
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/report.tcl
