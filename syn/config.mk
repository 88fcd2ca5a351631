SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# Each makefile in units/ names its top and its own SDC, so that no unit is
# timed against the constraints of another.
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell cat $(REPO_DIR)/rtl/memc.f))

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
# No via lands on a macro pin, see macro_pins.tcl
export POST_PDN_TCL = $(SYN_DIR)/macro_pins.tcl

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export SYNTH_HIERARCHICAL = 1

# The way state of the full-size tile cache is held in flops so that the ways
# of a set compare in parallel. Its tag array alone is 12,288 bits, which the
# default memory limit refuses.
export SYNTH_MEMORY_MAX_BITS = 16384

# LAYOUT
# Hold is repaired at the fast corner with margin to spare, because detailed
# routing moves the short paths by a few ps after the last repair.
export HOLD_SLACK_MARGIN = 20
export TNS_END_PERCENT = 100
# The router stops after 12 passes. Units without macros are clean after 3 to
# 8, and the violations left at the macros' pins did not clear in more.
export DETAILED_ROUTE_END_ITERATION = 12
export POST_CTS_TCL = $(SYN_DIR)/cts_hold.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_corners.tcl
