# OpenROAD flow configuration for one unit of Stord-CDC or its delta engine on ASAP7
#
# The unit is chosen on the make command line (syn/pnr/run.sh sets these):
#   SD_ROOT          checkout being laid out
#   SD_FILE_LIST     expanded file list of the build, one path a line
#   SD_UNIT          top module of the run
#   SD_RUN           run name, used as the flow's design nickname
#   SD_BUILD_DEFINE  SD_BUILD_RABIN, SD_BUILD_GEAR or SD_BUILD_DELTA
#   SD_UTIL          core utilization in percent (default 40)
#   SD_DENSITY       global placement density (default 0.5)
#   SD_HOLD_MARGIN   hold repair margin in ps, empty for none
#   SD_HALO          space around each RAM macro in um (default 2)
#   SD_PARAMS_DIR    folder with the run's sd_params.vh, searched first
export PLATFORM = asap7
export DESIGN_NAME = $(SD_UNIT)
export DESIGN_NICKNAME = $(SD_RUN)

export VERILOG_FILES = $(shell cat $(SD_FILE_LIST))
export VERILOG_INCLUDE_DIRS = $(SD_PARAMS_DIR) $(SD_ROOT)/rtl/include
export VERILOG_DEFINES = -D SD_ASAP7_MACROS -D $(SD_BUILD_DEFINE)
export SDC_FILE = $(SD_ROOT)/syn/pnr/constraint.sdc

# Without -noabc the flow maps adders to ripple chains.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# RAM macros behind sd_ram_1p and sd_ram_1r1w, those of the block being laid out
ifeq ($(SD_BUILD_DEFINE),SD_BUILD_DELTA)
SD_MACROS = fakeram7_256x256 fakeram7_256x34 fakeregfile_128x64
else
SD_MACROS = fakeram_256x128 fakeram_256x64 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
endif
export ASAP7_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
export ADDITIONAL_LEFS = $(foreach macro,$(SD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SD_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner drives synthesis and repair, both corners are signed off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = $(or $(SD_UTIL),40)
export PLACE_DENSITY = $(or $(SD_DENSITY),0.5)
export MACRO_PLACE_HALO = $(or $(SD_HALO),2) $(or $(SD_HALO),2)

# Resizing and CTS buffer long wires along their route, over macros too.
# Where the macro placer builds a wall of RAMs (the sixteen rings of staging),
# a buffer can land more than the default 27 um from a free row and
# legalization fails, so such a run lets every legalization move cells
# farther (set per run in run.sh).
ifneq ($(SD_MAX_MOVE),)
export SD_MAX_MOVE
export PRE_DETAIL_PLACE_TCL = $(SD_ROOT)/syn/pnr/move_limit.tcl
export PRE_CTS_TCL = $(SD_ROOT)/syn/pnr/move_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SD_ROOT)/syn/pnr/move_limit.tcl
endif

# Hold repair after CTS and global routing meets its paths on estimated
# wires, and the extracted wires of the routed design can take a few ps back.
# loop_gear and front missed hold at BC by 1.6 and 2.1 ps that way, at RAM
# macro pins that ask for 50 ps of hold, and record by 6.1 ps at WC on an
# input straight into a flop, index_rd_harness by 0.9 ps at BC and loop_rabin
# by 2.0 ps at WC and 4.1 ps at BC, so their repair keeps a margin of 25 ps
# (set per run in run.sh). delta_regs,
# delta_result and delta_store keep it from their first run, because they too
# wire inputs or flops straight into flops or RAM macro pins with little hold
# slack before CTS.
ifneq ($(SD_HOLD_MARGIN),)
export HOLD_SLACK_MARGIN = $(SD_HOLD_MARGIN)
endif

# Last-gasp repair is skipped for run time. Units that miss are fixed in RTL.
export SKIP_LAST_GASP = 1

# per-corner slack and unrouted nets for check.py
export POST_FINAL_REPORT_TCL = $(SD_ROOT)/syn/pnr/signoff.tcl
