# Cut list of the reference model against a deployed chunker's cut list:
#   make cutcheck BUILD_KIND=rabin|gear CONFIG=settings DATA=file CUTS=list

CUTCHECK_BIN := $(BUILD)/model/sd_model_cutcheck
CUTCHECK_CASES := dv/tests/cases/cutcheck

$(CUTCHECK_BIN): $(MODEL_SRCS) $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)
	gcc $(MODEL_CFLAGS) -DSD_MODEL_CUTCHECK -o $@ $(MODEL_SRCS) $(MODEL_LIBS)

.PHONY: cutcheck cutcheck-rabin cutcheck-gear
cutcheck: $(CUTCHECK_BIN)
	@for name in BUILD_KIND CONFIG DATA CUTS; do \
	  eval "value=\$$$$name"; \
	  [ -n "$$value" ] || { echo "cutcheck: $$name is not set"; exit 1; }; \
	done
	$(CUTCHECK_BIN) "$(BUILD_KIND)" "$(CONFIG)" "$(DATA)" "$(CUTS)"

# The case data come from the generator, and the cut lists next to it were
# written by its own chunker from the specification's rules.
$(BUILD)/cutcheck/data.bin: $(CUTCHECK_CASES)/chunker.py
	@mkdir -p $(dir $@)
	python3 $< data $@

cutcheck-rabin cutcheck-gear: cutcheck-%: $(CUTCHECK_BIN) $(BUILD)/cutcheck/data.bin
	dv/bin/run_test.sh cutcheck_$* 60 $(CUTCHECK_BIN) $* $(CUTCHECK_CASES)/$*.cfg \
	  $(BUILD)/cutcheck/data.bin $(CUTCHECK_CASES)/$*.cuts

UNIT_TESTS += cutcheck-rabin cutcheck-gear
