# Top-level tests of sd_delta, one Verilator binary for the data and control tests

DELTA_TB_BUILD := $(BUILD)/delta_tb
DELTA_TB_BIN := $(DELTA_TB_BUILD)/obj/Vsd_delta_tb_top
DELTA_TB_MODEL := $(BUILD)/delta_model/libsd_delta_model.a
DELTA_TB_SRCS := dv/delta/tb/sd_delta_tb_if.sv dv/delta/tb/sd_delta_tb_pkg.sv \
	dv/delta/tb/sd_delta_tb_port_checks.sv dv/delta/tb/sd_delta_tb_top.sv \
	$(sort $(wildcard dv/delta/sva/*.sv))
DELTA_TB_DEPS := $(DELTA_TB_SRCS) $(wildcard dv/delta/tb/*.svh dv/delta/tests/*.svh dv/delta/tests/*.c) \
	dv/delta/model/sd_delta_model_dpi.svh \
	$(wildcard rtl/sd_delta.f rtl/sd_delta.v rtl/delta/*.f rtl/delta/*.v rtl/common/*.v rtl/include/sd_delta_*.vh)
DELTA_SEED ?= 1
DELTA_TIMEOUT ?= 600
DELTA_ARGS ?=

# longest first, so a parallel run does not end on a long test
DELTA_DATA_TESTS := soak dense_candidates overlap backpressure edited sizes delta_limit anchor_lanes identical backward runs \
	sketch_after_delta replay unrelated literal_runs false_candidates match_ends empty_base \
	flush_edges resume_edges min_match stale_table target_then_base

.PRECIOUS: $(DELTA_TB_BIN)

# The model's archive comes from its own make file, which is read after this
# one, so its path is spelled out here.
$(DELTA_TB_BIN): $(DELTA_TB_MODEL) $(DELTA_TB_DEPS)
	@mkdir -p $(DELTA_TB_BUILD)/obj
	$(VERILATOR) $(VSIM_FLAGS) --top-module sd_delta_tb_top -Idv/delta/tb -Idv/delta/tests \
	  -Idv/delta/model -f rtl/sd_delta.f $(DELTA_TB_SRCS) $(wildcard dv/delta/tests/*.c) \
	  $(abspath $(DELTA_TB_MODEL)) -CFLAGS -I$(abspath dv/delta/model) -Mdir $(DELTA_TB_BUILD)/obj

.PHONY: delta-tb
delta-tb: $(DELTA_TB_BIN)

# delta_<name> runs one test; $(2), when given, is its seed
define DELTA_TEST_RULE
.PHONY: delta_$(1)
delta_$(1): $(DELTA_TB_BIN)
	BUILD=$(BUILD) dv/bin/run_test.sh delta_$(1) $(DELTA_TIMEOUT) $$< +TEST=$(1) \
	  +seed=$(if $(2),$(2),$(DELTA_SEED)) +verilator+seed+$(if $(2),$(2),$(DELTA_SEED)) \
	  +verilator+rand+reset+2 $(DELTA_ARGS)
TESTS += delta_$(1)
endef

$(foreach test,$(DELTA_DATA_TESTS),$(eval $(call DELTA_TEST_RULE,$(test))))
