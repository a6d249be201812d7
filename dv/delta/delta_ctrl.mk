# Register, reset, error and performance tests of sd_delta, on the bench of delta.mk

# longest first, so a parallel run does not end on a long test
DELTA_CTRL_TESTS := reset_first_regs reset_random reset_mid epoch_wrap irq counters enable_mid reset_first_beat \
	clearing_end_config reset_clearing target_too_long base_too_long delta_after_reset reset_first_cycle \
	reset_apb reset_idle credits over_limit regs base_replaced empty_base_parts empty_target

$(foreach test,$(DELTA_CTRL_TESTS),$(eval $(call DELTA_TEST_RULE,$(test))))
$(foreach test,$(DELTA_COVER_TESTS),$(eval $(call DELTA_TEST_RULE,$(test))))

# Each figure is also a target of its own, which prints the measured figure.
# The test fails below its target; delta_perf_edits1 has none.
DELTA_PERF_TESTS := perf_delta perf_edits1 perf_sketch substitution

define DELTA_PERF_RULE
.PHONY: delta_$(1)
delta_$(1): $(DELTA_TB_BIN)
	BUILD=$(BUILD) dv/bin/run_test.sh delta_$(1) $(DELTA_TIMEOUT) $$< +TEST=$(1) \
	  +seed=$(DELTA_SEED) +verilator+seed+$(DELTA_SEED) +verilator+rand+reset+2 $(DELTA_ARGS)
	@grep -h "perf:" $(BUILD)/logs/delta_$(1).log || { echo "delta_$(1): no figure in the log"; exit 1; }
TESTS += delta_$(1)
endef

$(foreach test,$(DELTA_PERF_TESTS),$(eval $(call DELTA_PERF_RULE,$(test))))

.PHONY: delta-perf
delta-perf: $(addprefix delta_,$(DELTA_PERF_TESTS))
