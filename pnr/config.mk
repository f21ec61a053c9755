export PLATFORM = asap7

# one unit of the block a run, cut from the hierarchical netlist of the whole block
export DESIGN_NAME ?= ery_pce_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))../syn/ery_pce.sdc)

# memory macros of the RAM wrapper, with every platform macro listed so that any size maps
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib))
export GDS_ALLOW_EMPTY = fake.*

# slow corner drives repair, both are timed
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 40

# the lane's own logic sits between the pins of the seven units inside it (some 27,300 ports), and the
# scrubber takes the checks of every tree stage (some 11,600 ports), so their dies, in both lanes, are sized
# for their pins
ifneq ($(filter lane lane_1,$(DESIGN_NICKNAME)),)
export CORE_UTILIZATION = 2
endif
ifneq ($(filter scrub scrub_1,$(DESIGN_NICKNAME)),)
export CORE_UTILIZATION = 3
endif

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# the command buffer's eight register files have their pins at the macro edge between M4 supply rails,
# and the router reached them cleanly only with room around the macros and an M5 track along each pin edge
ifeq ($(DESIGN_NICKNAME),cmd_fetch)
export CORE_UTILIZATION = 25
export MACRO_PLACE_HALO = 6 6
export POST_MACRO_PLACE_TCL = $(abspath $(dir $(DESIGN_CONFIG))align_macros.tcl)
endif

# a unit has thousands of ports (a tree alone some 9,700), so its pins take every track of two layers each way
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# repair hold with a margin, since routed wires move it by a few picoseconds
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(abspath $(dir $(DESIGN_CONFIG))repair_hold.tcl)

# a second call of the router starts from the wires of the first
export POST_DETAIL_ROUTE_TCL = $(abspath $(dir $(DESIGN_CONFIG))route_again.tcl)

# slack at each corner and unrouted nets, for the pass check
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))signoff_report.tcl)
