# Delta match unit bench

DMATCH_BUILD := $(BUILD)/delta_match
DMATCH_RTL := rtl/delta/sd_delta_match_read.v rtl/delta/sd_delta_match_out.v rtl/delta/sd_delta_match.v
DMATCH_TB := dv/delta/sva/sd_delta_match_checker.sv dv/delta/unit/match/tb_sd_delta_match.sv
DMATCH_DPI := dv/delta/unit/match/tb_sd_delta_match_dpi.c
DMATCH_TESTS := match_basic match_runs match_literals match_ends match_subst1 match_long match_reset \
	match_duplicates
# name, feed percentage, ready percentage
DMATCH_RATES := full:100:100 slow:35:60 stall:90:15

$(DMATCH_BUILD)/libtb_sd_delta_match.a: $(DMATCH_DPI) $(DELTA_MODEL_HDRS)
	@mkdir -p $(DMATCH_BUILD)/obj
	gcc $(DELTA_MODEL_CFLAGS) -c $(DMATCH_DPI) -o $(DMATCH_BUILD)/obj/tb_sd_delta_match_dpi.o
	@rm -f $@
	ar rcs $@ $(DMATCH_BUILD)/obj/tb_sd_delta_match_dpi.o

$(DMATCH_BUILD)/Vtb_sd_delta_match: $(DMATCH_RTL) $(DMATCH_TB) $(wildcard rtl/include/sd_delta_*.vh) \
		dv/delta/unit/match/unit.mk $(DMATCH_BUILD)/libtb_sd_delta_match.a $(DELTA_MODEL_LIB)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_sd_delta_match -Mdir $(DMATCH_BUILD)/obj -o ../Vtb_sd_delta_match \
	  $(DMATCH_RTL) $(DMATCH_TB) $(abspath $(DMATCH_BUILD)/libtb_sd_delta_match.a) \
	  $(abspath $(DELTA_MODEL_LIB)) >$(DMATCH_BUILD)/build.log

# Every test runs at each rate, on a fixed seed and from a random initial
# state. match_rate measures the unit's cycles per 8 KiB delta job with
# nothing stalled.
unit-delta-match: $(DMATCH_BUILD)/Vtb_sd_delta_match
	@status=0; for t in $(DMATCH_TESTS); do for r in $(DMATCH_RATES); do \
	  rate=$${r%%:*}; feed=$$(echo $$r | cut -d: -f2); ready=$$(echo $$r | cut -d: -f3); \
	  dv/bin/run_test.sh $$t.$$rate 300 $< +test=$$t +seed=1 +feed=$$feed +ready=$$ready \
	    +verilator+seed+1 +verilator+rand+reset+2 || status=1; \
	done; done; \
	dv/bin/run_test.sh match_rate 300 $< +test=match_rate +seed=1 +feed=100 +ready=100 \
	  +verilator+rand+reset+2 || status=1; \
	exit $$status

UNIT_TESTS += unit-delta-match
.PHONY: unit-delta-match
