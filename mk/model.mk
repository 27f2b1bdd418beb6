# Reference model: self-test, polynomial check and encoder target runs

MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_CC ?= gcc
MODEL_CXX ?= g++
MODEL_CFLAGS := -std=c11 -O2 -Wall -Wextra -Werror -I$(MODEL_DIR)
MODEL_SRCS := $(MODEL_DIR)/sc_model.c $(MODEL_DIR)/sc_model_build.c $(MODEL_DIR)/sc_encoder.c \
	$(MODEL_DIR)/sc_compress.c $(MODEL_DIR)/sc_rate_check.c
MODEL_DEPS := $(MODEL_SRCS) $(MODEL_DIR)/sc_model.h $(MODEL_DIR)/sc_model_internal.h \
	$(MODEL_DIR)/sc_tables.h $(MODEL_DIR)/sc_test_check.h

# Encoder target: 4 channels, L = 1,200, W = 8
ENCODER_SAMPLE_PATTERNS := 40
ENCODER_FULL_PATTERNS := 500

# Compressor: ATPG-like chain loads at L = 1,200, patterns per set
COMPRESS_PATTERNS := 8

TEST_TARGETS += model-test polys-check encoder-sample compress-sample

.PHONY: model-test polys-check encoder-sample encoder-full compress-sample

$(MODEL_BUILD)/%: $(MODEL_DIR)/%.c $(MODEL_DEPS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) $(MODEL_SRCS) $< -o $@

model-test: $(MODEL_BUILD)/test_model
	@echo "== model self-test"
	$(MODEL_BUILD)/test_model | tee $(MODEL_BUILD)/test_model.log
	@grep -q "TEST PASSED" $(MODEL_BUILD)/test_model.log

polys-check: $(MODEL_BUILD)/sc_model_cli
	@echo "== ring and MISR polynomials"
	$(PYTHON) scripts/check_polys.py $(MODEL_BUILD)/sc_model_cli

# Run both densities before failing, so every figure is printed
encoder-sample: $(MODEL_BUILD)/encoder_run
	@echo "== encoder sample"
	two=0; three=0; \
	$(MODEL_BUILD)/encoder_run 2 $(ENCODER_SAMPLE_PATTERNS) encoder-sample-two-percent 95 || two=1; \
	$(MODEL_BUILD)/encoder_run 3 $(ENCODER_SAMPLE_PATTERNS) encoder-sample-three-percent 80 || three=1; \
	test $$two -eq 0 -a $$three -eq 0

encoder-full: $(MODEL_BUILD)/encoder_run
	@echo "== encoder target run"
	two=0; three=0; \
	$(MODEL_BUILD)/encoder_run 2 $(ENCODER_FULL_PATTERNS) encoder-full-two-percent 95 || two=1; \
	$(MODEL_BUILD)/encoder_run 3 $(ENCODER_FULL_PATTERNS) encoder-full-three-percent 80 || three=1; \
	test $$two -eq 0 -a $$three -eq 0

compress-sample: $(MODEL_BUILD)/compress_run
	@echo "== compressor on ATPG-like sets"
	$(MODEL_BUILD)/compress_run $(COMPRESS_PATTERNS) 1200 2 | tee $(MODEL_BUILD)/compress_run.log
	@grep -q "COMPRESS PASSED" $(MODEL_BUILD)/compress_run.log

# LBIST session model: self-test, then the Python reference on short sessions
LBIST_MODEL_SRCS := $(MODEL_DIR)/sc_lbist_model.c $(MODEL_DIR)/test_lbist_model.c
LBIST_MODEL_DEPS := $(LBIST_MODEL_SRCS) $(MODEL_DIR)/sc_lbist_model.h $(MODEL_DEPS)

TEST_TARGETS += model-lbist

.PHONY: model-lbist

$(MODEL_BUILD)/test_lbist_model: $(LBIST_MODEL_DEPS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) $(MODEL_SRCS) $(LBIST_MODEL_SRCS) -o $@

model-lbist: $(MODEL_BUILD)/test_lbist_model
	@echo "== LBIST model self-test and Python reference"
	self=0; reference=0; \
	$(MODEL_BUILD)/test_lbist_model > $(MODEL_BUILD)/test_lbist_model.log 2>&1 || self=1; \
	cat $(MODEL_BUILD)/test_lbist_model.log; \
	grep -q "TEST PASSED" $(MODEL_BUILD)/test_lbist_model.log || self=1; \
	$(PYTHON) scripts/check_lbist_model.py $(MODEL_BUILD)/test_lbist_model || reference=1; \
	test $$self -eq 0 -a $$reference -eq 0

# IEEE 1687 network model and PDL retargeter: hand-worked paths, refusals and every PDL case
IJTAG_MODEL_SRCS := $(MODEL_DIR)/sc_ijtag_model.c $(MODEL_DIR)/sc_ijtag_retarget.c
IJTAG_MODEL_DEPS := $(IJTAG_MODEL_SRCS) $(MODEL_DIR)/sc_ijtag_model.h $(MODEL_DIR)/sc_ijtag_net.h \
	$(MODEL_DIR)/sc_test_check.h
IJTAG_CASES := dv/tests/cases
IJTAG_SVDPI := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd

TEST_TARGETS += model-ijtag

.PHONY: model-ijtag

$(MODEL_BUILD)/test_ijtag_model: $(MODEL_DIR)/test_ijtag_model.c $(IJTAG_MODEL_DEPS) \
		$(MODEL_DIR)/sc_tap_model.c $(MODEL_DIR)/sc_tap_model.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(IJTAG_SVDPI) $(IJTAG_MODEL_SRCS) $(MODEL_DIR)/sc_tap_model.c $< -o $@

model-ijtag: $(MODEL_BUILD)/test_ijtag_model
	@echo "== IEEE 1687 model and retargeter self-test"
	$(MODEL_BUILD)/test_ijtag_model $(IJTAG_CASES) | tee $(MODEL_BUILD)/test_ijtag_model.log
	@grep -q "TEST PASSED" $(MODEL_BUILD)/test_ijtag_model.log

# Memory BIST model: streams, detection table, BIRA against the exhaustive search, fuse record,
# run control
MBIST_MODEL_SRCS := $(MODEL_DIR)/sc_mbist_model.c $(MODEL_DIR)/sc_mbist_mem.c \
	$(MODEL_DIR)/sc_mbist_bira.c $(MODEL_DIR)/sc_mbist_run.c
MBIST_MODEL_DEPS := $(MBIST_MODEL_SRCS) $(MODEL_DIR)/sc_mbist_model.h \
	$(MODEL_DIR)/sc_mbist_internal.h $(MODEL_DIR)/sc_test_check.h

TEST_TARGETS += model-mbist

.PHONY: model-mbist

# Verilator compiles the model as C++, so check that too
$(MODEL_BUILD)/test_mbist_model: $(MODEL_DIR)/test_mbist_model.c $(MBIST_MODEL_DEPS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) -x c++ -std=c++17 -Wall -Wextra -Werror -I$(MODEL_DIR) -fsyntax-only $(MBIST_MODEL_SRCS)
	$(MODEL_CC) $(MODEL_CFLAGS) $(MBIST_MODEL_SRCS) $< -o $@

model-mbist: $(MODEL_BUILD)/test_mbist_model
	@echo "== memory BIST model self-test"
	$(MODEL_BUILD)/test_mbist_model | tee $(MODEL_BUILD)/test_mbist_model.log
	@grep -q "TEST PASSED" $(MODEL_BUILD)/test_mbist_model.log

# Testbench memories on the memory model against the model's own March run
MBIST_MEM_DIR := $(BUILD)/mbist_mem
MBIST_MEM_SV := rtl/sc_mbist_pkg.sv $(MODEL_DIR)/sc_mbist_model_pkg.sv dv/mbist/tb_mbist_mem.sv \
	dv/mbist/tb_mbist_mem_check.sv

TEST_TARGETS += model-mbist-mem

.PHONY: model-mbist-mem

$(MBIST_MEM_DIR)/sim: $(MBIST_MEM_SV) $(MBIST_MODEL_DEPS)
	@mkdir -p $(MBIST_MEM_DIR)
	$(VERILATOR) $(SIM_FLAGS) $(MBIST_MEM_SV) $(MBIST_MODEL_SRCS) \
		-CFLAGS "-O2 -I$(CURDIR)/$(MODEL_DIR)" --top-module tb_mbist_mem_check \
		-Mdir $(MBIST_MEM_DIR) -o sim > $(MBIST_MEM_DIR)/build.log 2>&1 || \
		{ tail -40 $(MBIST_MEM_DIR)/build.log; exit 1; }

model-mbist-mem: $(MBIST_MEM_DIR)/sim
	@echo "== testbench memories against the memory model"
	$(MBIST_MEM_DIR)/sim $(SIM_RUN_FLAGS) 2>&1 | tee $(MBIST_MEM_DIR)/sim.log
	@grep -q "TEST PASSED" $(MBIST_MEM_DIR)/sim.log
