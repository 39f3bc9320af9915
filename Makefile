SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

export TMPDIR := /tmp

FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM

BUILD_LISTS := $(sort $(wildcard rtl/tkd_*.f))
COMMON_MODULES := $(sort $(basename $(notdir $(wildcard rtl/common/*.v))))
LIBRARY_F := -F rtl/common.f $(if $(wildcard rtl/fft.f),-F rtl/fft.f)
INCDIR := rtl/include
MACRO_F := -F dv/macros/macros.f

# modules that only exist in the macro build, checked with the macro models
MACRO_MODULES := tkd_ram_sp_macro tkd_ram_sp_cell tkd_ram_1r1w_macro tkd_ram_rf_cell

# wrapper sizes checked in the macro build: top width depth
MACRO_SIZES := tkd_ram_sp:256:4096 tkd_ram_sp:36:3000 tkd_ram_sp:8:1024 \
	tkd_ram_1r1w:128:64 tkd_ram_1r1w:36:1024 tkd_ram_1r1w:138:32 \
	tkd_ram_1r1w:128:512 tkd_ram_1r1w:384:32 tkd_ram_1r1w:48:4096 tkd_ram_1r1w:1632:8 \
	tkd_ram_1r1w:32:512 tkd_ram_1r1w:32:2048 tkd_ram_1r1w:32:4096
MACRO_LIBS := $(ASAP7_LIB)/fakeram7_256x256.lib $(ASAP7_LIB)/fakeram7_64x256.lib \
	$(ASAP7_LIB)/fakeram_256x128.lib $(ASAP7_LIB)/fakeram_256x64.lib \
	$(ASAP7_LIB)/fakeram7_256x32.lib $(ASAP7_LIB)/fakeram7_2048x39.lib \
	$(ASAP7_LIB)/fakeram7_128x64.lib $(ASAP7_LIB)/fakeram_512x8.lib \
	$(ASAP7_LIB)/fakeregfile_128x64.lib $(ASAP7_LIB)/fakeregfile_64x64.lib \
	$(ASAP7_LIB)/fakeregfile_32x46.lib

VERILATOR_LINT = verilator --lint-only -Wall rtl/lint/verilator.vlt +incdir+$(INCDIR)
SLANG_LINT = slang -q -Wextra -Werror --error-limit 0 +incdir+$(INCDIR)
YOSYS_ELAB = yosys -q -c syn/elab.tcl

# the small build of the proofs, two lanes and a pool of 256 samples (16-sample minimum rings)
SMALL_BUILD := -DTKD_BUILD_LANES=2 -DTKD_BUILD_POOL=256

# one line per item: <label> | <top> | <file lists and parameters> | <macro build>
define lint_items
	for list in $(BUILD_LISTS); do \
		echo "build $$list|$$(basename $$list .f)|-F $$list|no"; \
	done; \
	echo "build rtl/tkd_top.f small ($(SMALL_BUILD))|tkd_top|$(SMALL_BUILD) -F rtl/tkd_top.f|no"; \
	for module in $(COMMON_MODULES); do \
		case " $(MACRO_MODULES) " in \
		*" $$module "*) echo "common $$module (macro build)|$$module|$(LIBRARY_F)|yes";; \
		*) echo "common $$module|$$module|$(LIBRARY_F)|no";; \
		esac; \
	done; \
	for size in $(MACRO_SIZES); do \
		IFS=: read top width depth <<< "$$size"; \
		echo "common $$top WIDTH=$$width DEPTH=$$depth (macro build)|$$top|-GWIDTH=$$width -GDEPTH=$$depth $(LIBRARY_F)|yes"; \
	done
endef

.PHONY: all lint elab test coverage model mutants mutants-ci ci synth sta pnr netlist formal tools-lint tools-elab tools-test

all: ci

# lint, elab and the proofs run beside the tests, their logs are printed when all end. The
# mutant rows of MUTANT_CI_UNITS run after the tests, so that they do not compete with them.
ci:
	@mkdir -p build/ci
	@$(MAKE) --no-print-directory lint > build/ci/lint.log 2>&1 & lint_pid=$$!; \
	$(MAKE) --no-print-directory elab > build/ci/elab.log 2>&1 & elab_pid=$$!; \
	$(MAKE) --no-print-directory formal > build/ci/formal.log 2>&1 & formal_pid=$$!; \
	$(MAKE) --no-print-directory test; test_status=$$?; \
	began=$$(date +%s); \
	$(MAKE) --no-print-directory mutants-ci; mutants_status=$$?; \
	echo "ci: mutant stage took $$(( $$(date +%s) - began )) s with $(MUTANT_JOBS) jobs"; \
	wait $$lint_pid; lint_status=$$?; \
	wait $$elab_pid; elab_status=$$?; \
	wait $$formal_pid; formal_status=$$?; \
	cat build/ci/lint.log build/ci/elab.log build/ci/formal.log; \
	echo "ci: lint exit $$lint_status, elab exit $$elab_status, formal exit $$formal_status," \
		"test exit $$test_status, mutants exit $$mutants_status"; \
	[ $$lint_status -eq 0 ] && [ $$elab_status -eq 0 ] && [ $$formal_status -eq 0 ] && \
		[ $$test_status -eq 0 ] && [ $$mutants_status -eq 0 ]

tools-lint:
	@for tool in verilator slang; do \
		command -v $$tool > /dev/null || { echo "lint: $$tool not found on PATH"; exit 1; }; \
	done

tools-elab:
	@command -v yosys > /dev/null || { echo "elab: yosys not found on PATH"; exit 1; }
	@for lib in $(MACRO_LIBS); do \
		[ -f $$lib ] || { echo "elab: macro liberty $$lib not found (set FLOW_HOME)"; exit 1; }; \
	done

tools-test:
	@for tool in verilator python3 g++ make; do \
		command -v $$tool > /dev/null || { echo "test: $$tool not found on PATH"; exit 1; }; \
	done

lint: tools-lint
	@mkdir -p build/lint; status=0; count=0; failed=0; \
	[ -n "$(BUILD_LISTS)" ] || echo "lint: no shipped build list rtl/tkd_*.f yet, checking common modules only"; \
	while IFS='|' read label top args macro; do \
		count=$$((count + 1)); \
		[ $$macro = no ] || args="+define+TKD_ASAP7_MACROS $$args $(MACRO_F)"; \
		if ! $(VERILATOR_LINT) $$args --top-module $$top > build/lint/last.log 2>&1; then \
			cat build/lint/last.log; echo "lint FAIL verilator: $$label"; status=1; failed=$$((failed + 1)); \
		fi; \
		args=$${args/+define+/-D}; \
		args=$${args//-GWIDTH=/-G WIDTH=}; args=$${args//-GDEPTH=/-G DEPTH=}; \
		if ! $(SLANG_LINT) $$args --top $$top > build/lint/last.log 2>&1; then \
			cat build/lint/last.log; echo "lint FAIL slang: $$label"; status=1; failed=$$((failed + 1)); \
		fi; \
		echo "lint checked: $$label"; \
	done < <($(lint_items)); \
	[ $$count -gt 0 ] || { echo "lint: nothing to check"; exit 1; }; \
	echo "lint: $$count items checked with verilator and slang, $$failed failures"; \
	exit $$status

elab: tools-elab
	@mkdir -p build/elab; status=0; count=0; failed=0; \
	[ -n "$(BUILD_LISTS)" ] || echo "elab: no shipped build list rtl/tkd_*.f yet, checking common modules only"; \
	while IFS='|' read label top args macro; do \
		count=$$((count + 1)); \
		args=$${args//-GWIDTH=/-G WIDTH=}; args=$${args//-GDEPTH=/-G DEPTH=}; \
		libs=""; \
		[ $$macro = no ] || { args="-DTKD_ASAP7_MACROS $$args"; libs="$(MACRO_LIBS)"; }; \
		if ! TKD_ELAB_TOP=$$top TKD_ELAB_ARGS="-I $(INCDIR) $$args" TKD_ELAB_LIBS="$$libs" \
			$(YOSYS_ELAB) > build/elab/last.log 2>&1; then \
			cat build/elab/last.log; echo "elab FAIL: $$label"; status=1; failed=$$((failed + 1)); \
		fi; \
		echo "elab checked: $$label"; \
	done < <($(lint_items)); \
	[ $$count -gt 0 ] || { echo "elab: nothing to check"; exit 1; }; \
	echo "elab: $$count items read by yosys, $$failed failures"; \
	exit $$status

test: tools-test
	python3 dv/run_tests.py

# the test suite with every bench built for coverage in build/coverage, so that one run gives both the
# test results and the merged line, branch and cover point figures per unit
coverage: tools-test
	@python3 dv/run_tests.py --coverage; test_status=$$?; \
	python3 scripts/coverage.py build/coverage/data build/coverage/report; coverage_status=$$?; \
	echo "coverage: test exit $$test_status, report exit $$coverage_status"; \
	[ $$test_status -eq 0 ] && [ $$coverage_status -eq 0 ]

model:
	$(MAKE) -C dv/murphi run

# symbiyosys proofs of dv/formal, one line per proof
FORMAL_ORDER := tkd_fifo tkd_drr tkd_recip_share tkd_dma_read tkd_dma_write tkd_sch_alloc tkd_cap_ring tkd_cap_lane_own tkd_cap_own tkd_cap_order
FORMAL_PROOFS := $(wildcard $(foreach name,$(FORMAL_ORDER),dv/formal/$(name).sby)) \
	$(filter-out $(foreach name,$(FORMAL_ORDER),dv/formal/$(name).sby),$(sort $(wildcard dv/formal/*.sby)))
formal:
	@[ -n "$(FORMAL_PROOFS)" ] || { echo "formal: no proofs in dv/formal"; exit 1; }
	@python3 scripts/formal.py --build build/formal/make $(FORMAL_PROOFS)

# planted faults of dv/mutants/mutants.tsv, each on its own copy of rtl/. MUTANT_JOBS caps the
# rows built and run at once, each row compiles with one process.
MUTANT_JOBS ?= 4
# units whose unit tests pass on main apart from the known issues, their rows run in make ci.
MUTANT_CI_UNITS := ddc psd reg dma llr cap tim car cyc cum sch top
mutants: tools-test
	python3 scripts/mutants.py check
	python3 scripts/mutants.py run -j $(MUTANT_JOBS)

mutants-ci: tools-test
	python3 scripts/mutants.py check
	python3 scripts/mutants.py run -j $(MUTANT_JOBS) --units $(MUTANT_CI_UNITS)

# stock OpenROAD synthesis of one shipped build, then static timing of the
# netlist at the slow corner before placement (make synth TOP=tkd_ddc). The
# whole block is done bottom-up (make synth TOP=tkd_top): the eleven units
# alone, SYNTH_JOBS at a time, then the top glue with the units as black boxes
# and one timing run that links every netlist.
TOP ?= tkd_top
SYNTH_JOBS ?= 2
synth:
	@command -v sta > /dev/null || { echo "synth: sta not found on PATH"; exit 1; }
ifeq ($(TOP),tkd_top)
	SYNTH_JOBS=$(SYNTH_JOBS) FLOW_HOME=$(FLOW_HOME) scripts/synth_block.sh units
	FLOW_HOME=$(FLOW_HOME) scripts/synth_block.sh block
else
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		TKD_TOP=$(TOP) WORK_HOME=$(CURDIR)/build/syn/$(TOP) synth
	$(MAKE) --no-print-directory sta TOP=$(TOP)
	grep -A3 "Chip area" build/syn/$(TOP)/reports/asap7/$(TOP)/base/synth_stat.txt | head -1
endif

# timing of the netlist that make synth TOP=<unit> left, with the constraints as they are now.
# The netlist does not depend on the port delays, because synthesis maps without a clock target.
UNIT_NETLIST = build/syn/$(TOP)/results/asap7/$(TOP)/base/1_2_yosys.v
sta:
	@command -v sta > /dev/null || { echo "sta: sta not found on PATH"; exit 1; }
	@[ "$(TOP)" != tkd_top ] || { echo "sta: name one unit, make synth TOP=tkd_top times the whole block"; exit 1; }
	@[ -f $(UNIT_NETLIST) ] || { echo "sta: no netlist of $(TOP), run make synth TOP=$(TOP)"; exit 1; }
	@FLOW_HOME=$(FLOW_HOME) TKD_TOP=$(TOP) TKD_NETLIST=$(CURDIR)/$(UNIT_NETLIST) \
		sta -no_init -exit syn/sta.tcl > build/syn/$(TOP)/sta.log 2>&1; status=$$?; \
		cat build/syn/$(TOP)/sta.log; \
		[ $$status -eq 0 ] || { echo "sta: timing of $(TOP) ended with exit $$status"; exit 1; }; \
		grep -q "^port check: .* no path between" build/syn/$(TOP)/sta.log || \
		{ echo "sta: no port check in the timing of $(TOP)"; exit 1; }; \
		grep -q "^worst slack -\?[0-9]" build/syn/$(TOP)/sta.log || { echo "sta: no worst slack in the timing of $(TOP)"; exit 1; }

# stock OpenROAD layout at the small build, then timing at both corners from the routed and
# extracted database and the summary of scripts/pnr_report.py. Plain make pnr lays out every unit
# on its own, PNR_PARALLEL at a time, and fails if any unit fails (make pnr TOP=tkd_cap does one).
# TKD_LAYOUT makes the constraints time the unit's reset. PNR_JOBS caps the threads of each step.
PNR_BUILD ?= $(SMALL_BUILD)
PNR_JOBS ?= 4
PNR_PARALLEL ?= 2
PNR_UNITS := tkd_reg tkd_cap tkd_sch tkd_dma tkd_cum tkd_psd tkd_llr tkd_tim tkd_ddc tkd_cyc tkd_car
PNR_FLOW = TKD_LAYOUT=1 $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/layout.mk TKD_TOP=$(TOP) TKD_DEFINES="$(PNR_BUILD)" \
	NUM_CORES=$(PNR_JOBS) WORK_HOME=$(CURDIR)/build/pnr/$(TOP)
pnr:
	@command -v openroad > /dev/null || { echo "pnr: openroad not found on PATH"; exit 1; }
ifeq ($(TOP),tkd_top)
	@mkdir -p build/pnr
	@printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_PARALLEL) -I{} sh -c \
		'$(MAKE) --no-print-directory pnr TOP={} > build/pnr/{}.log 2>&1; tail -n 7 build/pnr/{}.log | grep "^pnr" || echo "pnr: FAIL {}: flow stopped, see build/pnr/{}.log"'; \
	status=0; for unit in $(PNR_UNITS); do \
		grep -q "^pnr: PASS $$unit$$" build/pnr/$$unit.log || { echo "pnr: FAIL $$unit, see build/pnr/$$unit.log"; status=1; }; \
	done; exit $$status
else
	@mkdir -p build/pnr/$(TOP)
	$(PNR_FLOW) finish
	rm -f build/pnr/$(TOP)/reports/asap7/$(TOP)/base/7_corners.rpt
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl RUN_LOG_NAME_STEM=7_corners
	python3 scripts/pnr_report.py build/pnr/$(TOP) $(TOP)
endif

# gate-level reset check of one unit netlist in Icarus with the ASAP7 cell models and the macro
# models of dv/macros (make netlist TOP=tkd_reg). NETLIST defaults to the unit's layout, else its
# synthesis. A copy with every flip-flop reset tied off must fail, so the bench is shown to see x.
ASAP7_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST ?= $(firstword $(wildcard build/pnr/$(TOP)/results/asap7/$(TOP)/base/6_final.v \
	build/syn/$(TOP)/results/asap7/$(TOP)/base/1_2_yosys.v))
NETLIST_DIR = build/netlist/$(TOP)
netlist:
	@command -v iverilog > /dev/null || { echo "netlist: iverilog not found on PATH"; exit 1; }
	@[ -n "$(NETLIST)" ] && [ -f "$(NETLIST)" ] || { echo "netlist: no netlist of $(TOP)," \
		"run make synth TOP=$(TOP) or make pnr TOP=$(TOP), or give NETLIST"; exit 1; }
	@ls $(ASAP7_CELLS)/*RVT*.v $(ASAP7_CELLS)/empty.v > /dev/null || { echo "netlist: no ASAP7 cell models" \
		"in $(ASAP7_CELLS) (set FLOW_HOME)"; exit 1; }
	@mkdir -p $(NETLIST_DIR)/untied
	@echo "netlist: $(NETLIST)"
	python3 dv/netlist/netlist_ports.py $(NETLIST) $(TOP) dv/netlist/data_outputs.list $(NETLIST_DIR)/netlist_ports.vh
	sed -E 's/\.(RESETN|SETN)\([^)]*\)/.\1(1'"'"'b1)/g' $(NETLIST) > $(NETLIST_DIR)/untied/netlist.v
	@grep -q "RESETN(1'b1)" $(NETLIST_DIR)/untied/netlist.v || { echo "netlist: no flip-flop reset to tie off"; exit 1; }
	cp $(NETLIST_DIR)/netlist_ports.vh $(NETLIST_DIR)/untied/
	@for variant in . untied; do \
		netlist=$(NETLIST); [ $$variant = . ] || netlist=$(NETLIST_DIR)/untied/netlist.v; \
		iverilog -o $(NETLIST_DIR)/$$variant/sim -I $(NETLIST_DIR)/$$variant -y dv/macros -I dv/macros \
			dv/netlist/tkd_netlist_tb.v $$netlist $(ASAP7_CELLS)/*RVT*.v $(ASAP7_CELLS)/empty.v \
			> $(NETLIST_DIR)/$$variant/compile.log 2>&1 || { cat $(NETLIST_DIR)/$$variant/compile.log; \
			echo "netlist: FAIL compile"; exit 1; }; \
		vvp -n $(NETLIST_DIR)/$$variant/sim > $(NETLIST_DIR)/$$variant/sim.log 2>&1; \
	done; \
	tail -n 20 $(NETLIST_DIR)/sim.log; \
	grep -q "^netlist: PASS" $(NETLIST_DIR)/sim.log || { echo "netlist: FAIL $(TOP)"; exit 1; }; \
	grep -q "^netlist: FAIL" $(NETLIST_DIR)/untied/sim.log || { tail -n 5 $(NETLIST_DIR)/untied/sim.log; \
		echo "netlist: FAIL the copy without resets was not caught"; exit 1; }; \
	echo "netlist: copy without resets caught ($$(grep -c '^netlist: cycle' $(NETLIST_DIR)/untied/sim.log) unknown outputs reported)"
