# Sciacca-LBIST build and test entry points

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
export TMPDIR ?= /tmp

BUILD ?= build
RTL_F := rtl/sc_top.f
RTL_FILES := $(shell cat $(RTL_F))
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
SEED ?= 1

# Simulation flags shared by every Verilator testbench
SIM_FLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Pins, port connections and the instance of sc_top without memory BIST that
# the testbenches include from dv/common
TB_TOP_HEADERS := dv/common/sc_top_pins.svh dv/common/sc_top_ports.svh dv/common/sc_top_lbist.svh

# Each fragment appends its targets to TEST_TARGETS
TEST_TARGETS := tables-check ijtag-tables-check regs-check

# The longest tests, which make test and make coverage start ahead of the
# others, so they do not form the tail of a run. The capture count wrap of
# the short top-level build is the longest.
SLOW_TESTS := top-short-capture_wrap top-short-release_sweep mbist-detection mbist-random_maps \
	unit-ijtag unit-mbist_bira unit-mbist_tdr unit-cwframe unit-lbist_regs unit-mbist_regs unit-lbist_seq \
	lbist-regs_apb_tap_meet

.PHONY: all test lint elab clean tables-check ijtag-tables-check regs-check

all: lint elab test

include mk/unit.mk
include mk/model.mk
include mk/top.mk
include mk/lint.mk
include mk/syn.mk
include mk/pnr.mk
include mk/jtag.mk
include mk/protocol.mk
include mk/fdm.mk
include mk/coverage.mk
include mk/codecov.mk
include mk/lbist.mk
include mk/mbist_sys.mk
include mk/formal.mk
include mk/campaign.mk
include mk/campaign_mbist.mk
include mk/gls.mk
# Last, because its catching targets name the tests of the others
include mk/mutants.mk

test: $(foreach test,$(SLOW_TESTS),$(filter $(test),$(TEST_TARGETS))) $(filter-out $(SLOW_TESTS),$(TEST_TARGETS))
	@echo "test: all $(words $(TEST_TARGETS)) targets passed"

tables-check:
	$(PYTHON) scripts/gen_tables.py --check

ijtag-tables-check:
	$(PYTHON) scripts/gen_ijtag.py --check

regs-check:
	$(PYTHON) scripts/check_regs.py --slang $(SLANG)

clean:
	rm -rf $(BUILD)
