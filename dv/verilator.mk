TKD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
TKD_RTL := $(TKD_ROOT)/rtl
TKD_CHECKERS := $(TKD_ROOT)/dv/checkers
TKD_MACROS_F := $(TKD_ROOT)/dv/macros/macros.f

VERILATOR ?= verilator
SEED ?= 1
VFLAGS_EXTRA ?=

# compile jobs for a Verilator build, 0 takes every core; on a shared machine pass TKD_JOBS=2
TKD_JOBS ?= 0
# statements per generated file and per function. Small functions keep each unit's compile time in
# proportion to its size.
TKD_SPLIT ?= 3000
# the generated files are concatenated into this many compile units whatever the job count, so that a
# change to one module recompiles only the units that hold it and the compiler cache serves the rest
TKD_GROUPS ?= 24

# line and branch coverage and the cover properties, written by each test (make coverage)
TKD_COVERAGE ?= 0
TKD_COVERAGE_FLAGS := $(if $(filter 1,$(TKD_COVERAGE)),--coverage-line --coverage-user)

TKD_VFLAGS = --cc --exe --build -j $(TKD_JOBS) --assert $(TKD_COVERAGE_FLAGS) \
	--output-split $(TKD_SPLIT) --output-split-cfuncs $(TKD_SPLIT) --output-groups $(TKD_GROUPS) \
	--x-assign unique --x-initial unique \
	-O3 -CFLAGS -O2 \
	+incdir+$(TKD_RTL)/include +incdir+$(TKD_CHECKERS) \
	$(VFLAGS_EXTRA)

# compiler cache shared by every bench and mutant build of the tree. Only the files that a change
# touches are compiled again; without ccache on PATH every build compiles in full.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
export CCACHE_DIR ?= $(TKD_ROOT)/build/ccache
# precompiled headers need the first two, and the generated headers are younger than the compile start
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

TKD_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# $(call tkd_verilate,<build dir>,<top module>,<sources, file lists and flags>)
tkd_verilate = $(VERILATOR) $(TKD_VFLAGS) --Mdir $(1) --top-module $(2) -o V$(2) $(3)

# runs every binary even after a failure, exits non-zero if any failed
tkd_run = status=0; for bin in $(1); do $$bin $(TKD_RUN_ARGS) || status=1; done; exit $$status
