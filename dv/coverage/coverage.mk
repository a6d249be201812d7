# Code coverage of rtl/ over the top-level tests and the index bench

COV_BUILD := $(BUILD)/cov
COV_JOBS ?= $(shell nproc)
COV_SEED ?= 1
COV_TIMEOUT ?= 1200
COV_MIN ?= 90
# The coverage set-up function has one call per point and instance. Whole, it
# keeps gcc busy for over ten minutes, so it is split.
COV_VFLAGS := --coverage-line --coverage-user --output-split-cfuncs 1000 dv/coverage/coverage.vlt
COV_DEPS := $(wildcard rtl/*.f rtl/*/*.f rtl/*.v rtl/*/*.v rtl/include/*.vh dv/tb/* dv/tests/*.sv \
	dv/sva/*.sv dv/model/*.svh dv/unit/index/*.sv) dv/coverage/sd_cover_points.sv \
	dv/coverage/coverage.vlt
COV_BINS := $(COV_BUILD)/top_rabin/obj/Vsd_tb_top $(COV_BUILD)/top_gear/obj/Vsd_tb_top \
	$(COV_BUILD)/index/Vtb_sd_index

.PHONY: coverage
.PRECIOUS: $(COV_BUILD)/libsd_model.a $(COV_BINS)

$(COV_BUILD)/libsd_model.a: $(MODEL_SRCS) $(wildcard dv/model/*.h)
	@mkdir -p $(COV_BUILD)/model
	@rm -f $(COV_BUILD)/model/*.o $@
	for src in $(MODEL_SRCS); do \
	  gcc $(MODEL_CFLAGS) -c $$src -o $(COV_BUILD)/model/$$(basename $$src .c).o; \
	done
	ar rcs $@ $(COV_BUILD)/model/*.o

# Same benches and options as the test fragments, plus coverage counters and,
# at the top level, the cover points of the test plan.
$(COV_BUILD)/top_%/obj/Vsd_tb_top: $(COV_BUILD)/libsd_model.a $(COV_DEPS)
	@mkdir -p $(COV_BUILD)/top_$*
	$(VERILATOR) $(VSIM_FLAGS) $(COV_VFLAGS) --top-module sd_tb_top -Idv/tb -Idv/model \
	  -f rtl/sd_$*.f $(TOP_TB_SRCS) dv/coverage/sd_cover_points.sv $(abspath $<) \
	  -LDFLAGS "-Wl,-u,tb_mem_read64 -lcrypto" -Mdir $(COV_BUILD)/top_$*/obj \
	  >$(COV_BUILD)/top_$*/build.log 2>&1 || { tail -n 30 $(COV_BUILD)/top_$*/build.log; exit 1; }

$(COV_BUILD)/index/Vtb_sd_index: $(COV_BUILD)/libsd_model.a $(COV_DEPS)
	@mkdir -p $(COV_BUILD)/index
	$(VERILATOR) $(VSIM_FLAGS) $(COV_VFLAGS) -Idv/model +define+SD_BUILD_RABIN \
	  --top-module tb_sd_index -Mdir $(COV_BUILD)/index/obj -o ../Vtb_sd_index \
	  $(INDEX_RTL) $(INDEX_TB) $(abspath $<) -LDFLAGS "-Wl,-u,tb_mem_read64 -lcrypto" \
	  >$(COV_BUILD)/index/build.log 2>&1 || { tail -n 30 $(COV_BUILD)/index/build.log; exit 1; }

# The bench sources and test lists come from the test fragments. They are read
# when the recipes run, so the include order of the fragments does not matter.
coverage: $(COV_BINS)
	python3 dv/coverage/coverage.py --build $(COV_BUILD) --jobs $(COV_JOBS) --seed $(COV_SEED) \
	  --timeout $(COV_TIMEOUT) --min $(COV_MIN) --exclusions dv/coverage/exclusions.tsv --plan doc/coverage.rst \
	  --top-tests "$(TOP_TESTS) $(PERF_TESTS)" --index-tests "$(INDEX_TESTS)"
