# TAP, one-domain reset and OpenOCD tests: testbench in dv/tb_jtag, TAP model in dv/model

JTAG_DIR := $(BUILD)/jtag
JTAG_TB_F := dv/tb_jtag/files.f
JTAG_TB_FILES := $(filter-out +incdir%,$(shell cat $(JTAG_TB_F))) $(JTAG_TB_F) $(wildcard dv/tb_jtag/*.svh) \
	$(TB_TOP_HEADERS)
JTAG_MODEL := dv/model/sc_tap_model.c $(IJTAG_MODEL_SRCS)
JTAG_TESTS := idcode tlr_walk random_walk bsr config status cwdata \
	trst_config trst_cwdata rst_config rst_cwdata rst_no_repeat rst_cut \
	both_resets fdm_rx_frame fdm_rx_decode fdm_seq_load fdm_seq_capture fdm_ctl fdm_regs fdm_src \
	fdm_occ_owner fdm_occ_pulse fdm_cwdec fdm_slice fdm_lb_run fdm_lb_session fdm_lb_capture \
	fdm_lb_load fdm_lb_compare fdm_lb_control fdm_lb_tap fdm_lb_prefetch fdm_lb_result_hi \
	fdm_lb_result_lo fdm_lbist_parity ijtag_access ijtag_nested ijtag_close ijtag_sib_capture \
	ijtag_reset ijtag_ir_change ijtag_parity ijtag_random ijtag_walk
JTAG_OPENOCD_DIR := dv/tb_jtag/openocd
JTAG_OPENOCD_TIMEOUT ?= 60
# Limit each test to 600 s of wall-clock time, which leaves room for a
# run with coverage counters on a loaded machine
JTAG_TEST_TIMEOUT ?= 600
JTAG_RUN_FLAGS ?= $(SIM_RUN_FLAGS)

# Each test is its own target of make test, so that make -j runs them side by side
TEST_TARGETS += $(addprefix jtag-,$(JTAG_TESTS)) jtag-openocd

.PHONY: jtag jtag-build jtag-openocd $(addprefix jtag-,$(JTAG_TESTS))

jtag-build: $(JTAG_DIR)/sim/tb_jtag

$(JTAG_DIR)/sim/tb_jtag: $(RTL_FILES) $(JTAG_TB_FILES) $(TOP_BINDS) $(JTAG_MODEL) dv/model/sc_tap_model.h \
		$(IJTAG_MODEL_DEPS)
	@echo "== jtag: build testbench"
	@mkdir -p $(JTAG_DIR)/sim
	$(VERILATOR) $(SIM_FLAGS) --timescale 1ns/1ps -Irtl -f $(RTL_F) -f $(JTAG_TB_F) \
		$(TOP_BINDS) $(addprefix $(CURDIR)/,$(JTAG_MODEL)) -CFLAGS -I$(CURDIR)/dv/model --top-module tb_jtag \
		-Mdir $(JTAG_DIR)/sim -o tb_jtag > $(JTAG_DIR)/sim/build.log 2>&1 || \
		{ tail -40 $(JTAG_DIR)/sim/build.log; exit 1; }

# Run one test; it passes on exit 0 with "TEST PASSED"
$(addprefix jtag-,$(JTAG_TESTS)): jtag-%: jtag-build
	@echo "== jtag: $*"
	@timeout $(JTAG_TEST_TIMEOUT) $(JTAG_DIR)/sim/tb_jtag +TEST=$* $(JTAG_RUN_FLAGS) \
		> $(JTAG_DIR)/$*.log 2>&1 && status=0 || status=$$?; cat $(JTAG_DIR)/$*.log; \
		[ $$status -eq 0 ] && grep -q "TEST PASSED" $(JTAG_DIR)/$*.log || \
		{ echo "jtag: $* FAILED (exit $$status)"; exit 1; }

# Run every test, then list the failures
jtag: jtag-build
	@failed=""; \
	for t in $(JTAG_TESTS); do \
		$(MAKE) --no-print-directory jtag-$$t || failed="$$failed $$t"; \
	done; \
	if [ -n "$$failed" ]; then echo "jtag: failed:$$failed"; exit 1; fi; \
	echo "jtag: all $(words $(JTAG_TESTS)) tests passed"

$(JTAG_DIR)/bitbang/sc_jtag_bitbang: $(RTL_FILES) $(JTAG_OPENOCD_DIR)/sc_jtag_bitbang.cpp
	@echo "== jtag: build remote_bitbang harness"
	@mkdir -p $(JTAG_DIR)/bitbang
	$(VERILATOR) --cc --exe --build -j 2 --assert -Wno-fatal -Wno-lint -Wno-style \
		-Irtl -f $(RTL_F) --top-module sc_top $(CURDIR)/$(JTAG_OPENOCD_DIR)/sc_jtag_bitbang.cpp \
		-Mdir $(JTAG_DIR)/bitbang -o sc_jtag_bitbang > $(JTAG_DIR)/bitbang/build.log 2>&1 || \
		{ tail -40 $(JTAG_DIR)/bitbang/build.log; exit 1; }

# Serve the model on a free port, run OpenOCD against it, check both exit codes
JTAG_BITBANG := $(abspath $(JTAG_DIR))/bitbang

jtag-openocd: $(JTAG_DIR)/bitbang/sc_jtag_bitbang
	@echo "== jtag: OpenOCD over remote_bitbang"
	@command -v openocd > /dev/null || { echo "jtag-openocd: openocd not found"; exit 1; }
	@rm -f $(JTAG_BITBANG)/port $(JTAG_BITBANG)/harness.log $(JTAG_BITBANG)/openocd.log
	@$(JTAG_BITBANG)/sc_jtag_bitbang $(JTAG_BITBANG)/port > $(JTAG_BITBANG)/harness.log 2>&1 & \
	pid=$$!; \
	trap 'kill $$pid 2> /dev/null || true' EXIT; \
	for i in $$(seq 100); do [ -s $(JTAG_BITBANG)/port ] && break; sleep 0.1; done; \
	[ -s $(JTAG_BITBANG)/port ] || { echo "jtag-openocd: harness did not start"; \
		cat $(JTAG_BITBANG)/harness.log; exit 1; }; \
	port=$$(cat $(JTAG_BITBANG)/port); \
	echo "harness listening on port $$port"; \
	timeout $(JTAG_OPENOCD_TIMEOUT) openocd -f $(JTAG_OPENOCD_DIR)/sc_top.cfg \
		-c "remote_bitbang port $$port" -f $(JTAG_OPENOCD_DIR)/sc_top_check.tcl \
		> $(JTAG_BITBANG)/openocd.log 2>&1 && ocd=0 || ocd=$$?; \
	grep -v "^Info\|^Warn" $(JTAG_BITBANG)/openocd.log; \
	for i in $$(seq 100); do kill -0 $$pid 2> /dev/null || break; sleep 0.1; done; \
	kill $$pid 2> /dev/null || true; \
	wait $$pid && harness=0 || harness=$$?; \
	cat $(JTAG_BITBANG)/harness.log; \
	echo "openocd exit $$ocd, harness exit $$harness"; \
	[ $$ocd -eq 0 ] && [ $$harness -eq 0 ] || { echo "jtag-openocd FAILED"; exit 1; }; \
	echo "jtag-openocd: passed"
