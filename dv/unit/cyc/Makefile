include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/cyc

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common
TESTS := cyc_bitexact cyc_gaps cyc_cycles_per_analysis cyc_abort cyc_job_clear cyc_stale_epoch \
	cyc_rate_accuracy cyc_unknown_rate cyc_merged_carriers cyc_offset_interp cyc_narrow_rate cyc_narrow_accuracy \
	cyc_bpsk_hint cyc_apsk_hint cyc_centroid_range cyc_bank_rolloff
MODEL_SOURCES := $(MODEL)/tkd_cyc_model.cpp $(MODEL)/tkd_cum_model.cpp $(MODEL)/tkd_fft_model.cpp $(MODEL)/tkd_psd_model.cpp \
	$(MODEL)/tkd_ddc_model.cpp $(MODEL)/tkd_sch_model.cpp
SOURCES := tb_cyc.cpp
CHECKERS := $(wildcard $(TKD_CHECKERS)/tkd_cyc_chk.sv $(TKD_CHECKERS)/tkd_cyc_cover_chk.sv) $(CURDIR)/tb_cyc_top.sv

$(BUILD)/Vtb_cyc_top: $(wildcard $(TKD_RTL)/cyc/*.v $(TKD_RTL)/common/*.v $(TKD_RTL)/include/*.vh) \
		$(TKD_RTL)/tkd_cyc.f $(CHECKERS) $(wildcard *.h) $(SOURCES) $(MODEL_SOURCES) \
		$(MODEL)/tkd_cyc_model.h $(MODEL)/tkd_cum_model.h $(MODEL)/tkd_fft_model.h $(MODEL)/tkd_psd_model.h \
		$(MODEL)/tkd_ddc_model.h $(MODEL)/tkd_sch_model.h
	@mkdir -p $(BUILD)
	@rm -f $@
	@$(call tkd_verilate,$(BUILD),tb_cyc_top,-Wno-fatal -F $(TKD_RTL)/tkd_cyc.f $(CHECKERS) \
		-CFLAGS -std=c++17 -CFLAGS -I$(MODEL) -CFLAGS -I$(COMMON_TB) -CFLAGS -I$(CURDIR) \
		$(addprefix $(CURDIR)/,$(SOURCES)) $(MODEL_SOURCES)) \
		> $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

.PHONY: run build
build: $(BUILD)/Vtb_cyc_top

# every test runs in its own process, so one crash fails only that test
run:
	@mkdir -p $(BUILD)
	@if $(MAKE) --no-print-directory build; then \
		status=0; \
		for test in $(TESTS); do \
			timeout 1200 $(BUILD)/Vtb_cyc_top $(TKD_RUN_ARGS) +test=$$test > $(BUILD)/$$test.log 2>&1; code=$$?; \
			grep -E '^  (cycles|captures)' $(BUILD)/$$test.log || true; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | grep -q " $$test$$" || { echo "FAIL $$test"; code=1; }; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log; \
			if [ $$code -ne 0 ]; then status=1; grep -v -E '^(PASS|FAIL) |^  (cycles|captures)' $(BUILD)/$$test.log | head -20; fi; \
		done; \
		exit $$status; \
	else for test in $(TESTS); do echo "FAIL $$test"; done; exit 1; fi
