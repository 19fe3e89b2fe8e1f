# The whole layout build by default. A unit of it is laid out with the same
# settings by passing its module as DESIGN_NAME and its netlist.
export DESIGN_NAME ?= gv_ntt_f64
export PLATFORM = asap7

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(DESIGN_CONFIG))))
export SDC_FILE = $(SYN_DIR)/../constraints.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The RAM wrapper picks these two shapes at this build. Each has one
# characterized corner, which is read at both. The signal pins of
# fakeregfile_128x64 end 0.024 um short of its own M4 supply straps, which
# are 0.096 um wide, where the M4 rule for wide metal asks 0.072 um. Those of
# fakeregfile_64x64 keep the 0.072 um.
MACRO_NAMES = fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY = fake.*

# Every signal pin of both register-file shapes lies on one side edge, on M4,
# about 200 of them a macro. The halo is 6 um to the sides instead of 2, so
# that each pin edge faces a channel of at least 6 um for the M4 stubs and
# their vias to M5, and stays 2 um above and below, where there are no pins.
export MACRO_PLACE_HALO = 6 2

# The placer puts the pin edges anywhere on the M5 track pitch, so each
# macro is moved by up to 24 nm afterwards (macro_tracks.tcl).
export POST_MACRO_PLACE_TCL = $(SYN_DIR)/macro_tracks.tcl

# FLOORPLAN
# The macros and their halos take about a quarter of the core at 30 percent,
# which leaves the cells around them near the placement density below. The
# core keeps 8 um from the die edge, so that the port wires pass the macros
# that the placer sets against the core edge.
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 8
export PLACE_DENSITY = 0.55

# Reset pins are cut from timing until placement buffers the reset tree.
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/../reset_cut.tcl
export POST_FLOORPLAN_TCL = $(SYN_DIR)/../reset_restore.tcl

# Slack per corner, routed nets and area for the sign-off check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/../final_checks.tcl
