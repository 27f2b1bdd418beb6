# Murphi models of the frame, CRC and RESUME exchange, run with Rumur outside CI

PROTOCOL_DIR := dv/protocol
PROTOCOL_BUILD := $(BUILD)/protocol
PROTOCOL_RUN := $(PROTOCOL_DIR)/run_rumur.sh $(PROTOCOL_BUILD)
FRAME_RETRY := $(PROTOCOL_DIR)/frame_retry.m
RESUME_HUNT := $(PROTOCOL_DIR)/resume_hunt.m

.PHONY: model

# Each variant turns off one receiver rule and must fail, so the checks are live
model:
	@mkdir -p $(PROTOCOL_BUILD)
	@rm -f $(PROTOCOL_BUILD)/summary.txt
	@echo "== protocol models"
	status=0; \
	$(PROTOCOL_RUN) frame_retry $(FRAME_RETRY) pass || status=1; \
	$(PROTOCOL_RUN) frame_retry_wide $(FRAME_RETRY) pass FLIGHT=4 ERRORS=4 || status=1; \
	$(PROTOCOL_RUN) no_zero_slice_finish $(FRAME_RETRY) \
		"compare sees the wrong responses" ZERO_SLICE_FINISH=false || status=1; \
	$(PROTOCOL_RUN) mask_after_outside_error $(FRAME_RETRY) \
		"captured response masked and lost" KEEP_UNLOAD_OUTSIDE_LOAD=false || status=1; \
	$(PROTOCOL_RUN) resume_ignores_commits $(FRAME_RETRY) \
		"CONTROL frame committed out of order or twice" RESUME_CHECKS_COMMITS=false || status=1; \
	$(PROTOCOL_RUN) resume_before_commit $(FRAME_RETRY) \
		"CONTROL frame committed out of order or twice" RESUME_WAITS_FOR_COMMIT=false || status=1; \
	$(PROTOCOL_RUN) resume_hunt $(RESUME_HUNT) pass || status=1; \
	$(PROTOCOL_RUN) resume_hunt_eleven_idles $(RESUME_HUNT) \
		"tester's RESUME is recognized" IDLES=11 || status=1; \
	$(PROTOCOL_RUN) resume_hunt_two_idles $(RESUME_HUNT) \
		"tester's RESUME is recognized" IDLES=2 || status=1; \
	echo "== protocol summary"; \
	cat $(PROTOCOL_BUILD)/summary.txt; \
	test $$status -eq 0
