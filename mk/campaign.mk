# Fault-injection campaign: single flips in the control flops during LBIST
# sessions, one build, runs split into processes by flip index

CAMPAIGN_DIR := $(BUILD)/campaign
CAMPAIGN_TB_F := dv/campaign/files.f
CAMPAIGN_TB_SRC := $(shell cat $(CAMPAIGN_TB_F)) $(CAMPAIGN_TB_F) $(TB_TOP_HEADERS) \
	dv/common/tb_flip.svh
CAMPAIGN_MODEL_C := dv/model/sc_model.c dv/model/sc_model_build.c dv/model/sc_encoder.c \
	dv/model/sc_compress.c dv/model/sc_rate_check.c dv/model/sc_lbist_model.c
CAMPAIGN_SEED ?= flips
CAMPAIGN_FLIPS ?= 10000
CAMPAIGN_JOBS ?= 2
CAMPAIGN_SAMPLE_SEED ?= flips-sample
CAMPAIGN_SAMPLE_FLIPS ?= 200
CAMPAIGN_PER_GROUP := 10
CAMPAIGN_RESULTS := dv/campaign/results.rst
CAMPAIGN_REPORT := $(PYTHON) dv/campaign/report.py

TEST_TARGETS += fault-campaign-sample

.PHONY: fault-campaign-build fault-campaign fault-campaign-sample fault-campaign-replay

fault-campaign-build: $(CAMPAIGN_DIR)/sim

# The flips write control registers from the testbench, which Verilator reports
# as a second driver of every target
$(CAMPAIGN_DIR)/sim: $(RTL_FILES) $(CAMPAIGN_TB_SRC) $(CAMPAIGN_MODEL_C) $(wildcard dv/model/*.h)
	@echo "== campaign: build testbench"
	@mkdir -p $(CAMPAIGN_DIR)
	$(VERILATOR) $(SIM_FLAGS) -Wno-MULTIDRIVEN -Irtl -Idv/common -Idv/model -f $(RTL_F) \
		-f $(CAMPAIGN_TB_F) $(CAMPAIGN_MODEL_C) -CFLAGS "-O2 -I$(CURDIR)/dv/model" \
		--top-module tb_campaign -Mdir $(CAMPAIGN_DIR) -o sim > $(CAMPAIGN_DIR)/build.log 2>&1 || \
		{ tail -40 $(CAMPAIGN_DIR)/build.log; exit 1; }

# About 200 flips on their own seed; fails on a broken flow or a miss on a defective CUT
fault-campaign-sample: fault-campaign-build
	@echo "== campaign: $(CAMPAIGN_SAMPLE_FLIPS) flips, seed $(CAMPAIGN_SAMPLE_SEED)"
	@timeout 600 $(CAMPAIGN_DIR)/sim $(SIM_RUN_FLAGS) +seed=$(CAMPAIGN_SAMPLE_SEED) \
		+flips=$(CAMPAIGN_SAMPLE_FLIPS) +per_group=$(CAMPAIGN_PER_GROUP) \
		+out=$(CAMPAIGN_DIR)/sample.tsv > $(CAMPAIGN_DIR)/sample.log 2>&1 && status=0 || status=$$?; \
		grep "^campaign" $(CAMPAIGN_DIR)/sample.log | tail -4; \
		[ $$status -eq 0 ] && grep -q "CAMPAIGN DONE" $(CAMPAIGN_DIR)/sample.log || \
		{ tail -20 $(CAMPAIGN_DIR)/sample.log; echo "campaign: sample FAILED (exit $$status)"; exit 1; }
	$(CAMPAIGN_REPORT) --flips $(CAMPAIGN_SAMPLE_FLIPS) --sample $(CAMPAIGN_DIR)/sample.tsv

# The full campaign, outside CI; writes the results page and fails on a missed target
fault-campaign: fault-campaign-build
	@echo "== campaign: $(CAMPAIGN_FLIPS) flips, seed $(CAMPAIGN_SEED), $(CAMPAIGN_JOBS) processes"
	@rm -f $(CAMPAIGN_DIR)/full_*.tsv $(CAMPAIGN_DIR)/full_*.log
	@share=$$(( ($(CAMPAIGN_FLIPS) / $(CAMPAIGN_PER_GROUP) + $(CAMPAIGN_JOBS) - 1) / $(CAMPAIGN_JOBS) * $(CAMPAIGN_PER_GROUP) )); \
		pids=""; \
		for job in $$(seq 0 $$(( $(CAMPAIGN_JOBS) - 1 ))); do \
			first=$$(( job * share )); count=$$(( $(CAMPAIGN_FLIPS) - first )); \
			[ $$count -gt $$share ] && count=$$share; [ $$count -gt 0 ] || continue; \
			timeout 3600 $(CAMPAIGN_DIR)/sim $(SIM_RUN_FLAGS) +seed=$(CAMPAIGN_SEED) +first=$$first +flips=$$count \
				+per_group=$(CAMPAIGN_PER_GROUP) +out=$(CAMPAIGN_DIR)/full_$$job.tsv \
				> $(CAMPAIGN_DIR)/full_$$job.log 2>&1 & pids="$$pids $$!"; \
		done; \
		failed=0; for pid in $$pids; do wait $$pid || failed=1; done; \
		for log in $(CAMPAIGN_DIR)/full_*.log; do grep "^campaign" $$log | tail -1; \
			grep -q "CAMPAIGN DONE" $$log || { tail -20 $$log; failed=1; }; done; \
		[ $$failed -eq 0 ] || { echo "campaign: a process FAILED"; exit 1; }
	$(CAMPAIGN_REPORT) --flips $(CAMPAIGN_FLIPS) --write $(CAMPAIGN_RESULTS) $(CAMPAIGN_DIR)/full_*.tsv

# Rerun one flip of the full campaign and its golden run, and print both
fault-campaign-replay: fault-campaign-build
	@[ -n "$(CAMPAIGN_FLIP)" ] || { echo "campaign: give CAMPAIGN_FLIP=<flip index>"; exit 1; }
	$(CAMPAIGN_DIR)/sim $(SIM_RUN_FLAGS) +seed=$(CAMPAIGN_SEED) +replay=$(CAMPAIGN_FLIP) \
		+per_group=$(CAMPAIGN_PER_GROUP) +out=$(CAMPAIGN_DIR)/replay.tsv
