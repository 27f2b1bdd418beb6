# Code coverage of the RTL

CODECOV_DIR := $(BUILD)/codecov
CODECOV_DATA_DIR := $(CODECOV_DIR)/data
CODECOV_LOG_DIR := $(CODECOV_DIR)/logs
CODECOV_FLAGS := --coverage-line --coverage-user
CODECOV_TARGET := 90
CODECOV_WAIVERS := dv/coverage_waivers.txt
CODECOV_POINTS := dv/common/tb_cover_points.sv
VERILATOR_COVERAGE ?= verilator_coverage

# Tests that build their own testbench
CODECOV_UNIT_TESTS += $(UNIT_TARGETS)

# The longest runs start first, as in make test
CODECOV_SLOW_TESTS := $(SLOW_TESTS)

# The test targets of the other fragments, built into the coverage folder
CODECOV_MAKE = $(MAKE) --no-print-directory BUILD=$(CODECOV_DIR) \
	'SIM_FLAGS=$(SIM_FLAGS) $(CODECOV_FLAGS)' 'TOP_BINDS=$(CODECOV_POINTS)'

.PHONY: coverage codecov-build codecov-start

# Shared testbench: $(1) name, $(2) build relative to the build folder, $(3) its
# tests. A make of its own builds it and runs its tests, the slow ones of the
# list first. Make starts a target whose build is done only after it has
# started every other job it can, so in the make of all goals these tests
# would wait behind the unit tests and the jobs of the other goals.
define CODECOV_SHARED
CODECOV_BUILDS += $(2)
CODECOV_GROUPS += codecov-group-$(1)
CODECOV_TESTS += $(3)

.PHONY: codecov-build-$(1) codecov-group-$(1) codecov-tests-$(1)

codecov-build: codecov-build-$(1)

codecov-build-$(1):
	@start=$$$$(date +%s); \
	mkdir -p $(CODECOV_LOG_DIR); \
	echo "coverage: building $(2)"; \
	$(CODECOV_MAKE) $(CODECOV_DIR)/$(2) > $(CODECOV_LOG_DIR)/build-$(1).log 2>&1 || \
		{ tail -40 $(CODECOV_LOG_DIR)/build-$(1).log; echo "coverage: build of $(2) FAILED"; exit 1; }; \
	echo "coverage: $(2) built in $$$$(( $$$$(date +%s) - start )) s"

$(addprefix codecov-run-,$(3)): codecov-build-$(1)

codecov-tests-$(1): $(addprefix codecov-run-,$(foreach test,$(CODECOV_SLOW_TESTS),$(filter $(test),$(3))) \
	$(filter-out $(CODECOV_SLOW_TESTS),$(3)))

codecov-group-$(1):
	@+$$(MAKE) --no-print-directory codecov-tests-$(1)
endef

# Tests run on the shared builds. jtag-openocd is left out because its
# harness is a C++ server built without the simulation flags.
$(eval $(call CODECOV_SHARED,top-short,top/short/sim,$(addprefix top-short-,$(TOP_SHORT_TESTS))))
$(eval $(call CODECOV_SHARED,top-long,top/long/sim,$(addprefix top-long-,$(TOP_LONG_TESTS))))
$(eval $(call CODECOV_SHARED,jtag,jtag/sim/tb_jtag,$(addprefix jtag-,$(JTAG_TESTS))))

# The unit tests in their order of start, the slow ones of the list first
CODECOV_ALL_TESTS = $(CODECOV_UNIT_TESTS) $(CODECOV_TESTS)
CODECOV_UNIT_ORDER = $(foreach test,$(CODECOV_SLOW_TESTS),$(filter $(test),$(CODECOV_UNIT_TESTS))) \
	$(filter-out $(CODECOV_SLOW_TESTS),$(CODECOV_UNIT_TESTS))

# Start time and the size of the run
codecov-start:
	@mkdir -p $(CODECOV_DATA_DIR) $(CODECOV_LOG_DIR)
	@rm -f $(CODECOV_DIR)/merged.dat $(CODECOV_DIR)/report.txt $(CODECOV_DIR)/uncovered.txt
	@date +%s > $(CODECOV_DIR)/start
	@echo "== coverage: $(words $(CODECOV_UNIT_TESTS)) unit tests, $(words $(CODECOV_BUILDS)) shared builds and $(words $(CODECOV_TESTS)) tests on them"

# The shared testbenches start first, because each build with its slowest
# test is the longest path of the run, then the unit tests. All are
# prerequisites, so make -j runs them beside the jobs of the other goals. The
# second expansion reads the lists after every fragment has added to them.
.SECONDEXPANSION:
coverage: codecov-start $$(CODECOV_GROUPS) $$(addprefix codecov-run-,$$(CODECOV_UNIT_ORDER))
	@start=$$(cat $(CODECOV_DIR)/start); \
	elapsed() { echo "$$(( $$(date +%s) - start )) s"; }; \
	missing=""; \
	for test in $(CODECOV_ALL_TESTS); do \
		test -s $(CODECOV_DATA_DIR)/$$test.dat || missing="$$missing $$test"; \
	done; \
	[ -z "$$missing" ] || { echo "coverage: FAILED, no data file from$$missing"; exit 1; }; \
	echo "== coverage: merge $(words $(CODECOV_ALL_TESTS)) data files, $$(elapsed) so far"; \
	$(VERILATOR_COVERAGE) --write $(CODECOV_DIR)/merged.dat \
		$(addprefix $(CODECOV_DATA_DIR)/,$(addsuffix .dat,$(CODECOV_ALL_TESTS))); \
	rm -rf $(CODECOV_DIR)/annotated; \
	$(VERILATOR_COVERAGE) --annotate $(CODECOV_DIR)/annotated $(CODECOV_DIR)/merged.dat > /dev/null; \
	$(PYTHON) scripts/coverage_report.py --data $(CODECOV_DIR)/merged.dat --files $(RTL_F) --files rtl/mbist.f \
		--waivers $(CODECOV_WAIVERS) --points $(CODECOV_POINTS) --target $(CODECOV_TARGET) \
		--report $(CODECOV_DIR)/report.txt --uncovered $(CODECOV_DIR)/uncovered.txt \
		--target-name coverage && status=0 || status=$$?; \
	if [ $$status -eq 0 ]; then echo "coverage: passed in $$(elapsed)"; \
	else echo "coverage: FAILED after $$(elapsed)"; fi; \
	exit $$status

# Run one test with its own data file, log kept in the coverage folder
codecov-run-%:
	@start=$$(date +%s); \
	mkdir -p $(CODECOV_DATA_DIR) $(CODECOV_LOG_DIR); \
	rm -f $(CODECOV_DATA_DIR)/$*.dat; \
	$(CODECOV_MAKE) 'SIM_RUN_FLAGS=$(SIM_RUN_FLAGS) +verilator+coverage+file+$(CODECOV_DATA_DIR)/$*.dat' $* \
		> $(CODECOV_LOG_DIR)/$*.log 2>&1 || \
		{ tail -40 $(CODECOV_LOG_DIR)/$*.log; echo "coverage: $* FAILED"; exit 1; }; \
	test -s $(CODECOV_DATA_DIR)/$*.dat || { echo "coverage: $* wrote no coverage data"; exit 1; }; \
	echo "coverage: $* passed in $$(( $$(date +%s) - start )) s"
