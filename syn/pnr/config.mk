# PNR_UNIT, PNR_CONFIG_DIR and the netlist (SYNTH_NETLIST_FILES) come from
# the make rule.
export PLATFORM    = asap7
export DESIGN_NAME = jh_$(PNR_UNIT)
export SDC_FILE    = $(PNR_CONFIG_DIR)/jh_unit.sdc

# CORNERS
# The cell libraries of the slow corner drive every step. The macros have one
# Liberty view each, which both corners read.
export CORNER         = WC
export CORNERS        = WC BC
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export WC_LIB_FILES   = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES   = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY_LB_ADDON ?= 0.20
export MACRO_PLACE_HALO   = 2 2
export POST_MACRO_PLACE_TCL = $(PNR_CONFIG_DIR)/macro_tracks.tcl

# A unit has thousands of ports, more than a die of its own size has pin
# places at every second track, so pins take every track.
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks

# TIMING REPAIR
# Hold is repaired with a small margin, because the sign-off reads both
# corners after extraction. At 50 ps the repair of the report reached its
# buffer limit and left hold slack of -289 ps.
export HOLD_SLACK_MARGIN  ?= 20
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT    = 100

# PER-UNIT SETTINGS
-include $(PNR_CONFIG_DIR)/$(PNR_UNIT).mk
