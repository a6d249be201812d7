# Boundary loop unit bench, one simulator build per hash

LOOP_BUILD := $(BUILD)/loop
LOOP_RTL := rtl/common/sd_ram_1p.v rtl/common/sd_ram_1p_model.v rtl/loop/sd_loop.v \
	rtl/loop/sd_loop_stage.v
LOOP_TB := dv/sva/sd_loop_checker.sv dv/unit/loop/tb_sd_loop.sv
LOOP_DEFINE_rabin := SD_BUILD_RABIN
LOOP_DEFINE_gear := SD_BUILD_GEAR

# The model is C, so we compile it with gcc and hand Verilator the archive.
$(LOOP_BUILD)/libsd_model.a: $(MODEL_SRCS) $(wildcard dv/model/*.h)
	@mkdir -p $(LOOP_BUILD)/model
	@rm -f $(LOOP_BUILD)/model/*.o $@
	for src in $(MODEL_SRCS); do \
	  gcc $(MODEL_CFLAGS) -c $$src -o $(LOOP_BUILD)/model/$$(basename $$src .c).o; \
	done
	ar rcs $@ $(LOOP_BUILD)/model/*.o

$(LOOP_BUILD)/%/Vtb_sd_loop: $(LOOP_RTL) rtl/loop/sd_%_step.v $(LOOP_TB) \
		dv/model/sd_model_dpi.svh $(LOOP_BUILD)/libsd_model.a
	$(VERILATOR) $(VSIM_FLAGS) -Idv/model +define+$(LOOP_DEFINE_$*) \
	  --top-module tb_sd_loop -Mdir $(LOOP_BUILD)/$* -o Vtb_sd_loop \
	  $(LOOP_RTL) rtl/loop/sd_$*_step.v $(LOOP_TB) \
	  $(abspath $(LOOP_BUILD)/libsd_model.a) -LDFLAGS -lcrypto

unit-loop-rabin unit-loop-gear: unit-loop-%: $(LOOP_BUILD)/%/Vtb_sd_loop
	dv/bin/run_test.sh $@ 300 $(LOOP_BUILD)/$*/Vtb_sd_loop +seed=1 \
	  +verilator+rand+reset+2 +verilator+seed+1

UNIT_TESTS += unit-loop-rabin unit-loop-gear
.PHONY: unit-loop-rabin unit-loop-gear
