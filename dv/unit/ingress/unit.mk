# Front-end unit bench (sd_ingress, sd_issue, sd_context), one binary per build

INGRESS_BUILD := $(BUILD)/front
INGRESS_SRCS := $(shell cat rtl/common/common.f rtl/ingress/ingress.f) \
	dv/sva/sd_ingress_checker.sv dv/sva/sd_issue_checker.sv dv/sva/sd_context_checker.sv \
	dv/unit/ingress/tb_ingress.sv
INGRESS_TESTS := random tlast enable drop abort reset rate

$(INGRESS_BUILD)/%/Vtb_ingress: $(INGRESS_SRCS) $(wildcard rtl/include/*.vh)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VSIM_FLAGS) +define+SD_BUILD_$(shell echo $* | tr a-z A-Z) \
	  --top-module tb_ingress --Mdir $(dir $@) -o Vtb_ingress $(INGRESS_SRCS) >$(dir $@)build.log

.PHONY: unit-ingress-rabin unit-ingress-gear
unit-ingress-rabin unit-ingress-gear: unit-ingress-%: $(INGRESS_BUILD)/%/Vtb_ingress
	@for t in $(INGRESS_TESTS); do \
	  dv/bin/run_test.sh ingress_$${t}_$* 120 $< +test=$$t +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
	    || exit 1; \
	done

UNIT_TESTS += unit-ingress-rabin unit-ingress-gear
