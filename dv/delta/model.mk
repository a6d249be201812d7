# Delta engine reference model: the C archive the delta benches link, and the
# model's self-test as a test of `make test`

DELTA_MODEL_BUILD := $(BUILD)/delta_model
DELTA_MODEL_SRCS := dv/delta/model/sd_delta_model.c dv/delta/model/sd_delta_decode.c \
	dv/delta/model/sd_delta_model_dpi.c
DELTA_MODEL_HDRS := $(wildcard dv/delta/model/*.h)
DELTA_MODEL_CFLAGS := -O2 -Wall -Wextra -std=c11 -Idv/delta/model
DELTA_MODEL_LIB := $(DELTA_MODEL_BUILD)/libsd_delta_model.a

$(DELTA_MODEL_LIB): $(DELTA_MODEL_SRCS) $(DELTA_MODEL_HDRS)
	@mkdir -p $(DELTA_MODEL_BUILD)/obj
	@rm -f $@
	@for src in $(DELTA_MODEL_SRCS); do \
	  gcc $(DELTA_MODEL_CFLAGS) -c $$src -o $(DELTA_MODEL_BUILD)/obj/$$(basename $$src .c).o || exit 1; \
	done
	ar rcs $@ $(patsubst %.c,$(DELTA_MODEL_BUILD)/obj/%.o,$(notdir $(DELTA_MODEL_SRCS)))

$(DELTA_MODEL_BUILD)/sd_delta_selftest: dv/delta/model/sd_delta_selftest.c $(DELTA_MODEL_SRCS) \
		$(DELTA_MODEL_HDRS)
	@mkdir -p $(dir $@)
	gcc $(DELTA_MODEL_CFLAGS) -o $@ dv/delta/model/sd_delta_selftest.c $(DELTA_MODEL_SRCS)

.PHONY: delta_model_selftest delta-model-lib
delta-model-lib: $(DELTA_MODEL_LIB)

delta_model_selftest: $(DELTA_MODEL_BUILD)/sd_delta_selftest
	dv/bin/run_test.sh delta_model_selftest 300 $<

TESTS += delta_model_selftest
