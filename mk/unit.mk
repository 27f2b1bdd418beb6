# Unit testbenches: dv/unit/<name>/tb_<name>.sv with its file list files.f.
# A unit test passes when the simulation exits 0 and prints "TEST PASSED".

UNIT_NAMES := $(notdir $(wildcard dv/unit/*))
UNIT_TARGETS := $(addprefix unit-,$(UNIT_NAMES))
TEST_TARGETS += $(UNIT_TARGETS)

.PHONY: units $(UNIT_TARGETS)

units: $(UNIT_TARGETS)

# The memory BIST model is C that does not compile as C++, so the units that
# call it link it as a library built by gcc
UNIT_MBIST_MODEL_SRCS := $(wildcard dv/model/sc_mbist_*.c)
UNIT_MBIST_MODEL_LIB := $(BUILD)/unit/lib/libsc_mbist_model.a
UNIT_LIBS_mbist_fuse := $(UNIT_MBIST_MODEL_LIB)

unit-mbist_fuse: $(UNIT_MBIST_MODEL_LIB)

$(UNIT_MBIST_MODEL_LIB): $(UNIT_MBIST_MODEL_SRCS) $(wildcard dv/model/sc_mbist_*.h)
	@mkdir -p $(@D)
	rm -f $@
	for source in $(UNIT_MBIST_MODEL_SRCS); do \
		gcc -std=c11 -O2 -Wall -Wextra -Werror -Idv/model -c $$source \
			-o $(@D)/$$(basename $$source .c).o || exit 1; \
	done
	ar rcs $@ $(patsubst dv/model/%.c,$(@D)/%.o,$(UNIT_MBIST_MODEL_SRCS))

$(UNIT_TARGETS): unit-%:
	@echo "== unit $*"
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(SIM_FLAGS) -Irtl -f dv/unit/$*/files.f $(abspath $(UNIT_LIBS_$*)) --top-module tb_$* \
		-Mdir $(BUILD)/unit/$* -o sim > $(BUILD)/unit/$*/build.log 2>&1 || \
		{ tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	$(BUILD)/unit/$*/sim $(SIM_RUN_FLAGS) 2>&1 | tee $(BUILD)/unit/$*/sim.log
	@grep -q "TEST PASSED" $(BUILD)/unit/$*/sim.log || { echo "unit $* did not report TEST PASSED"; exit 1; }
