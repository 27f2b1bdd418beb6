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
