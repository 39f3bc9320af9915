# stock OpenROAD flow for one shipped build, run as
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=<repo>/syn/config.mk TKD_TOP=tkd_ddc
TKD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
TKD_TOP ?= tkd_top
FAKERAM := fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
	fakeram7_256x32 fakeram7_2048x39 fakeram7_128x64 fakeram_512x8 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export PLATFORM = asap7
export DESIGN_NAME = $(TKD_TOP)
export DESIGN_NICKNAME = $(TKD_TOP)
export VERILOG_FILES := $(shell python3 $(TKD_ROOT)/scripts/flist.py $(TKD_ROOT)/rtl/$(TKD_TOP).f)
export VERILOG_INCLUDE_DIRS = $(TKD_ROOT)/rtl/include
# reduced builds add their lane count and pool (-D TKD_BUILD_LANES=2 -D TKD_BUILD_POOL=256)
TKD_DEFINES ?=
export VERILOG_DEFINES = -D TKD_ASAP7_MACROS $(TKD_DEFINES)
export SDC_FILE = $(TKD_ROOT)/syn/constraints.sdc

# the flow counts case-statement constant tables (NCO sine, FFT twiddles,
# window) as memories, the largest 2,048 x 29; they become logic, while every
# RAM over 4,096 bits sits behind a wrapper that maps it to macros
export SYNTH_MEMORY_MAX_BITS = 65536

export SYNTH_HDL_FRONTEND = slang
# without -noabc the adders become slow ripple chains
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(foreach m,$(FAKERAM),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FAKERAM),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
