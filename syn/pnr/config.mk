# Layout of sc_top on IHP SG13G2

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(PNR_DIR)/../..)
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACRO := RM_IHPSG13_1P_256x64_c2_bm_bist

export DESIGN_NAME = sc_top
export DESIGN_NICKNAME = sc_top
export PLATFORM = ihp-sg13g2

# Sources and constraints shared with make synth
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell cat $(REPO_DIR)/syn/sc_top.f))
export SDC_FILE = $(REPO_DIR)/syn/sc_top.sdc

# Keep the state codes that the fault detection tables list
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -nofsm

# Map for area and drop the buffers of the mapper, which add about 40,000
# cells. The repair steps after placement buffer and size the nets that need it.
export ABC_AREA = 1
export REMOVE_ABC_BUFFERS = 1

# Checkpoint RAM macro
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM_MACRO).lef
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM_MACRO)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM_MACRO)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM_MACRO)_fast_1p32V_m55C.lib
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM_MACRO).gds

# Timing corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.1
export TNS_END_PERCENT = 100

# The ports whose delays refer to o_cut_clk get more hold margin before
# routing, because routing adds more to the clock path to that port than the
# estimates foresee. The clock tree step repairs hold once more with their
# minimum delays lowered by this much, and then sets them back.
export CUT_PORT_HOLD_EXTRA = 0.3
export POST_CTS_TCL = $(PNR_DIR)/cut_hold.tcl

# Floorplan with the macro at the bottom edge, pins facing the core. Keep one
# empty site on each side of every cell, so that the detailed router finds
# room for the Metal2 pin access. Size the die so that the standard cells take
# about 46% of the core, and add the area of the RAM macro.
export DIE_AREA = 0 0 1860 1860
export CORE_AREA = 20 20 1840 1840
export PLACE_DENSITY = 0.60
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1

# The route step clears the flow's placement variables, so the fanout repair
# after detailed routing reads the padding under a name of its own
export FANOUT_REPAIR_PAD_SITES = $(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/macro.tcl

# Keep the RAM delay cells. The floorplan step sources FOOTPRINT_TCL just
# before it removes the buffers of synthesis, and has no other hook there.
# With FOOTPRINT_TCL set the platform also loads its pad cells, which the
# block does not use. Keep the pad libraries out, because synthesis would map
# buffers onto the input pad cell, which global placement cannot place.
export FOOTPRINT_TCL = $(PNR_DIR)/keep.tcl
export LOAD_ADDITIONAL_FILES = 0
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(PNR_DIR)/pdn.tcl
export FASTROUTE_TCL = $(PNR_DIR)/fastroute.tcl
export POST_GLOBAL_ROUTE_TCL = $(PNR_DIR)/grt_fanout.tcl
export POST_DETAIL_ROUTE_TCL = $(PNR_DIR)/drt_fanout.tcl

# Keep the electrical rules of the library after routing. Repair buffers
# nets to 80% of their capacitance and slew limits, because the routed wire of
# a placed net is longer than its estimate (the RAM data outputs drive up to
# 0.064 pF).
export CAP_MARGIN = 20
export SLEW_MARGIN = 20

# Clock tree leaf buffers take at most 6 sinks against the library's fanout
# limit of 8. The TCK sinks fill a small region, where the H-tree would place
# no buffer at its upper branching points and leave its root driving many
# buffers, so branching points 10 um or more apart get a buffer of their own.
#
# Set no buffer distance, because buffers at a fixed distance across a die of
# this size deepen the core clock tree and add to its latency.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -sink_clustering_size 6 \
	-branching_point_buffers_distance 10

# Timing repair after global routing keeps the buffers that repair placed,
# because removing one merges its loads into the driver's net.
export SKIP_BUFFER_REMOVAL = 1

# Figures per corner and clock for the summary
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/report.tcl
export REPORT_PATH_GROUPS = core_clk tck asynchronous {path delay}

# Decap cells break rule M1.b, so fill with filler cells only
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
