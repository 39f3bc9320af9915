include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/mer
JOBS ?= 2
PYTHON ?= python3

MODEL := $(TKD_ROOT)/dv/model/cpp
MODEL_SOURCES := $(addprefix $(MODEL)/,tkd_tim_model.cpp tkd_car_model.cpp tkd_cum_model.cpp tkd_llr_model.cpp tkd_sch_model.cpp \
	tkd_demod_model.cpp)
CXX ?= g++
CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL) -I$(TKD_ROOT)/dv/unit/tim

$(BUILD)/tb_mer: tb_mer.cpp $(MODEL_SOURCES) $(wildcard $(MODEL)/*.h) $(TKD_ROOT)/dv/unit/tim/tb_channel.h
	@mkdir -p $(BUILD)
	@$(CXX) $(CXXFLAGS) -o $@ tb_mer.cpp $(MODEL_SOURCES) > $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

.PHONY: run build
build: $(BUILD)/tb_mer

# the sweep prints its table and one PASS or FAIL line per test, a test without its line fails
run:
	@mkdir -p $(BUILD)
	@tests="$$($(PYTHON) mer_sweep.py --list)"; \
	if [ -z "$$tests" ]; then echo "FAIL mer_list"; exit 1; fi; \
	if $(MAKE) --no-print-directory build; then \
		timeout 900 $(PYTHON) mer_sweep.py $(BUILD)/tb_mer --jobs $(JOBS) --seed $(SEED) > $(BUILD)/mer.log 2>&1; code=$$?; \
		cat $(BUILD)/mer.log; \
		for test in $$tests; do \
			grep -q -E "^(PASS|FAIL) $$test$$" $(BUILD)/mer.log || { echo "FAIL $$test"; code=1; }; \
		done; \
		exit $$code; \
	else for test in $$tests; do echo "FAIL $$test"; done; exit 1; fi
