# Seed sweep of the random top-level tests, outside CI:
#   make -j2 JOBS=2 sweep SWEEP_SEEDS="2 3 4" SWEEP_TESTS="aborts collide"

SWEEP_SEEDS ?= $(shell seq 2 20)
SWEEP_TESTS ?= single_random segmentation multi_stream collide max_match cut_edges aborts \
	abort_edge reset_mid index_chain index_errors free_empty regs counters irq reset_alone \
	reset_first_cycle reset_ports abort_idle abort_twice abort_stalled abort_digest \
	abort_two_instances abort_offset_two aborts16 abort_full release_edge config_busy free_push_spill \
	cut_phases flat_data size_limits byte_interleave record_stall cut_storm \
	reset_storm abort_every irq_races apb_edges \
	mem_reorder mem_stall mem_merge_write mem_beat_errors mem_software_index mem_address_wrap mem_aw_with_w \
	keep_cuts keep_last reset_gear_load reset_write_gap reset_write_responses reset_link_write \
	first_access_status first_access_config \
	index_shared_chain index_reserved_bits index_large_table keep_drop
SWEEP_BUILDS ?= rabin gear
SWEEP_TIMEOUT ?= 900
SWEEP_ARGS ?=

# seed by seed, so a sweep cut short has covered every test evenly
SWEEP_RUNS := $(foreach seed,$(SWEEP_SEEDS),$(foreach test,$(SWEEP_TESTS), \
	$(foreach build,$(SWEEP_BUILDS),top_$(build)_$(test)_seed$(seed))))

# A failed run is ignored here and counted by the sweep target at the end,
# so one failure does not stop the other runs.
define SWEEP_RUN_RULE
.PHONY: sweep_top_$(1)_$(2)_seed$(3)
sweep_top_$(1)_$(2)_seed$(3): sweep-models
	@rm -f $$(BUILD)/results/top_$(1)_$(2)_seed$(3)
	-@BUILD=$$(BUILD) dv/bin/run_test.sh top_$(1)_$(2)_seed$(3) $$(SWEEP_TIMEOUT) \
	  $$(BUILD)/top_$(1)/obj/Vsd_tb_top +TEST=$(2) +seed=$(3) +verilator+seed+$(3) \
	  +verilator+rand+reset+2 $$(SWEEP_ARGS)
endef

$(foreach seed,$(SWEEP_SEEDS),$(foreach test,$(SWEEP_TESTS),$(foreach build,$(SWEEP_BUILDS), \
	$(eval $(call SWEEP_RUN_RULE,$(build),$(test),$(seed))))))

# The simulators are built one after the other to bound memory.
.PHONY: sweep sweep-models
sweep-models:
	@for b in $(SWEEP_BUILDS); do $(MAKE) --no-print-directory $(BUILD)/top_$$b/obj/Vsd_tb_top; done

# A run without a result file, or with any verdict but PASS, XPASS or XFAIL, fails the sweep.
sweep: $(addprefix sweep_,$(SWEEP_RUNS))
	@pass=0; xfail=0; failed=0; bad=""; \
	for name in $(SWEEP_RUNS); do \
	  verdict=$$(cut -d' ' -f1 $(BUILD)/results/$$name 2>/dev/null || true); \
	  case "$$verdict" in \
	    PASS|XPASS) pass=$$((pass + 1)) ;; \
	    XFAIL) xfail=$$((xfail + 1)) ;; \
	    *) failed=$$((failed + 1)); bad="$$bad $$name" ;; \
	  esac; \
	done; \
	echo "sweep: $(words $(SWEEP_RUNS)) runs, $$pass passed, $$failed failed, $$xfail known failures"; \
	for name in $$bad; do echo "sweep: FAIL $$name"; done; \
	[ -z "$$bad" ]
