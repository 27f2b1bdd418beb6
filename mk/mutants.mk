# Mutation testing

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_SEED := dv/mutants/draw_seed_first.txt
MUTANT_COUNT := 30
MUTANT_DIR := $(BUILD)/mutants
# Wall-clock limit of one mutant run in seconds, build included
MUTANT_TIMEOUT := 1800
# Catching tests whose simulation takes longer than their build. Their rows keep
# the optimized C++ of the plain build, because a row that hangs runs to the
# testbench watchdog about six times slower without optimization.
MUTANT_OPTIMIZED_TESTS := unit-lbist_seq unit-mbist_bira
# Catching test of units without a testbench of their own
MUTANT_TOP_TEST := mutants-top-short
MUTANT_LBIST_TEST := mutants-lbist

# Second draw, over the LBIST manager, the capture check, the crossing sides and
# the lines of the clock controller and MISR that came after the first draw
MUTANT_SECOND_SEED := dv/mutants/draw_seed_second.txt
MUTANT_SECOND_FILES := rtl/sc_lbist.sv rtl/sc_lbist_seq.sv rtl/sc_lbist_regs.sv rtl/sc_fdm.sv \
	rtl/sc_fdm_capture.sv rtl/sc_xside.sv rtl/sc_occ.sv rtl/sc_misr.sv
MUTANT_SECOND_SINCE := e9cc14a
MUTANT_SECOND_SINCE_FILES := rtl/sc_occ.sv rtl/sc_misr.sv
MUTANT_LINES_PER_ROW := 150

# Third draw, over the instrument network and the IJTAG lines of the TAP. These
# are 349 lines with 23 that an operator applies to, so one row per 150 lines
# would leave the network three rows; one per 34 gives 11.
MUTANT_NETWORK_SEED := dv/mutants/draw_seed_network.txt
MUTANT_NETWORK_FILES := rtl/sc_ijtag.sv rtl/sc_ijtag_sib.sv rtl/sc_tap.sv
MUTANT_NETWORK_SINCE := 35d9e65
MUTANT_NETWORK_SINCE_FILES := rtl/sc_tap.sv
MUTANT_NETWORK_LINES_PER_ROW := 34
# The network testbench drives the TAP pins, so it also catches the TAP rows
MUTANT_NETWORK_TEST := unit-ijtag

# Fourth draw, over the memory BIST units without their packages. These are
# 3,939 lines, so one row per 330 gives 12 and leaves one unit a second row.
# Rows of a unit with its own testbench run against it, the others against
# the memory BIST subsystem tests.
MUTANT_MBIST_SEED := dv/mutants/draw_seed_mbist.txt
MUTANT_MBIST_FILES := $(filter-out %_pkg.sv,$(shell cat $(MBIST_RTL_F)))
MUTANT_MBIST_LINES_PER_ROW := 330
MUTANT_MBIST_TEST := mutants-mbist

# Units whose rows run. A unit is listed only while the tests named beside it
# pass on the design, so that a failing test means a killed mutant.
MUTANT_UNITS :=
MUTANT_UNITS += tap  # unit-tap passes
MUTANT_UNITS += cwdec  # unit-cwdec passes
MUTANT_UNITS += lpct  # unit-lpct passes
MUTANT_UNITS += ring  # unit-ring passes
MUTANT_UNITS += xmask  # unit-xmask passes
MUTANT_UNITS += cmp  # unit-cmp passes
MUTANT_UNITS += misr  # unit-misr passes
MUTANT_UNITS += occ  # unit-occ passes
MUTANT_UNITS += sync sync_rst clkgate  # unit-sync passes
MUTANT_UNITS += afifo  # unit-afifo passes
MUTANT_UNITS += xhs  # unit-xhs passes
MUTANT_UNITS += crc16  # unit-crc16 passes
MUTANT_UNITS += fdm  # unit-fdm passes
MUTANT_UNITS += lbist_seq  # unit-lbist_seq passes
MUTANT_UNITS += lbist_regs  # unit-lbist_regs passes
MUTANT_UNITS += fdm_capture  # unit-fdm_capture passes
MUTANT_UNITS += xside  # unit-afifo and unit-xhs pass
MUTANT_UNITS += lbist  # the LBIST testbench passes
MUTANT_UNITS += ijtag ijtag_sib  # unit-ijtag passes
MUTANT_UNITS += mbist_collar mbist_seq mbist_cmp mbist_bira mbist_bira_sub mbist_fuse \
	mbist_regs mbist_tdr  # their unit tests pass
MUTANT_UNITS += mbist mbist_core mbist_ctl  # the memory BIST subsystem tests pass

# Waived rows, each proved equivalent by the eqy file of its module
EQY ?= eqy
MUTANT_WAIVERS := dv/mutants/waivers.tsv
MUTANT_WAIVED := $(shell awk -F'\t' '!/^\#/ && NF == 2 { print $$1 }' $(wildcard $(MUTANT_WAIVERS)) /dev/null)
MUTANT_EQY_TARGETS := $(addprefix mutants-eqy-,$(MUTANT_WAIVED))

# Rows to run, all enabled ones unless MUTANT_IDS names some
MUTANT_IDS ?=

# Enabled rows as id=test words, the tests of a row joined by +
MUTANT_ROWS := $(shell awk -F'\t' -v units="$(MUTANT_UNITS)" -v ids="$(MUTANT_IDS)" \
	'BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) on[list[i]] = 1; \
	m = split(ids, picked, " "); for (i = 1; i <= m; i++) want[picked[i]] = 1 } \
	!/^\#/ && $$1 != "id" && ($$2 in on) && (m == 0 || $$1 in want) { gsub(/ +/, "+", $$9); print $$1 "=" $$9 }' \
	$(wildcard $(MUTANT_TABLE)) /dev/null)
MUTANT_ROW_IDS := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst =, ,$(row))))
MUTANT_ROW_TARGETS := $(addprefix mutant-,$(MUTANT_ROW_IDS))

# Rows of the slowest catching tests, started first so that they do not form
# the tail of the run
MUTANT_SLOW_TESTS := unit-lbist_seq unit-mbist_bira $(MUTANT_LBIST_TEST) $(MUTANT_TOP_TEST) $(MUTANT_MBIST_TEST)
MUTANT_SLOW_TARGETS := $(foreach row,$(MUTANT_ROWS),$(if $(filter $(MUTANT_SLOW_TESTS), \
	$(subst +, ,$(word 2,$(subst =, ,$(row))))),mutant-$(firstword $(subst =, ,$(row)))))

.PHONY: mutants mutants-draw mutants-draw-second mutants-draw-network mutants-draw-mbist mutants-eqy \
	$(MUTANT_ROW_TARGETS)

# Every row is its own target, so make -j runs the rows side by side
mutants: $(filter $(addprefix mutants-eqy-,$(MUTANT_ROW_IDS)),$(MUTANT_EQY_TARGETS)) $(MUTANT_SLOW_TARGETS) $(filter-out $(MUTANT_SLOW_TARGETS),$(MUTANT_ROW_TARGETS))
	@echo "== mutants: units $(MUTANT_UNITS)"
	@test -f $(MUTANT_TABLE) || { echo "mutants: $(MUTANT_TABLE) missing"; exit 1; }
	@test -n "$(strip $(MUTANT_UNITS))" || { echo "mutants: no unit enabled"; exit 1; }
	$(PYTHON) scripts/mutants.py summary --table $(MUTANT_TABLE) --work $(MUTANT_DIR) \
		--units $(MUTANT_UNITS) $(if $(strip $(MUTANT_IDS)),--ids $(MUTANT_IDS))

# Run one row: $(1) id, $(2) catching tests. The tests first pass on the design
# itself in the plain build, so that a kill means a failing mutant. The row then
# runs them on its own copy of rtl/ with its own build folder, and its make takes
# job slots from the jobserver of this one. The row records its result and the
# summary judges it.
define MUTANT_ROW
mutant-$(1): $(2)
	$(PYTHON) scripts/mutants.py row --table $(MUTANT_TABLE) --id $(1) --work $(MUTANT_DIR) \
		--timeout $(MUTANT_TIMEOUT) $(if $(filter $(MUTANT_OPTIMIZED_TESTS),$(2)),--optimize)
endef

$(foreach row,$(MUTANT_ROWS),$(eval $(call MUTANT_ROW,$(firstword $(subst =, ,$(row))),$(subst +, ,$(word 2,$(subst =, ,$(row)))))))

# Draw rows for units that have none yet; existing rows are kept
mutants-draw:
	$(PYTHON) scripts/mutants.py draw --table $(MUTANT_TABLE) --seed $(MUTANT_SEED) \
		--count $(MUTANT_COUNT) --top-test $(MUTANT_TOP_TEST)

# Add the second draw to the table; it stops when its rows are already there
mutants-draw-second:
	$(PYTHON) scripts/mutants.py draw --table $(MUTANT_TABLE) --seed $(MUTANT_SECOND_SEED) \
		--lines-per-row $(MUTANT_LINES_PER_ROW) --top-test $(MUTANT_LBIST_TEST) \
		--files $(MUTANT_SECOND_FILES) --since $(MUTANT_SECOND_SINCE) \
		--since-files $(MUTANT_SECOND_SINCE_FILES)

# Add the third draw to the table; it stops when its rows are already there
mutants-draw-network:
	$(PYTHON) scripts/mutants.py draw --table $(MUTANT_TABLE) --seed $(MUTANT_NETWORK_SEED) \
		--lines-per-row $(MUTANT_NETWORK_LINES_PER_ROW) --top-test $(MUTANT_NETWORK_TEST) \
		--test $(MUTANT_NETWORK_TEST) --files $(MUTANT_NETWORK_FILES) \
		--since $(MUTANT_NETWORK_SINCE) --since-files $(MUTANT_NETWORK_SINCE_FILES)

# Add the fourth draw to the table; it stops when its rows are already there
mutants-draw-mbist:
	$(PYTHON) scripts/mutants.py draw --table $(MUTANT_TABLE) --seed $(MUTANT_MBIST_SEED) \
		--lines-per-row $(MUTANT_MBIST_LINES_PER_ROW) --top-test $(MUTANT_MBIST_TEST) \
		--files $(MUTANT_MBIST_FILES) --file-list $(MBIST_RTL_F) --top-module sc_mbist \
		--deps $(MBIST_LINT_DEPS) rtl/sc_apb_fe.sv

# Short-chain top-level tests as one catching target
.PHONY: mutants-top-short
mutants-top-short: $(addprefix top-short-,$(TOP_SHORT_TESTS))

# LBIST testbench tests as one catching target
.PHONY: mutants-lbist
mutants-lbist: $(LBIST_TARGETS)

# Memory BIST subsystem tests as one catching target
.PHONY: mutants-mbist
mutants-mbist: $(MBIST_TARGETS)

# Equivalence proofs of the waived rows
mutants-eqy: $(MUTANT_EQY_TARGETS)

# Prove one row equivalent. Gold is a copy of rtl/ and gate the copy with the
# row applied by the mutant flow. Anything but a PASS from eqy fails, and the
# pattern rule also serves rows that are not waived.
mutants-eqy-%:
	@echo "== mutants: eqy $*"
	@mkdir -p $(MUTANT_DIR)/eqy
	@module=$$($(PYTHON) scripts/mutants.py apply --table $(MUTANT_TABLE) --id $* --work $(MUTANT_DIR)/eqy/$*); \
	config=$(CURDIR)/dv/mutants/$$module.eqy; \
	test -f $$config || { echo "mutants: $* needs dv/mutants/$$module.eqy"; exit 1; }; \
	cd $(MUTANT_DIR)/eqy/$* && TMPDIR=/tmp TERM=xterm $(EQY) -f -d eqy $$config > eqy.log 2>&1 || \
		{ tail -20 eqy.log; echo "mutants: eqy did not prove $* equivalent"; exit 1; }
	@test -f $(MUTANT_DIR)/eqy/$*/eqy/PASS || { echo "mutants: eqy gave no PASS for $*"; exit 1; }
	@grep -h "Elapsed clock time" $(MUTANT_DIR)/eqy/$*/eqy/PASS
	@echo "mutants: $* proved equivalent"
