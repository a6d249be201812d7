# Index engine unit bench

INDEX_BUILD := $(BUILD)/index
INDEX_RTL := rtl/common/sd_ram_1r1w.v rtl/common/sd_ram_1r1w_model.v $(shell cat rtl/index/index.f)
INDEX_TB := dv/sva/sd_index_checker.sv dv/sva/sd_index_wb_checker.sv dv/unit/index/tb_sd_index.sv
INDEX_TESTS := index_random index_one_bucket index_merge index_chain index_free_empty index_errors index_collide \
	index_inflight index_inflight_miss index_reset index_write_join

# The model is C, so it is compiled with gcc and handed to Verilator as an
# archive. The audit reaches the bench memory through a weak reference, which
# never pulls the DPI export out of the Verilated archive, so -u asks for it.
$(INDEX_BUILD)/libsd_model.a: $(MODEL_SRCS) $(wildcard dv/model/*.h)
	@mkdir -p $(INDEX_BUILD)/model
	@rm -f $(INDEX_BUILD)/model/*.o $@
	for src in $(MODEL_SRCS); do \
	  gcc $(MODEL_CFLAGS) -c $$src -o $(INDEX_BUILD)/model/$$(basename $$src .c).o; \
	done
	ar rcs $@ $(INDEX_BUILD)/model/*.o

$(INDEX_BUILD)/Vtb_sd_index: $(INDEX_RTL) $(INDEX_TB) rtl/index/index.f $(wildcard rtl/include/*.vh) \
		dv/model/sd_model_dpi.svh dv/unit/index/unit.mk $(INDEX_BUILD)/libsd_model.a
	$(VERILATOR) $(VSIM_FLAGS) -Idv/model +define+SD_BUILD_RABIN \
	  --top-module tb_sd_index -Mdir $(INDEX_BUILD)/obj -o ../Vtb_sd_index \
	  $(INDEX_RTL) $(INDEX_TB) $(abspath $(INDEX_BUILD)/libsd_model.a) -LDFLAGS "-Wl,-u,tb_mem_read64 -lcrypto" \
	  >$(INDEX_BUILD)/build.log

# INDEX_SEEDS="1 2 3" repeats the suite on more seeds, logged as NAME.sSEED.
# INDEX_KEEP_GOING=0 ends the suite at its first failure.
INDEX_SEEDS ?= 1
INDEX_KEEP_GOING ?= 1

unit-index: $(INDEX_BUILD)/Vtb_sd_index
	@status=0; for s in $(INDEX_SEEDS); do for t in $(INDEX_TESTS); do \
	  name=$$t; [ $$s = 1 ] || name=$$t.s$$s; \
	  dv/bin/run_test.sh $$name 300 $< +test=$$t +seed=$$s +verilator+rand+reset+2 +verilator+seed+$$s \
	    || { status=1; [ "$(INDEX_KEEP_GOING)" = 1 ] || exit 1; }; \
	done; done; \
	dv/bin/run_test.sh index_random_chain0 300 $< +test=index_random +chain_limit=0 +seed=1 \
	  +verilator+rand+reset+2 +verilator+seed+1 || status=1; \
	exit $$status

UNIT_TESTS += unit-index
.PHONY: unit-index
