# Performance figures and ring stress tests of sd_top, on both builds. The
# binaries come from the top-level rule in tests.mk.

PERF_TESTS := perf16 perf1 latency latency_load inflight inflight_spill16 inflight_spill4 inflight_spill1 \
	ring_full_cut ring_offsets tiny_files small_files
PERF_SEED ?= 1
PERF_TIMEOUT ?= 600
PERF_ARGS ?=

# Own macro rather than TOP_TEST_RULE, so this fragment does not depend on
# the order in which the Makefile includes the fragments.
define PERF_TEST_RULE
.PHONY: top_$(1)_$(2)
top_$(1)_$(2): $$(BUILD)/top_$(1)/obj/Vsd_tb_top
	BUILD=$$(BUILD) dv/bin/run_test.sh top_$(1)_$(2) $$(PERF_TIMEOUT) $$< +TEST=$(2) \
	  +seed=$$(PERF_SEED) +verilator+seed+$$(PERF_SEED) +verilator+rand+reset+2 $$(PERF_ARGS)
TESTS += top_$(1)_$(2)
endef

$(foreach build,rabin gear,$(foreach test,$(PERF_TESTS),$(eval $(call PERF_TEST_RULE,$(build),$(test)))))

perf: $(foreach build,rabin gear,$(addprefix top_$(build)_,$(PERF_TESTS)))
