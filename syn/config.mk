# Layout of one unit of the large build on ASAP7. The unit's name and its
# synthesized netlist come from the make call (DESIGN_NAME,
# SYNTH_NETLIST_FILES).
SKD_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM    = asap7
export DESIGN_NAME ?= $(error DESIGN_NAME is not set)
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE    = $(SKD_SYN_DIR)skd_gnssdo.sdc

# MACROS
# Every macro that the RAM wrappers can pick. The macros have one Liberty
# view, which both corners take. They have no GDS of their own.
SKD_MACROS = fakeram7_2048x39 fakeram_256x64 fakeram7_256x32 fakeram7_64x21 \
             fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(SKD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SKD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# Setup is signed off at WC (SS, 0.63 V, 100 C) and hold at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# The reset reaches every flop of the unit on one net that synthesis leaves
# unbuffered. Until placement has buffered it, its delay says nothing, so
# only the data pins are timed before then.
export PRE_FLOORPLAN_TCL    = $(SKD_SYN_DIR)reset_untimed.tcl
export POST_FLOORPLAN_TCL   = $(SKD_SYN_DIR)reset_timed.tcl
export PRE_GLOBAL_PLACE_TCL = $(SKD_SYN_DIR)reset_untimed.tcl
export POST_GLOBAL_PLACE_TCL = $(SKD_SYN_DIR)reset_timed.tcl

# TIMING REPAIR
export HOLD_SLACK_MARGIN  ?= 0
export SETUP_SLACK_MARGIN ?= 0

# SIGN-OFF REPORT
export POST_FINAL_REPORT_TCL = $(SKD_SYN_DIR)layout_report.tcl
