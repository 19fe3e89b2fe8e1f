export DESIGN_NAME = gv_msm_f96
export PLATFORM = asap7

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(DESIGN_CONFIG))))
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The RAM wrapper picks these three shapes for the 96-bit build. Each has one
# characterized corner, which is read at both.
MACRO_NAMES = fakeregfile_128x64 fakeregfile_32x46 fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY = fake.*

# Every signal pin of the register-file macros lies on its left edge, on M4.
# With a 2 um halo the macro placer packed them in rows 2 um apart, and the
# router could not bring about 200 pins a macro out through that channel, so
# the halo is 6 um to the sides and stays 2 um above and below.
export MACRO_PLACE_HALO = 6 2

# FLOORPLAN
# The core keeps 8 um from the die edge, so that the port wires pass the
# macros that the placer sets against the core edge.
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 8
export PLACE_DENSITY = 0.55

# Reset pins are cut from timing until placement buffers the reset tree.
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/reset_cut.tcl
export POST_FLOORPLAN_TCL = $(SYN_DIR)/reset_restore.tcl

# Slack per corner, routed nets and area for the sign-off check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_checks.tcl
