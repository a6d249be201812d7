# OpenROAD flow configuration for sd_top and sd_delta on ASAP7
export PLATFORM = asap7
export DESIGN_NAME = $(or $(SD_TOP),sd_top)
export DESIGN_NICKNAME = $(or $(SD_NICKNAME),sd_top_$(SD_BUILD))

export VERILOG_FILES = $(shell cat $(SD_FILE_LIST))
export VERILOG_INCLUDE_DIRS = $(SD_ROOT)/rtl/include
export VERILOG_DEFINES = -D SD_ASAP7_MACROS -D $(SD_BUILD_DEFINE)
export SDC_FILE = $(SD_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export ASAP7_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
	$(PLATFORM_DIR)/lef/fakeram_256x64.lef \
	$(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
	$(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
	$(PLATFORM_DIR)/lef/fakeram7_256x34.lef
export ADDITIONAL_LIBS = $(ASAP7_LIB_DIR)/fakeram_256x128.lib \
	$(ASAP7_LIB_DIR)/fakeram_256x64.lib \
	$(ASAP7_LIB_DIR)/fakeram7_64x256.lib \
	$(ASAP7_LIB_DIR)/fakeregfile_128x64.lib \
	$(ASAP7_LIB_DIR)/fakeregfile_64x64.lib \
	$(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
	$(ASAP7_LIB_DIR)/fakeram7_256x34.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
