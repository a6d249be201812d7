# Netlist tests of the synthesized sd_delta, outside CI. Run make synth-delta first.
DELTA_NETLIST ?= $(BUILD)/synth/delta/results/asap7/sd_delta/base/1_2_yosys.v
DELTA_NETLIST_TEST ?= identical
DELTA_NETLIST_TIMEOUT ?= 7200
DELTA_NETLIST_VMEM ?= 6000000
DELTA_NETLIST_DIR := $(BUILD)/netlist_delta
DELTA_NETLIST_LIB_DIR := $(BUILD)/netlist_delta_liberty
DELTA_NETLIST_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
DELTA_NETLIST_MODELS := $(wildcard dv/netlist/fake*.v)
DELTA_NETLIST_TB_SRCS := $(filter-out dv/delta/sva/%,$(DELTA_TB_SRCS))
DELTA_NETLIST_TB_DEPS := $(DELTA_NETLIST_TB_SRCS) $(wildcard dv/delta/tb/*.svh dv/delta/tests/*.svh \
	dv/delta/tests/*.c) dv/delta/model/sd_delta_model_dpi.svh

# The flat netlist compiles in minutes at -O0 and not at all at -O2.
DELTA_NETLIST_VFLAGS ?= -CFLAGS -O0

.PHONY: delta-netlist delta-netlist-x delta-netlist-test delta-netlist-cells
delta-netlist: delta-netlist-x
	$(MAKE) delta-netlist-test

delta-netlist-cells:
	@test -n "$(FLOW_HOME)" || { echo "delta-netlist: FLOW_HOME is not set"; exit 1; }
	@ls $(DELTA_NETLIST_CELL_DIR)/*RVT*.v $(DELTA_NETLIST_CELL_DIR)/empty.v > /dev/null

$(DELTA_NETLIST):
	@echo "delta-netlist: $@ missing, run make synth"; exit 1

# Icarus with the platform's cell models, every net and cell starting at X
$(DELTA_NETLIST_DIR)/x_sim: $(DELTA_NETLIST) $(DELTA_NETLIST_MODELS) dv/delta/netlist/sd_delta_netlist_x_tb.v \
  | delta-netlist-cells
	@mkdir -p $(dir $@)
	ulimit -v $(DELTA_NETLIST_VMEM); /usr/bin/time -v -o $(DELTA_NETLIST_DIR)/x_compile.time \
	  iverilog -g2005 -o $@ -s sd_delta_netlist_x_tb $(DELTA_NETLIST) \
	  $(DELTA_NETLIST_CELL_DIR)/*RVT*.v $(DELTA_NETLIST_CELL_DIR)/empty.v \
	  $(DELTA_NETLIST_MODELS) dv/delta/netlist/sd_delta_netlist_x_tb.v

delta-netlist-x: $(DELTA_NETLIST_DIR)/x_sim
	BUILD=$(BUILD) dv/bin/run_test.sh netlist_delta_x $(DELTA_NETLIST_TIMEOUT) \
	  /usr/bin/time -v -o $(DELTA_NETLIST_DIR)/x_run.time vvp -n $<

# Verilator runs the platform's flop UDPs out of order (Synthesis, section
# Netlist tests), so the delta testbench runs on the Liberty cell functions.
# The bound checkers are left out because their RTL modules are gone.
$(DELTA_NETLIST_LIB_DIR)/netlist.v: $(DELTA_NETLIST) dv/netlist/liberty_cells.tcl | delta-netlist-cells
	@mkdir -p $(dir $@)
	ulimit -v $(DELTA_NETLIST_VMEM); NETLIST_IN=$< NETLIST_OUT=$@ NETLIST_TOP=sd_delta SD_ROOT=$(CURDIR) \
	  /usr/bin/time -v -o $(dir $@)liberty_cells.time \
	  yosys -q -l $(dir $@)liberty_cells.log -c dv/netlist/liberty_cells.tcl

$(DELTA_NETLIST_LIB_DIR)/obj/Vsd_delta_tb_top: $(DELTA_TB_MODEL) $(DELTA_NETLIST_LIB_DIR)/netlist.v \
  $(DELTA_NETLIST_MODELS) $(DELTA_NETLIST_TB_DEPS)
	@mkdir -p $(dir $@)
	ulimit -v $(DELTA_NETLIST_VMEM); /usr/bin/time -v -o $(DELTA_NETLIST_LIB_DIR)/compile.time \
	  $(VERILATOR) $(VSIM_FLAGS) $(DELTA_NETLIST_VFLAGS) --top-module sd_delta_tb_top -Wno-SPECIFYIGN \
	  -Idv/delta/tb -Idv/delta/tests -Idv/delta/model \
	  $(DELTA_NETLIST_LIB_DIR)/netlist.v $(DELTA_NETLIST_MODELS) $(DELTA_NETLIST_TB_SRCS) \
	  $(wildcard dv/delta/tests/*.c) $(abspath $(DELTA_TB_MODEL)) -CFLAGS -I$(abspath dv/delta/model) \
	  -Mdir $(DELTA_NETLIST_LIB_DIR)/obj

delta-netlist-test: $(DELTA_NETLIST_LIB_DIR)/obj/Vsd_delta_tb_top
	BUILD=$(BUILD) dv/bin/run_test.sh netlist_delta_liberty_$(DELTA_NETLIST_TEST) $(DELTA_NETLIST_TIMEOUT) \
	  /usr/bin/time -v -o $(DELTA_NETLIST_LIB_DIR)/run_$(DELTA_NETLIST_TEST).time $< \
	  +TEST=$(DELTA_NETLIST_TEST) +seed=$(DELTA_SEED) +verilator+seed+$(DELTA_SEED) \
	  +verilator+rand+reset+2 $(DELTA_ARGS)
