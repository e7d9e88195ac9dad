# LAYOUT OF ONE BLOCK
# The top or a unit comes from the make call (PNR_TOP), with its synthesized netlist (PNR_NETLIST).
SKF_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(SKF_SYN_DIR)/skf_top.sdc

# CORNERS
# The register-file macros have one Liberty view, which both corners take.
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Every array behind the RAM wrapper is a 64 x 64 register file. The platform has no GDS for it.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# FLOORPLAN AND PLACEMENT
# At 45% the top's global routing overflows at the die edge beside the display read buffer's macros, so the
# core is sized for 40%.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# CLOCK TREE
# The reset exception of the SDC is taken back at this step.
export PRE_CTS_TCL = $(SKF_SYN_DIR)/reset_timing.tcl

# PINS
# A unit laid out alone has thousands of ports on a small die, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# REPORTS
# Setup and hold by corner, failing endpoints and routed nets, for the summary.
export POST_FINAL_REPORT_TCL = $(SKF_SYN_DIR)/signoff_reports.tcl
