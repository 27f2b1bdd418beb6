# Top-level testbench: two builds of sc_top, short unequal chains (L = 32) and
# long chains (L = 1,200), each running several tests selected with +test=.
# A test passes when the simulation exits 0 and prints "TEST PASSED". The
# memory BIST tests run in the short build, with memories and the fuse box on
# the memory BIST ports.

TOP_DIR := $(BUILD)/top
TOP_TB_F := dv/tb/files.f
TOP_MODEL_C := dv/model/sc_model.c dv/model/sc_model_build.c dv/model/sc_encoder.c \
	dv/model/sc_compress.c dv/model/sc_rate_check.c dv/model/sc_lbist_model.c \
	dv/model/sc_mbist_model.c dv/model/sc_mbist_mem.c dv/model/sc_mbist_bira.c dv/model/sc_mbist_run.c \
	dv/model/sc_ijtag_model.c dv/model/sc_ijtag_retarget.c dv/model/sc_tap_model.c
TOP_TB_SRC := $(shell cat $(TOP_TB_F)) $(TOP_TB_F) $(TB_TOP_HEADERS)
# Bind modules added to every build of sc_top, empty except in coverage builds
TOP_BINDS ?=

TOP_SHORT_TESTS := config_access linear_chan linear_tap mask_modes compare_pass compare_fail \
	crc_retry load_corrupt_retry control_crc tap_abort trst_mid core_reset_mid core_reset_tap \
	ack_drop mask_new_encoded random_mix period_single cw_chains cw_tap cw_ring cw_corners \
	cw_crc_last cw_crc_length cw_crc_last_tap cw_trst cw_core_reset cw_long_run cw_random_mix \
	abort_zero_fill stale_resume \
	resume_after_commit resume_hunt false_resume false_resume_zero resume_soak capture_wrap \
	diag_mode cw_crc_missing cw_ring_run_end cw_ring_cross resume_trst overflow_in_control apb_waits \
	release_sweep
TOP_LONG_TESTS := linear_chan linear_tap period encoded cw_chains

# Memory BIST through sc_top, in the short build
TOP_MBIST_TESTS := mbist_pass mbist_repair mbist_unrepairable mbist_keyon mbist_lbist_refused \
	mbist_refused mbist_core_reset mbist_staged mbist_abort_overflow mbist_abort_fails \
	mbist_fuse_row mbist_fuse_status mbist_ijtag mbist_faulty_spare mbist_wake_overflow \
	mbist_quiesce_timeout mbist_start_tie mbist_user_algorithm mbist_all_reads_fail mbist_alarm \
	mbist_rate mbist_ijtag_record mbist_quiesce_flip mbist_each_result
TOP_MBIST_TARGETS := $(addprefix top-short-,$(TOP_MBIST_TESTS))

TOP_TARGETS := $(addprefix top-short-,$(TOP_SHORT_TESTS)) $(addprefix top-long-,$(TOP_LONG_TESTS)) \
	$(TOP_MBIST_TARGETS)
TEST_TARGETS += $(TOP_TARGETS)

.PHONY: top top-mbist $(TOP_TARGETS)

top: $(TOP_TARGETS)

top-mbist: $(TOP_MBIST_TARGETS)

# Build one variant: $(1) name, $(2) LONG_CHAINS value
define TOP_BUILD
$(TOP_DIR)/$(1)/sim: $(RTL_FILES) $(TOP_TB_SRC) $(TOP_BINDS) $(TOP_MODEL_C) $(wildcard dv/model/*.h)
	@echo "== top build $(1)"
	@mkdir -p $(TOP_DIR)/$(1)
	$(VERILATOR) $(SIM_FLAGS) -Irtl -Idv/tb -Idv/common -Idv/model -f $(RTL_F) -f $(TOP_TB_F) \
		$(TOP_BINDS) $(TOP_MODEL_C) -CFLAGS "-O2 -I$(CURDIR)/dv/model" -GLONG_CHAINS=$(2) \
		--top-module tb_top -Mdir $(TOP_DIR)/$(1) -o sim > $(TOP_DIR)/$(1)/build.log 2>&1 || \
		{ tail -40 $(TOP_DIR)/$(1)/build.log; exit 1; }
endef

$(eval $(call TOP_BUILD,short,0))
$(eval $(call TOP_BUILD,long,1))

# Run one test: $(1) variant, $(2) test
define TOP_RUN
top-$(1)-$(2): $(TOP_DIR)/$(1)/sim
	@echo "== top $(1) $(2)"
	$(TOP_DIR)/$(1)/sim $(SIM_RUN_FLAGS) +test=$(2) 2>&1 | tee $(TOP_DIR)/$(1)/$(2).log
	@grep -q "TEST PASSED" $(TOP_DIR)/$(1)/$(2).log || { echo "top $(1) $(2) did not report TEST PASSED"; exit 1; }
endef

$(foreach t,$(TOP_SHORT_TESTS) $(TOP_MBIST_TESTS),$(eval $(call TOP_RUN,short,$(t))))
$(foreach t,$(TOP_LONG_TESTS),$(eval $(call TOP_RUN,long,$(t))))
