# Netlist tests of the synthesized sd_top, outside CI. Run make synth first.
NETLIST_BUILD ?= rabin
NETLIST ?= $(BUILD)/synth/$(NETLIST_BUILD)/results/asap7/sd_top_$(NETLIST_BUILD)/base/1_2_yosys.v
NETLIST_TEST ?= single_random
NETLIST_TIMEOUT ?= 7200
NETLIST_DIR := $(BUILD)/netlist_$(NETLIST_BUILD)
NETLIST_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_MODELS := $(wildcard dv/netlist/fake*.v)
NETLIST_DEFINE = SD_BUILD_$(shell echo $(NETLIST_BUILD) | tr a-z A-Z)
NETLIST_TB_SRCS := $(filter-out dv/sva/%,$(TOP_TB_SRCS))

.PHONY: netlist netlist-x netlist-test netlist-inputs netlist-inputs-cells
netlist: netlist-x
	$(MAKE) netlist-test NETLIST_CELLS=liberty

netlist-inputs-cells:
	@test -n "$(FLOW_HOME)" || { echo "netlist: FLOW_HOME is not set"; exit 1; }
	@ls $(NETLIST_CELL_DIR)/*RVT*.v $(NETLIST_CELL_DIR)/empty.v > /dev/null

netlist-inputs: netlist-inputs-cells
	@test -s $(NETLIST) || { echo "netlist: $(NETLIST) missing, run make synth"; exit 1; }

# Icarus starts every net and cell at X. The bench checks the control outputs.
netlist-x: netlist-inputs
	@mkdir -p $(NETLIST_DIR)
	/usr/bin/time -v -o $(NETLIST_DIR)/x_compile.time iverilog -g2005 -o $(NETLIST_DIR)/x_sim \
	  -s sd_netlist_x_tb $(NETLIST) $(NETLIST_CELL_DIR)/*RVT*.v $(NETLIST_CELL_DIR)/empty.v \
	  $(NETLIST_MODELS) dv/netlist/sd_netlist_x_tb.v
	dv/bin/run_test.sh netlist_$(NETLIST_BUILD)_x $(NETLIST_TIMEOUT) \
	  /usr/bin/time -v -o $(NETLIST_DIR)/x_run.time vvp -n $(NETLIST_DIR)/x_sim

# The top-level testbench against the netlist, without the bound checkers.
# NETLIST_CELLS=liberty flattens the netlist into the Liberty cell functions
# first, for the reason given at the unit harness below. NETLIST_VMEM caps the
# virtual memory of each tool in the build, in KiB.
NETLIST_CELLS ?= models
NETLIST_VMEM ?= 10000000

# The flat netlist becomes about 160 C++ files of 10,000-line functions, which
# g++ takes over a minute each to compile at -O1 and a few seconds at -O0.
NETLIST_VFLAGS ?= -CFLAGS -O0
NETLIST_TEST_NAME := $(NETLIST_BUILD)$(if $(filter liberty,$(NETLIST_CELLS)),_liberty)
NETLIST_TEST_DIR := $(BUILD)/netlist_$(NETLIST_TEST_NAME)
NETLIST_TEST_SRCS := $(if $(filter liberty,$(NETLIST_CELLS)),$(NETLIST_TEST_DIR)/netlist.v,\
  $(NETLIST) $(NETLIST_CELL_DIR)/*RVT*.v $(NETLIST_CELL_DIR)/empty.v)

$(BUILD)/netlist_$(NETLIST_BUILD)_liberty/netlist.v: $(NETLIST) dv/netlist/liberty_cells.tcl | netlist-inputs
	@mkdir -p $(dir $@)
	ulimit -v $(NETLIST_VMEM); NETLIST_IN=$< NETLIST_OUT=$@ NETLIST_TOP=sd_top SD_ROOT=$(CURDIR) \
	  /usr/bin/time -v -o $(dir $@)liberty_cells.time \
	  yosys -q -l $(dir $@)liberty_cells.log -c dv/netlist/liberty_cells.tcl

$(NETLIST_TEST_DIR)/obj/Vsd_tb_top: $(BUILD)/top_$(NETLIST_BUILD)/libsd_model.a $(NETLIST_TEST_SRCS) \
  $(NETLIST_TB_SRCS) | netlist-inputs
	@mkdir -p $(dir $@)
	ulimit -v $(NETLIST_VMEM); /usr/bin/time -v -o $(NETLIST_TEST_DIR)/compile.time \
	  $(VERILATOR) $(VSIM_FLAGS) $(NETLIST_VFLAGS) --top-module sd_tb_top \
	  -Wno-SPECIFYIGN --timescale 1ns/1ps -Idv/tb -Idv/model +define+SD_NETLIST +define+$(NETLIST_DEFINE) \
	  $(NETLIST_TEST_SRCS) $(NETLIST_MODELS) \
	  $(NETLIST_TB_SRCS) $(abspath $<) -LDFLAGS "-Wl,-u,tb_mem_read64 -lcrypto" -Mdir $(NETLIST_TEST_DIR)/obj

netlist-test: $(NETLIST_TEST_DIR)/obj/Vsd_tb_top
	BUILD=$(BUILD) dv/bin/run_test.sh netlist_$(NETLIST_TEST_NAME)_$(NETLIST_TEST) $(NETLIST_TIMEOUT) \
	  /usr/bin/time -v -o $(NETLIST_TEST_DIR)/run.time $< +TEST=$(NETLIST_TEST) \
	  +seed=$(TOP_SEED) +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2

# A smaller harness: one unit of the make synth-units netlist in place of its
# RTL, with the rest of the block and every other bound checker in RTL.
NETLIST_UNIT ?= sd_loop
NETLIST_UNITS ?= $(BUILD)/synth_units/$(NETLIST_BUILD)/results/asap7/sd_top_$(NETLIST_BUILD)/base/1_2_yosys.v
NETLIST_UNIT_SVA ?= dv/sva/$(NETLIST_UNIT)_checker.sv
NETLIST_UNIT_NAME := $(NETLIST_BUILD)_$(NETLIST_UNIT)$(if $(filter liberty,$(NETLIST_CELLS)),_liberty)
NETLIST_UNIT_DIR := $(BUILD)/netlist_$(NETLIST_UNIT_NAME)
NETLIST_UNIT_RAW := $(BUILD)/netlist_$(NETLIST_BUILD)_$(NETLIST_UNIT)/unit.v
NETLIST_UNIT_CELLS := $(if $(filter liberty,$(NETLIST_CELLS)),,$(NETLIST_CELL_DIR)/*RVT*.v $(NETLIST_CELL_DIR)/empty.v)

.PHONY: netlist-unit
$(NETLIST_UNIT_RAW): $(NETLIST_UNITS)
	@mkdir -p $(dir $@)
	awk -v unit=$(NETLIST_UNIT) '$$1 == "module" { name = $$2; sub(/\(.*/, "", name) } \
	  $$1 == "module" && (name == unit || index(name, "\\" unit "$$sd_top.") == 1) \
	  { found = 1; on = 1; sub(/^module +[^ (]+ *\(/, "module " unit " (") } \
	  on { print } on && /^endmodule/ { on = 0 } END { exit !found }' $< > $@ \
	  || { echo "netlist: no $(NETLIST_UNIT) module in $<"; rm -f $@; exit 1; }

# Verilator 5.052 turns the rows of a sequential UDP table into blocking
# assignments in one clocked block, so a flop that reads another flop's output
# can take the new value. NETLIST_CELLS=liberty simulates the unit with cell
# functions that yosys takes from the Liberty instead of the UDP models.
$(BUILD)/netlist_$(NETLIST_BUILD)_$(NETLIST_UNIT)_liberty/unit.v: $(NETLIST_UNIT_RAW) dv/netlist/liberty_cells.tcl | netlist-inputs-cells
	@mkdir -p $(dir $@)
	NETLIST_IN=$< NETLIST_OUT=$@ NETLIST_TOP=$(NETLIST_UNIT) SD_ROOT=$(CURDIR) \
	  yosys -q -l $(dir $@)liberty_cells.log -c dv/netlist/liberty_cells.tcl

$(NETLIST_UNIT_DIR)/rtl.f: rtl/sd_$(NETLIST_BUILD).f $(wildcard rtl/*/*.f)
	@mkdir -p $(dir $@)
	awk '/^-f / { while ((getline line < $$2) > 0) print line; next } { print }' $< \
	  | grep -v "/$(NETLIST_UNIT)\.v$$" > $@

$(NETLIST_UNIT_DIR)/obj/Vsd_tb_top: $(BUILD)/top_$(NETLIST_BUILD)/libsd_model.a $(NETLIST_UNIT_DIR)/unit.v \
  $(NETLIST_UNIT_DIR)/rtl.f $(TOP_TB_DEPS) | netlist-inputs-cells
	/usr/bin/time -v -o $(NETLIST_UNIT_DIR)/compile.time $(VERILATOR) $(VSIM_FLAGS) --top-module sd_tb_top \
	  -Wno-SPECIFYIGN --timescale 1ns/1ps -Idv/tb -Idv/model +define+SD_NETLIST \
	  -f $(NETLIST_UNIT_DIR)/rtl.f $(NETLIST_UNIT_DIR)/unit.v $(NETLIST_UNIT_CELLS) $(NETLIST_MODELS) \
	  $(filter-out $(NETLIST_UNIT_SVA),$(TOP_TB_SRCS)) \
	  $(abspath $<) -LDFLAGS "-Wl,-u,tb_mem_read64 -lcrypto" -Mdir $(NETLIST_UNIT_DIR)/obj

netlist-unit: $(NETLIST_UNIT_DIR)/obj/Vsd_tb_top
	BUILD=$(BUILD) dv/bin/run_test.sh netlist_$(NETLIST_UNIT_NAME)_$(NETLIST_TEST) $(NETLIST_TIMEOUT) \
	  /usr/bin/time -v -o $(NETLIST_UNIT_DIR)/run.time $< +TEST=$(NETLIST_TEST) \
	  +seed=$(TOP_SEED) +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2
