# Synthesis and static timing for IHP SG13G2, slow corner

PDK_ROOT ?= /opt/pdk
LIBERTY ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SRAM_LIBERTY ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_256x64_c2_bm_bist_slow_1p08V_125C.lib
STA ?= sta
SYN_DIR := $(BUILD)/syn
# ABC delay target in ps, the 80 MHz period
CLOCK_PS := 12500

.PHONY: synth synth-check

synth:
	@echo "== synth: yosys, $(notdir $(LIBERTY))"
	@test -f $(LIBERTY) || { echo "synth: liberty file $(LIBERTY) not found"; exit 1; }
	@test -f $(SRAM_LIBERTY) || { echo "synth: liberty file $(SRAM_LIBERTY) not found"; exit 1; }
	@mkdir -p $(SYN_DIR)
	@rm -f $(SYN_DIR)/*.rpt $(SYN_DIR)/sc_top.v $(SYN_DIR)/design.json $(SYN_DIR)/summary.txt $(SYN_DIR)/netlist_check.txt
	TERM=xterm LIBERTY=$(LIBERTY) SRAM_LIBERTY=$(SRAM_LIBERTY) SYN_DIR=$(SYN_DIR) SYN_F=$(SYN_F) CLOCK_PS=$(CLOCK_PS) \
		$(YOSYS) -q -l $(SYN_DIR)/yosys.log -c syn/synth.tcl > /dev/null 2>&1 || \
		{ tail -30 $(SYN_DIR)/yosys.log; exit 1; }
	@echo "== synth: opensta"
	LIBERTY=$(LIBERTY) SRAM_LIBERTY=$(SRAM_LIBERTY) SYN_DIR=$(SYN_DIR) $(STA) -no_init -no_splash -exit syn/sta.tcl \
		> $(SYN_DIR)/sta.log 2>&1 || { tail -30 $(SYN_DIR)/sta.log; exit 1; }
	@grep -n -i "^error\|^warning" $(SYN_DIR)/sta.log && { echo "synth: OpenSTA reported problems"; exit 1; } || test $$? -eq 1
	$(PYTHON) syn/summary.py $(SYN_DIR) | tee $(SYN_DIR)/summary.txt
	@echo "== synth: netlist checks"
	$(PYTHON) syn/check_netlist.py --design $(SYN_DIR)/design.json --netlist $(SYN_DIR)/sc_top.v \
		--liberty $(LIBERTY) --liberty $(SRAM_LIBERTY) | tee $(SYN_DIR)/netlist_check.txt

# Fail on a missing summary or any negative slack, after the synthesis that
# the gate-level tests of make test run too
TEST_TARGETS += synth-check

synth-check: $(SYN_DIR)/sc_top.v
	@test -s $(SYN_DIR)/summary.txt || { echo "synth-check: $(SYN_DIR)/summary.txt missing, run make synth"; exit 1; }
	@grep -q "^slack setup worst " $(SYN_DIR)/summary.txt || { echo "synth-check: no setup slack in the summary"; exit 1; }
	@grep -q "^slack hold worst " $(SYN_DIR)/summary.txt || { echo "synth-check: no hold slack in the summary"; exit 1; }
	@awk '/^slack / && $$NF !~ /^[0-9.]+$$/ { print "synth-check: " $$0; bad = 1 } END { exit bad }' $(SYN_DIR)/summary.txt
	@echo "synth-check: no negative slack"
