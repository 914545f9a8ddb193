# ASAP7 LAYOUT OF ONE RUN
# The run sets DESIGN_NAME and SYNTH_NETLIST_FILES, the netlist of its top.
PNR_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM    = asap7
export DESIGN_NAME = hs_tlb
export SDC_FILE    = $(PNR_CONFIG_DIR)/../syn/constraints.sdc

# MACROS
# The RAM wrappers place these. The fakeram Liberty files hold one corner,
# which both corners read.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# Setup and hold are both checked at the slow (SS, 0.63 V, 100 C) and the
# fast (FF, 0.77 V, 25 C) corner.
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION       = 50
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# The response network has more pins than a core of its cells has positions
# for at every second track, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# TIMING REPAIR
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 10
