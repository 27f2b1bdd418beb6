# Unit testbenches: dv/unit/<name>/tb_<name>.sv with its file list files.f.
# A unit test passes when the simulation exits 0 and prints "TEST PASSED".

UNIT_NAMES := $(notdir $(wildcard dv/unit/*))
UNIT_TARGETS := $(addprefix unit-,$(UNIT_NAMES))
TEST_TARGETS += $(UNIT_TARGETS)

.PHONY: units $(UNIT_TARGETS)

units: $(UNIT_TARGETS)

$(UNIT_TARGETS): unit-%:
	@echo "== unit $*"
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(SIM_FLAGS) -Irtl -f dv/unit/$*/files.f --top-module tb_$* \
		-Mdir $(BUILD)/unit/$* -o sim > $(BUILD)/unit/$*/build.log 2>&1 || \
		{ tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	$(BUILD)/unit/$*/sim $(SIM_RUN_FLAGS) 2>&1 | tee $(BUILD)/unit/$*/sim.log
	@grep -q "TEST PASSED" $(BUILD)/unit/$*/sim.log || { echo "unit $* did not report TEST PASSED"; exit 1; }
