# Lint and elaboration checks

LINT_DIR := $(BUILD)/lint
ELAB_DIR := $(BUILD)/elab
SYN_F := syn/sc_top.f
SYN_LINT_FILES := syn/sg13g2_cells_bb.sv syn/sg13g2_sram_bb.sv
VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS := rtl/lint/slang_waivers.txt
SLANG_SYN_WAIVERS := rtl/lint/slang_waivers_syn.txt
SLANG_FLAGS := --top sc_top -Weverything --diag-json
# Count of sc_clkgate instances, each holding exactly one latch
CLKGATE_COUNT := 1

.PHONY: lint lint-verilator lint-verilator-syn lint-slang lint-slang-syn lint-filelist lint-mbist elab

lint: lint-filelist lint-verilator lint-verilator-syn lint-slang lint-slang-syn lint-mbist
	@echo "lint: passed"

# Check that the synthesis list differs from the RTL list only by the cell wrappers
lint-filelist:
	@echo "== lint: synthesis file list"
	@diff <(sed -e 's#^rtl/sc_clkgate.sv$$#syn/sc_clkgate_sg13g2.sv#' \
		-e 's#^rtl/sc_ram_1p.sv$$#syn/sc_ram_1p_sg13g2.sv#' \
		-e 's#^rtl/sc_rst_and.sv$$#syn/sc_rst_and_sg13g2.sv#' $(RTL_F)) $(SYN_F) || \
		{ echo "$(SYN_F) is out of step with $(RTL_F)"; exit 1; }

lint-verilator:
	@echo "== lint: verilator, $(RTL_F)"
	@mkdir -p $(LINT_DIR)
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sc_top $(VERILATOR_WAIVERS) -f $(RTL_F) \
		> $(LINT_DIR)/verilator.log 2>&1 || { cat $(LINT_DIR)/verilator.log; exit 1; }
	@grep -E "^%(Warning|Error)" $(LINT_DIR)/verilator.log && exit 1 || test $$? -eq 1

lint-verilator-syn:
	@echo "== lint: verilator, $(SYN_F)"
	@mkdir -p $(LINT_DIR)
	$(VERILATOR) --lint-only -Wall -Irtl --top-module sc_top $(VERILATOR_WAIVERS) -f $(SYN_F) \
		$(SYN_LINT_FILES) > $(LINT_DIR)/verilator_syn.log 2>&1 || { cat $(LINT_DIR)/verilator_syn.log; exit 1; }
	@grep -E "^%(Warning|Error)" $(LINT_DIR)/verilator_syn.log && exit 1 || test $$? -eq 1

lint-slang:
	@echo "== lint: slang, $(RTL_F)"
	@mkdir -p $(LINT_DIR)
	@rm -f $(LINT_DIR)/slang.json
	$(SLANG) -f $(RTL_F) $(SLANG_FLAGS) $(LINT_DIR)/slang.json > $(LINT_DIR)/slang.log 2>&1 || \
		{ cat $(LINT_DIR)/slang.log; exit 1; }
	$(PYTHON) scripts/slang_lint.py --label slang --waivers $(SLANG_WAIVERS) $(LINT_DIR)/slang.json

lint-slang-syn:
	@echo "== lint: slang, $(SYN_F)"
	@mkdir -p $(LINT_DIR)
	@rm -f $(LINT_DIR)/slang_syn.json
	$(SLANG) -f $(SYN_F) $(SYN_LINT_FILES) $(SLANG_FLAGS) $(LINT_DIR)/slang_syn.json > $(LINT_DIR)/slang_syn.log 2>&1 || \
		{ cat $(LINT_DIR)/slang_syn.log; exit 1; }
	$(PYTHON) scripts/slang_lint.py --label slang-syn --waivers $(SLANG_WAIVERS) \
		--waivers $(SLANG_SYN_WAIVERS) $(LINT_DIR)/slang_syn.json

# Memory BIST units, each also on its own top, as the collar sits outside sc_top
MBIST_F := rtl/mbist.f
MBIST_LINT_DEPS := rtl/sc_pkg.sv rtl/sc_apb_pkg.sv rtl/sc_sync.sv rtl/sc_sync_rst.sv rtl/sc_xside.sv \
	rtl/sc_xhs.sv rtl/sc_crc16.sv
MBIST_LINT_TOPS := sc_mbist_collar sc_mbist_seq sc_mbist_fuse sc_mbist_regs sc_mbist_tdr sc_mbist_cmp \
	sc_mbist_bira
SLANG_MBIST_WAIVERS := rtl/lint/slang_waivers_mbist.txt

lint-mbist:
	@echo "== lint: verilator and slang, $(MBIST_F)"
	@mkdir -p $(LINT_DIR)
	@for top in $(MBIST_LINT_TOPS); do \
		$(VERILATOR) --lint-only -Wall -Irtl --top-module $$top $(VERILATOR_WAIVERS) rtl/lint/verilator_mbist.vlt \
			$(MBIST_LINT_DEPS) -f $(MBIST_F) > $(LINT_DIR)/verilator_$$top.log 2>&1 || \
			{ cat $(LINT_DIR)/verilator_$$top.log; exit 1; }; \
		grep -E "^%(Warning|Error)" $(LINT_DIR)/verilator_$$top.log && exit 1; \
	done; true
	@rm -f $(LINT_DIR)/slang_mbist.json
	$(SLANG) $(MBIST_LINT_DEPS) -f $(MBIST_F) $(addprefix --top ,$(MBIST_LINT_TOPS)) -Weverything \
		--diag-json $(LINT_DIR)/slang_mbist.json > $(LINT_DIR)/slang_mbist.log 2>&1 || \
		{ cat $(LINT_DIR)/slang_mbist.log; exit 1; }
	$(PYTHON) scripts/slang_lint.py --label slang-mbist --waivers $(SLANG_MBIST_WAIVERS) $(LINT_DIR)/slang_mbist.json

# Elaborate in Yosys; the log must show every check and no warning
elab:
	@echo "== elab: yosys"
	@mkdir -p $(ELAB_DIR)
	@rm -f $(ELAB_DIR)/elab.log $(ELAB_DIR)/sc_top.il
	CLKGATE_COUNT=$(CLKGATE_COUNT) ELAB_DIR=$(ELAB_DIR) $(YOSYS) -q -l $(ELAB_DIR)/elab.log \
		-c syn/elab.tcl > /dev/null 2>&1 || { tail -40 $(ELAB_DIR)/elab.log; exit 1; }
	@grep -q "^ELAB latches outside clock gates: 0$$" $(ELAB_DIR)/elab.log || { echo "elab: latch report missing or not zero"; exit 1; }
	@grep -q "^ELAB clock gate latches: $(CLKGATE_COUNT)$$" $(ELAB_DIR)/elab.log || { echo "elab: clock gate latch count missing or wrong"; exit 1; }
	@grep -q "Found and reported 0 problems" $(ELAB_DIR)/elab.log || { echo "elab: check report missing or not clean"; exit 1; }
	@grep -q "^ELAB logic loops: 0$$" $(ELAB_DIR)/elab.log || { echo "elab: loop report missing or not zero"; exit 1; }
	@test -s $(ELAB_DIR)/sc_top.il || { echo "elab: netlist missing"; exit 1; }
	@grep -n "^Warning" $(ELAB_DIR)/elab.log && { echo "elab: warnings in the Yosys log"; exit 1; } || test $$? -eq 1
	@# Undriven nets read back as module-level connections to x; don't-care
	@# defaults of full cases stay inside cells and are allowed
	@grep -nE "^  connect .*[0-9]+'[01xz]*[xz]" $(ELAB_DIR)/sc_top.il && \
		{ echo "elab: undriven nets (tied to x or z) in the netlist"; exit 1; } || test $$? -eq 1
	@echo "elab: passed"
