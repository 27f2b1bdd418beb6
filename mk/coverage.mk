# Circuit under test for LBIST: functional test, synthesis, scan stitching,
# and the stuck-at coverage of an LBIST session measured with kyupy

CUT_F := dv/cut/sc_cut.f
CUT_FILES := $(shell cat $(CUT_F))
CUT_DIR := $(BUILD)/cut
COV_DIR := $(BUILD)/coverage
COV_SAMPLE_DIR := $(COV_DIR)/sample
COV_FULL_DIR = $(COV_DIR)/session-$(LBIST_SEED)-$(LBIST_PATTERNS)
PDK_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
IVERILOG ?= iverilog
VVP ?= vvp

# Session parameters: seed, pattern count, group mask (hex)
LBIST_SEED ?= 5eed000000000001
LBIST_PATTERNS ?= 16384
LBIST_GROUP_MASK ?= 0

# CI sample: 256 patterns on every 4th fault, with a sanity floor in percent
COV_SAMPLE_PATTERNS := 256
COV_SAMPLE_FAULT_STEP := 4
COV_SAMPLE_FLOOR := 90
COV_TARGET := 90
COV_BATCH := 1024

COV_MODEL_SRCS := $(MODEL_SRCS)
COV_TOOL_FLAGS := -std=c11 -O2 -Wall -Wextra -Werror -I$(MODEL_DIR)
COV_KYUPY := $(PYTHON) dv/coverage/lbist_coverage.py
COV_CHAIN_LENGTH = $$(awk '/^\# chains/ {print $$7}' $(COV_DIR)/chains.txt)

TEST_TARGETS += cut-func lbist-coverage-sample lbist-cut-session

.PHONY: cut-func cut-netlist lbist-coverage lbist-coverage-sample lbist-signature

# Functional test against the C model, from random initial state
cut-func: $(CUT_FILES) dv/cut/tb_cut.sv dv/cut/sc_cut_model.c dv/cut/sc_cut_model.h
	@echo "== cut: twiddle table"
	$(PYTHON) scripts/cut_twiddle.py --check
	@echo "== cut: functional test"
	@mkdir -p $(CUT_DIR)
	$(VERILATOR) $(SIM_FLAGS) -f $(CUT_F) dv/cut/tb_cut.sv dv/cut/sc_cut_model.c \
		-CFLAGS "-O2 -I$(CURDIR)/dv/cut" -LDFLAGS -lm --top-module tb_cut \
		-Mdir $(CUT_DIR) -o sim > $(CUT_DIR)/build.log 2>&1 || { tail -40 $(CUT_DIR)/build.log; exit 1; }
	$(CUT_DIR)/sim $(SIM_RUN_FLAGS) 2>&1 | tee $(CUT_DIR)/sim.log
	@grep -q "TEST PASSED" $(CUT_DIR)/sim.log || { echo "cut-func did not report TEST PASSED"; exit 1; }

# Synthesis, then scan cells and stitching
$(COV_DIR)/sc_cut_syn.v: $(CUT_FILES) dv/coverage/cut_synth.tcl dv/coverage/cut_abc.script
	@echo "== cut: yosys, $(notdir $(LIBERTY))"
	@test -f $(LIBERTY) || { echo "cut: liberty file $(LIBERTY) not found"; exit 1; }
	@mkdir -p $(COV_DIR)
	TERM=xterm LIBERTY=$(LIBERTY) COVERAGE_DIR=$(COV_DIR) $(YOSYS) -q -l $(COV_DIR)/cut_yosys.log \
		-c dv/coverage/cut_synth.tcl > /dev/null 2>&1 || { tail -30 $(COV_DIR)/cut_yosys.log; exit 1; }

$(COV_DIR)/sc_cut_scan.v $(COV_DIR)/chains.txt &: $(COV_DIR)/sc_cut_syn.v scripts/cut_scan.py
	@echo "== cut: scan stitching"
	$(PYTHON) scripts/cut_scan.py $< $(COV_DIR)/sc_cut_scan.v $(COV_DIR)/chains.txt

# Flattened view for Verilator, which cannot read the PDK cell models
$(COV_DIR)/sc_cut_scan_flat.v: $(COV_DIR)/sc_cut_scan.v
	@echo "== cut: flattened netlist from the Liberty cell functions"
	TERM=xterm $(YOSYS) -q -l $(COV_DIR)/flat_yosys.log -p "read_liberty -ignore_miss_func $(LIBERTY); \
		read_verilog $<; hierarchy -top sc_cut_scan; flatten; opt_clean -purge; write_verilog -noattr $@" \
		> /dev/null 2>&1 || { tail -20 $(COV_DIR)/flat_yosys.log; exit 1; }

cut-netlist: $(COV_DIR)/sc_cut_scan.v $(COV_DIR)/sc_cut_scan_flat.v

# Verilator build of the session testbench on the flattened netlist
$(COV_DIR)/verilator/sim: $(COV_DIR)/sc_cut_scan_flat.v dv/cut/sc_cut_pkg.sv dv/cut/sc_cut_scan_wrap.sv \
		dv/coverage/tb_cut_scan.sv
	@echo "== cut: verilator build of the flattened netlist"
	@mkdir -p $(COV_DIR)/verilator
	$(VERILATOR) $(SIM_FLAGS) dv/cut/sc_cut_pkg.sv dv/cut/sc_cut_scan_wrap.sv dv/coverage/tb_cut_scan.sv \
		$(COV_DIR)/sc_cut_scan_flat.v --top-module tb_cut_scan -Mdir $(COV_DIR)/verilator -o sim \
		> $(COV_DIR)/verilator/build.log 2>&1 || { tail -40 $(COV_DIR)/verilator/build.log; exit 1; }

# Load and signature tools linked with the reference model
$(addprefix $(COV_DIR)/,lbist_loads lbist_signature): $(COV_DIR)/%: dv/coverage/%.c $(MODEL_DEPS)
	@mkdir -p $(COV_DIR)
	$(MODEL_CC) $(COV_TOOL_FLAGS) $(COV_MODEL_SRCS) $< -o $@

# Netlist simulation of the scan-stitched circuit in Icarus with the PDK cell models
$(COV_DIR)/tb_cut_scan.vvp: $(COV_DIR)/sc_cut_scan.v dv/cut/sc_cut_pkg.sv dv/cut/sc_cut_scan_wrap.sv \
		dv/coverage/tb_cut_scan.sv
	@test -f $(PDK_CELLS)/sg13g2_stdcell.v || { echo "cut: $(PDK_CELLS) not found"; exit 1; }
	$(IVERILOG) -g2012 -gno-specify -o $@ -s tb_cut_scan dv/cut/sc_cut_pkg.sv dv/cut/sc_cut_scan_wrap.sv \
		dv/coverage/tb_cut_scan.sv $(COV_DIR)/sc_cut_scan.v $(PDK_CELLS)/sg13g2_udp.v \
		$(PDK_CELLS)/sg13g2_stdcell.v > $(COV_DIR)/iverilog.log 2>&1 || \
		{ grep -v "sorry: ifnone" $(COV_DIR)/iverilog.log | tail -20; exit 1; }

# Session loads: $(1) folder, $(2) pattern count
define COV_LOADS
$(1)/loads.hex: $(COV_DIR)/lbist_loads $(COV_DIR)/chains.txt
	@mkdir -p $(1)
	$(COV_DIR)/lbist_loads $(LBIST_SEED) $(2) $$(COV_CHAIN_LENGTH) $$@
endef
$(eval $(call COV_LOADS,$(COV_SAMPLE_DIR),$(COV_SAMPLE_PATTERNS)))
$(eval $(call COV_LOADS,$(COV_FULL_DIR),$(LBIST_PATTERNS)))

# CI sample: kyupy and Icarus run side by side, then their unloads and signatures must agree
$(COV_SAMPLE_DIR)/unloads_netlist.hex: $(COV_DIR)/tb_cut_scan.vvp $(COV_SAMPLE_DIR)/loads.hex
	@echo "== lbist: netlist simulation of $(COV_SAMPLE_PATTERNS) patterns"
	$(VVP) -n $< +loads=$(COV_SAMPLE_DIR)/loads.hex +unloads=$@.tmp +patterns=$(COV_SAMPLE_PATTERNS) \
		+length=$(COV_CHAIN_LENGTH) | tee $(COV_SAMPLE_DIR)/netlist.log
	@grep -q "TEST PASSED" $(COV_SAMPLE_DIR)/netlist.log || { echo "lbist: netlist simulation failed"; exit 1; }
	mv $@.tmp $@

$(COV_SAMPLE_DIR)/unloads_kyupy.hex: $(COV_DIR)/sc_cut_scan.v $(COV_SAMPLE_DIR)/loads.hex \
		$(COV_DIR)/lbist_signature dv/coverage/lbist_coverage.py
	@echo "== lbist: kyupy, $(COV_SAMPLE_PATTERNS) patterns, every $(COV_SAMPLE_FAULT_STEP)th fault"
	$(COV_KYUPY) --netlist $(COV_DIR)/sc_cut_scan.v --chains $(COV_DIR)/chains.txt \
		--loads $(COV_SAMPLE_DIR)/loads.hex --patterns $(COV_SAMPLE_PATTERNS) --length $(COV_CHAIN_LENGTH) \
		--seed $(LBIST_SEED) --batch $(COV_SAMPLE_PATTERNS) --fault-sample $(COV_SAMPLE_FAULT_STEP) \
		--floor $(COV_SAMPLE_FLOOR) --unloads $@.tmp --signature-tool $(COV_DIR)/lbist_signature \
		--results $(COV_SAMPLE_DIR)/results.rst --target-name lbist-coverage-sample
	mv $@.tmp $@

lbist-coverage-sample: $(COV_SAMPLE_DIR)/unloads_kyupy.hex $(COV_SAMPLE_DIR)/unloads_netlist.hex
	@echo "== lbist: cross-check of kyupy against the netlist simulation"
	$(COV_KYUPY) --compare-only --chains $(COV_DIR)/chains.txt --patterns $(COV_SAMPLE_PATTERNS) \
		--length $(COV_CHAIN_LENGTH) --unloads $(COV_SAMPLE_DIR)/unloads_kyupy.hex \
		--cross-check $(COV_SAMPLE_DIR)/unloads_netlist.hex
	@echo "== lbist: signatures of both unload streams"
	kyupy=$$($(COV_DIR)/lbist_signature $(COV_DIR)/chains.txt $(COV_CHAIN_LENGTH) $(LBIST_GROUP_MASK) \
		$(COV_SAMPLE_DIR)/unloads_kyupy.hex); \
	netlist=$$($(COV_DIR)/lbist_signature $(COV_DIR)/chains.txt $(COV_CHAIN_LENGTH) $(LBIST_GROUP_MASK) \
		$(COV_SAMPLE_DIR)/unloads_netlist.hex); \
	echo "kyupy:   $$kyupy"; echo "netlist: $$netlist"; \
	test -n "$$kyupy" -a "$$kyupy" = "$$netlist" || { echo "lbist: signatures differ"; exit 1; }
	@echo "lbist-coverage-sample: passed"

# Full session, outside CI: coverage, undetected faults and the expected
# signature, then the whole session again on the flattened netlist in Verilator
lbist-coverage: $(COV_DIR)/sc_cut_scan.v $(COV_FULL_DIR)/loads.hex $(COV_DIR)/lbist_signature \
		$(COV_DIR)/verilator/sim
	@echo "== lbist: kyupy, $(LBIST_PATTERNS) patterns, full fault universe"
	$(COV_KYUPY) --netlist $(COV_DIR)/sc_cut_scan.v --chains $(COV_DIR)/chains.txt \
		--loads $(COV_FULL_DIR)/loads.hex --patterns $(LBIST_PATTERNS) --length $(COV_CHAIN_LENGTH) \
		--seed $(LBIST_SEED) --batch $(COV_BATCH) --floor $(COV_TARGET) \
		--unloads $(COV_FULL_DIR)/unloads_kyupy.hex --signature-tool $(COV_DIR)/lbist_signature \
		--results dv/coverage/results.rst
	@echo "== lbist: whole session on the flattened netlist"
	$(COV_DIR)/verilator/sim +loads=$(COV_FULL_DIR)/loads.hex +unloads=$(COV_FULL_DIR)/unloads_verilator.hex \
		+patterns=$(LBIST_PATTERNS) +length=$(COV_CHAIN_LENGTH) | tee $(COV_FULL_DIR)/verilator.log
	@grep -q "TEST PASSED" $(COV_FULL_DIR)/verilator.log || { echo "lbist: netlist session failed"; exit 1; }
	$(COV_KYUPY) --compare-only --chains $(COV_DIR)/chains.txt --patterns $(LBIST_PATTERNS) \
		--length $(COV_CHAIN_LENGTH) --unloads $(COV_FULL_DIR)/unloads_kyupy.hex \
		--cross-check $(COV_FULL_DIR)/unloads_verilator.hex

# Expected signature of a session: make lbist-signature LBIST_SEED=... LBIST_PATTERNS=... LBIST_GROUP_MASK=...
lbist-signature: $(COV_DIR)/sc_cut_scan.v $(COV_FULL_DIR)/loads.hex $(COV_DIR)/lbist_signature
	@echo "== lbist: good-machine session, seed $(LBIST_SEED), $(LBIST_PATTERNS) patterns"
	$(COV_KYUPY) --good-only --netlist $(COV_DIR)/sc_cut_scan.v --chains $(COV_DIR)/chains.txt \
		--loads $(COV_FULL_DIR)/loads.hex --patterns $(LBIST_PATTERNS) --length $(COV_CHAIN_LENGTH) \
		--batch $(COV_BATCH) --unloads $(COV_FULL_DIR)/unloads_good.hex
	$(COV_DIR)/lbist_signature $(COV_DIR)/chains.txt $(COV_CHAIN_LENGTH) $(LBIST_GROUP_MASK) \
		$(COV_FULL_DIR)/unloads_good.hex | tee $(COV_FULL_DIR)/signature.txt

# LBIST session through sc_top on the flattened netlist: the run must pass
# with the expected signature and fail with one bit of EXPECT flipped
CUT_SESSION_PATTERNS := 1024
CUT_SESSION_DIR = $(COV_DIR)/session-$(LBIST_SEED)-$(CUT_SESSION_PATTERNS)
CUT_SESSION_SIM_DIR := $(COV_DIR)/cut-session
CUT_SESSION_TB := dv/cut/sc_cut_pkg.sv dv/cut/sc_cut_scan_wrap.sv dv/common/sc_top_if.sv \
	dv/coverage/tb_cut_session.sv dv/common/tb_fault_check.sv

.PHONY: lbist-cut-session

$(CUT_SESSION_SIM_DIR)/sim: $(RTL_FILES) $(CUT_SESSION_TB) $(TB_TOP_HEADERS) \
		$(COV_DIR)/sc_cut_scan_flat.v $(TOP_BINDS)
	@echo "== lbist: verilator build of sc_top with the flattened CUT"
	@mkdir -p $(CUT_SESSION_SIM_DIR)
	$(VERILATOR) $(SIM_FLAGS) -Irtl -Idv/common -f $(RTL_F) $(CUT_SESSION_TB) \
		$(COV_DIR)/sc_cut_scan_flat.v $(TOP_BINDS) --top-module tb_cut_session \
		-Mdir $(CUT_SESSION_SIM_DIR) -o sim > $(CUT_SESSION_SIM_DIR)/build.log 2>&1 || \
		{ tail -40 $(CUT_SESSION_SIM_DIR)/build.log; exit 1; }

# Expected signature from the good-machine flow of lbist-signature, built
# beside the testbench under make -j
$(CUT_SESSION_DIR)/signature.txt: $(COV_DIR)/sc_cut_scan.v $(COV_DIR)/chains.txt $(COV_DIR)/lbist_loads \
		$(COV_DIR)/lbist_signature dv/coverage/lbist_coverage.py
	@echo "== lbist: expected signature of $(CUT_SESSION_PATTERNS) patterns"
	$(MAKE) --no-print-directory lbist-signature LBIST_PATTERNS=$(CUT_SESSION_PATTERNS) LBIST_GROUP_MASK=0

lbist-cut-session: $(CUT_SESSION_SIM_DIR)/sim $(CUT_SESSION_DIR)/signature.txt
	@echo "== lbist: session through sc_top on the flattened CUT"
	expected=$$(awk '$$1 == "signature" {print $$2}' $(CUT_SESSION_DIR)/signature.txt); \
	test -n "$$expected" || { echo "lbist: no signature in $(CUT_SESSION_DIR)/signature.txt"; exit 1; }; \
	$(CUT_SESSION_SIM_DIR)/sim $(SIM_RUN_FLAGS) +patterns=$(CUT_SESSION_PATTERNS) +seed=$(LBIST_SEED) \
		+expect=$$expected +loads=$(CUT_SESSION_DIR)/loads.hex +unloads=$(CUT_SESSION_DIR)/unloads_good.hex \
		+chains=$(COV_DIR)/chains.txt 2>&1 | tee $(CUT_SESSION_SIM_DIR)/sim.log
	@grep -q "TEST PASSED" $(CUT_SESSION_SIM_DIR)/sim.log || { echo "lbist-cut-session FAILED"; exit 1; }
