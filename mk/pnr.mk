# Layout with OpenROAD-flow-scripts on IHP SG13G2, outside CI

FLOW_HOME ?= /opt/orfs/flow
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_CORES ?= $(shell nproc)
PNR_RESULTS := $(PNR_DIR)/results/ihp-sg13g2/sc_top/base
PNR_LIBERTY ?= $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib

COLLAR_PNR_DIR := $(abspath $(BUILD))/pnr_collar
COLLAR_PNR_CORES ?= 2

.PHONY: pnr pnr-check pnr-collar pnr-collar-check

# Run the flow, then check its reports and run the gate-level tests on its
# synthesized and routed netlists. Both steps run, so both leave their reports.
pnr:
	@echo "== pnr: OpenROAD flow, ihp-sg13g2, $(PNR_CORES) cores"
	@test -d $(FLOW_HOME) || { echo "pnr: flow not found in $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@date +%s > $(PNR_DIR)/start_time
	TMPDIR=/tmp TERM=xterm $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
		WORK_HOME=$(PNR_DIR) FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(PNR_CORES) finish
	@date +%s > $(PNR_DIR)/end_time
	@status=0; \
	$(MAKE) --no-print-directory pnr-check || status=1; \
	$(MAKE) --no-print-directory gls || status=1; \
	$(MAKE) --no-print-directory pnr-collar || status=1; \
	exit $$status

# Lay out the memory BIST collar at its default widths from its own config and
# the SDC of make synth, then check it as sc_top
pnr-collar:
	@echo "== pnr: sc_mbist_collar, OpenROAD flow, ihp-sg13g2, $(COLLAR_PNR_CORES) cores"
	@test -d $(FLOW_HOME) || { echo "pnr: flow not found in $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(COLLAR_PNR_DIR)
	@date +%s > $(COLLAR_PNR_DIR)/start_time
	TMPDIR=/tmp TERM=xterm $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/collar/config.mk) \
		WORK_HOME=$(COLLAR_PNR_DIR) FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(COLLAR_PNR_CORES) finish
	@date +%s > $(COLLAR_PNR_DIR)/end_time
	@$(MAKE) --no-print-directory pnr-collar-check

pnr-collar-check:
	$(PYTHON) syn/pnr/summary.py $(COLLAR_PNR_DIR) syn/sc_mbist_collar.sdc sc_mbist_collar \
		| tee $(COLLAR_PNR_DIR)/summary.txt

# Fail on a missing report, an unparsed line, negative slack in any path
# group, a DRC count, a clock that differs from the SDC, a port without both
# delay limits or an unconstrained endpoint, and check the netlist of the
# flow's synthesis against the design that the flow wrote before mapping
# (mem.json). Both run, so both reports are written.
# The flow keeps only the port name of a register that drives an output, so
# the check takes the other names of the registers from the design of make
# synth, which runs first if its design is missing.
pnr-check:
	@test -f $(SYN_DIR)/design.json || $(MAKE) synth
	@status=0; \
	$(PYTHON) syn/pnr/summary.py $(PNR_DIR) syn/sc_top.sdc | tee $(PNR_DIR)/summary.txt || status=1; \
	$(PYTHON) syn/check_netlist.py --design $(PNR_RESULTS)/mem.json --netlist $(PNR_RESULTS)/1_2_yosys.v \
		--liberty $(PNR_LIBERTY) --liberty $(SRAM_LIBERTY) --names $(SYN_DIR)/design.json \
		| tee $(PNR_DIR)/netlist_check.txt || status=1; \
	exit $$status
