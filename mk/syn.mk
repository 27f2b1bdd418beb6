# Synthesis and static timing for IHP SG13G2, slow corner

PDK_ROOT ?= /opt/pdk
LIBERTY ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SRAM_LIBERTY ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_256x64_c2_bm_bist_slow_1p08V_125C.lib
STA ?= sta
SYN_DIR := $(BUILD)/syn
COLLAR_SYN_DIR := $(SYN_DIR)/collar
SYN_GROUPS := core_clk tck asynchronous {path delay}
# ABC delay target in ps, the 80 MHz period
CLOCK_PS := 12500

.PHONY: synth synth-check

synth:
	@echo "== synth: yosys, $(notdir $(LIBERTY))"
	@test -f $(LIBERTY) || { echo "synth: liberty file $(LIBERTY) not found"; exit 1; }
	@test -f $(SRAM_LIBERTY) || { echo "synth: liberty file $(SRAM_LIBERTY) not found"; exit 1; }
	@mkdir -p $(SYN_DIR)
	@rm -f $(SYN_DIR)/*.rpt $(SYN_DIR)/sc_top.v $(SYN_DIR)/design.json $(SYN_DIR)/summary.txt $(SYN_DIR)/netlist_check.txt
	TERM=xterm LIBERTY=$(LIBERTY) SRAM_LIBERTY=$(SRAM_LIBERTY) SYN_DIR=$(SYN_DIR) SYN_F=$(SYN_F) SYN_TOP=sc_top \
		CLOCK_PS=$(CLOCK_PS) $(YOSYS) -q -l $(SYN_DIR)/yosys.log -c syn/synth.tcl > /dev/null 2>&1 || \
		{ tail -30 $(SYN_DIR)/yosys.log; exit 1; }
	@echo "== synth: opensta"
	LIBERTY=$(LIBERTY) SRAM_LIBERTY=$(SRAM_LIBERTY) SYN_DIR=$(SYN_DIR) SYN_TOP=sc_top SYN_SDC=syn/sc_top.sdc \
		SYN_GROUPS="$(SYN_GROUPS)" $(STA) -no_init -no_splash -exit syn/sta.tcl \
		> $(SYN_DIR)/sta.log 2>&1 || { tail -30 $(SYN_DIR)/sta.log; exit 1; }
	@grep -n -i "^error\|^warning" $(SYN_DIR)/sta.log && { echo "synth: OpenSTA reported problems"; exit 1; } || test $$? -eq 1
	$(PYTHON) syn/summary.py $(SYN_DIR) | tee $(SYN_DIR)/summary.txt
	@echo "== synth: netlist checks"
	$(PYTHON) syn/check_netlist.py --design $(SYN_DIR)/design.json --netlist $(SYN_DIR)/sc_top.v \
		--liberty $(LIBERTY) --liberty $(SRAM_LIBERTY) | tee $(SYN_DIR)/netlist_check.txt
	@echo "== synth: sc_mbist_collar, yosys"
	@rm -rf $(COLLAR_SYN_DIR)
	@mkdir -p $(COLLAR_SYN_DIR)
	TERM=xterm LIBERTY=$(LIBERTY) SRAM_LIBERTY=$(SRAM_LIBERTY) SYN_DIR=$(COLLAR_SYN_DIR) SYN_F=syn/sc_mbist_collar.f \
		SYN_TOP=sc_mbist_collar CLOCK_PS=$(CLOCK_PS) $(YOSYS) -q -l $(COLLAR_SYN_DIR)/yosys.log -c syn/synth.tcl \
		> /dev/null 2>&1 || { tail -30 $(COLLAR_SYN_DIR)/yosys.log; exit 1; }
	@echo "== synth: sc_mbist_collar, opensta"
	LIBERTY=$(LIBERTY) SRAM_LIBERTY=$(SRAM_LIBERTY) SYN_DIR=$(COLLAR_SYN_DIR) SYN_TOP=sc_mbist_collar \
		SYN_SDC=syn/sc_mbist_collar.sdc SYN_GROUPS=core_clk $(STA) -no_init -no_splash -exit syn/sta.tcl \
		> $(COLLAR_SYN_DIR)/sta.log 2>&1 || { tail -30 $(COLLAR_SYN_DIR)/sta.log; exit 1; }
	@grep -n -i "^error\|^warning" $(COLLAR_SYN_DIR)/sta.log && { echo "synth: OpenSTA reported problems"; exit 1; } || test $$? -eq 1
	$(PYTHON) syn/summary.py $(COLLAR_SYN_DIR) sc_mbist_collar 1 | tee $(COLLAR_SYN_DIR)/summary.txt

# Fail on a missing summary or any negative slack, after the synthesis that
# the gate-level tests of make test run too
TEST_TARGETS += synth-check

synth-check: $(SYN_DIR)/sc_top.v
	@for summary in $(SYN_DIR)/summary.txt $(COLLAR_SYN_DIR)/summary.txt; do \
		test -s $$summary || { echo "synth-check: $$summary missing, run make synth"; exit 1; }; \
		grep -q "^slack setup worst " $$summary || { echo "synth-check: no setup slack in $$summary"; exit 1; }; \
		grep -q "^slack hold worst " $$summary || { echo "synth-check: no hold slack in $$summary"; exit 1; }; \
		awk '/^slack / && $$NF !~ /^[0-9.]+$$/ { print "synth-check: " FILENAME ": " $$0; bad = 1 } END { exit bad }' \
			$$summary || exit 1; \
	done
	@echo "synth-check: no negative slack in sc_top or sc_mbist_collar"
