PNR_HOME := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
LBV_REPO := $(abspath $(PNR_HOME)/../..)

# UNIT (LBV_UNIT and LBV_NETLIST come from the make call)
export PLATFORM = asap7
export DESIGN_NAME = lbv_$(LBV_UNIT)
export DESIGN_NICKNAME = lbv_$(LBV_UNIT)

# NETLIST AND CONSTRAINTS
export SYNTH_NETLIST_FILES = $(LBV_NETLIST)
export SDC_FILE = $(LBV_REPO)/syn/lbv.sdc
# The constraints capture a unit's outputs at a register's clock pin in
# layout only
export LBV_LAYOUT = 1

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
LBV_MACROS := fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(LBV_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LBV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# A register file has some 200 pins on one 34 um edge. With 2 um between
# macros, the router left hundreds of spacing faults at those edges.
export MACRO_PLACE_HALO = 10 10
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
export PLACE_DENSITY ?= 0.60

# The power grid needs a core of some 20 um across, which the reset
# synchronizer does not fill at any utilization.
ifneq ($(filter $(LBV_UNIT),reset_sync),)
export DIE_AREA = 0 0 30 30
export CORE_AREA = 2 2 28 28
else ifneq ($(filter $(LBV_UNIT),sol_store ingest commit cnp prior_gen_mech prior_gen_buffer),)
# The macros of these units are placed by our own script, in pairs whose pin
# edges face a 20 um channel, with every pin on an M4 track, and with M5
# blocked over the pin edges so that the router reaches the pins on M4. Rows
# and the power grid keep 4 um off the macros' sides.
export CORE_UTILIZATION = $(if $(filter sol_store,$(LBV_UNIT)),18,30)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACEMENT_TCL = $(PNR_HOME)/macro_place.tcl
export LBV_MACRO_CHANNEL = 20
export LBV_MACRO_ROW_GAP = 6
export LBV_MACRO_MARGIN = 10
export MACRO_ROWS_HALO_X = 4
else ifneq ($(filter $(LBV_UNIT),bp_engine_ctl),)
# The engine control has some 2,000 ports for 3,000 cells, more than the die
# edge holds at the usual utilization.
export CORE_UTILIZATION = 25
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
else
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif

# PORTS
# These units have 9,800 to 20,000 ports, and every second track of M4 and
# M5 around their dies holds about 9,000 pins. Their pins take every track of
# M4 to M7.
ifneq ($(filter $(LBV_UNIT),vnu graph_store_load graph_store_issue bp_engine_pipe),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The loader's 13,500 ports would fill 85% of those tracks around a die at
# 45%, so it is given a longer edge.
ifneq ($(filter $(LBV_UNIT),graph_store_load),)
export CORE_UTILIZATION = 30
endif

# The hold repair aims a little above zero, so that the routed netlist keeps
# its margin at the fast corner. The schedule path's table write data reaches
# its RAM macros over long wires, whose hold slack at WC fell by some 25 ps
# from global to detailed routing, after the last repair, so its repair aims
# higher.
ifneq ($(filter $(LBV_UNIT),prior_gen_sched),)
export HOLD_SLACK_MARGIN ?= 40
else
export HOLD_SLACK_MARGIN ?= 10
endif
export SETUP_SLACK_MARGIN ?= 0

# HOOKS
export PRE_CTS_TCL = $(PNR_HOME)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/signoff_report.tcl
