include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/psd

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common
CASES := $(TKD_ROOT)/dv/tests/cases
CHANNEL := $(TKD_ROOT)/dv/model/py/tkd_channel.py
PYTHON ?= python3

SCENARIOS := psd_single psd_multi psd_adjacent psd_wide psd_many psd_noise top_detect_two top_detect_wide
TESTS := psd_exact psd_exact_next psd_reset psd_reset_period_end psd_long psd_single psd_multi psd_wide psd_adjacent psd_many psd_noise psd_hysteresis \
	psd_reset_values psd_wide_4 psd_wide_16

$(BUILD)/Vtkd_psd: $(wildcard $(TKD_RTL)/psd/*.v $(TKD_RTL)/common/*.v $(TKD_RTL)/include/*.vh $(TKD_CHECKERS)/*.sv) $(wildcard *.sv) tb_psd.cpp $(TKD_ROOT)/sw/tkd_regs.h $(wildcard $(MODEL)/tkd_psd_model.* $(MODEL)/tkd_fft_model.*)
	@mkdir -p $(BUILD)
	@rm -f $@
	@$(call tkd_verilate,$(BUILD),tkd_psd,-F $(TKD_RTL)/tkd_psd.f \
		$(wildcard $(foreach module,tkd_psd tkd_psd_cover tkd_fft_frame tkd_fft_sdf tkd_fft_cover tkd_ram_1r1w,$(TKD_CHECKERS)/$(module)_chk.sv)) $(wildcard $(CURDIR)/*.sv) \
		-CFLAGS -I$(MODEL) -CFLAGS -I$(COMMON_TB) -CFLAGS -I$(TKD_ROOT)/sw \
		$(CURDIR)/tb_psd.cpp $(MODEL)/tkd_psd_model.cpp $(MODEL)/tkd_fft_model.cpp) > $(BUILD)/build.log 2>&1 \
		|| (tail -30 $(BUILD)/build.log; exit 1)

$(BUILD)/cases/%.bin: $(CASES)/%.json $(CHANNEL)
	@mkdir -p $(BUILD)/cases
	@$(PYTHON) $(CHANNEL) $< $@ --truth-text $(BUILD)/cases/$*.txt

.PHONY: run build cases
build: $(BUILD)/Vtkd_psd
cases: $(foreach scenario,$(SCENARIOS),$(BUILD)/cases/$(scenario).bin)

# a scenario that fails to generate fails its test inside the binary
run:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory -j 2 -k cases || true
	@if $(MAKE) --no-print-directory build; then $(BUILD)/Vtkd_psd $(TKD_RUN_ARGS); \
	else for test in $(TESTS); do echo "FAIL $$test"; done; exit 1; fi
