include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/dma

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common
TESTS := dma_multi_lane dma_ring_wrap dma_records dma_token_back_to_back dma_join_crowd dma_epoch_first_beat dma_completion_order dma_weights dma_outstanding \
	dma_stall_class_change dma_error_response dma_error_kinds dma_error_closed_buffer dma_error_ended_epoch dma_error_read_in_stop dma_lane_reset dma_stop_full_buffer dma_error_burst dma_closing_burst dma_global_reset dma_head_timing dma_random
SOURCES := tb_dma.cpp tb_dma_bench.cpp

$(BUILD)/Vtkd_dma: $(wildcard $(TKD_RTL)/dma/*.v $(TKD_RTL)/tkd_dma.f $(TKD_RTL)/include/*.vh \
		$(TKD_CHECKERS)/tkd_dma_chk.sv $(TKD_CHECKERS)/tkd_dma_cover_chk.sv) $(wildcard *.sv *.h) $(SOURCES) \
		$(MODEL)/tkd_dma_model.cpp $(MODEL)/tkd_dma_model.h
	@mkdir -p $(BUILD)
	@rm -f $@
	@$(call tkd_verilate,$(BUILD),tkd_dma,-Wno-fatal -F $(TKD_RTL)/tkd_dma.f \
		$(wildcard $(TKD_CHECKERS)/tkd_dma_chk.sv $(TKD_CHECKERS)/tkd_dma_cover_chk.sv) $(wildcard $(CURDIR)/*.sv) \
		-CFLAGS -std=c++17 -CFLAGS -I$(MODEL) -CFLAGS -I$(COMMON_TB) -CFLAGS -I$(CURDIR) \
		$(addprefix $(CURDIR)/,$(SOURCES)) $(MODEL)/tkd_dma_model.cpp) \
		> $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

.PHONY: run build
build: $(BUILD)/Vtkd_dma

# every test runs in its own process, so one crash fails only that test
run:
	@mkdir -p $(BUILD)
	@if $(MAKE) --no-print-directory build; then \
		status=0; \
		for test in $(TESTS); do \
			timeout 600 $(BUILD)/Vtkd_dma $(TKD_RUN_ARGS) +test=$$test > $(BUILD)/$$test.log 2>&1; code=$$?; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | grep -q " $$test$$" || echo "FAIL $$test"; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log; \
			[ $$code -eq 0 ] || { status=1; grep -v -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | head -20; }; \
		done; \
		exit $$status; \
	else for test in $(TESTS); do echo "FAIL $$test"; done; exit 1; fi
