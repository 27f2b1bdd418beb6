# Gate-level simulation in Icarus Verilog: the make synth netlist, and the
# synthesized and routed netlists of the layout flow

IVERILOG ?= iverilog
VVP ?= vvp
GLS_DIR := $(BUILD)/gls
GLS_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_CELL_FILES := $(GLS_CELLS)/sg13g2_stdcell.v $(GLS_CELLS)/sg13g2_udp.v
GLS_TB := rtl/sc_pkg.sv dv/common/sc_top_if.sv dv/gls/RM_IHPSG13_1P_256x64_c2_bm_bist.sv \
	dv/gls/tb_gls_cut.sv dv/gls/tb_gls.sv
GLS_FLOP_MODELS := dv/gls/gls_sg13g2_dfrbpq_1.sv dv/gls/gls_sg13g2_dfrbpq_2.sv
GLS_CHAIN_LEN := 4
# Icarus does not read the table arrays of sc_ijtag_pkg, so take the port count from its text
GLS_IJTAG_PORTS := $(shell sed -n 's/.*IJTAG_PORT_COUNT = \([0-9]*\);/\1/p' rtl/sc_ijtag_pkg.sv)
GLS_TIMEOUT ?= 1800
GLS_TESTS := tap linear codeword crc_resume lbist power_up

# Netlists. The layout flow names its synthesis result 1_synth.v or, in
# newer versions of the flow, 1_2_yosys.v.
GLS_SYNTH_NETLIST := $(SYN_DIR)/sc_top.v
GLS_PNR_RESULTS ?= $(PNR_RESULTS)
GLS_LAYOUT_NETLIST = $(firstword $(wildcard $(GLS_PNR_RESULTS)/1_synth.v $(GLS_PNR_RESULTS)/1_2_yosys.v))
GLS_FINAL_NETLIST = $(GLS_PNR_RESULTS)/6_final.v

GLS_VECTORS_C := dv/gls/gls_vectors.c $(MODEL_SRCS) $(MODEL_DIR)/sc_lbist_model.c \
	$(MODEL_DIR)/sc_tap_model.c $(MODEL_DIR)/sc_ijtag_model.c
GLS_SVDPI := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd

GLS_SYNTH_TARGETS := $(addprefix gls-synth-,$(GLS_TESTS))
GLS_LAYOUT_TARGETS := $(addprefix gls-,$(GLS_TESTS))
GLS_FINAL_TARGETS := $(addprefix gls-final-,$(GLS_TESTS))

# The make synth netlist in CI, about four minutes with its synthesis, one
# target per test so that make -j runs them side by side
TEST_TARGETS += $(GLS_SYNTH_TARGETS)

.PHONY: gls gls-synth gls-final $(GLS_SYNTH_TARGETS) $(GLS_LAYOUT_TARGETS) $(GLS_FINAL_TARGETS)

# Expected values from the reference model, one folder per test
$(GLS_DIR)/gls_vectors: $(GLS_VECTORS_C) $(MODEL_DEPS) $(MODEL_DIR)/sc_lbist_model.h \
		$(MODEL_DIR)/sc_tap_model.h $(MODEL_DIR)/sc_ijtag_model.h
	@mkdir -p $(GLS_DIR)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(GLS_SVDPI) $(GLS_VECTORS_C) -o $@

$(GLS_DIR)/vectors/%/done: $(GLS_DIR)/gls_vectors
	@mkdir -p $(dir $@)
	$(GLS_DIR)/gls_vectors $* $(GLS_CHAIN_LEN) $(dir $@)
	@touch $@

# The make synth netlist, rebuilt when the design changes
$(GLS_SYNTH_NETLIST): $(RTL_FILES) $(shell cat $(SYN_F)) syn/synth.tcl
	$(MAKE) --no-print-directory synth

# Compile the testbench with one netlist, $(1) the build folder and $(2) the netlist
define gls_compile
	@test -n "$(2)" -a -f "$(firstword $(2))" || { echo "gls: netlist $(2) not found"; exit 1; }
	@test -f $(GLS_CELLS)/sg13g2_stdcell.v || { echo "gls: cell models not found in $(GLS_CELLS)"; exit 1; }
	@mkdir -p $(1)
	@echo "== gls: compile $(firstword $(2))"
	@test -n "$(GLS_IJTAG_PORTS)" || { echo "gls: no IJTAG_PORT_COUNT in rtl/sc_ijtag_pkg.sv"; exit 1; }
	$(IVERILOG) -g2012 -gno-specify -Idv/common -DSC_IJTAG_PORT_COUNT=$(GLS_IJTAG_PORTS) \
		-Ptb_gls.CHAIN_LEN=$(GLS_CHAIN_LEN) -s tb_gls \
		-o $(1)/sim.vvp $(GLS_TB) $(GLS_CELL_FILES) $(2) > $(1)/build.log 2>&1 || \
		{ grep -v "sorry: ifnone" $(1)/build.log | tail -30; exit 1; }
endef

$(GLS_DIR)/synth/sim.vvp: $(GLS_TB) $(TB_TOP_HEADERS) $(GLS_SYNTH_NETLIST)
	$(call gls_compile,$(GLS_DIR)/synth,$(GLS_SYNTH_NETLIST))

$(GLS_DIR)/layout/sim.vvp: $(GLS_TB) $(TB_TOP_HEADERS) $(GLS_LAYOUT_NETLIST)
	@test -n "$(GLS_LAYOUT_NETLIST)" || \
		{ echo "gls: no 1_synth.v or 1_2_yosys.v in $(GLS_PNR_RESULTS), run make pnr"; exit 1; }
	$(call gls_compile,$(GLS_DIR)/layout,$(GLS_LAYOUT_NETLIST))

# Give the flops of the routed netlist a clock-to-output delay, see
# dv/gls/gls_sg13g2_dfrbpq_1.sv, and fail on a flop or latch without one
$(GLS_DIR)/final/netlist.v: $(wildcard $(GLS_FINAL_NETLIST))
	@test -f $(GLS_FINAL_NETLIST) || { echo "gls: netlist $(GLS_FINAL_NETLIST) not found"; exit 1; }
	@mkdir -p $(dir $@)
	sed -E 's/^( *)(sg13g2_dfrbpq_[12]) /\1gls_\2 /' $(GLS_FINAL_NETLIST) > $@
	@if grep -qE '^ *sg13g2_(df|dl[hl]|sdf)' $@; then \
		grep -oE '^ *sg13g2_(df|dl[hl]|sdf)[a-z0-9_]*' $@ | sort | uniq -c; \
		echo "gls: flops of the routed netlist without a delayed model"; rm -f $@; exit 1; \
	fi

$(GLS_DIR)/final/sim.vvp: $(GLS_TB) $(TB_TOP_HEADERS) $(GLS_FLOP_MODELS) $(GLS_DIR)/final/netlist.v
	$(call gls_compile,$(GLS_DIR)/final,$(GLS_DIR)/final/netlist.v $(GLS_FLOP_MODELS))

# Run one test, $(1) the build folder and $(2) the test; it passes on exit 0 with "TEST PASSED"
define gls_run
	@echo "== gls: $(2) on $(notdir $(1))"
	@start=$$(date +%s); \
	timeout $(GLS_TIMEOUT) $(VVP) -n $(1)/sim.vvp +test=$(2) +vectors=$(GLS_DIR)/vectors/$(2) \
		> $(1)/$(2).log 2>&1 && status=0 || status=$$?; \
	grep -v "^WARNING: .*Not enough words" $(1)/$(2).log; \
	echo "gls: $(2) on $(notdir $(1)) took $$(( $$(date +%s) - start )) s"; \
	[ $$status -eq 0 ] && grep -q "^TEST PASSED" $(1)/$(2).log && \
		! grep -q "^FATAL\|^ERROR\|^VVP error" $(1)/$(2).log || \
		{ echo "gls: $(2) on $(notdir $(1)) FAILED (exit $$status)"; exit 1; }
endef

$(GLS_SYNTH_TARGETS): gls-synth-%: $(GLS_DIR)/synth/sim.vvp $(GLS_DIR)/vectors/%/done
	$(call gls_run,$(GLS_DIR)/synth,$*)

$(GLS_FINAL_TARGETS): gls-final-%: $(GLS_DIR)/final/sim.vvp $(GLS_DIR)/vectors/%/done
	$(call gls_run,$(GLS_DIR)/final,$*)

# The synthesized layout netlist, then the routed one once the route has written it
$(GLS_LAYOUT_TARGETS): gls-%: $(GLS_DIR)/layout/sim.vvp $(GLS_DIR)/vectors/%/done
	$(call gls_run,$(GLS_DIR)/layout,$*)
	@if [ -f $(GLS_FINAL_NETLIST) ]; then \
		$(MAKE) --no-print-directory gls-final-$*; \
	else \
		echo "gls: NOTE $(GLS_FINAL_NETLIST) does not exist yet, the routed netlist was not simulated"; \
	fi

# Run every test, then list the failures
define gls_all
	@failed=""; \
	for t in $(GLS_TESTS); do \
		$(MAKE) --no-print-directory $(1)$$t || failed="$$failed $$t"; \
	done; \
	count=$$(echo $$failed | wc -w); \
	echo "$(1:-=): $$(( $(words $(GLS_TESTS)) - count )) passed, $$count failed"; \
	[ -z "$$failed" ] || { echo "$(1:-=): failed:$$failed"; exit 1; }
endef

gls-synth: $(GLS_DIR)/synth/sim.vvp
	$(call gls_all,gls-synth-)

gls: $(GLS_DIR)/layout/sim.vvp
	$(call gls_all,gls-)

gls-final: $(GLS_DIR)/final/sim.vvp
	$(call gls_all,gls-final-)
