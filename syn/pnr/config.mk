PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_UNIT ?= mcs_err_mgr

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

# the unit netlist comes from synthesis outside the flow
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_ROOT)/syn/constraints.sdc

# both corners, the slow one primary
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros behind the ram wrappers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export MACRO_PLACE_HALO = 2 2
# macro pins are reached on M4 only, see the hook
export POST_PDN_TCL = $(PNR_ROOT)/syn/pnr/macro_pins.tcl
export GDS_ALLOW_EMPTY = fake.*

# repair hold with margin, because the routed parasitics add a few picoseconds
# of skew that the repair before routing does not see
export HOLD_SLACK_MARGIN ?= 20
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT = 100
export POST_CTS_TCL = $(PNR_ROOT)/syn/pnr/post_cts.tcl

# floorplan
export PLACE_DENSITY ?= 0.60

# a unit whose port list needs more edge than its cell area gives takes a
# fixed square die, sized for pins on every second track of M4 and M5
die_edge_mcs_err_mgr = 94
die_edge_mcs_integrity = 168
die_edge_mcs_front_end = 98
die_edge_mcs_wr_dma = 126
die_edge_mcs_dispatch = 210
die_edge_mcs_reorder = 198
die_edge_mcs_merge = 82
die_edge_mcs_result_build = 94
die_edge_mcs_agg_lane = 94
die_edge_mcs_div64 = 32
die_edge_mcs_div_port = 40
die_edge_mcs_part_arbiter = 16
die_edge_mcs_join_walk = 94
die_edge_mcs_window_writer = 72
die_edge_mcs_pattern = 68
# the synchronizer needs only room for the supply mesh
die_edge_mcs_rst_sync = 10
PNR_DIE_EDGE ?= $(die_edge_$(PNR_UNIT))

ifeq ($(PNR_DIE_EDGE),)
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
else
export DIE_AREA = 0 0 $(PNR_DIE_EDGE) $(PNR_DIE_EDGE)
export CORE_AREA = 2 2 $(shell expr $(PNR_DIE_EDGE) - 2) $(shell expr $(PNR_DIE_EDGE) - 2)
endif
