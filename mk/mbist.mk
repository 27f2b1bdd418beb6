# Memory BIST unit testbenches link the reference model as a C library

MBIST_MODEL_LIB := $(BUILD)/model/libsc_mbist_model.a
MBIST_MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.c,$(BUILD)/model/mbist_obj/%.o,$(MBIST_MODEL_SRCS))
MBIST_UNITS := mbist_cmp mbist_bira

$(BUILD)/model/mbist_obj/%.o: $(MODEL_DIR)/%.c $(MBIST_MODEL_DEPS)
	@mkdir -p $(dir $@)
	$(MODEL_CC) $(MODEL_CFLAGS) -fPIC -c $< -o $@

$(MBIST_MODEL_LIB): $(MBIST_MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(foreach unit,$(MBIST_UNITS),$(eval UNIT_LINK_$(unit) := $(abspath $(MBIST_MODEL_LIB))))
$(addprefix unit-,$(MBIST_UNITS)): $(MBIST_MODEL_LIB)

# Lint of the memory BIST file list, one Verilator run per top module
MBIST_F := rtl/mbist.f
MBIST_LINT_TOPS := sc_mbist_cmp sc_mbist_bira
MBIST_SLANG_WAIVERS := rtl/lint/slang_waivers_mbist.txt

.PHONY: lint-mbist

lint: lint-mbist

lint-mbist:
	@echo "== lint: verilator and slang, $(MBIST_F)"
	@mkdir -p $(LINT_DIR)
	@for top in $(MBIST_LINT_TOPS); do \
		$(VERILATOR) --lint-only -Wall -Irtl --top-module $$top $(VERILATOR_WAIVERS) -f $(MBIST_F) \
			> $(LINT_DIR)/verilator_$$top.log 2>&1 || { cat $(LINT_DIR)/verilator_$$top.log; exit 1; }; \
		! grep -E "^%(Warning|Error)" $(LINT_DIR)/verilator_$$top.log || exit 1; \
	done
	@rm -f $(LINT_DIR)/slang_mbist.json
	$(SLANG) -f $(MBIST_F) -Weverything --diag-json $(LINT_DIR)/slang_mbist.json > $(LINT_DIR)/slang_mbist.log 2>&1 || \
		{ cat $(LINT_DIR)/slang_mbist.log; exit 1; }
	$(PYTHON) scripts/slang_lint.py --label slang-mbist --waivers $(MBIST_SLANG_WAIVERS) $(LINT_DIR)/slang_mbist.json
