include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/ddc

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common
CASES := $(TKD_ROOT)/dv/tests/cases
CHANNEL := $(TKD_ROOT)/dv/model/py/tkd_channel.py
PYTHON ?= python3
TESTS := ddc_decimation ddc_retune ddc_lane_reset ddc_global_reset ddc_spectral ddc_carriers

$(BUILD)/Vtkd_ddc: $(wildcard $(TKD_RTL)/ddc/*.v $(TKD_RTL)/include/*.vh $(TKD_CHECKERS)/*.sv) $(wildcard *.sv) tb_ddc.cpp $(MODEL)/tkd_ddc_model.cpp $(MODEL)/tkd_ddc_model.h
	@mkdir -p $(BUILD)
	@rm -f $@
	@$(call tkd_verilate,$(BUILD),tkd_ddc,-F $(TKD_RTL)/tkd_ddc.f \
		$(wildcard $(TKD_CHECKERS)/tkd_ddc*_chk.sv) $(wildcard $(CURDIR)/*.sv) \
		-CFLAGS -I$(MODEL) -CFLAGS -I$(COMMON_TB) \
		$(CURDIR)/tb_ddc.cpp $(MODEL)/tkd_ddc_model.cpp) > $(BUILD)/build.log 2>&1 \
		|| (tail -30 $(BUILD)/build.log; exit 1)

$(BUILD)/cases/%.bin: $(CASES)/%.json $(CHANNEL)
	@mkdir -p $(BUILD)/cases
	@$(PYTHON) $(CHANNEL) $< $@ --truth-text $(BUILD)/cases/$*.txt

.PHONY: run build cases
build: $(BUILD)/Vtkd_ddc
cases: $(BUILD)/cases/ddc_multi.bin

# a scenario that fails to generate fails its test inside the binary
run:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory cases || true
	@if $(MAKE) --no-print-directory build; then $(BUILD)/Vtkd_ddc $(TKD_RUN_ARGS); \
	else for test in $(TESTS); do echo "FAIL $$test"; done; exit 1; fi
