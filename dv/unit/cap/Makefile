include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/cap
CAP_F ?= $(TKD_RTL)/tkd_cap.f

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common
TESTS := cap_capture_anchor cap_capture_held cap_clen cap_ring_order cap_latency cap_boundary_commit cap_pause_resume \
	cap_boundary_end cap_block cap_ring_release cap_overflow cap_overflow_demod cap_overflow_pause \
	cap_overflow_boundary cap_end_reset cap_demod_after_overflow cap_end_after_overflow \
	cap_reset_analysis cap_reset_backlog cap_reset_in_flight cap_lane_reset cap_global_reset cap_stale_epoch \
	cap_analysis_abort cap_random_0 cap_random_1 cap_random_2
# the same bench on the ASAP7 fakeram models of the capture SRAM
MACRO_TESTS := cap_macro_ring_order cap_macro_overflow_demod cap_macro_random_0
SOURCES := tb_cap.cpp tb_cap_bench.cpp
# drive cyc_cap_next once the unit has the port
NEXT_FLAG := $(if $(shell grep -l -w cyc_cap_next $(TKD_RTL)/cap/tkd_cap.v 2>/dev/null),-CFLAGS -DTB_CAP_NEXT)
CHECKERS := $(wildcard $(foreach module,tkd_cap tkd_cap_cover tkd_ram_sp tkd_ram_cover tkd_fifo tkd_fifo_cover,$(TKD_CHECKERS)/$(module)_chk.sv)) \
	$(CURDIR)/tb_cap_chk.sv
DEPS := $(wildcard $(TKD_RTL)/cap/*.v $(TKD_RTL)/common/*.v $(TKD_RTL)/include/*.vh) \
	$(CAP_F) $(CHECKERS) $(wildcard *.h) $(SOURCES) $(MODEL)/tkd_cap_model.cpp $(MODEL)/tkd_cap_model.h
CAP_SOURCES = -Wno-fatal -F $(CAP_F) $(CHECKERS) \
	-CFLAGS -std=c++17 -CFLAGS -I$(MODEL) -CFLAGS -I$(COMMON_TB) -CFLAGS -I$(CURDIR) $(NEXT_FLAG) \
	$(addprefix $(CURDIR)/,$(SOURCES)) $(MODEL)/tkd_cap_model.cpp

# separate folders, because a Verilator build also finds objects in the folder above
$(BUILD)/array/Vtkd_cap: $(DEPS)
	@mkdir -p $(BUILD)/array
	@rm -f $@
	@$(call tkd_verilate,$(BUILD)/array,tkd_cap,$(CAP_SOURCES)) > $(BUILD)/array/build.log 2>&1 \
		|| (tail -30 $(BUILD)/array/build.log; exit 1)

$(BUILD)/macro/Vtkd_cap: $(DEPS) $(TKD_MACROS_F)
	@mkdir -p $(BUILD)/macro
	@rm -f $@
	@$(call tkd_verilate,$(BUILD)/macro,tkd_cap,+define+TKD_ASAP7_MACROS -F $(TKD_MACROS_F) \
		-CFLAGS -DTB_CAP_MACROS $(CAP_SOURCES)) > $(BUILD)/macro/build.log 2>&1 \
		|| (tail -30 $(BUILD)/macro/build.log; exit 1)

.PHONY: run build
build: $(BUILD)/array/Vtkd_cap $(BUILD)/macro/Vtkd_cap

# every test runs in its own process, so one crash fails only that test
run_one = timeout 300 $(1) $(TKD_RUN_ARGS) +test=$$test > $(BUILD)/$$test.log 2>&1; code=$$?; \
	grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | grep -q " $$test$$" || echo "FAIL $$test"; \
	grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | grep " $$test$$"; \
	if [ $$code -ne 0 ]; then status=1; grep -v -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | head -12; fi

run:
	@mkdir -p $(BUILD)
	@status=0; \
	if $(MAKE) --no-print-directory $(BUILD)/array/Vtkd_cap; then \
		for test in $(TESTS); do $(call run_one,$(BUILD)/array/Vtkd_cap); done; \
	else status=1; for test in $(TESTS); do echo "FAIL $$test"; done; fi; \
	if $(MAKE) --no-print-directory $(BUILD)/macro/Vtkd_cap; then \
		for test in $(MACRO_TESTS); do $(call run_one,$(BUILD)/macro/Vtkd_cap); done; \
	else status=1; for test in $(MACRO_TESTS); do echo "FAIL $$test"; done; fi; \
	exit $$status
