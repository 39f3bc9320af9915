include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/demod

MODEL := $(TKD_ROOT)/dv/model/cpp
TESTS := demod_classify_15db demod_classify_residual demod_acq_block_length demod_ber_20db demod_burst_rules demod_reject_noise demod_snr_20db demod_reclass_step demod_reclass_down demod_steady_no_reclass demod_apsk_start_residual demod_apsk_start_16db demod_apsk_hold_16db demod_apsk_off_points demod_apsk_offset_short_block demod_lane_levels \
	demod_commit_end demod_end_before_block demod_start_frequency_20db demod_start_frequency_low \
	demod_start_lock_20db demod_start_lock_low demod_qam_start_block
MODEL_SOURCES := $(addprefix $(MODEL)/,tkd_tim_model.cpp tkd_car_model.cpp tkd_cum_model.cpp tkd_llr_model.cpp tkd_sch_model.cpp \
	tkd_demod_model.cpp)
# DEMOD_ARGS=+timing prints the tkd_tim instants of every APSK start lane
DEMOD_ARGS ?=
CXX ?= g++
CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL) -I$(TKD_ROOT)/dv/unit/tim

$(BUILD)/tb_demod: tb_demod.cpp $(MODEL_SOURCES) $(wildcard $(MODEL)/*.h) $(TKD_ROOT)/dv/unit/tim/tb_channel.h
	@mkdir -p $(BUILD)
	@$(CXX) $(CXXFLAGS) -o $@ tb_demod.cpp $(MODEL_SOURCES) > $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

.PHONY: run build
build: $(BUILD)/tb_demod

# every test runs in its own process, so one crash fails only that test
run:
	@mkdir -p $(BUILD)
	@if $(MAKE) --no-print-directory build; then \
		status=0; \
		for test in $(TESTS); do \
			timeout 120 $(BUILD)/tb_demod +seed=$(SEED) +test=$$test $(DEMOD_ARGS) > $(BUILD)/$$test.log 2>&1; code=$$?; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | grep -q " $$test$$" || { echo "FAIL $$test"; code=1; }; \
			grep -v -E '^(PASS|FAIL) ' $(BUILD)/$$test.log; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log; \
			if [ $$code -ne 0 ]; then status=1; fi; \
		done; \
		exit $$status; \
	else for test in $(TESTS); do echo "FAIL $$test"; done; exit 1; fi
