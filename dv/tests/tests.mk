# End-to-end tests of sd_top, one Verilator binary per build

TOP_TB_SRCS := dv/tb/sd_tb_if.sv dv/tb/sd_tb_pkg.sv dv/tests/sd_top_tests.sv \
	dv/tests/sd_perf_tests.sv dv/tests/sd_ctrl_tests.sv dv/tests/sd_data_tests.sv \
	dv/tests/sd_control_tests.sv dv/tests/sd_memory_tests.sv dv/tests/sd_keep_tests.sv \
	dv/tests/sd_reset_aim_tests.sv dv/tests/sd_edge_tests.sv \
	dv/tb/sd_tb_port_checks.sv dv/tb/sd_tb_top.sv $(sort $(wildcard dv/sva/*.sv))
TOP_TB_DEPS := $(TOP_TB_SRCS) $(wildcard dv/tb/*.svh) dv/model/sd_model_dpi.svh \
	$(wildcard rtl/*.f rtl/*/*.f rtl/*.v rtl/*/*.v rtl/include/*.vh)
# longest first, so a parallel run does not end on a long test
TOP_TESTS := segmentation multi_stream single_random second_pass reset_mid final_lengths index_chain aborts \
	cut_edges max_match free_empty index_errors collide abort_edge
CTRL_TESTS := release_edge reset_ports counters free_push_spill reset_alone abort_digest reset_first_cycle \
	abort_two_instances abort_offset_two abort_full config_busy aborts16 regs abort_idle irq abort_stalled abort_twice
DATA_TESTS := cut_phases flat_data size_limits record_stall cut_storm byte_interleave
CONTROL_TESTS := reset_storm abort_every irq_races apb_edges
MEMORY_TESTS := mem_reorder mem_stall mem_merge_write mem_beat_errors mem_software_index mem_address_wrap \
	mem_aw_with_w
KEEP_TESTS := keep_cuts keep_last
RESET_AIM_TESTS := reset_gear_load reset_link_write reset_write_responses reset_write_gap memory_w_ahead \
	first_access_status first_access_config
EDGE_TESTS := keep_drop index_large_table index_shared_chain index_reserved_bits
TOP_TESTS := $(CTRL_TESTS) $(CONTROL_TESTS) $(MEMORY_TESTS) $(DATA_TESTS) $(KEEP_TESTS) $(RESET_AIM_TESTS) $(EDGE_TESTS) $(TOP_TESTS)
TOP_SEED ?= 1
TOP_TIMEOUT ?= 900
TOP_ARGS ?=

# the model is built as C, then linked into the simulation
$(BUILD)/top_%/libsd_model.a: $(MODEL_SRCS) $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)model
	@for f in $(MODEL_SRCS); do \
	  gcc $(MODEL_CFLAGS) -c $$f -o $(dir $@)model/$$(basename $$f .c).o || exit 1; \
	done
	ar rcs $@ $(dir $@)model/*.o

.PRECIOUS: $(BUILD)/top_%/libsd_model.a $(BUILD)/top_%/obj/Vsd_tb_top

# The top-level builds sit on the critical path of a parallel test run, so
# TOP_JOBS can give them more compile jobs than the unit benches.
TOP_JOBS ?= $(JOBS)
$(BUILD)/top_%/obj/Vsd_tb_top: BUILD_JOBS = $(TOP_JOBS)

# The model reaches the bench memory through a weak reference, which does not
# pull the export out of an archive, so the linker is told to keep it.
$(BUILD)/top_%/obj/Vsd_tb_top: $(BUILD)/top_%/libsd_model.a $(TOP_TB_DEPS)
	$(VERILATOR) $(VSIM_FLAGS) --top-module sd_tb_top -Idv/tb -Idv/model \
	  -f rtl/sd_$*.f $(TOP_TB_SRCS) $(abspath $<) -LDFLAGS "-Wl,-u,tb_mem_read64 -lcrypto" \
	  -Mdir $(BUILD)/top_$*/obj

define TOP_TEST_RULE
.PHONY: top_$(1)_$(2)
top_$(1)_$(2): $(BUILD)/top_$(1)/obj/Vsd_tb_top
	BUILD=$(BUILD) dv/bin/run_test.sh top_$(1)_$(2) $(TOP_TIMEOUT) $$< +TEST=$(2) \
	  +seed=$(TOP_SEED) +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 $(TOP_ARGS)
TESTS += top_$(1)_$(2)
endef

$(foreach build,rabin gear,$(foreach test,$(TOP_TESTS),$(eval $(call TOP_TEST_RULE,$(build),$(test)))))

.PHONY: top-rabin top-gear
top-rabin: $(addprefix top_rabin_,$(TOP_TESTS))
top-gear: $(addprefix top_gear_,$(TOP_TESTS))
