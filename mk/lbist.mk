# LBIST testbench: sc_top with short unequal chains, the session model over
# DPI, one build and one run per test selected with +test=

LBIST_DIR := $(BUILD)/lbist
LBIST_TB_F := dv/tb_lbist/files.f
LBIST_TB_SRC := $(shell cat $(LBIST_TB_F)) $(LBIST_TB_F) $(TB_TOP_HEADERS)
LBIST_MODEL_C := dv/model/sc_model.c dv/model/sc_model_build.c dv/model/sc_encoder.c \
	dv/model/sc_compress.c dv/model/sc_rate_check.c dv/model/sc_lbist_model.c
LBIST_TEST_TIMEOUT ?= 600

LBIST_TESTS := session_pass four_sessions first_unload_flush status_irq signature_checkpoint \
	dr6_first_fail_latched dr6_window dr6_tail_window dr6_short_session dr6_not_reproduced \
	dr6_rerun_abort dr6_other_tag dr6_diag_off \
	wake_quiesce wake_load wake_pair wake_flush wake_compare wake_release watchdog stop \
	dr5_quiesce_timeout alarm_mid_session alarm_at_start fdm_second_pulse fdm_capture_start fdm_capture_pending fdm_quiesce_request fdm_idle_flags stale_final_compare refused ate_en_during_run tester_blocked \
	ack_drop regs_reset regs_pslverr regs_range regs_busy regs_table regs_apb_tap_meet regs_start_write \
	regs_same_cycle abort_before_ack timeout_one_meets_tester tester_clear_during_run \
	core_reset_mid trst_mid abort_progress abort_window_end

LBIST_TARGETS := $(addprefix lbist-,$(LBIST_TESTS))
TEST_TARGETS += $(LBIST_TARGETS)

.PHONY: lbist lbist-build $(LBIST_TARGETS)

$(eval $(call CODECOV_SHARED,lbist,lbist/sim,$(LBIST_TARGETS)))

lbist-build: $(LBIST_DIR)/sim

$(LBIST_DIR)/sim: $(RTL_FILES) $(LBIST_TB_SRC) $(TOP_BINDS) $(LBIST_MODEL_C) $(wildcard dv/model/*.h)
	@echo "== lbist: build testbench"
	@mkdir -p $(LBIST_DIR)
	$(VERILATOR) $(SIM_FLAGS) -Irtl -Idv/tb -Idv/common -Idv/model -f $(RTL_F) -f $(LBIST_TB_F) \
		$(TOP_BINDS) $(LBIST_MODEL_C) -CFLAGS "-O2 -I$(CURDIR)/dv/model" \
		--top-module tb_lbist -Mdir $(LBIST_DIR) -o sim > $(LBIST_DIR)/build.log 2>&1 || \
		{ tail -40 $(LBIST_DIR)/build.log; exit 1; }

# Run one test; it passes on exit 0 with "TEST PASSED"
$(LBIST_TARGETS): lbist-%: lbist-build
	@echo "== lbist: $*"
	@timeout $(LBIST_TEST_TIMEOUT) $(LBIST_DIR)/sim $(SIM_RUN_FLAGS) +test=$* \
		> $(LBIST_DIR)/$*.log 2>&1 && status=0 || status=$$?; cat $(LBIST_DIR)/$*.log; \
		[ $$status -eq 0 ] && grep -q "TEST PASSED" $(LBIST_DIR)/$*.log || \
		{ echo "lbist: $* FAILED (exit $$status)"; exit 1; }

# Run every test, then list the failures
lbist: lbist-build
	@failed=""; \
	for t in $(LBIST_TESTS); do \
		$(MAKE) --no-print-directory lbist-$$t > /dev/null 2>&1 && echo "lbist-$$t passed" || \
		{ echo "lbist-$$t FAILED"; failed="$$failed $$t"; }; \
	done; \
	total=$(words $(LBIST_TESTS)); count=$$(echo $$failed | wc -w); \
	echo "lbist: $$((total - count)) passed, $$count failed"; \
	[ -z "$$failed" ] || { echo "lbist: failed:$$failed"; exit 1; }
