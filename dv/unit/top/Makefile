include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/top
JOBS ?= $(shell nproc)

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common
TOP_TB := $(TKD_ROOT)/dv/tb
CASES := $(TKD_ROOT)/dv/tests/cases
CHANNEL := $(TKD_ROOT)/dv/model/py/tkd_channel.py
PYTHON ?= python3

# every dv/tests/cases/top_*.json is generated; tests are listed by the binary itself (+list)
SCENARIOS := $(basename $(notdir $(wildcard $(CASES)/top_*.json)))
SOURCES := $(sort $(wildcard $(CURDIR)/*.cpp))
# reference model sources linked into the bench
TOP_MODELS := $(addprefix $(MODEL)/,tkd_block_model.cpp tkd_demod_model.cpp tkd_psd_model.cpp tkd_fft_model.cpp tkd_ddc_model.cpp tkd_cyc_model.cpp tkd_sch_model.cpp tkd_tim_model.cpp tkd_car_model.cpp tkd_cum_model.cpp tkd_llr_model.cpp)
TOP_F ?= $(TKD_RTL)/tkd_top.f
CHECKERS ?= $(wildcard $(TKD_CHECKERS)/*_chk.sv)

$(BUILD)/Vtkd_top: $(wildcard $(TKD_RTL)/*/*.v $(TKD_RTL)/*.v $(TKD_RTL)/include/*.vh $(TKD_RTL)/*.f) $(CHECKERS) \
		$(SOURCES) $(wildcard *.h) $(wildcard $(TOP_TB)/*.h) $(wildcard $(MODEL)/*.h $(MODEL)/*.cpp) $(COMMON_TB)/tb_common.h $(TKD_ROOT)/sw/tkd_regs.h
	@mkdir -p $(BUILD)
	@rm -f $@
	@$(call tkd_verilate,$(BUILD),tkd_top,-Wno-fatal -F $(TOP_F) $(CHECKERS) \
		-CFLAGS -std=c++17 -CFLAGS -I$(TOP_TB) -CFLAGS -I$(COMMON_TB) -CFLAGS -I$(TKD_ROOT)/sw -CFLAGS -I$(MODEL) \
		$(SOURCES) $(TOP_MODELS)) \
		> $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

$(BUILD)/cases/%.bin: $(CASES)/%.json $(CHANNEL)
	@mkdir -p $(BUILD)/cases
	@$(PYTHON) $(CHANNEL) $< $@ --truth-text $(BUILD)/cases/$*.txt --symbols $(BUILD)/cases/$*.sym

.PHONY: run build cases share-long
build: $(BUILD)/Vtkd_top
cases: $(foreach scenario,$(SCENARIOS),$(BUILD)/cases/$(scenario).bin)

# each test in its own process, up to JOBS at once, results printed in list order.
# a scenario that fails to generate fails its test inside the binary.
# TESTS limits the run to the tests named, for example TESTS=top_eight_auto SEED=2
TESTS ?=

run:
	@mkdir -p $(BUILD)
	@($(MAKE) --no-print-directory -k -j $(JOBS) cases > $(BUILD)/cases.log 2>&1 || true) & cases=$$!; \
	$(MAKE) --no-print-directory build; built=$$?; wait $$cases; \
	if [ $$built = 0 ] && tests="$(if $(strip $(TESTS)),$(TESTS),$$($(BUILD)/Vtkd_top +list))" && [ -n "$$tests" ]; then \
		echo $$tests | tr ' ' '\n' | xargs -P $(JOBS) -I{} sh -c \
			'timeout 3600 $(BUILD)/Vtkd_top $(TKD_RUN_ARGS) +test={} > $(BUILD)/{}.log 2>&1; echo $$? > $(BUILD)/{}.code'; \
		status=0; \
		for test in $$tests; do \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | grep -q " $$test$$" || echo "FAIL $$test"; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log; \
			if [ "$$(cat $(BUILD)/$$test.code)" != 0 ]; then status=1; grep -v -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | head -20; fi; \
		done; \
		exit $$status; \
	else echo "FAIL top_build"; exit 1; fi

# top_share_saturated over 64 jobs of the weight-1 lanes, about 9 million cycles, outside CI
share-long: build $(BUILD)/cases/top_share_weights.bin
	@$(BUILD)/Vtkd_top $(TKD_RUN_ARGS) +test=top_share_saturated +share_jobs=64 > $(BUILD)/share_long.log 2>&1; \
	status=$$?; cat $(BUILD)/share_long.log; exit $$status
