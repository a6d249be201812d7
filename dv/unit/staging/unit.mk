# Staging and dispatch unit bench
STAGING_BUILD := $(BUILD)/staging
STAGING_BIN := $(STAGING_BUILD)/Vtb_staging
STAGING_SRCS := $(shell cat rtl/common/common.f rtl/staging/staging.f) \
	dv/sva/sd_staging_checker.sv dv/sva/sd_dispatch_checker.sv dv/unit/staging/tb_staging.sv
STAGING_TESTS := ring_full offsets tiny_files small_files abort_slot abort_fifo abort_rewind \
	abort_reuse tail_hold throughput reset rate
STAGING_SEEDS ?= 1 2 3 4

$(STAGING_BIN): $(STAGING_SRCS) $(wildcard rtl/include/*.vh)
	@mkdir -p $(STAGING_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) +define+SD_BUILD_RABIN --top-module tb_staging -Mdir $(STAGING_BUILD) \
	  -o Vtb_staging $(STAGING_SRCS) >$(STAGING_BUILD)/build.log

.PHONY: unit-staging
unit-staging: $(STAGING_BIN)
	@for t in $(STAGING_TESTS); do \
	  dv/bin/run_test.sh staging_$$t 300 $(STAGING_BIN) +test=staging_$$t +seed=1 \
	    +verilator+seed+1 +verilator+rand+reset+2 || exit 1; \
	done
	@for s in $(STAGING_SEEDS); do \
	  dv/bin/run_test.sh staging_random_seed$$s 300 $(STAGING_BIN) +test=staging_random +seed=$$s \
	    +verilator+seed+$$s +verilator+rand+reset+2 || exit 1; \
	done

UNIT_TESTS += unit-staging
