# Layout settings of the controller on ASAP7

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= bsl_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Netlist from synthesis
export SYNTH_NETLIST_FILES ?= $(error set SYNTH_NETLIST_FILES to the synthesized netlist)
export SDC_FILE = $(SYN_DIR)bsl_top.sdc

# Register-file macros behind the RAM wrapper
REGFILES = fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(REGFILES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(REGFILES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macro_place.tcl

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# The reset inputs fan out to every register and are buffered only by the
# placement repair. They are cut from the floorplan and placement timing, so
# that their unbuffered nets steer neither, and timed again from the clock
# tree on.
export PRE_FLOORPLAN_TCL = $(SYN_DIR)reset_untimed.tcl
export PRE_CTS_TCL = $(SYN_DIR)reset_timed.tcl
export POST_CTS_TCL = $(SYN_DIR)hold_repair.tcl

# Per-corner slack, failing paths and unrouted nets for the report check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)corner_report.tcl

export NUM_CORES ?= 4
