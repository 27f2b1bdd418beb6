# Layout of sc_mbist_collar on IHP SG13G2

COLLAR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PNR_DIR := $(abspath $(COLLAR_DIR)/..)
REPO_DIR := $(abspath $(PNR_DIR)/../..)

export DESIGN_NAME = sc_mbist_collar
export DESIGN_NICKNAME = sc_mbist_collar
export PLATFORM = ihp-sg13g2

# Sources and constraints shared with make synth, at the default widths
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell cat $(REPO_DIR)/syn/sc_mbist_collar.f))
export SDC_FILE = $(REPO_DIR)/syn/sc_mbist_collar.sdc
export SYNTH_HDL_FRONTEND = slang

# Timing corners and repair margins of sc_top
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.1
export TNS_END_PERCENT = 100
export CAP_MARGIN = 20
export SLEW_MARGIN = 20

# The 497 pins set the die size, so the cells take a small part of the core,
# and the core keeps 20 um to the die edge for the supply rings.
# Keep one empty site on each side of every cell for the Metal2 pin access,
# as in sc_top.
export DIE_AREA = 0 0 220 220
export CORE_AREA = 20 20 200 200
export PLACE_DENSITY = 0.50
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1

# Decap cells break rule M1.b, so fill with filler cells only
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Clock tree as for sc_top: at most 6 sinks per leaf buffer, and a buffer of
# its own at every branching point 10 um or more apart, because the sinks of
# the collar fill a small region, where the tree would leave its root driving
# many buffers
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -sink_clustering_size 6 \
	-branching_point_buffers_distance 10

# Split the nets that antenna diodes take past the fanout limit, as for sc_top
export FANOUT_REPAIR_PAD_SITES = $(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
export POST_GLOBAL_ROUTE_TCL = $(PNR_DIR)/grt_fanout.tcl
export POST_DETAIL_ROUTE_TCL = $(PNR_DIR)/drt_fanout.tcl

# Repair timing after the clock tree with a buffer allowance for every port
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(COLLAR_DIR)/cts_repair.tcl

# Figures per corner and clock for the summary
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/report.tcl
export REPORT_PATH_GROUPS = core_clk
