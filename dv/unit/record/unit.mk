# sd_record unit bench
RECORD_BENCH_SRCS := rtl/common/sd_ram_1p.v rtl/common/sd_ram_1p_model.v rtl/common/sd_ram_1r1w.v \
	rtl/common/sd_ram_1r1w_model.v rtl/record/sd_record_table.v \
	rtl/record/sd_record.v dv/sva/sd_record_checker.sv dv/unit/record/tb_sd_record.sv
RECORD_RUN_ARGS := +seed=11 +verilator+seed+11 +verilator+rand+reset+2

UNIT_TESTS += unit-record
.PHONY: unit-record

$(BUILD)/record/record/Vtb_sd_record: $(RECORD_BENCH_SRCS) rtl/include/sd_params.vh rtl/include/sd_record.vh
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VSIM_FLAGS) -DSD_BUILD_RABIN --top-module tb_sd_record --Mdir $(dir $@) -o Vtb_sd_record \
		$(RECORD_BENCH_SRCS) >$(dir $@)build.log

unit-record: $(BUILD)/record/record/Vtb_sd_record
	dv/bin/run_test.sh unit-record 180 $< $(RECORD_RUN_ARGS)
