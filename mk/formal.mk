# Formal proofs with SymbiYosys, and the same properties as SVA in Verilator

FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 3600

# Proofs as unit-task pairs of formal/<unit>.sby
FORMAL_PROOFS := \
	sc_afifo-entries sc_afifo-progress sc_afifo-level sc_afifo-cover \
	sc_xhs-req_transfers sc_xhs-req_progress sc_xhs-rsp_transfers sc_xhs-rsp_progress sc_xhs-cover sc_xhs-rsp_cover \
	sc_occ-ownership sc_occ-sequence sc_occ-pulses sc_occ-progress sc_occ-cover \
	sc_lpct_src-nibbles sc_lpct_src-progress sc_lpct_src-cover \
	sc_ijtag-enables sc_ijtag-hold sc_ijtag-path sc_ijtag-parity sc_ijtag-cover \
	sc_mbist_bira-invariant sc_mbist_bira-decision sc_mbist_bira-cover \
	sc_mbist_select-select sc_mbist_select-cover
FORMAL_PROOF_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS))

# Testbenches that bind formal/<unit>_sva.sv with random stimulus, one per
# file list formal/sim/<name>.f
FORMAL_SVA_NAMES := afifo xhs_req xhs_rsp occ lpct_src ijtag mbist_bira
FORMAL_SVA_TARGETS := $(addprefix formal-sva-,$(FORMAL_SVA_NAMES))

.PHONY: formal formal-proofs formal-sva $(FORMAL_PROOF_TARGETS) $(FORMAL_SVA_TARGETS)

formal: formal-proofs formal-sva
	@echo "formal: all $(words $(FORMAL_PROOFS)) proofs and $(words $(FORMAL_SVA_NAMES)) SVA runs passed"

formal-proofs: $(FORMAL_PROOF_TARGETS)

formal-sva: $(FORMAL_SVA_TARGETS)

$(FORMAL_PROOF_TARGETS): formal-%:
	@bash scripts/formal_run.sh $(word 1,$(subst -, ,$*)) $(word 2,$(subst -, ,$*)) \
		$(FORMAL_DIR)/$* $(FORMAL_TIMEOUT)

$(FORMAL_SVA_TARGETS): formal-sva-%:
	@echo "== formal SVA $*"
	@mkdir -p $(FORMAL_DIR)/sva_$*
	$(VERILATOR) $(SIM_FLAGS) -Irtl -f formal/sim/$*.f --top-module tb_$(subst _req,,$(subst _rsp,,$*))_sva \
		-Mdir $(FORMAL_DIR)/sva_$* -o sim > $(FORMAL_DIR)/sva_$*/build.log 2>&1 || \
		{ tail -40 $(FORMAL_DIR)/sva_$*/build.log; exit 1; }
	$(FORMAL_DIR)/sva_$*/sim $(SIM_RUN_FLAGS) 2>&1 | tee $(FORMAL_DIR)/sva_$*/sim.log
	@grep -q "TEST PASSED" $(FORMAL_DIR)/sva_$*/sim.log || { echo "formal SVA $* did not report TEST PASSED"; exit 1; }
