export PLATFORM = asap7

# design
# The top, its netlist and the run folders are given by the make target, so
# the same settings serve the whole design and each unit.
export DESIGN_NAME ?= lrp_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE ?= $(dir $(DESIGN_CONFIG))lrp.sdc

# macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.55

# pins on every track, because small units with wide ports (lrp_ingress) have
# more pins than every second track of a 40% core holds
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# the reset is timed again once placement has buffered it
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(dir $(DESIGN_CONFIG))time_reset.tcl
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))time_reset.tcl

# figures for the layout check
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))report.tcl
