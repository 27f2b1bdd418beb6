# Memory BIST fault-injection campaign: single flips in the memory BIST
# control flops during runs, one build, runs split into processes by flip index

CAMPAIGN_MBIST_DIR := $(BUILD)/campaign_mbist
CAMPAIGN_MBIST_TB_F := dv/campaign_mbist/files.f
CAMPAIGN_MBIST_TB_SRC := $(shell cat $(CAMPAIGN_MBIST_TB_F)) $(CAMPAIGN_MBIST_TB_F) $(TB_TOP_HEADERS) \
	dv/common/tb_flip.svh
CAMPAIGN_MBIST_SEED ?= mbist-flips
CAMPAIGN_MBIST_FLIPS ?= 2000
CAMPAIGN_MBIST_JOBS ?= 2
CAMPAIGN_MBIST_SAMPLE_SEED ?= mbist-flips-sample
CAMPAIGN_MBIST_SAMPLE_FLIPS ?= 60
CAMPAIGN_MBIST_PER_GROUP := 10
CAMPAIGN_MBIST_RESULTS := dv/campaign_mbist/results.rst
CAMPAIGN_MBIST_REPORT := $(PYTHON) dv/campaign_mbist/report.py

TEST_TARGETS += fault-campaign-mbist-sample

.PHONY: fault-campaign-mbist-build fault-campaign-mbist fault-campaign-mbist-sample \
	fault-campaign-mbist-replay

fault-campaign-mbist-build: $(CAMPAIGN_MBIST_DIR)/sim

# Allow the second drivers of the flips, as for the LBIST campaign
$(CAMPAIGN_MBIST_DIR)/sim: $(RTL_FILES) $(CAMPAIGN_MBIST_TB_SRC) $(MBIST_MODEL_DEPS)
	@echo "== campaign-mbist: build testbench"
	@mkdir -p $(CAMPAIGN_MBIST_DIR)
	$(VERILATOR) $(SIM_FLAGS) -Wno-MULTIDRIVEN -Irtl -Idv/common -Idv/model -f $(RTL_F) \
		-f $(CAMPAIGN_MBIST_TB_F) $(MBIST_MODEL_SRCS) -CFLAGS "-O2 -I$(CURDIR)/dv/model" \
		--top-module tb_mbist_campaign -Mdir $(CAMPAIGN_MBIST_DIR) -o sim \
		> $(CAMPAIGN_MBIST_DIR)/build.log 2>&1 || { tail -40 $(CAMPAIGN_MBIST_DIR)/build.log; exit 1; }

# A few configurations on their own seed; fails on a broken flow or on a
# defective memory reported as PASS
fault-campaign-mbist-sample: fault-campaign-mbist-build
	@echo "== campaign-mbist: $(CAMPAIGN_MBIST_SAMPLE_FLIPS) flips, seed $(CAMPAIGN_MBIST_SAMPLE_SEED)"
	@timeout 600 $(CAMPAIGN_MBIST_DIR)/sim $(SIM_RUN_FLAGS) +seed=$(CAMPAIGN_MBIST_SAMPLE_SEED) \
		+flips=$(CAMPAIGN_MBIST_SAMPLE_FLIPS) +per_group=$(CAMPAIGN_MBIST_PER_GROUP) \
		+out=$(CAMPAIGN_MBIST_DIR)/sample.tsv > $(CAMPAIGN_MBIST_DIR)/sample.log 2>&1 && status=0 || status=$$?; \
		grep "^campaign" $(CAMPAIGN_MBIST_DIR)/sample.log | tail -4; \
		[ $$status -eq 0 ] && grep -q "CAMPAIGN DONE" $(CAMPAIGN_MBIST_DIR)/sample.log || \
		{ tail -20 $(CAMPAIGN_MBIST_DIR)/sample.log; echo "campaign-mbist: sample FAILED (exit $$status)"; exit 1; }
	$(CAMPAIGN_MBIST_REPORT) --flips $(CAMPAIGN_MBIST_SAMPLE_FLIPS) --sample $(CAMPAIGN_MBIST_DIR)/sample.tsv

# The full campaign, outside CI; writes the results page, prints the wall
# time and fails on a missed target
fault-campaign-mbist: fault-campaign-mbist-build
	@echo "== campaign-mbist: $(CAMPAIGN_MBIST_FLIPS) flips, seed $(CAMPAIGN_MBIST_SEED), $(CAMPAIGN_MBIST_JOBS) processes"
	@rm -f $(CAMPAIGN_MBIST_DIR)/full_*.tsv $(CAMPAIGN_MBIST_DIR)/full_*.log
	@start=$$(date +%s); \
		share=$$(( ($(CAMPAIGN_MBIST_FLIPS) / $(CAMPAIGN_MBIST_PER_GROUP) + $(CAMPAIGN_MBIST_JOBS) - 1) / $(CAMPAIGN_MBIST_JOBS) * $(CAMPAIGN_MBIST_PER_GROUP) )); \
		pids=""; \
		for job in $$(seq 0 $$(( $(CAMPAIGN_MBIST_JOBS) - 1 ))); do \
			first=$$(( job * share )); count=$$(( $(CAMPAIGN_MBIST_FLIPS) - first )); \
			[ $$count -gt $$share ] && count=$$share; [ $$count -gt 0 ] || continue; \
			timeout 7200 $(CAMPAIGN_MBIST_DIR)/sim $(SIM_RUN_FLAGS) +seed=$(CAMPAIGN_MBIST_SEED) +first=$$first \
				+flips=$$count +per_group=$(CAMPAIGN_MBIST_PER_GROUP) +out=$(CAMPAIGN_MBIST_DIR)/full_$$job.tsv \
				> $(CAMPAIGN_MBIST_DIR)/full_$$job.log 2>&1 & pids="$$pids $$!"; \
		done; \
		failed=0; for pid in $$pids; do wait $$pid || failed=1; done; \
		for log in $(CAMPAIGN_MBIST_DIR)/full_*.log; do grep "^campaign" $$log | tail -1; \
			grep -q "CAMPAIGN DONE" $$log || { tail -20 $$log; failed=1; }; done; \
		echo "campaign-mbist: wall time $$(( $$(date +%s) - start )) s with $(CAMPAIGN_MBIST_JOBS) processes"; \
		[ $$failed -eq 0 ] || { echo "campaign-mbist: a process FAILED"; exit 1; }
	$(CAMPAIGN_MBIST_REPORT) --flips $(CAMPAIGN_MBIST_FLIPS) --write $(CAMPAIGN_MBIST_RESULTS) \
		$(CAMPAIGN_MBIST_DIR)/full_*.tsv

# Rerun one flip of the full campaign and its golden run, and print both
fault-campaign-mbist-replay: fault-campaign-mbist-build
	@[ -n "$(CAMPAIGN_MBIST_FLIP)" ] || { echo "campaign-mbist: give CAMPAIGN_MBIST_FLIP=<flip index>"; exit 1; }
	$(CAMPAIGN_MBIST_DIR)/sim $(SIM_RUN_FLAGS) +seed=$(CAMPAIGN_MBIST_SEED) +replay=$(CAMPAIGN_MBIST_FLIP) \
		+per_group=$(CAMPAIGN_MBIST_PER_GROUP) +out=$(CAMPAIGN_MBIST_DIR)/replay.tsv
