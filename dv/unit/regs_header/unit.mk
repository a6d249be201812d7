# sd_regs.h against the Verilog register include
UNIT_TESTS += unit-regs-header
.PHONY: unit-regs-header

unit-regs-header:
	dv/bin/run_test.sh unit-regs-header 60 dv/unit/regs_header/check_header.sh $(BUILD)/record/regs_header
