# Reachable-value table of the fault detection unit

FDM_REACH_DIR := $(BUILD)/fdm_reach
FDM_REACH_JOBS ?= 2

.PHONY: fdm-table fdm-table-check fdm-table-hash

# Rerun the simulation and pdr flow and rewrite rtl/sc_fdm_table_pkg.sv
fdm-table:
	@echo "== fdm: reachable values"
	$(PYTHON) scripts/fdm_reach.py --build $(FDM_REACH_DIR) --jobs $(FDM_REACH_JOBS)

# Rerun the flow and fail if the committed table differs
fdm-table-check:
	@echo "== fdm: check the committed table"
	$(PYTHON) scripts/fdm_reach.py --check --build $(FDM_REACH_DIR) --jobs $(FDM_REACH_JOBS)

# Check only that the table was made from the current RTL, which is quick
fdm-table-hash:
	@echo "== fdm: table hash"
	$(PYTHON) scripts/fdm_reach.py --hash-check

TEST_TARGETS += fdm-table-hash
