# sd_regs unit bench, one binary per build
REGS_BENCH_SRCS := rtl/record/sd_regs_counter.v rtl/record/sd_regs.v dv/sva/sd_regs_checker.sv \
	dv/unit/regs/tb_sd_regs.sv
REGS_RUN_ARGS := +seed=7 +verilator+seed+7 +verilator+rand+reset+2

UNIT_TESTS += unit-regs-rabin unit-regs-gear
.PHONY: unit-regs-rabin unit-regs-gear

$(BUILD)/record/regs_rabin/Vtb_sd_regs: $(REGS_BENCH_SRCS) rtl/include/sd_params.vh rtl/include/sd_regs.vh
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VSIM_FLAGS) -DSD_BUILD_RABIN --top-module tb_sd_regs --Mdir $(dir $@) -o Vtb_sd_regs \
		$(REGS_BENCH_SRCS) >$(dir $@)build.log

$(BUILD)/record/regs_gear/Vtb_sd_regs: $(REGS_BENCH_SRCS) rtl/include/sd_params.vh rtl/include/sd_regs.vh
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VSIM_FLAGS) -DSD_BUILD_GEAR --top-module tb_sd_regs --Mdir $(dir $@) -o Vtb_sd_regs \
		$(REGS_BENCH_SRCS) >$(dir $@)build.log

unit-regs-rabin: $(BUILD)/record/regs_rabin/Vtb_sd_regs
	dv/bin/run_test.sh unit-regs-rabin 120 $< $(REGS_RUN_ARGS)

unit-regs-gear: $(BUILD)/record/regs_gear/Vtb_sd_regs
	dv/bin/run_test.sh unit-regs-gear 120 $< $(REGS_RUN_ARGS)
