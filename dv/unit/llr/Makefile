include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/llr

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common
TESTS := llr_class_bpsk llr_class_qpsk llr_class_8psk llr_class_16apsk llr_class_32apsk llr_class_16qam \
	llr_class_64qam llr_points_exact llr_saturation llr_scale_clamp llr_packing llr_boundary llr_boundary_crowd llr_close llr_close_crowd llr_queue_worst llr_isolation_0 llr_isolation_1 \
	llr_back_to_back llr_monitor_qpsk_8psk llr_monitor_8psk_qpsk llr_monitor_qpsk_bpsk llr_monitor_steady llr_monitor_steady_high_snr \
	llr_monitor_qpsk_8psk_high_snr llr_monitor_short_bursts llr_monitor_late_step llr_monitor_apsk_lock \
	llr_block llr_latch_points llr_thresholds llr_global_reset llr_random_0 llr_random_1 llr_random_2
SOURCES := tb_llr.cpp tb_llr_bench.cpp tb_llr_monitor.cpp
CHECKERS := $(wildcard $(TKD_CHECKERS)/tkd_llr_chk.sv $(TKD_CHECKERS)/tkd_llr_cover_chk.sv) $(CURDIR)/tkd_llr_tb_chk.sv

$(BUILD)/Vtkd_llr: $(wildcard $(TKD_RTL)/llr/*.v $(TKD_RTL)/common/*.v $(TKD_RTL)/include/*.vh) \
		$(TKD_RTL)/tkd_llr.f $(CHECKERS) $(wildcard *.h) $(SOURCES) \
		$(MODEL)/tkd_llr_model.cpp $(MODEL)/tkd_llr_model.h
	@mkdir -p $(BUILD)
	@rm -f $@
	@$(call tkd_verilate,$(BUILD),tkd_llr,-Wno-fatal -F $(TKD_RTL)/tkd_llr.f $(CHECKERS) \
		-CFLAGS -std=c++17 -CFLAGS -I$(MODEL) -CFLAGS -I$(COMMON_TB) -CFLAGS -I$(CURDIR) \
		$(addprefix $(CURDIR)/,$(SOURCES)) $(MODEL)/tkd_llr_model.cpp) \
		> $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

.PHONY: run build
build: $(BUILD)/Vtkd_llr

# every test runs in its own process, so one crash fails only that test
run:
	@mkdir -p $(BUILD)
	@if $(MAKE) --no-print-directory build; then \
		status=0; \
		for test in $(TESTS); do \
			timeout 600 $(BUILD)/Vtkd_llr $(TKD_RUN_ARGS) +test=$$test > $(BUILD)/$$test.log 2>&1; code=$$?; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | grep -q " $$test$$" || echo "FAIL $$test"; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log; \
			if [ $$code -eq 0 ]; then grep -E '^  llr_monitor.*request at' $(BUILD)/$$test.log || true; \
			else status=1; grep -v -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | head -20; fi; \
		done; \
		exit $$status; \
	else for test in $(TESTS); do echo "FAIL $$test"; done; exit 1; fi
