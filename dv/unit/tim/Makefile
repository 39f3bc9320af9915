include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/tim

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common
TESTS := tim_rates tim_steps tim_banks tim_farrow_instant tim_mu_clamp tim_gardner_lock tim_gardner_wrap tim_back_to_back tim_one_lane tim_one_lane_rotated tim_replay \
	tim_calendar_writes tim_epoch tim_epoch_back_to_back tim_boundary tim_settings_scrambled tim_reset_mid_traffic \
	tim_reset_first_cycle tim_random tim_random_2
SOURCES := tb_tim.cpp tb_tim_bench.cpp
CHECKERS := $(wildcard $(TKD_CHECKERS)/tkd_tim_chk.sv $(TKD_CHECKERS)/tkd_tim_cover_chk.sv)

$(BUILD)/Vtkd_tim: $(wildcard $(TKD_RTL)/tim/*.v $(TKD_RTL)/common/*.v $(TKD_RTL)/include/*.vh) \
		$(TKD_RTL)/tkd_tim.f $(CHECKERS) $(wildcard *.h) $(SOURCES) \
		$(MODEL)/tkd_tim_model.cpp $(MODEL)/tkd_tim_model.h
	@mkdir -p $(BUILD)
	@rm -f $@
	@$(call tkd_verilate,$(BUILD),tkd_tim,-Wno-fatal -F $(TKD_RTL)/tkd_tim.f $(CHECKERS) \
		-CFLAGS -std=c++17 -CFLAGS -I$(MODEL) -CFLAGS -I$(COMMON_TB) -CFLAGS -I$(CURDIR) \
		$(addprefix $(CURDIR)/,$(SOURCES)) $(MODEL)/tkd_tim_model.cpp) \
		> $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

.PHONY: run build
build: $(BUILD)/Vtkd_tim

# every test runs in its own process, so one crash fails only that test
run:
	@mkdir -p $(BUILD)
	@if $(MAKE) --no-print-directory build; then \
		status=0; \
		for test in $(TESTS); do \
			timeout 300 $(BUILD)/Vtkd_tim $(TKD_RUN_ARGS) +test=$$test > $(BUILD)/$$test.log 2>&1; code=$$?; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | grep -q " $$test$$" || echo "FAIL $$test"; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log; \
			if [ $$code -eq 0 ]; then grep -E '^  .*(mer|instants|lock)' $(BUILD)/$$test.log || true; \
			else status=1; grep -v -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | head -20; fi; \
		done; \
		exit $$status; \
	else for test in $(TESTS); do echo "FAIL $$test"; done; exit 1; fi
