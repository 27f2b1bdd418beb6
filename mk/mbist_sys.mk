# Memory BIST subsystem testbench: the memory BIST core, four collars and
# model memories, the fuse box and a clock controller stub, one build and
# one run per test selected with +test=

MBIST_SYS_DIR := $(BUILD)/mbist
MBIST_SYS_TB_F := dv/mbist/files.f
MBIST_RTL_F := rtl/mbist.f
MBIST_SYS_SRC := $(MBIST_LINT_DEPS) $(shell cat $(MBIST_RTL_F)) rtl/sc_apb_fe.sv dv/model/sc_mbist_model_pkg.sv dv/mbist/tb_mbist_mem.sv \
	dv/mbist/tb_mbist_collars.sv dv/mbist/tb_mbist_fuse_box.sv dv/mbist/tb_mbist.sv dv/mbist/tb_mbist_map.c \
	formal/sc_mbist_select_sva.sv $(MBIST_SYS_TB_F) $(MBIST_RTL_F)
MBIST_TEST_TIMEOUT ?= 600

# Single-fault detection, three tests per memory, each on a part of the
# fault classes, so make -j runs them side by side
MBIST_DETECTION_MEMS := 0 1 2 3
MBIST_DETECTION_PARTS := 1 2 3
MBIST_DETECTION_TESTS := $(foreach m,$(MBIST_DETECTION_MEMS),$(addprefix detection_m$(m)_,$(MBIST_DETECTION_PARTS)))
MBIST_DETECTION_TIMEOUT ?= 1800

MBIST_TESTS := fault_free keyon_repair overflow_fail lw5_fuse_row faulty_spare fuse_blank \
	fuse_corrupt wake_overflow wake_fails wake_verify quiesce_timeout refused core_reset \
	staged_write user_algorithm all_reads_fail alarm stop random_maps watchdog ack_lost wake_quiesce \
	start_fuse_load $(MBIST_DETECTION_TESTS) switch_fails switch_abort verify_split analysis_check \
	idle_request_flip idle_busy_flip seq_state_flip

MBIST_TARGETS := $(addprefix mbist-,$(MBIST_TESTS))
TEST_TARGETS += $(MBIST_TARGETS)

.PHONY: mbist mbist-build mbist-syn mbist-detection $(MBIST_TARGETS)

# Coverage runs the detection parts of memory 3 only, because those of the
# larger memories take minutes each
MBIST_CODECOV_TARGETS := $(filter-out $(foreach m,0 1 2,mbist-detection_m$(m)_%),$(MBIST_TARGETS))

$(eval $(call CODECOV_SHARED,mbist,mbist/sim,$(MBIST_CODECOV_TARGETS)))

mbist-build: $(MBIST_SYS_DIR)/sim

$(MBIST_SYS_DIR)/sim: $(MBIST_SYS_SRC) $(MBIST_MODEL_DEPS)
	@echo "== mbist: build testbench"
	@mkdir -p $(MBIST_SYS_DIR)
	$(VERILATOR) $(SIM_FLAGS) -Irtl -f $(MBIST_SYS_TB_F) $(MBIST_MODEL_SRCS) -CFLAGS "-I$(CURDIR)/dv/model" \
		--top-module tb_mbist -Mdir $(MBIST_SYS_DIR) -o sim > $(MBIST_SYS_DIR)/build.log 2>&1 || \
		{ tail -40 $(MBIST_SYS_DIR)/build.log; exit 1; }

# Run one test; it passes on exit 0 with "TEST PASSED"
$(MBIST_TARGETS): mbist-%: mbist-build
	@echo "== mbist: $*"
	@timeout $(MBIST_TEST_TIMEOUT) $(MBIST_SYS_DIR)/sim $(SIM_RUN_FLAGS) +test=$* \
		> $(MBIST_SYS_DIR)/$*.log 2>&1 && status=0 || status=$$?; cat $(MBIST_SYS_DIR)/$*.log; \
		[ $$status -eq 0 ] && grep -q "TEST PASSED" $(MBIST_SYS_DIR)/$*.log || \
		{ echo "mbist: $* FAILED (exit $$status)"; exit 1; }

# A part on a 4,096-word memory takes minutes, far longer than the other tests
$(addprefix mbist-,$(MBIST_DETECTION_TESTS)): MBIST_TEST_TIMEOUT = $(MBIST_DETECTION_TIMEOUT)

# Sum the parts of one memory, then the four memories
MBIST_DETECTION_MEM_TARGETS := $(addprefix mbist-detection_m,$(MBIST_DETECTION_MEMS))

.PHONY: $(MBIST_DETECTION_MEM_TARGETS)

$(MBIST_DETECTION_MEM_TARGETS): mbist-detection_m%: $(addprefix mbist-detection_m%_,$(MBIST_DETECTION_PARTS))
	@cat $(foreach p,$(MBIST_DETECTION_PARTS),$(MBIST_SYS_DIR)/detection_m$*_$(p).log) | \
		awk '/runs agree with the model/ { agree += $$4; runs += $$6 } \
		/March SS misses:/ { sub(/.*misses: */, ""); if ($$0 != "none") missed = missed " " $$0 } \
		END { printf "mbist-detection_m$*: %d of %d runs agree with the model, March SS misses:%s\n", \
		agree, runs, missed == "" ? " none" : missed; exit agree != runs || runs == 0 }'

mbist-detection: $(MBIST_DETECTION_MEM_TARGETS)
	@echo "mbist-detection: every part of the four memories passed"

# Run every test, then list the failures
mbist: mbist-build
	@failed=""; \
	for t in $(MBIST_TESTS); do \
		$(MAKE) --no-print-directory mbist-$$t > /dev/null 2>&1 && echo "mbist-$$t passed" || \
		{ echo "mbist-$$t FAILED"; failed="$$failed $$t"; }; \
	done; \
	total=$(words $(MBIST_TESTS)); count=$$(echo $$failed | wc -w); \
	echo "mbist: $$((total - count)) passed, $$count failed"; \
	[ -z "$$failed" ] || { echo "mbist: failed:$$failed"; exit 1; }

# Lint the memory BIST top with the units in lint-mbist
MBIST_LINT_TOPS += sc_mbist

# Synthesis of sc_mbist with its cell count, and its timing at the slow corner
MBIST_SYN_DIR := $(BUILD)/mbist/syn
TEST_TARGETS += mbist-syn

mbist-syn:
	@echo "== mbist-syn: yosys, $(notdir $(LIBERTY))"
	@test -f $(LIBERTY) || { echo "mbist-syn: liberty file $(LIBERTY) not found"; exit 1; }
	@mkdir -p $(MBIST_SYN_DIR)
	@rm -f $(MBIST_SYN_DIR)/*.rpt $(MBIST_SYN_DIR)/sc_mbist.v
	TERM=xterm LIBERTY=$(LIBERTY) SYN_DIR=$(MBIST_SYN_DIR) SYN_F=$(MBIST_RTL_F) SYN_DEPS="$(MBIST_LINT_DEPS)" CLOCK_PS=$(CLOCK_PS) \
		$(YOSYS) -q -l $(MBIST_SYN_DIR)/yosys.log -c syn/mbist_synth.tcl > /dev/null 2>&1 || \
		{ tail -30 $(MBIST_SYN_DIR)/yosys.log; exit 1; }
	@grep -E "^ +[0-9]+ +[0-9.E+-]* *cells$$|Chip area" $(MBIST_SYN_DIR)/stat.rpt
	@echo "== mbist-syn: opensta"
	LIBERTY=$(LIBERTY) SYN_DIR=$(MBIST_SYN_DIR) $(STA) -no_init -no_splash -exit syn/mbist_sta.tcl \
		> $(MBIST_SYN_DIR)/sta.log 2>&1 || { tail -30 $(MBIST_SYN_DIR)/sta.log; exit 1; }
	@grep -n -i "^error\|^warning" $(MBIST_SYN_DIR)/sta.log && { echo "mbist-syn: OpenSTA reported problems"; exit 1; } || test $$? -eq 1
	@grep "^SLACK" $(MBIST_SYN_DIR)/sta.log
	@grep -E "^Startpoint|^Endpoint|slack \(" $(MBIST_SYN_DIR)/setup_internal.rpt
	@awk '/^SLACK/ && $$NF ~ /^-/ { bad = 1 } END { exit bad }' $(MBIST_SYN_DIR)/sta.log || \
		{ echo "mbist-syn: negative slack"; exit 1; }
